/* ----------------------------------------------------------------------------
 * hrs_frame_regs.h : frame processor register map and row layout
 * ------------------------------------------------------------------------- */

#ifndef HRS_FRAME_REGS_H
#define HRS_FRAME_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets
 * ========================================================================= */

#define HFP_ID                 0x000u
#define HFP_BUILD              0x004u
#define HFP_CTRL               0x008u
#define HFP_STATUS             0x00Cu
#define HFP_LAST_FRAME         0x010u
#define HFP_IRQ_STATUS         0x014u
#define HFP_IRQ_ENABLE         0x018u
#define HFP_JOB_CUBE_BASE      0x040u
#define HFP_JOB_CHIRP_STRIDE   0x044u
#define HFP_JOB_CHAN_STRIDE    0x048u
#define HFP_JOB_FRAME          0x04Cu
#define HFP_JOB_EXPECT         0x050u
#define HFP_JOB_SIZE           0x054u
#define HFP_JOB_BINS           0x058u
#define HFP_JOB_MODE           0x05Cu
#define HFP_JOB_ROW_BASE       0x060u
#define HFP_JOB_ROW_STRIDE     0x064u
#define HFP_JOB_POWER_BASE     0x068u
#define HFP_JOB_POWER_STRIDE   0x06Cu
#define HFP_JOB_PUSH           0x070u
#define HFP_JOB_SLOTS0         0x074u
#define HFP_JOB_SLOTS1         0x078u
#define HFP_CPL_JOB            0x080u
#define HFP_CPL_FRAME          0x084u
#define HFP_CPL_ROWS           0x088u
#define HFP_CPL_ERRORS         0x08Cu
#define HFP_CPL_POP            0x090u
#define HFP_ERR_HEAD           0x0A0u
#define HFP_ERR_DETAIL         0x0A4u
#define HFP_ERR_POP            0x0A8u
#define HFP_ERR_STATUS         0x0ACu
#define HFP_CNT_JOBS           0x0C0u
#define HFP_CNT_JOB_REFUSED    0x0C4u
#define HFP_CNT_REJECTED       0x0C8u
#define HFP_CNT_FLUSHED        0x0CCu
#define HFP_CNT_MISSING        0x0D0u
#define HFP_CNT_RRESP          0x0D4u
#define HFP_CNT_BRESP          0x0D8u
#define HFP_CNT_CPL_LOST       0x0DCu
#define HFP_CNT_LOG_LOST       0x0E0u
#define HFP_WIN_ADDR           0x100u
#define HFP_WIN_DATA           0x104u

#define HFP_ID_VALUE           0x48524650u

/* ============================================================================
 * Fields
 * ========================================================================= */

#define HFP_FIELD(value, shift, mask)  (((uint32_t)(value) & (mask)) << (shift))
#define HFP_GET(word, shift, mask)     (((uint32_t)(word) >> (shift)) & (mask))

/* BUILD */
#define HFP_BUILD_CHANNELS_SHIFT    0u
#define HFP_BUILD_CHANNELS_MASK     0x1Fu
#define HFP_BUILD_LANES_SHIFT       12u
#define HFP_BUILD_LANES_MASK        0x3u
#define HFP_BUILD_LOG2_NDMAX_SHIFT  16u
#define HFP_BUILD_LOG2_NDMAX_MASK   0xFu

/* CTRL */
#define HFP_CTRL_FLUSH              (1u << 0)

/* STATUS */
#define HFP_STATUS_IN_FLIGHT        (1u << 0)
#define HFP_STATUS_HEADER_PASS      (1u << 1)
#define HFP_STATUS_LAST_VALID       (1u << 2)
#define HFP_STATUS_RANGE_ACTIVE     (1u << 3)
#define HFP_STATUS_JOBS_SHIFT       4u
#define HFP_STATUS_JOBS_MASK        0x7u
#define HFP_STATUS_CPLS_SHIFT       8u
#define HFP_STATUS_CPLS_MASK        0x7u
#define HFP_STATUS_BANKS_SHIFT      12u
#define HFP_STATUS_BANKS_MASK       0x3u

/* Interrupts, IRQ_STATUS and IRQ_ENABLE */
#define HFP_IRQ_JOB_DONE            (1u << 0)
#define HFP_IRQ_ERROR               (1u << 1)
#define HFP_IRQ_LOG_OVF             (1u << 2)
#define HFP_IRQ_RRESP               (1u << 3)
#define HFP_IRQ_BRESP               (1u << 4)
#define HFP_IRQ_REJECT              (1u << 5)

/* JOB_EXPECT */
#define HFP_EXPECT_PROFILE(v)       HFP_FIELD(v, 0u, 0x3u)
#define HFP_EXPECT_LOG2N(v)         HFP_FIELD(v, 4u, 0xFu)
#define HFP_EXPECT_S(v)             HFP_FIELD(v, 8u, 0xFFFu)
#define HFP_EXPECT_BIN_FIRST(v)     HFP_FIELD(v, 20u, 0x7FFu)

/* JOB_SIZE */
#define HFP_SIZE_CHIRPS(v)          HFP_FIELD(v, 0u, 0x7FFu)
#define HFP_SIZE_LOG2ND(v)          HFP_FIELD(v, 16u, 0xFu)

/* JOB_BINS */
#define HFP_BINS_OFFSET(v)          HFP_FIELD(v, 0u, 0x7FFu)
#define HFP_BINS_ROWS(v)            HFP_FIELD(v, 16u, 0xFFFu)

