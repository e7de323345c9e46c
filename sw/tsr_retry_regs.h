/* Tsurugi-TPC retry engine registers */
#ifndef TSR_RETRY_REGS_H
#define TSR_RETRY_REGS_H

/* Register offsets and access */
#define TSR_RETRY_REG_ID        0x000u /* RO */
#define TSR_RETRY_REG_VERSION   0x004u /* RO */
#define TSR_RETRY_REG_JOB_CTRL  0x008u /* RW */
#define TSR_RETRY_REG_JOB_SCALE 0x00Cu /* RW */
#define TSR_RETRY_REG_JOB_CELLS 0x010u /* RW */
#define TSR_RETRY_REG_SUBMIT    0x014u /* WO */
#define TSR_RETRY_REG_STATUS    0x018u /* RO, a read pops */
#define TSR_RETRY_REG_FLIPS     0x01Cu /* RO */
#define TSR_RETRY_REG_MAG       0x020u /* RO */
#define TSR_RETRY_REG_LEVEL     0x024u /* RO */
#define TSR_RETRY_REG_IRQ_ST    0x028u /* RW1C, reset 0 */
#define TSR_RETRY_REG_IRQ_EN    0x02Cu /* RW, reset 0 */
#define TSR_RETRY_REG_ABORT     0x030u /* WO */
#define TSR_RETRY_REG_FORGIVE   0x034u /* WO */
#define TSR_RETRY_REG_SLOT0     0x040u /* RO, SLOT0 to SLOT3 */

#define TSR_RETRY_ID_VALUE      0x54534331u
#define TSR_RETRY_VERSION_VALUE 0x00000100u

/* Slot s, 0 to 3 */
#define TSR_RETRY_SLOT_REG(s) (TSR_RETRY_REG_SLOT0 + 4u * (unsigned)(s))
#define TSR_RETRY_SLOTS_MAX   4u

/* Ops */
#define TSR_RETRY_OP_START   0u
#define TSR_RETRY_OP_COMBINE 1u
#define TSR_RETRY_OP_READOUT 2u

/* JOB_CTRL */
#define TSR_RETRY_CTRL_OP_SHIFT   0u
#define TSR_RETRY_CTRL_OP_MASK    0x00000003u
#define TSR_RETRY_CTRL_SLOT_SHIFT 4u
#define TSR_RETRY_CTRL_SLOT_MASK  0x00000030u
#define TSR_RETRY_CTRL_NO_OUT     0x00000100u
#define TSR_RETRY_CTRL_RESET      0x00000000u

#define TSR_RETRY_CTRL_WORD(op, slot, no_out)                                  \
  ((((unsigned)(op) << TSR_RETRY_CTRL_OP_SHIFT) & TSR_RETRY_CTRL_OP_MASK) |     \
   (((unsigned)(slot) << TSR_RETRY_CTRL_SLOT_SHIFT) & TSR_RETRY_CTRL_SLOT_MASK) | \
   ((no_out) ? TSR_RETRY_CTRL_NO_OUT : 0u))

/* JOB_SCALE: pass weight (16 = 1.0) and output gain (128 = 1.0) */
#define TSR_RETRY_SCALE_WEIGHT_SHIFT 0u
#define TSR_RETRY_SCALE_WEIGHT_MASK  0x0000003Fu
#define TSR_RETRY_SCALE_GAIN_SHIFT   8u
#define TSR_RETRY_SCALE_GAIN_MASK    0x0000FF00u
#define TSR_RETRY_SCALE_RESET        0x00008010u
#define TSR_RETRY_WEIGHT_ONE         16u
#define TSR_RETRY_GAIN_ONE           128u

#define TSR_RETRY_SCALE_WORD(weight, gain)                                              \
  ((((unsigned)(weight) << TSR_RETRY_SCALE_WEIGHT_SHIFT) & TSR_RETRY_SCALE_WEIGHT_MASK) | \
   (((unsigned)(gain) << TSR_RETRY_SCALE_GAIN_SHIFT) & TSR_RETRY_SCALE_GAIN_MASK))

/* JOB_CELLS; a submit outside these limits is refused (MODE_ERR) */
#define TSR_RETRY_CELLS_MASK  0x00007FFFu
#define TSR_RETRY_CELLS_RESET 0x00005D06u
#define TSR_RETRY_CELLS_MIN   12u
#define TSR_RETRY_CELLS_MAX   24576u

/* SUBMIT */
#define TSR_RETRY_SUBMIT_TAG_MASK 0x000000FFu

/* Status word, read from STATUS */
#define TSR_RETRY_STAT_TAG_SHIFT  0u
#define TSR_RETRY_STAT_TAG_MASK   0x000000FFu
#define TSR_RETRY_STAT_OP_SHIFT   8u
#define TSR_RETRY_STAT_OP_MASK    0x00000300u
#define TSR_RETRY_STAT_SLOT_SHIFT 12u
#define TSR_RETRY_STAT_SLOT_MASK  0x00003000u
#define TSR_RETRY_STAT_K_SHIFT    16u
#define TSR_RETRY_STAT_K_MASK     0x001F0000u
#define TSR_RETRY_STAT_COMMITTED  0x01000000u
#define TSR_RETRY_STAT_LEN_ERR    0x02000000u
#define TSR_RETRY_STAT_MODE_ERR   0x04000000u
#define TSR_RETRY_STAT_ABORTED    0x08000000u
#define TSR_RETRY_STAT_VALID      0x80000000u

/* FLIPS and MAG of the last popped status */
#define TSR_RETRY_FLIPS_MASK 0x00007FFFu
#define TSR_RETRY_MAG_MASK   0x0007FFFFu

/* LEVEL */
#define TSR_RETRY_LEVEL_JOBS_SHIFT   0u
#define TSR_RETRY_LEVEL_JOBS_MASK    0x00000007u
#define TSR_RETRY_LEVEL_STATUS_SHIFT 8u
#define TSR_RETRY_LEVEL_STATUS_MASK  0x00000700u
#define TSR_RETRY_LEVEL_OWED_SHIFT   16u
#define TSR_RETRY_LEVEL_OWED_MASK    0x00FF0000u
#define TSR_RETRY_JOBS               4u
#define TSR_RETRY_STATUS_DEPTH       4u

/* Interrupt causes, in IRQ_ST and IRQ_EN */
#define TSR_RETRY_IRQ_STATUS_AVAIL 0x00000001u
#define TSR_RETRY_IRQ_SUBMIT_OVF   0x00000002u
#define TSR_RETRY_IRQ_LEN_ERR      0x00000004u
#define TSR_RETRY_IRQ_MODE_ERR     0x00000008u
#define TSR_RETRY_IRQ_STICKY \
  (TSR_RETRY_IRQ_SUBMIT_OVF | TSR_RETRY_IRQ_LEN_ERR | TSR_RETRY_IRQ_MODE_ERR)

/* ABORT and FORGIVE */
#define TSR_RETRY_ABORT_REQ   0x00000001u
#define TSR_RETRY_FORGIVE_REQ 0x00000001u

/* SLOTn: pass count k (0 = empty) and CELLS (0 when empty) */
#define TSR_RETRY_SLOT_K_SHIFT     0u
#define TSR_RETRY_SLOT_K_MASK      0x0000001Fu
#define TSR_RETRY_SLOT_CELLS_SHIFT 16u
#define TSR_RETRY_SLOT_CELLS_MASK  0x7FFF0000u
#define TSR_RETRY_K_MAX            16u

#endif /* TSR_RETRY_REGS_H */
