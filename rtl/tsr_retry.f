+incdir+rtl
rtl/tsr_ram_1rw.v
rtl/tsr_retry_fifo.v
rtl/tsr_retry_apb_regs.v
rtl/tsr_retry_seq.v
rtl/tsr_retry_input.v
rtl/tsr_retry_reader.v
rtl/tsr_retry_datapath.v
rtl/tsr_retry_store.v
rtl/tsr_retry_output.v
rtl/tsr_retry_top.v
