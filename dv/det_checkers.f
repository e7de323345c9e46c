rtl/sva/tsr_apb_sva.sv
rtl/sva/tsr_det_apb_regs_sva.sv
rtl/sva/tsr_det_fifo_sva.sv
rtl/sva/tsr_det_input_sva.sv
rtl/sva/tsr_det_ring_sva.sv
rtl/sva/tsr_det_equalizer_sva.sv
rtl/sva/tsr_det_row_det_sva.sv
rtl/sva/tsr_det_stage_sva.sv
rtl/sva/tsr_det_output_sva.sv
rtl/sva/tsr_det_seq_sva.sv
rtl/sva/tsr_det_top_sva.sv
rtl/sva/tsr_ram_1rw_sva.sv
rtl/sva/tsr_det_seq_fv_twin_sva.sv
