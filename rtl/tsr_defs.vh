// Tsurugi-TPC widths, fields and constants
`ifndef TSR_DEFS_VH
`define TSR_DEFS_VH

// Field and code
`define TSR_SYM_W 6
`define TSR_NMAX 63
`define TSR_NMIN 32
`define TSR_IDX_W 6
`define TSR_BIT_W 3
`define TSR_RMAX 7
`define TSR_R_W 3
`define TSR_TMAX 3
`define TSR_SYN_W 42
`define TSR_PMAX 5
`define TSR_P_W 3
`define TSR_T_W 2
`define TSR_LANES 16
`define TSR_PAT_W 5
`define TSR_CANDS 32

// Only p = 5 has more test patterns than lanes and runs a second pattern pass
`define TSR_P_TWO_PASS 3'd5

// Soft values
`define TSR_SAMPLE_W 5
`define TSR_SOFT_W 6
`define TSR_MAG_W 5
`define TSR_SOFT_MAX 31
`define TSR_METRIC_W 10
`define TSR_ALPHA_W 4
`define TSR_BETA_W 5
`define TSR_THR_W 5

// Sum of up to six magnitudes, at most 186
`define TSR_SUM_W 8

// One symbol's six values packed, bit b at [w*b +: w]
`define TSR_SMP_SYM_W 30
`define TSR_SOFT_SYM_W 36
`define TSR_MAG_SYM_W 30

// LRB position: symbol index in [8:3], bit in [2:0]
`define TSR_POS_W 9

// Iterations and jobs
`define TSR_HI_W 5
`define TSR_HI_MAX 16
`define TSR_TAG_W 8
`define TSR_FAIL_W 6
`define TSR_JOBS 4
`define TSR_JOB_CNT_W 3
`define TSR_STATUS_DEPTH 8
`define TSR_STAT_LEVEL_W 4

// Engines and banks
`define TSR_ENGINES 4
`define TSR_BANKS 4
`define TSR_BANK_W 2
`define TSR_ADDR_W 10
`define TSR_DEPTH 1024

// Engine word buffer
`define TSR_SLOTS 3
`define TSR_SLOT_W 2

// Output reads of four symbols
`define TSR_OUT_SYMS 4
`define TSR_OUT_GRP_W 4

// Engine timing
`define TSR_II 63
`define TSR_LOC_LAT 12
`define TSR_LANE_LAT 8

// Job mode vector
`define TSR_MODE_W 168
`define TSR_MODE_N 5:0
`define TSR_MODE_R 8:6
`define TSR_MODE_P 11:9
`define TSR_MODE_CAP 16:12
`define TSR_MODE_ES 17
`define TSR_MODE_BYP 18
`define TSR_MODE_THR 23:19
`define TSR_MODE_ALPHA 87:24
`define TSR_MODE_BETA 167:88
`define TSR_MODE_ALPHA_LSB 24
`define TSR_MODE_BETA_LSB 88

// Host bus and streams
`define TSR_APB_ADDR_W 12
`define TSR_APB_DATA_W 32
`define TSR_BEAT_W 64

// Status word, also the low half of the output status beat
`define TSR_STAT_W 32
`define TSR_STAT_TAG 7:0
`define TSR_STAT_HI 12:8
`define TSR_STAT_CONV 13
`define TSR_STAT_ABORT 14
`define TSR_STAT_LENERR 15
`define TSR_STAT_FAIL 21:16
`define TSR_STAT_VALID 31

// Output status beat, zero elsewhere
`define TSR_BEAT_STAT 31:0
`define TSR_BEAT_N 37:32
`define TSR_BEAT_K 45:40

// Frame record, one per decision half
`define TSR_REC_W 34
`define TSR_REC_TAG 7:0
`define TSR_REC_N 13:8
`define TSR_REC_K 19:14
`define TSR_REC_LENERR 20
`define TSR_REC_ABORT 21
`define TSR_REC_HI 26:22
`define TSR_REC_CONV 27
`define TSR_REC_FAIL 33:28

// Register offsets
`define TSR_REG_ID 12'h000
`define TSR_REG_MODE 12'h004
`define TSR_REG_BYPASS 12'h008
`define TSR_REG_VERSION 12'h00C
`define TSR_REG_ALPHA0 12'h010
`define TSR_REG_ALPHA1 12'h014
`define TSR_REG_BETA0 12'h018
`define TSR_REG_BETA1 12'h01C
`define TSR_REG_BETA2 12'h020
`define TSR_REG_BETA3 12'h024
`define TSR_REG_SUBMIT 12'h028
`define TSR_REG_ABORT 12'h02C
`define TSR_REG_STATUS 12'h030
`define TSR_REG_LEVEL 12'h034
`define TSR_REG_IRQ_STATUS 12'h038
`define TSR_REG_IRQ_ENABLE 12'h03C
`define TSR_ID_VALUE 32'h5453_5231
`define TSR_VERSION_VALUE 32'h0000_0100

// Interrupt causes
`define TSR_IRQ_W 4
`define TSR_IRQ_STATUS 0
`define TSR_IRQ_OVF 1
`define TSR_IRQ_LENERR 2
`define TSR_IRQ_MODEERR 3

`endif
