# Retry input: pages pair with jobs once and in order, with aborts and owed pages
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . -D FORMAL tsr_retry_input.v tsr_retry_input_sva.sv tsr_fv_retry_input.sv --top tsr_fv_retry_input
prep -top tsr_fv_retry_input
flatten
opt -fast
setundef -anyseq

[files]
../../rtl/tsr_retry_defs.vh
../../rtl/tsr_retry_input.v
../../rtl/sva/tsr_retry_input_sva.sv
tsr_fv_retry_input_dut.svh
tsr_fv_retry_job.svh
tsr_fv_retry_input.sv
