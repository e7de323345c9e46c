# Detector equalizer: the eight raw reads of a cycle on eight banks, each at its own row
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -I . tsr_det_equalizer.v tsr_fv_det_equalizer.sv --top tsr_fv_det_equalizer
prep -top tsr_fv_det_equalizer
flatten
opt_clean
wreduce
opt -fast
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/tsr_det_defs.vh
../../rtl/tsr_det_equalizer.v
tsr_fv_det_equalizer.sv