/* JOB_MODE */
#define HFP_MODE_PLAIN              0u
#define HFP_MODE_TDM                1u
#define HFP_MODE_DDMA               2u
#define HFP_MODE_MODE(v)            HFP_FIELD(v, 0u, 0x3u)
#define HFP_MODE_SLOTS(v)           HFP_FIELD(v, 4u, 0xFu)
#define HFP_MODE_LOG2B(v)           HFP_FIELD(v, 8u, 0x7u)
#define HFP_MODE_WIN_BANK(v)        HFP_FIELD(v, 12u, 0x1u)
#define HFP_MODE_WAIT               (1u << 13)
#define HFP_MODE_IRQ                (1u << 14)

/* JOB_SLOTS0 holds slots 0 to 7, JOB_SLOTS1 slots 8 to 11 */
#define HFP_SLOTS_PER_WORD          8u
#define HFP_SLOT_TX(t, tx)          HFP_FIELD(tx, 4u * ((t) % HFP_SLOTS_PER_WORD), 0xFu)
#define HFP_SLOTS0_RESET            0x76543210u
#define HFP_SLOTS1_RESET            0x0000BA98u

/* CPL_JOB */
#define HFP_CPL_ID_SHIFT            0u
#define HFP_CPL_ID_MASK             0xFFFFu
#define HFP_CPL_STATUS_SHIFT        16u
#define HFP_CPL_STATUS_MASK         0x3u
#define HFP_CPL_CAUSE_SHIFT         24u
#define HFP_CPL_CAUSE_MASK          0xFFu
#define HFP_CPL_DONE                0u
#define HFP_CPL_REJECTED            1u
#define HFP_CPL_FLUSHED             2u

/* CPL_ROWS and CPL_ERRORS */
#define HFP_CPL_ROWS_SHIFT          0u
#define HFP_CPL_ROWS_MASK           0xFFFu
#define HFP_CPL_MISSING_SHIFT       16u
#define HFP_CPL_MISSING_MASK        0xFFFFu
#define HFP_CPL_READ_ERRORS_SHIFT   0u
#define HFP_CPL_WRITE_ERRORS_SHIFT  16u
#define HFP_CPL_ERRORS_MASK         0xFFFFu

/* Rejection causes, CPL_JOB CAUSE and the REJECT record's detail */
#define HFP_REJ_DOPPLER_SIZE        (1u << 0)
#define HFP_REJ_MODE                (1u << 1)
#define HFP_REJ_CHIRPS              (1u << 2)
#define HFP_REJ_WORDS               (1u << 3)
#define HFP_REJ_ROWS                (1u << 4)
#define HFP_REJ_OFFSET              (1u << 5)
#define HFP_REJ_SLOTS               (1u << 6)

/* ERR_HEAD and ERR_STATUS */
#define HFP_ERR_CODE_SHIFT          0u
#define HFP_ERR_CODE_MASK           0xFu
#define HFP_ERR_JOB_SHIFT           16u
#define HFP_ERR_JOB_MASK            0xFFFFu
#define HFP_ERR_COUNT_MASK          0x1Fu
#define HFP_ERR_LOST                (1u << 8)

#define HFP_ERR_REJECT              1u
#define HFP_ERR_MISSING             2u
#define HFP_ERR_RRESP               3u
#define HFP_ERR_BRESP               4u
#define HFP_ERR_CPL_OVF             5u

/* WIN_ADDR */
#define HFP_WIN_INDEX(v)            HFP_FIELD(v, 0u, 0x1FFu)
#define HFP_WIN_BANK(v)             HFP_FIELD(v, 12u, 0x1u)
#define HFP_WIN_ONE                 (1u << 17)

/* ============================================================================
 * Output memory
 * ========================================================================= */

/* Row r at ROW_BASE + r * ROW_STRIDE: a 32-byte header, then the cells */
#define HFP_ROW_HEADER_BYTES        32u
#define HFP_ROW_BYTES(v, nd)        (HFP_ROW_HEADER_BYTES + 8u * (v) * (nd))
#define HFP_CELL_OFFSET(v, d, w)    (HFP_ROW_HEADER_BYTES + 8u * ((v) * (d) + (w)))

typedef struct {
  uint32_t frame;
  uint32_t job_row;                 /* 15:0 job ID, 31:16 row index */
  uint32_t range_bin;               /* 10:0 */
  uint32_t format;                  /* 7:0 E_row, 11:8 LOG2ND, 13:12 mode,
                                       19:16 T, 22:20 LOG2B */
  uint32_t peak;
  uint32_t missing;                 /* 15:0 */
  uint32_t flags;
  uint32_t reserved;
} hfp_row_header_t;

#define HFP_ROW_EXP(format)         ((int8_t)((format) & 0xFFu))
#define HFP_ROW_FLAG_READ_ERROR     (1u << 0)
#define HFP_ROW_FLAG_ALL_MISSING    (1u << 1)

/* Power word: PM x 2^PE x 2^(2 E_row), BAND in plain mode 0 */
#define HFP_POWER_EXP(word)         HFP_GET(word, 26u, 0x3Fu)
#define HFP_POWER_MANT(word)        HFP_GET(word, 4u, 0x3FFFFFu)
#define HFP_POWER_BAND(word)        HFP_GET(word, 0u, 0xFu)

#endif /* HRS_FRAME_REGS_H */
