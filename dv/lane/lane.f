+incdir+rtl
rtl/tsr_locator.v
rtl/tsr_lane_sweep.v
rtl/tsr_alg_lane.v
rtl/sva/tsr_lane_sva.sv
dv/lane/tb_alg_lane.sv
