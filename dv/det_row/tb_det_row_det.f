+incdir+rtl
rtl/tsr_det_row_branch.v
rtl/tsr_det_row_acs.v
rtl/tsr_det_row_back.v
rtl/tsr_det_row_det.v
rtl/sva/tsr_det_row_det_sva.sv
dv/det_row/tb_det_row_det.sv
