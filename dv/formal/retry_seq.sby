# Retry sequencer: the buffer map stays a permutation, commits and discards, job and status order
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
slots1: read_slang -I . -D FORMAL -G SLOTS=1 tsr_retry_fifo.v tsr_retry_seq.v tsr_retry_seq_sva.sv tsr_fv_retry_seq.sv --top tsr_fv_retry_seq
slots2: read_slang -I . -D FORMAL -G SLOTS=2 tsr_retry_fifo.v tsr_retry_seq.v tsr_retry_seq_sva.sv tsr_fv_retry_seq.sv --top tsr_fv_retry_seq
cover: read_slang -I . -D FORMAL -G SLOTS=2 tsr_retry_fifo.v tsr_retry_seq.v tsr_retry_seq_sva.sv tsr_fv_retry_seq.sv --top tsr_fv_retry_seq
prep -top tsr_fv_retry_seq
flatten
memory_map
opt -fast
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/tsr_retry_defs.vh
../../rtl/tsr_retry_fifo.v
../../rtl/tsr_retry_seq.v
../../rtl/sva/tsr_retry_seq_sva.sv
tsr_fv_retry_seq_dut.svh
tsr_fv_retry_job.svh
tsr_fv_retry_seq.sv
