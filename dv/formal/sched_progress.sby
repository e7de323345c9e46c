# Scheduler: with engines that answer within the word latency L, every half-iteration ends within
# H = 1 + (G - 1) S + L + 4 cycles and every frame within cap H
[tasks]
half_e4
half_e1
frame_e4
frame_e1
cover_e4

[options]
~cover_e4: mode prove
~cover_e4: depth 2
cover_e4: mode cover
cover_e4: depth 40

[engines]
~cover_e4: smtbmc bitwuzla
cover_e4: smtbmc yices

[script]
half_e4: read_slang -I . -G ENGINES=4 tsr_scheduler.v tsr_fv_sched_progress.sv --top tsr_fv_sched_progress
half_e1: read_slang -I . -G ENGINES=1 tsr_scheduler.v tsr_fv_sched_progress.sv --top tsr_fv_sched_progress
frame_e4: read_slang -I . -G ENGINES=4 -G FRAME=1 tsr_scheduler.v tsr_fv_sched_progress.sv --top tsr_fv_sched_progress
frame_e1: read_slang -I . -G ENGINES=1 -G FRAME=1 tsr_scheduler.v tsr_fv_sched_progress.sv --top tsr_fv_sched_progress
cover_e4: read_slang -I . -G ENGINES=4 -G NMIN=2 tsr_scheduler.v tsr_fv_sched_progress.sv --top tsr_fv_sched_progress
prep -top tsr_fv_sched_progress

[files]
../../rtl/tsr_defs.vh
../../rtl/tsr_scheduler.v
tsr_fv_sched_dut.svh
tsr_fv_sched_progress.sv
