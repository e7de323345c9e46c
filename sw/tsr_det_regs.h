/* Tsurugi-TPC read detector registers */
#ifndef TSR_DET_REGS_H
#define TSR_DET_REGS_H

/* Register offsets and access */
#define TSR_DET_REG_ID      0x000u /* RO */
#define TSR_DET_REG_VERSION 0x004u /* RO */
#define TSR_DET_REG_SHAPE   0x008u /* RW */
#define TSR_DET_REG_CTRL    0x00Cu /* RW */
#define TSR_DET_REG_EQ0     0x010u /* RW, EQ0 to EQ6 */
#define TSR_DET_REG_TGT0    0x030u /* RW, TGT0 to TGT2 */
#define TSR_DET_REG_WEIGHT1 0x040u /* RW, WEIGHT1 to WEIGHT3 */
#define TSR_DET_REG_SUBMIT  0x050u /* WO */
#define TSR_DET_REG_STATUS  0x054u /* RO, a read pops */
#define TSR_DET_REG_LEVEL   0x058u /* RO */
#define TSR_DET_REG_IRQ_ST  0x05Cu /* RW1C, reset 0 */
#define TSR_DET_REG_IRQ_EN  0x060u /* RW, reset 0 */

#define TSR_DET_ID_VALUE      0x54534431u
#define TSR_DET_VERSION_VALUE 0x00000100u

/* SHAPE */
#define TSR_DET_SHAPE_W_SHIFT 0u
#define TSR_DET_SHAPE_W_MASK  0x000001FFu
#define TSR_DET_SHAPE_H_SHIFT 16u
#define TSR_DET_SHAPE_H_MASK  0x07FF0000u
#define TSR_DET_SHAPE_RESET   0x003F017Au

#define TSR_DET_SHAPE_WORD(w, h)                                      \
  ((((unsigned)(w) << TSR_DET_SHAPE_W_SHIFT) & TSR_DET_SHAPE_W_MASK) | \
   (((unsigned)(h) << TSR_DET_SHAPE_H_SHIFT) & TSR_DET_SHAPE_H_MASK))

/* CTRL */
#define TSR_DET_CTRL_S_SHIFT    0u
#define TSR_DET_CTRL_S_MASK     0x00000003u
#define TSR_DET_CTRL_GAIN_SHIFT 8u
#define TSR_DET_CTRL_GAIN_MASK  0x0000FF00u
#define TSR_DET_CTRL_RESET      0x00001003u
#define TSR_DET_GAIN_ONE        16u

#define TSR_DET_CTRL_WORD(s, gain)                                       \
  ((((unsigned)(s) << TSR_DET_CTRL_S_SHIFT) & TSR_DET_CTRL_S_MASK) |      \
   (((unsigned)(gain) << TSR_DET_CTRL_GAIN_SHIFT) & TSR_DET_CTRL_GAIN_MASK))

/* Legal modes; a submit with any other value is refused (MODE_ERR) */
#define TSR_DET_W_MIN 32u
#define TSR_DET_W_MAX 384u
#define TSR_DET_H_MIN 4u
#define TSR_DET_H_MAX 1024u
#define TSR_DET_S_MIN 1u
#define TSR_DET_S_MAX 3u

/* Equalizer tap f(a, b) and target tap h(a, b), a and b signed, one byte each */
#define TSR_DET_TAP_MASK       0xFFu
#define TSR_DET_EQ_INDEX(a, b)  (5 * ((a) + 2) + ((b) + 2))
#define TSR_DET_EQ_REG(i)       (TSR_DET_REG_EQ0 + 4u * ((unsigned)(i) / 4u))
#define TSR_DET_EQ_SHIFT(i)     (8u * ((unsigned)(i) % 4u))
#define TSR_DET_TGT_INDEX(a, b) (3 * ((a) + 1) + ((b) + 1))
#define TSR_DET_TGT_REG(j)      (TSR_DET_REG_TGT0 + 4u * ((unsigned)(j) / 4u))
#define TSR_DET_TGT_SHIFT(j)    (8u * ((unsigned)(j) % 4u))
#define TSR_DET_EQ3_RESET       0x00000040u
#define TSR_DET_TGT1_RESET      0x00000020u

/* Weight of stage s, 1 to 3 */
#define TSR_DET_WEIGHT_REG(s) (TSR_DET_REG_WEIGHT1 + 4u * ((unsigned)(s) - 1u))
#define TSR_DET_WEIGHT_MASK   0x00000FFFu
#define TSR_DET_WEIGHT_RESET  0x00000400u

/* SUBMIT */
#define TSR_DET_SUBMIT_TAG_MASK 0x000000FFu

/* LEVEL */
#define TSR_DET_LEVEL_JOBS_SHIFT   0u
#define TSR_DET_LEVEL_JOBS_MASK    0x00000003u
#define TSR_DET_LEVEL_STATUS_SHIFT 8u
#define TSR_DET_LEVEL_STATUS_MASK  0x00000700u
#define TSR_DET_JOBS               2u
#define TSR_DET_STATUS_DEPTH       4u

/* Status word, read from STATUS */
#define TSR_DET_STAT_TAG_SHIFT 0u
#define TSR_DET_STAT_TAG_MASK  0x000000FFu
#define TSR_DET_STAT_LEN_ERR   0x00008000u
#define TSR_DET_STAT_VALID     0x80000000u

/* Interrupt causes, in IRQ_ST and IRQ_EN */
#define TSR_DET_IRQ_STATUS_AVAIL 0x00000001u
#define TSR_DET_IRQ_SUBMIT_OVF   0x00000002u
#define TSR_DET_IRQ_LEN_ERR      0x00000004u
#define TSR_DET_IRQ_MODE_ERR     0x00000008u
#define TSR_DET_IRQ_STICKY       (TSR_DET_IRQ_SUBMIT_OVF | TSR_DET_IRQ_LEN_ERR | TSR_DET_IRQ_MODE_ERR)

#endif /* TSR_DET_REGS_H */
