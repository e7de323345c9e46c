# Status FIFO: level, full and empty flags, and the head word follow an ideal queue
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . tsr_status_fifo.v tsr_fv_status_fifo.sv --top tsr_fv_status_fifo
prep -top tsr_fv_status_fifo

[files]
../../rtl/tsr_defs.vh
../../rtl/tsr_status_fifo.v
tsr_fv_status_fifo.sv
