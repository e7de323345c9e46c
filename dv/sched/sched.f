+incdir+rtl
rtl/tsr_scheduler.v
rtl/sva/tsr_sched_sva.sv
rtl/sva/tsr_sched_fv_twin_sva.sv
dv/sched/tb_sched.sv
