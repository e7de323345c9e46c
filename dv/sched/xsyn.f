+incdir+rtl
rtl/tsr_xsyn_acc.v
rtl/sva/tsr_sched_sva.sv
dv/sched/tb_xsyn.sv
