# Input unit: the two writes of a beat in different banks, each element of a frame written once
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -I . tsr_input.v tsr_input_order_sva.sv tsr_fv_input.sv --top tsr_fv_input
prep -top tsr_fv_input

[files]
../../rtl/tsr_defs.vh
../../rtl/tsr_input.v
../../rtl/sva/tsr_input_order_sva.sv
tsr_fv_input.sv
