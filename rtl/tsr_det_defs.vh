// Read detector widths, fields and constants
`ifndef TSR_DET_DEFS_VH
`define TSR_DET_DEFS_VH

// Page shape
`define TSR_DET_W_W 9
`define TSR_DET_H_W 11
`define TSR_DET_W_MIN 32
`define TSR_DET_W_MAX 384
`define TSR_DET_H_MIN 4
`define TSR_DET_H_MAX 1024
`define TSR_DET_S_W 2
`define TSR_DET_STAGES 3

// Stripes of four rows, at most 256 a page
`define TSR_DET_STRIPE_ROWS 4
`define TSR_DET_STRIPE_W 8

// Columns of one row, 0 to 383
`define TSR_DET_COL_W 9

// Words of eight samples, at most 48 a row
`define TSR_DET_WORD_W 6
`define TSR_DET_ROW_WORDS 48

// Fixed-point values
`define TSR_DET_Y_W 8
`define TSR_DET_EQ_TAP_W 8
`define TSR_DET_EQ_TAPS 25
`define TSR_DET_EQ_SHIFT 6
`define TSR_DET_EQ_ACC_W 20
`define TSR_DET_Z_W 8
`define TSR_DET_TGT_TAP_W 8
`define TSR_DET_TGT_TAPS 9
`define TSR_DET_EST_W 6
`define TSR_DET_CANCEL_SHIFT 4
`define TSR_DET_U_W 9
`define TSR_DET_GAMMA_W 19
`define TSR_DET_D_W 22
`define TSR_DET_WEIGHT_W 12
`define TSR_DET_WEIGHT_SHIFT 14
`define TSR_DET_LLR_W 8
`define TSR_DET_GAIN_W 8
`define TSR_DET_GAIN_SHIFT 4
`define TSR_DET_OUT_W 5
`define TSR_DET_WIN 16

// Ring words: one stripe column, row i of the stripe at [8*i +: 8]
`define TSR_DET_COL_WORD_W 32

// Raw ring: four slots of two banks (row parity), 128 words of eight samples
`define TSR_DET_RAW_SLOTS 4
`define TSR_DET_RAW_BANKS 8
`define TSR_DET_RAW_BANK_W 3
`define TSR_DET_RAW_DEPTH 128
`define TSR_DET_RAW_ADDR_W 7
`define TSR_DET_RAW_WORD_W 64

// z ring and LLR rings: 512 words of one stripe column a slot
`define TSR_DET_Z_SLOTS 8
`define TSR_DET_Z_SLOT_W 3
`define TSR_DET_LLR_SLOTS 5
`define TSR_DET_LLR_SLOT_W 3
`define TSR_DET_COL_DEPTH 512
`define TSR_DET_COL_ADDR_W 9

// Output transposition: two slots of two banks, each bank 4 rows x 24 words of eight 5-bit LLRs
`define TSR_DET_OUT_DEPTH 128
`define TSR_DET_OUT_ADDR_W 7
`define TSR_DET_OUT_WORD_W 40

// Mode of a job, packed
`define TSR_DET_MODE_W_LSB 0
`define TSR_DET_MODE_H_LSB 9
`define TSR_DET_MODE_S_LSB 20
`define TSR_DET_MODE_GAIN_LSB 22
`define TSR_DET_MODE_EQ_LSB 30
`define TSR_DET_MODE_TGT_LSB 230
`define TSR_DET_MODE_WEIGHT_LSB 302
`define TSR_DET_MODE_BITS 338

// Equalizer tap f(a, b) at index 5 (a + 2) + (b + 2); target tap h(a, b) at 3 (a + 1) + (b + 1);
// weight of stage s (1 to 3) at index s - 1
`define TSR_DET_EQ_TAP(m, i) m[`TSR_DET_MODE_EQ_LSB+(i)*`TSR_DET_EQ_TAP_W+:`TSR_DET_EQ_TAP_W]
`define TSR_DET_TGT_TAP(m, j) m[`TSR_DET_MODE_TGT_LSB+(j)*`TSR_DET_TGT_TAP_W+:`TSR_DET_TGT_TAP_W]
`define TSR_DET_WEIGHT(m, s) m[`TSR_DET_MODE_WEIGHT_LSB+(s)*`TSR_DET_WEIGHT_W+:`TSR_DET_WEIGHT_W]

// Jobs and status
`define TSR_DET_TAG_W 8
`define TSR_DET_JOB_BITS 346
`define TSR_DET_JOBS 2
`define TSR_DET_JOB_CNT_W 2
`define TSR_DET_STATUS_DEPTH 4
`define TSR_DET_STAT_LEVEL_W 3
`define TSR_DET_CTXS 2

// Registers
`define TSR_DET_ADDR_W 12
`define TSR_DET_REG_ID 12'h000
`define TSR_DET_REG_VERSION 12'h004
`define TSR_DET_REG_SHAPE 12'h008
`define TSR_DET_REG_CTRL 12'h00C
`define TSR_DET_REG_EQ0 12'h010
`define TSR_DET_REG_EQ6 12'h028
`define TSR_DET_REG_TGT0 12'h030
`define TSR_DET_REG_TGT2 12'h038
`define TSR_DET_REG_WEIGHT1 12'h040
`define TSR_DET_REG_WEIGHT3 12'h048
`define TSR_DET_REG_SUBMIT 12'h050
`define TSR_DET_REG_STATUS 12'h054
`define TSR_DET_REG_LEVEL 12'h058
`define TSR_DET_REG_IRQ_ST 12'h05C
`define TSR_DET_REG_IRQ_EN 12'h060

`define TSR_DET_ID_VALUE 32'h54534431
`define TSR_DET_VERSION_VALUE 32'h00000100
`define TSR_DET_SHAPE_RESET 32'h003F017A
`define TSR_DET_CTRL_RESET 32'h00001003
`define TSR_DET_WEIGHT_RESET 32'h00000400

// Status word
`define TSR_DET_STAT_LEN_ERR_BIT 15
`define TSR_DET_STAT_VALID_BIT 31

// Interrupt causes
`define TSR_DET_IRQ_CAUSES 4
`define TSR_DET_IRQ_STATUS_AVAIL 0
`define TSR_DET_IRQ_SUBMIT_OVF 1
`define TSR_DET_IRQ_LEN_ERR 2
`define TSR_DET_IRQ_MODE_ERR 3

`endif
