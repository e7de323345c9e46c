# Job queue: every job retires once, in push order, with its own tag, mode, outcome and mark
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I . tsr_job_queue.v tsr_fv_job_queue.sv --top tsr_fv_job_queue
prep -top tsr_fv_job_queue

[files]
../../rtl/tsr_defs.vh
../../rtl/tsr_job_queue.v
tsr_fv_job_queue.sv
