/* ----------------------------------------------------------------------------
 * hrs_regs.h : Harar-RSP register map and header layout
 * ------------------------------------------------------------------------- */

#ifndef HRS_REGS_H
#define HRS_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets
 * ========================================================================= */

#define HRS_ID                 0x000u
#define HRS_BUILD              0x004u
#define HRS_CTRL               0x008u
#define HRS_STATUS             0x00Cu
#define HRS_IRQ_STATUS         0x010u
#define HRS_IRQ_ENABLE         0x014u
#define HRS_FRAME_NUMBER       0x018u
#define HRS_TIMING0            0x020u
#define HRS_TIMING1            0x024u
#define HRS_TIMING2            0x028u
#define HRS_DESC_BASE          0x040u
#define HRS_DESC_CSTRIDE       0x044u
#define HRS_DESC_HSTRIDE       0x048u
#define HRS_DESC_PUSH          0x04Cu
#define HRS_CPL_FRAME          0x050u
#define HRS_CPL_COUNTS         0x054u
#define HRS_CPL_ERRORS         0x058u
#define HRS_CPL_POP            0x05Cu
#define HRS_ERR_HEAD           0x060u
#define HRS_ERR_DETAIL         0x064u
#define HRS_ERR_POP            0x068u
#define HRS_ERR_STATUS         0x06Cu
#define HRS_WIN_ADDR           0x070u
#define HRS_WIN_DATA           0x074u
#define HRS_BASIS_ADDR         0x078u
#define HRS_BASIS_DATA         0x07Cu
#define HRS_CNT_CHIRPS         0x080u
#define HRS_CNT_WRITTEN        0x084u
#define HRS_CNT_DROPPED        0x088u
#define HRS_CNT_STRAY          0x08Cu
#define HRS_CNT_LONG           0x090u
#define HRS_CNT_SHORT          0x094u
#define HRS_CNT_MISALIGNED     0x098u
#define HRS_CNT_LATE           0x09Cu
#define HRS_CNT_CLIP           0x0A0u
#define HRS_CNT_INPUT_WAIT     0x0A4u
#define HRS_CNT_BRESP          0x0A8u
#define HRS_CNT_FIT_REJECT     0x0ACu
#define HRS_CNT_TIMEOUT        0x0B0u
#define HRS_CNT_STALL          0x0B4u
#define HRS_CNT_CPL_LOST       0x0B8u
#define HRS_CNT_CLEAR          0x0BCu
#define HRS_CNT_FIT_ACCEPT     0x0C0u
#define HRS_CNT_STALE          0x0C4u
#define HRS_BASIS_LOADED       0x0CCu
#define HRS_CNT_LOG_LOST       0x0D0u
#define HRS_CNT_FRAME_FULL     0x0D4u

/* Profiles */
#define HRS_PROFILES           4u
#define HRS_PROFILE(p)         (0x100u + 0x40u * (p))
#define HRS_PROF_SIZE          0x00u
#define HRS_PROF_BINS          0x04u
#define HRS_PROF_REF_STEP      0x08u
#define HRS_PROF_CURVATURE     0x0Cu
#define HRS_PROF_MIT           0x10u
#define HRS_PROF_MIT_SEED      0x14u
#define HRS_PROF_FIT0          0x18u
#define HRS_PROF_FIT1          0x1Cu
#define HRS_PROF_FIT2          0x20u
#define HRS_PROF_FIT3          0x24u
#define HRS_PROF_SCALE         0x28u

/* Seed coefficients, E0 to E8: low word, then bits 47:32 sign-extended */
#define HRS_SEED_COEFS         9u
#define HRS_SEED_LO(p, j)      (0x200u + 0x80u * (p) + 8u * (j))
#define HRS_SEED_HI(p, j)      (0x204u + 0x80u * (p) + 8u * (j))

/* Conditioner, channel c and the reference lane (no gain registers) */
#define HRS_COND(c)            (0x400u + 0x20u * (c))
#define HRS_COND_REF           0x600u
#define HRS_COND_IQ_A          0x00u
#define HRS_COND_IQ_B          0x04u
#define HRS_COND_IQ_C          0x08u
#define HRS_COND_IQ_D          0x0Cu
#define HRS_COND_GAIN_RE       0x10u
#define HRS_COND_GAIN_IM       0x14u
#define HRS_COND_DC            0x18u

