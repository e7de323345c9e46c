# Detector sequencer: ring ownership and bank freedom of every slot of every ring
#
# 1-induction on one watched slot, from the lemmas that det_seq_order proves (LEMMAS = 4096).
# The cover tasks assert no lemma (LEMMAS = 0).
[tasks]
raw prove
z prove
llr1 prove
llr2 prove
llr3 prove
cover_raw cover
cover_z cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 21

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
raw: read_slang -I . -G LEMMAS=4096 -G RING=0 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
z: read_slang -I . -G LEMMAS=4096 -G RING=1 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
llr1: read_slang -I . -G LEMMAS=4096 -G RING=2 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
llr2: read_slang -I . -G LEMMAS=4096 -G RING=3 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
llr3: read_slang -I . -G LEMMAS=4096 -G RING=4 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
cover_raw: read_slang -I . -G LEMMAS=0 -G RING=0 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
cover_z: read_slang -I . -G LEMMAS=0 -G RING=1 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
prep -top tsr_fv_det_seq
flatten
opt_clean
wreduce
opt -fast
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
tsr_det_defs_full.vh ../../rtl/tsr_det_defs.vh
../../rtl/tsr_det_seq.v
tsr_fv_det_unit.sv
tsr_fv_det_seq.sv

[file tsr_det_defs.vh]
// Reduced configuration of the proof, over the shared definitions
`include "tsr_det_defs_full.vh"
`undef TSR_DET_STRIPE_W
`define TSR_DET_STRIPE_W 3
`undef TSR_DET_Z_SLOTS
`define TSR_DET_Z_SLOTS 4
`undef TSR_DET_LLR_SLOTS
`define TSR_DET_LLR_SLOTS 4
