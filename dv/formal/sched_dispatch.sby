# Scheduler: every word below n dispatched exactly once per half-iteration, no word in flight at
# the barrier, and (interval tasks) groups at least II cycles apart
[tasks]
e4
e1
interval_e4
interval_e1
cover_e4

[options]
~cover_e4: mode prove
~cover_e4: depth 8
cover_e4: mode cover
cover_e4: depth 20

[engines]
smtbmc yices

[script]
e4: read_slang -I . -G ENGINES=4 tsr_scheduler.v tsr_fv_sched.sv --top tsr_fv_sched
cover_e4: read_slang -I . -G ENGINES=4 -G NMIN=2 tsr_scheduler.v tsr_fv_sched.sv --top tsr_fv_sched
e1: read_slang -I . -G ENGINES=1 tsr_scheduler.v tsr_fv_sched.sv --top tsr_fv_sched
interval_e4: read_slang -I . -G ENGINES=4 -G CHECK_INTERVAL=1 tsr_scheduler.v tsr_fv_sched.sv --top tsr_fv_sched
interval_e1: read_slang -I . -G ENGINES=1 -G CHECK_INTERVAL=1 tsr_scheduler.v tsr_fv_sched.sv --top tsr_fv_sched
prep -top tsr_fv_sched

[files]
../../rtl/tsr_defs.vh
../../rtl/tsr_scheduler.v
tsr_fv_sched_dut.svh
tsr_fv_sched.sv
