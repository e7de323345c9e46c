// Read detector with one stage, for the reduced layout of its top
`include "tsr_det_defs.vh"
`undef TSR_DET_STAGES
`define TSR_DET_STAGES 1
