# Frame store: one access per bank port and cycle, at the contract's bank and address
[tasks]
e4
e2
e1
cover_e4

[options]
~cover_e4: mode prove
cover_e4: mode cover
cover_e4: depth 36

[engines]
~cover_e4: abc pdr
cover_e4: smtbmc yices

[script]
e4: read_slang -I . -G ENGINES=4 tsr_fv_ram.v tsr_frame_store.v tsr_fv_store.sv --top tsr_fv_store
cover_e4: read_slang -I . -G ENGINES=4 tsr_fv_ram.v tsr_frame_store.v tsr_fv_store.sv --top tsr_fv_store
e2: read_slang -I . -G ENGINES=2 tsr_fv_ram.v tsr_frame_store.v tsr_fv_store.sv --top tsr_fv_store
e1: read_slang -I . -G ENGINES=1 tsr_fv_ram.v tsr_frame_store.v tsr_fv_store.sv --top tsr_fv_store
prep -top tsr_fv_store
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/tsr_defs.vh
../../rtl/tsr_frame_store.v
tsr_fv_ram.v
tsr_fv_store.sv
