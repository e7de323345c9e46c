+incdir+rtl
rtl/tsr_front_end.v
rtl/tsr_lrb_sorter.v
rtl/tsr_pattern_syn.v
rtl/tsr_word_buf.v
rtl/tsr_locator.v
rtl/tsr_lane_sweep.v
rtl/tsr_alg_lane.v
rtl/tsr_cand_select.v
rtl/tsr_soft_out.v
rtl/tsr_engine.v
rtl/sva/tsr_front_sva.sv
rtl/sva/tsr_lane_sva.sv
rtl/sva/tsr_engine_sva.sv
dv/engine/tb_engine.sv
