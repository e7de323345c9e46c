+incdir+rtl
rtl/tsr_apb_regs.v
rtl/tsr_job_queue.v
rtl/tsr_status_fifo.v
rtl/sva/tsr_host_sva.sv
dv/host/tb_host_unit.sv
