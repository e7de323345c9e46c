# Equivalence of the retry engine's datapath and a mutated copy, from a reset
[tasks]
stages
output0
output1
output2
output3
cover

[options]
cover: mode cover
cover: depth 8
~cover: mode prove
~cover: depth 2

[engines]
cover: smtbmc yices
~cover: smtbmc --nopresat bitwuzla

[script]
output0: read_slang -D OUTPUT_GROUP=0 -I gold gold/tsr_retry_datapath.v mutant/tsr_retry_datapath.v tsr_fv_retry_datapath_equiv.sv --top tsr_fv_retry_datapath_equiv
output1: read_slang -D OUTPUT_GROUP=1 -I gold gold/tsr_retry_datapath.v mutant/tsr_retry_datapath.v tsr_fv_retry_datapath_equiv.sv --top tsr_fv_retry_datapath_equiv
output2: read_slang -D OUTPUT_GROUP=2 -I gold gold/tsr_retry_datapath.v mutant/tsr_retry_datapath.v tsr_fv_retry_datapath_equiv.sv --top tsr_fv_retry_datapath_equiv
output3: read_slang -D OUTPUT_GROUP=3 -I gold gold/tsr_retry_datapath.v mutant/tsr_retry_datapath.v tsr_fv_retry_datapath_equiv.sv --top tsr_fv_retry_datapath_equiv
stages: read_slang -I gold gold/tsr_retry_datapath.v mutant/tsr_retry_datapath.v tsr_fv_retry_datapath_equiv.sv --top tsr_fv_retry_datapath_equiv
cover: read_slang -I gold gold/tsr_retry_datapath.v mutant/tsr_retry_datapath.v tsr_fv_retry_datapath_equiv.sv --top tsr_fv_retry_datapath_equiv
prep -top tsr_fv_retry_datapath_equiv

[files]
gold/tsr_retry_defs.vh gold/tsr_retry_defs.vh
gold/tsr_retry_datapath.v gold/tsr_retry_datapath.v
mutant/tsr_retry_datapath.v mutant/tsr_retry_datapath.v
tsr_fv_retry_datapath_equiv.sv
