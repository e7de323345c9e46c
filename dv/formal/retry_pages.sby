# Retry sequencer and input together: the handshake each unit proof assumes, who takes each page
[tasks]
slots1
slots2
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 30

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
slots1: read_slang -I . -D FORMAL -G SLOTS=1 tsr_retry_seq.v tsr_retry_input.v tsr_fv_retry_pages.sv --top tsr_fv_retry_pages
slots2: read_slang -I . -D FORMAL -G SLOTS=2 tsr_retry_seq.v tsr_retry_input.v tsr_fv_retry_pages.sv --top tsr_fv_retry_pages
cover: read_slang -I . -D FORMAL -G SLOTS=2 tsr_retry_seq.v tsr_retry_input.v tsr_fv_retry_pages.sv --top tsr_fv_retry_pages
prep -top tsr_fv_retry_pages
flatten
memory_map
opt -fast
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/tsr_retry_defs.vh
../../rtl/tsr_retry_seq.v
../../rtl/tsr_retry_input.v
tsr_fv_retry_seq_dut.svh
tsr_fv_retry_input_dut.svh
tsr_fv_retry_job.svh
tsr_fv_retry_pages.sv