/* ============================================================================
 * Reset values
 * ========================================================================= */

#define HRS_ID_VALUE           0x48525350u
#define HRS_STATUS_RESET       0x00000200u
#define HRS_TIMING0_RESET      0x00101000u
#define HRS_TIMING1_RESET      0x00010000u
#define HRS_TIMING2_RESET      0x7FFF0020u
#define HRS_PROF_SIZE_RESET    0x0003A400u
#define HRS_PROF_BINS_RESET    0x04000000u
#define HRS_PROF_MIT_RESET     0x00004000u
#define HRS_PROF_MIT_SEED_RESET 0x00000040u
#define HRS_PROF_FIT0_RESET    0x00100040u
#define HRS_PROF_FIT1_RESET    0xFFFFFFFFu
#define HRS_PROF_FIT2_RESET    0xFFFFFFFFu
#define HRS_PROF_FIT3_RESET    0x00000402u
#define HRS_COND_UNITY         0x00010000u

/* ============================================================================
 * Fields
 * ========================================================================= */

#define HRS_FIELD(value, shift, mask)  (((uint32_t)(value) >> (shift)) & (mask))

/* BUILD */
#define HRS_BUILD_CHANNELS_SHIFT    0u
#define HRS_BUILD_CHANNELS_MASK     0x1Fu
#define HRS_BUILD_STREAMS_SHIFT     8u
#define HRS_BUILD_STREAMS_MASK      0x7u
#define HRS_BUILD_LANES_SHIFT       12u
#define HRS_BUILD_LANES_MASK        0x3u
#define HRS_BUILD_LOG2_NMAX_SHIFT   16u
#define HRS_BUILD_LOG2_NMAX_MASK    0xFu

/* CTRL, RESET_FIT bits write one and read zero */
#define HRS_CTRL_ENABLE             0x1u
#define HRS_CTRL_RESET_FIT_SHIFT    8u
#define HRS_CTRL_RESET_FIT_MASK     0xFu
#define HRS_CTRL_RESET_FIT(p)       (1u << (8u + (p)))

/* STATUS */
#define HRS_STATUS_CHIRP_OPEN       (1u << 0)
#define HRS_STATUS_BE_BUSY          (1u << 1)
#define HRS_STATUS_LOADED_SHIFT     2u
#define HRS_STATUS_LOADED_MASK      0x3u
#define HRS_STATUS_BASIS_SHIFT      4u
#define HRS_STATUS_BASIS_MASK       0x3u
#define HRS_STATUS_WINDOW_SHIFT     6u
#define HRS_STATUS_WINDOW_MASK      0x3u
#define HRS_STATUS_DESC_FULL        (1u << 8)
#define HRS_STATUS_DESC_EMPTY       (1u << 9)
#define HRS_STATUS_CPL_AVAILABLE    (1u << 10)
#define HRS_STATUS_ERR_PENDING      (1u << 11)
#define HRS_STATUS_ENTRIES_SHIFT    12u
#define HRS_STATUS_ENTRIES_MASK     0x7u
#define HRS_STATUS_DESC_COUNT_SHIFT 16u
#define HRS_STATUS_DESC_COUNT_MASK  0x7u
#define HRS_STATUS_CPL_COUNT_SHIFT  20u
#define HRS_STATUS_CPL_COUNT_MASK   0x7u

/* TIMING0 to TIMING2 */
#define HRS_TIMING0_LATE_SHIFT      0u
#define HRS_TIMING0_LATE_MASK       0xFFFFu
#define HRS_TIMING0_SKEW_SHIFT      16u
#define HRS_TIMING0_SKEW_MASK       0xFFFFu
#define HRS_TIMING1_TIMEOUT_SHIFT   0u
#define HRS_TIMING1_TIMEOUT_MASK    0xFFFFFFu
#define HRS_TIMING2_GUARD_SHIFT     0u
#define HRS_TIMING2_GUARD_MASK      0xFFu
#define HRS_TIMING2_CLIP_SHIFT      16u
#define HRS_TIMING2_CLIP_MASK       0x7FFFu

