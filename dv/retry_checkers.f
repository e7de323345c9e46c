rtl/sva/tsr_retry_fifo_sva.sv
rtl/sva/tsr_retry_apb_regs_sva.sv
rtl/sva/tsr_retry_seq_sva.sv
rtl/sva/tsr_retry_input_sva.sv
rtl/sva/tsr_retry_reader_sva.sv
rtl/sva/tsr_retry_datapath_sva.sv
rtl/sva/tsr_retry_store_sva.sv
rtl/sva/tsr_retry_output_sva.sv
rtl/sva/tsr_ram_1rw_sva.sv
