+incdir+rtl
rtl/tsr_apb_regs.v
rtl/tsr_job_queue.v
rtl/tsr_status_fifo.v
rtl/sva/tsr_apb_sva.sv
rtl/sva/tsr_host_sva.sv
rtl/sva/tsr_job_queue_fv_twin_sva.sv
dv/host/tb_host_unit.sv