/* DESC_PUSH */
#define HRS_DESC_COUNT_SHIFT        0u
#define HRS_DESC_COUNT_MASK         0xFFFFu
#define HRS_DESC_IRQ                (1u << 16)
#define HRS_DESC_BASE_ALIGN         64u
#define HRS_DESC_CSTRIDE_ALIGN      64u
#define HRS_DESC_HSTRIDE_ALIGN      32u

/* CPL_COUNTS and CPL_ERRORS */
#define HRS_CPL_WRITTEN_SHIFT       0u
#define HRS_CPL_DROPPED_SHIFT       16u
#define HRS_CPL_MISSING_SHIFT       0u
#define HRS_CPL_ERRORS_SHIFT        16u
#define HRS_CPL_COUNT_MASK          0xFFFFu

/* ERR_HEAD and ERR_STATUS */
#define HRS_ERR_CODE_SHIFT          0u
#define HRS_ERR_CODE_MASK           0xFu
#define HRS_ERR_FRAME_SHIFT         4u
#define HRS_ERR_FRAME_MASK          0xFFFu
#define HRS_ERR_CHIRP_SHIFT         16u
#define HRS_ERR_CHIRP_MASK          0xFFFu
#define HRS_ERR_SOURCE_SHIFT        28u
#define HRS_ERR_SOURCE_MASK         0xFu
#define HRS_ERR_STATUS_COUNT_SHIFT  0u
#define HRS_ERR_STATUS_COUNT_MASK   0x1Fu
#define HRS_ERR_STATUS_OVERFLOW     (1u << 8)
#define HRS_ERR_LOG_DEPTH           16u

/* WIN_ADDR and WIN_DATA */
#define HRS_WIN_INDEX_SHIFT         0u
#define HRS_WIN_INDEX_MASK          0x7FFu
#define HRS_WIN_BANK                (1u << 12)
#define HRS_WIN_DATA_MASK           0x3FFFFu
#define HRS_WIN_ONE                 0x20000u

/* BASIS_ADDR and BASIS_DATA; the index field is LOG2_NMAX + 3 bits */
#define HRS_BASIS_INDEX_SHIFT       0u
#define HRS_BASIS_INDEX_MASK(l2n)   ((1u << ((l2n) + 3u)) - 1u)
#define HRS_BASIS_BANK              (1u << 16)
#define HRS_BASIS_MATRIX            (1u << 20)
#define HRS_BASIS_DATA_MASK         0x3FFFFu
#define HRS_BASIS_ONE               0x20000u
#define HRS_BASIS_VALUES            8u
#define HRS_BASIS_WORD(n, k)        (8u * (n) + (k))
#define HRS_MATRIX_WORDS            72u
#define HRS_MATRIX_SHIFT_WORD(j)    (8u * (j))
#define HRS_MATRIX_WORD(j, k)       (8u * (j) + (k))
#define HRS_MATRIX_SHIFT_MASK       0x3Fu

/* BASIS_LOADED, one bit per bank */
#define HRS_BASIS_LOADED_BANK(b)    (1u << (b))
#define HRS_BASIS_LOADED_MASK       0x3u

/* PROF_SIZE */
#define HRS_PROF_SAMPLES_SHIFT      0u
#define HRS_PROF_SAMPLES_MASK       0xFFFu
#define HRS_PROF_LOG2N_SHIFT        12u
#define HRS_PROF_LOG2N_MASK         0xFu
#define HRS_PROF_ORDER_SHIFT        16u
#define HRS_PROF_ORDER_MASK         0x7u
#define HRS_PROF_BASIS_BANK         (1u << 20)
#define HRS_PROF_WINDOW_BANK        (1u << 21)
#define HRS_PROF_LOG2N_MIN          8u

/* PROF_BINS */
#define HRS_PROF_BIN_FIRST_SHIFT    0u
#define HRS_PROF_BIN_FIRST_MASK     0x7FFu
#define HRS_PROF_BIN_COUNT_SHIFT    16u
#define HRS_PROF_BIN_COUNT_MASK     0xFFCu

