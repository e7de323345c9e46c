# Retry engine top: at most one access per buffer and cycle at the store, writes only to the spare
[tasks]
slots1
slots2
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 40

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
slots1: read_slang -I . -D FORMAL -G SLOTS=1 tsr_fv_retry_macro.sv tsr_ram_1rw.v tsr_retry_fifo.v tsr_retry_apb_regs.v tsr_retry_seq.v tsr_retry_input.v tsr_retry_reader.v tsr_retry_datapath.v tsr_retry_store.v tsr_retry_output.v tsr_retry_top.v tsr_fv_retry_top.sv --top tsr_fv_retry_top
slots2: read_slang -I . -D FORMAL -G SLOTS=2 tsr_fv_retry_macro.sv tsr_ram_1rw.v tsr_retry_fifo.v tsr_retry_apb_regs.v tsr_retry_seq.v tsr_retry_input.v tsr_retry_reader.v tsr_retry_datapath.v tsr_retry_store.v tsr_retry_output.v tsr_retry_top.v tsr_fv_retry_top.sv --top tsr_fv_retry_top
cover: read_slang -I . -D FORMAL -G SLOTS=2 tsr_fv_retry_macro.sv tsr_ram_1rw.v tsr_retry_fifo.v tsr_retry_apb_regs.v tsr_retry_seq.v tsr_retry_input.v tsr_retry_reader.v tsr_retry_datapath.v tsr_retry_store.v tsr_retry_output.v tsr_retry_top.v tsr_fv_retry_top.sv --top tsr_fv_retry_top
prep -top tsr_fv_retry_top
flatten
memory_map
opt -fast
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/tsr_defs.vh
../../rtl/tsr_retry_defs.vh
../../rtl/tsr_ram_1rw.v
../../rtl/tsr_retry_fifo.v
../../rtl/tsr_retry_apb_regs.v
../../rtl/tsr_retry_seq.v
../../rtl/tsr_retry_input.v
../../rtl/tsr_retry_reader.v
../../rtl/tsr_retry_datapath.v
../../rtl/tsr_retry_store.v
../../rtl/tsr_retry_output.v
../../rtl/tsr_retry_top.v
tsr_fv_retry_macro.sv
tsr_fv_retry_top.sv
