# Equivalence of the retry engine's sequencer and a mutated copy, from a reset
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I gold gold/tsr_retry_seq.v mutant/tsr_retry_seq.v tsr_fv_retry_seq_equiv.sv --top tsr_fv_retry_seq_equiv
prep -top tsr_fv_retry_seq_equiv

[files]
gold/tsr_retry_defs.vh gold/tsr_retry_defs.vh
gold/tsr_retry_seq.v gold/tsr_retry_seq.v
mutant/tsr_retry_seq.v mutant/tsr_retry_seq.v
tsr_fv_retry_seq_equiv.sv