/* PROF_MIT, PROF_MIT_SEED */
#define HRS_PROF_MIT_ENABLE         (1u << 0)
#define HRS_PROF_MIT_INTERPOLATE    (1u << 1)
#define HRS_PROF_MIT_ANCHOR_SHIFT   2u
#define HRS_PROF_MIT_ANCHOR_MASK    0x3u
#define HRS_PROF_MIT_THRESHOLD_SHIFT 8u
#define HRS_PROF_MIT_THRESHOLD_MASK 0xFFu
#define HRS_PROF_MIT_SEED_MASK      0xFFFFu

/* PROF_FIT0, PROF_FIT3 */
#define HRS_PROF_JUMP_LIMIT_SHIFT   0u
#define HRS_PROF_JUMP_LIMIT_MASK    0xFFFFu
#define HRS_PROF_HOLD_LIMIT_SHIFT   16u
#define HRS_PROF_HOLD_LIMIT_MASK    0xFFFFu
#define HRS_PROF_TRACK_SHIFT_SHIFT  0u
#define HRS_PROF_TRACK_SHIFT_MASK   0xFu
#define HRS_PROF_PLAUS_LIMIT_SHIFT  8u
#define HRS_PROF_PLAUS_LIMIT_MASK   0xFFu

/* PROF_SCALE, signed */
#define HRS_PROF_SCALE_ONE          0x10000u

/* Conditioner coefficients, signed 18-bit, 1.0 = 2^16 */
#define HRS_COND_COEF_MASK          0x3FFFFu
#define HRS_COND_DC_SHIFT_MASK      0xFu

/* ============================================================================
 * Interrupt bits
 * ========================================================================= */

#define HRS_IRQ_FRAME_DONE          (1u << 0)
#define HRS_IRQ_ERROR               (1u << 1)
#define HRS_IRQ_LOG_OVF             (1u << 2)
#define HRS_IRQ_BRESP               (1u << 3)
#define HRS_IRQ_STALE               (1u << 4)
#define HRS_IRQ_DROPPED             (1u << 5)
#define HRS_IRQ_DESC_EMPTY          (1u << 6)
#define HRS_IRQ_ALL                 0x7Fu

/* ============================================================================
 * Error codes
 * ========================================================================= */

#define HRS_ERR_SHORT               0x1u
#define HRS_ERR_LONG                0x2u
#define HRS_ERR_MISALIGNED          0x3u
#define HRS_ERR_LATE                0x4u
#define HRS_ERR_STRAY               0x5u
#define HRS_ERR_CLIP                0x6u
#define HRS_ERR_DROPPED             0x7u
#define HRS_ERR_NO_DESC             0x8u
#define HRS_ERR_OVER_COUNT          0x9u
#define HRS_ERR_TIMEOUT             0xAu
#define HRS_ERR_BRESP               0xBu
#define HRS_ERR_FIT_REJECT          0xCu
#define HRS_ERR_STALE               0xDu
#define HRS_ERR_INPUT_WAIT          0xEu
#define HRS_ERR_CPL_OVF             0xFu

/* DROPPED detail */
#define HRS_DROPPED_NO_ENTRY        0x0u
#define HRS_DROPPED_OVERRUN         0x1u

/* NO_DESC detail */
#define HRS_NO_DESC_EMPTY           0x0u
#define HRS_NO_DESC_FRAME_FULL      0x1u

/* ============================================================================
 * Chirp header in memory, sixteen 32-bit words
 * ========================================================================= */

#define HRS_HDR_BYTES               64u
#define HRS_HDR_WORDS               16u
#define HRS_BIN_BYTES               8u

#define HRS_HDR_FRAME               0u
#define HRS_HDR_CHIRP               1u
#define HRS_HDR_SIZE                2u
#define HRS_HDR_BINS                3u
#define HRS_HDR_FLAGS               4u
#define HRS_HDR_RMS                 5u
#define HRS_HDR_HOLD                6u
#define HRS_HDR_REJECT              7u
#define HRS_HDR_BURSTS              8u
#define HRS_HDR_ENERGY              12u
#define HRS_HDR_PEAK                13u

