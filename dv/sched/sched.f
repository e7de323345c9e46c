+incdir+rtl
rtl/tsr_scheduler.v
rtl/sva/tsr_sched_sva.sv
dv/sched/tb_sched.sv
