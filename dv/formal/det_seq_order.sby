# Detector sequencer: the lemmas that place every ring slot, queue entry and cursor on the page
# order, for the ring proofs. Each task proves its groups by 1-induction from the other groups one
# cycle earlier. LEMMAS is a mask of groups: 1 pages, 2 units, 4 order, 8 decisions, 16 raw ring,
# 32 z ring, 64 LLR rings and 128 << u the start queue of unit u (0 equalizer, 1 to 3 stages,
# 4 output).
[tasks]
pages
decisions
raw_slots
stage_queues
z_slots
llr_slots

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
pages: read_slang -I . -G LEMMAS=7 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
decisions: read_slang -I . -G LEMMAS=2056 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
raw_slots: read_slang -I . -G LEMMAS=400 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
stage_queues: read_slang -I . -G LEMMAS=1536 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
z_slots: read_slang -I . -G LEMMAS=32 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
llr_slots: read_slang -I . -G LEMMAS=64 tsr_det_seq.v tsr_fv_det_unit.sv tsr_fv_det_seq.sv --top tsr_fv_det_seq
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
