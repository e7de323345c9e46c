/* Tsurugi-TPC decoder registers */
#ifndef TSR_REGS_H
#define TSR_REGS_H

/* Register offsets and access */
#define TSR_REG_ID         0x000u /* RO */
#define TSR_REG_MODE       0x004u /* RW */
#define TSR_REG_BYPASS     0x008u /* RW */
#define TSR_REG_VERSION    0x00Cu /* RO */
#define TSR_REG_ALPHA0     0x010u /* RW, reset 0 */
#define TSR_REG_ALPHA1     0x014u /* RW, reset 0 */
#define TSR_REG_BETA0      0x018u /* RW, reset 0 */
#define TSR_REG_BETA1      0x01Cu /* RW, reset 0 */
#define TSR_REG_BETA2      0x020u /* RW, reset 0 */
#define TSR_REG_BETA3      0x024u /* RW, reset 0 */
#define TSR_REG_SUBMIT     0x028u /* WO */
#define TSR_REG_ABORT      0x02Cu /* WO */
#define TSR_REG_STATUS     0x030u /* RO, a read pops */
#define TSR_REG_LEVEL      0x034u /* RO */
#define TSR_REG_IRQ_STATUS 0x038u /* IRQ_ST, RW1C, reset 0 */
#define TSR_REG_IRQ_ENABLE 0x03Cu /* IRQ_EN, RW, reset 0 */

#define TSR_ID_VALUE 0x54535231u

/* VERSION, release 1.0 */
#define TSR_VERSION_MAJOR_SHIFT 8u
#define TSR_VERSION_MAJOR_MASK  0x0000FF00u
#define TSR_VERSION_MINOR_SHIFT 0u
#define TSR_VERSION_MINOR_MASK  0x000000FFu
#define TSR_VERSION_VALUE       0x00000100u

/* MODE */
#define TSR_MODE_N_SHIFT   0u
#define TSR_MODE_N_MASK    0x0000003Fu
#define TSR_MODE_R_SHIFT   8u
#define TSR_MODE_R_MASK    0x00000700u
#define TSR_MODE_P_SHIFT   12u
#define TSR_MODE_P_MASK    0x00007000u
#define TSR_MODE_CAP_SHIFT 16u
#define TSR_MODE_CAP_MASK  0x001F0000u
#define TSR_MODE_EARLY_STOP 0x01000000u
#define TSR_MODE_BYPASS_EN  0x02000000u
#define TSR_MODE_RESET     0x0108473Fu

#define TSR_MODE_WORD(n, r, p, cap, early_stop, bypass_en)               \
  ((((unsigned)(n) << TSR_MODE_N_SHIFT) & TSR_MODE_N_MASK) |             \
   (((unsigned)(r) << TSR_MODE_R_SHIFT) & TSR_MODE_R_MASK) |             \
   (((unsigned)(p) << TSR_MODE_P_SHIFT) & TSR_MODE_P_MASK) |             \
   (((unsigned)(cap) << TSR_MODE_CAP_SHIFT) & TSR_MODE_CAP_MASK) |       \
   ((early_stop) ? TSR_MODE_EARLY_STOP : 0u) |                           \
   ((bypass_en) ? TSR_MODE_BYPASS_EN : 0u))

/* Legal mode values; a submit with any other value is refused (MODE_ERR) */
#define TSR_N_MIN   32u
#define TSR_N_MAX   63u
#define TSR_CAP_MIN 1u
#define TSR_CAP_MAX 16u
#define TSR_R_LEGAL(r) ((r) == 3u || (r) == 5u || (r) == 7u)
#define TSR_P_LEGAL(p) ((p) >= 3u && (p) <= 5u)

/* BYPASS */
#define TSR_BYPASS_THR_SHIFT 0u
#define TSR_BYPASS_THR_MASK  0x0000001Fu
#define TSR_BYPASS_RESET     0x0000001Fu

/* Alpha and beta tables, one entry per half-iteration */
#define TSR_TABLE_ENTRIES 16u
#define TSR_ALPHA_MASK    0xFu
#define TSR_ALPHA_REG(h)   (TSR_REG_ALPHA0 + 4u * ((h) / 8u))
#define TSR_ALPHA_SHIFT(h) (4u * ((h) % 8u))
#define TSR_BETA_MASK     0x1Fu
#define TSR_BETA_REG(h)    (TSR_REG_BETA0 + 4u * ((h) / 4u))
#define TSR_BETA_SHIFT(h)  (8u * ((h) % 4u))

/* SUBMIT and ABORT */
#define TSR_SUBMIT_TAG_MASK 0x000000FFu
#define TSR_ABORT_REQUEST   0x00000001u

/* LEVEL */
#define TSR_LEVEL_JOBS_SHIFT   0u
#define TSR_LEVEL_JOBS_MASK    0x00000007u
#define TSR_LEVEL_STATUS_SHIFT 8u
#define TSR_LEVEL_STATUS_MASK  0x00000F00u
#define TSR_LEVEL_DECODING     0x00010000u

/* Status word, read from STATUS and sent in the output status beat */
#define TSR_STAT_TAG_SHIFT    0u
#define TSR_STAT_TAG_MASK     0x000000FFu
#define TSR_STAT_HI_SHIFT     8u
#define TSR_STAT_HI_MASK      0x00001F00u
#define TSR_STAT_CONVERGED    0x00002000u
#define TSR_STAT_ABORTED      0x00004000u
#define TSR_STAT_LEN_ERR      0x00008000u
#define TSR_STAT_FAILED_SHIFT 16u
#define TSR_STAT_FAILED_MASK  0x003F0000u
#define TSR_STAT_VALID        0x80000000u

/* Interrupt causes, in IRQ_ST and IRQ_EN */
#define TSR_IRQ_STATUS_AVAIL 0x00000001u
#define TSR_IRQ_SUBMIT_OVF   0x00000002u
#define TSR_IRQ_LEN_ERR      0x00000004u
#define TSR_IRQ_MODE_ERR     0x00000008u
#define TSR_IRQ_STICKY       (TSR_IRQ_SUBMIT_OVF | TSR_IRQ_LEN_ERR | TSR_IRQ_MODE_ERR)

#endif /* TSR_REGS_H */
