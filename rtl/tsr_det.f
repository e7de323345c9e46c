+incdir+rtl
rtl/tsr_ram_1rw.v
rtl/tsr_ram_1r1w.v
rtl/tsr_det_fifo.v
rtl/tsr_det_apb_regs.v
rtl/tsr_det_input.v
rtl/tsr_det_ring.v
rtl/tsr_det_equalizer.v
rtl/tsr_det_row_branch.v
rtl/tsr_det_row_acs.v
rtl/tsr_det_row_back.v
rtl/tsr_det_row_det.v
rtl/tsr_det_stage.v
rtl/tsr_det_output.v
rtl/tsr_det_seq.v
rtl/tsr_det_top.v