/* Word 1 */
#define HRS_HDR_CHIRP_NUMBER_SHIFT  0u
#define HRS_HDR_CHIRP_NUMBER_MASK   0xFFFFu
#define HRS_HDR_PROFILE_SHIFT       16u
#define HRS_HDR_PROFILE_MASK        0x3u
#define HRS_HDR_FIT_SHIFT           18u
#define HRS_HDR_FIT_MASK            0x3u
#define HRS_HDR_LOG2N_SHIFT         20u
#define HRS_HDR_LOG2N_MASK          0xFu
#define HRS_HDR_EXP_SHIFT           24u
#define HRS_HDR_EXP_MASK            0xFFu

/* Word 2 */
#define HRS_HDR_SAMPLES_SHIFT       0u
#define HRS_HDR_SAMPLES_MASK        0xFFFu
#define HRS_HDR_KEPT_SHIFT          16u
#define HRS_HDR_KEPT_MASK           0xFFFu

/* Word 3 */
#define HRS_HDR_BIN_FIRST_SHIFT     0u
#define HRS_HDR_BIN_FIRST_MASK      0x7FFu
#define HRS_HDR_ORDER_SHIFT         16u
#define HRS_HDR_ORDER_MASK          0x7u
#define HRS_HDR_BASIS_BANK          (1u << 19)
#define HRS_HDR_WINDOW_BANK         (1u << 20)

/* Word 4 */
#define HRS_HDR_SHORT_SHIFT         0u
#define HRS_HDR_SHORT_MASK          0xFu
#define HRS_HDR_LONG_SHIFT          4u
#define HRS_HDR_LONG_MASK           0xFu
#define HRS_HDR_MISALIGNED          (1u << 8)
#define HRS_HDR_LATE                (1u << 9)
#define HRS_HDR_TIMEOUT             (1u << 10)
#define HRS_HDR_REF_CLIP            (1u << 11)
#define HRS_HDR_CLIP_SHIFT          16u
#define HRS_HDR_CLIP_MASK           0xFFFFu

/* Word 5, residual RMS in 2^-16 turns */
#define HRS_HDR_RMS_SHIFT           0u
#define HRS_HDR_RMS_MASK            0xFFFFu

/* Word 6 and word 7 */
#define HRS_HDR_HOLD_COUNT_SHIFT    0u
#define HRS_HDR_HOLD_COUNT_MASK     0xFFFFu
#define HRS_HDR_JUMPS_SHIFT         16u
#define HRS_HDR_JUMPS_MASK          0xFFFFu
#define HRS_HDR_REJECT_MASK         0x1FFu
#define HRS_HDR_FIT_ID_SHIFT        16u
#define HRS_HDR_FIT_ID_MASK         0xFFFFu

/* Word 13, bits beside the sign of the largest kept bin component */
#define HRS_HDR_PEAK_BITS_SHIFT     0u
#define HRS_HDR_PEAK_BITS_MASK      0x3Fu

/* Fit decisions */
#define HRS_FIT_SEED                0u
#define HRS_FIT_ACCEPTED            1u
#define HRS_FIT_HELD                2u
#define HRS_FIT_STALE               3u

/* Fit rejection causes, header word 7 and FIT_REJECT detail */
#define HRS_REJ_SHORT               (1u << 0)
#define HRS_REJ_LONG                (1u << 1)
#define HRS_REJ_CLIP                (1u << 2)
#define HRS_REJ_JUMPS               (1u << 3)
#define HRS_REJ_RESIDUAL            (1u << 4)
#define HRS_REJ_GATE                (1u << 5)
#define HRS_REJ_MISALIGNED          (1u << 6)
#define HRS_REJ_NO_BASIS            (1u << 7)
#define HRS_REJ_BUSY                (1u << 8)

/* Interference bursts of channel c: word 8 + c / 4, byte c mod 4 */
#define HRS_HDR_BURST_WORD(c)       (HRS_HDR_BURSTS + (c) / 4u)
#define HRS_HDR_BURST_SHIFT(c)      (8u * ((c) % 4u))

#endif /* HRS_REGS_H */
