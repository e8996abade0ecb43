/* =============================================================================
 * zb_ofdm_regs.h : Zabrze-OFDM registers and table windows
 * =============================================================================
 */

#ifndef ZB_OFDM_REGS_H
#define ZB_OFDM_REGS_H

/* =============================================================================
 * Register offsets (PADDR[19:16] = 0)
 * =============================================================================
 */
#define ZB_REG_ID           0x000u
#define ZB_REG_CTRL         0x004u
#define ZB_REG_STATUS       0x008u
#define ZB_REG_IRQ_STATUS   0x00Cu
#define ZB_REG_IRQ_MASK     0x010u
#define ZB_REG_CNT_CLEAR    0x014u
#define ZB_REG_BANK_STATUS  0x018u
#define ZB_REG_P1_THRESH    0x020u
#define ZB_REG_P1_RANGE     0x024u
#define ZB_REG_P1_LAST0     0x028u
#define ZB_REG_P1_LAST1     0x02Cu
#define ZB_REG_P1_LAST2     0x030u
#define ZB_REG_RATIO        0x040u
#define ZB_REG_NCO_FREQ     0x044u
#define ZB_REG_NOISE_VAR    0x048u
#define ZB_REG_L1PRE        0x04Cu
#define ZB_REG_ACQ          0x050u
#define ZB_REG_WIN_ADVANCE  0x054u
#define ZB_REG_DP_CFG       0x058u
#define ZB_REG_LOSS_CFG     0x05Cu
#define ZB_REG_WIN_TIMING   0x060u
#define ZB_REG_WIN_METRIC   0x064u
#define ZB_REG_WIN_PATHS    0x068u
#define ZB_REG_TRACK_STAT   0x06Cu
#define ZB_REG_MER_LAST     0x0C0u
#define ZB_REG_MER_PTR      0x0C4u
#define ZB_REG_MER_HIST0    0x100u
#define ZB_REG_BANK_MODE    0x200u
#define ZB_REG_BANK_LEN     0x204u
#define ZB_REG_BANK_CELLS0  0x208u
#define ZB_REG_BANK_CELLS1  0x20Cu
#define ZB_REG_BANK_FEF_LEN 0x210u
#define ZB_REG_BANK_FEF_INT 0x214u
#define ZB_REG_BANK_BOOST0  0x218u
#define ZB_REG_BANK_BOOST1  0x21Cu
#define ZB_REG_BANK_COMMIT  0x220u
#define ZB_REG_SEG_START0   0x280u
#define ZB_REG_SEG_FORM0    0x284u

#define ZB_MER_HIST_DEPTH   16u
#define ZB_SEG_MAX          16u
#define ZB_SEG_STRIDE       0x8u

#define ZB_REG_MER_HIST(i)  (ZB_REG_MER_HIST0 + 4u * (i))
#define ZB_REG_SEG_START(i) (ZB_REG_SEG_START0 + ZB_SEG_STRIDE * (i))
#define ZB_REG_SEG_FORM(i)  (ZB_REG_SEG_FORM0 + ZB_SEG_STRIDE * (i))

/* =============================================================================
 * Counters (read-only, saturating, cleared by CNT_CLEAR)
 * =============================================================================
 */
#define ZB_REG_CNT_OVERFLOW      0x080u
#define ZB_REG_CNT_P1_LOW        0x084u
#define ZB_REG_CNT_P1_MISS       0x088u
#define ZB_REG_CNT_GUARD_FAIL    0x08Cu
#define ZB_REG_CNT_UNSUPPORTED   0x090u
#define ZB_REG_CNT_SAT           0x094u
#define ZB_REG_CNT_COMMIT_REJECT 0x098u
#define ZB_REG_CNT_PARAM_NEEDED  0x09Cu
#define ZB_REG_CNT_APB_ERR       0x0A0u
#define ZB_REG_CNT_FRAMES        0x0A4u
#define ZB_REG_CNT_LOSS          0x0A8u
#define ZB_REG_CNT_INT_SLIP      0x0ACu
#define ZB_REG_CNT_FEF           0x0B0u
#define ZB_REG_CNT_PROFILES      0x0B4u
#define ZB_REG_CNT_PROFILE_ABORT 0x0B8u

/* =============================================================================
 * ID
 * =============================================================================
 */
#define ZB_ID_LARGE_MASK     0x00000001u
#define ZB_ID_LARGE_SHIFT    0u
#define ZB_ID_FFTMAX_MASK    0x000000F0u
#define ZB_ID_FFTMAX_SHIFT   4u
#define ZB_ID_VERSION_MASK   0x0000FF00u
#define ZB_ID_VERSION_SHIFT  8u
#define ZB_ID_MAGIC_MASK     0xFFFF0000u
#define ZB_ID_MAGIC_SHIFT    16u
#define ZB_ID_MAGIC          0x5A42u
#define ZB_ID_VERSION        0x01u
#define ZB_ID_RESET_LARGE    0x5A4201F1u
#define ZB_ID_RESET_SMALL    0x5A4201E0u

/* =============================================================================
 * CTRL
 * =============================================================================
 */
#define ZB_CTRL_RUN          0x00000001u
#define ZB_CTRL_SOFT_RST     0x00000002u
#define ZB_CTRL_HOLD_LOOPS   0x00000004u
#define ZB_CTRL_HOLD_NOISE   0x00000008u
#define ZB_CTRL_HOLD_WINDOW  0x00000010u
#define ZB_CTRL_CELL_FORM    0x00000020u
#define ZB_CTRL_RESET        0x00000000u

/* =============================================================================
 * STATUS
 * =============================================================================
 */
#define ZB_STATUS_LOCK          0x00000001u
#define ZB_STATUS_STATE_MASK    0x00000006u
#define ZB_STATUS_STATE_SHIFT   1u
#define ZB_STATUS_PARAM_NEEDED  0x00000008u
#define ZB_STATUS_SOFT_RST      0x00000010u
#define ZB_STATUS_ACTIVE_BANK   0x00000020u
#define ZB_STATUS_ACTIVE_VALID  0x00000040u
#define ZB_STATUS_SHADOW_BANK   0x00000080u
#define ZB_STATUS_SHADOW_BUSY   0x00000100u
#define ZB_STATUS_FEF           0x00000200u
#define ZB_STATUS_FFT_MASK      0x00007000u
#define ZB_STATUS_FFT_SHIFT     12u
#define ZB_STATUS_GUARD_MASK    0x00070000u
#define ZB_STATUS_GUARD_SHIFT   16u
#define ZB_STATUS_MISO          0x00080000u
#define ZB_STATUS_FRAME_MASK    0xFF000000u
#define ZB_STATUS_FRAME_SHIFT   24u

#define ZB_STATE_IDLE   0u
#define ZB_STATE_SEARCH 1u
#define ZB_STATE_GUARD  2u
#define ZB_STATE_TRACK  3u

/* =============================================================================
 * IRQ_STATUS (write 1 to clear) and IRQ_MASK (1 enables)
 * =============================================================================
 */
#define ZB_IRQ_OVERFLOW      0x00000001u
#define ZB_IRQ_P1_LOW        0x00000002u
#define ZB_IRQ_P1_MISS       0x00000004u
#define ZB_IRQ_GUARD_FAIL    0x00000008u
#define ZB_IRQ_UNSUPPORTED   0x00000010u
#define ZB_IRQ_SAT           0x00000020u
#define ZB_IRQ_COMMIT_REJECT 0x00000040u
#define ZB_IRQ_PARAM_NEEDED  0x00000080u
#define ZB_IRQ_APB_ERR       0x00000100u
#define ZB_IRQ_LOCK_GAINED   0x00000200u
#define ZB_IRQ_LOCK_LOST     0x00000400u
#define ZB_IRQ_COMMIT_DONE   0x00000800u
#define ZB_IRQ_LOSS          0x00001000u
#define ZB_IRQ_INT_SLIP      0x00002000u
#define ZB_IRQ_ALL           0x00003FFFu
#define ZB_IRQ_MASK_RESET    0x00000000u

/* =============================================================================
 * CNT_CLEAR and BANK_COMMIT (write-only, read as 0)
 * =============================================================================
 */
#define ZB_CNT_CLEAR_ALL     0x00000001u
#define ZB_BANK_COMMIT_GO    0x00000001u

/* =============================================================================
 * BANK_STATUS
 * =============================================================================
 */
#define ZB_BANK_COMMITTED         0x00000001u
#define ZB_BANK_COMMITTED_IDX     0x00000002u
#define ZB_BANK_REJECTED          0x00000004u
#define ZB_BANK_REASON_MASK       0x000000F0u
#define ZB_BANK_REASON_SHIFT      4u
#define ZB_BANK_COMMITTED_FFT_MASK   0x00000700u
#define ZB_BANK_COMMITTED_FFT_SHIFT  8u
#define ZB_BANK_COMMITTED_GUARD_MASK 0x00007000u
#define ZB_BANK_COMMITTED_GUARD_SHIFT 12u
#define ZB_BANK_COMMITTED_MISO    0x00008000u

#define ZB_REJ_NONE     0u
#define ZB_REJ_FFT      1u
#define ZB_REJ_GUARD    2u
#define ZB_REJ_MISO     3u
#define ZB_REJ_EXT      4u
#define ZB_REJ_PILOTS   5u
#define ZB_REJ_N_P2     6u
#define ZB_REJ_CELLS    7u
#define ZB_REJ_SEG_NUM  8u
#define ZB_REJ_SEG_FORM 9u

/* =============================================================================
 * P1 configuration and last result
 * =============================================================================
 */
#define ZB_P1_THRESH_P1_MASK   0x0000FFFFu
#define ZB_P1_THRESH_P1_SHIFT  0u
#define ZB_P1_THRESH_S_MASK    0xFFFF0000u
#define ZB_P1_THRESH_S_SHIFT   16u
#define ZB_P1_THRESH_RESET     0x80007333u
#define ZB_P1_RANGE_MASK       0x0000003Fu
#define ZB_P1_RANGE_MAX        32u
#define ZB_P1_RANGE_RESET      0x00000008u

#define ZB_P1_LAST0_S1_MASK      0x00000007u
#define ZB_P1_LAST0_S1_SHIFT     0u
#define ZB_P1_LAST0_S2_MASK      0x000000F0u
#define ZB_P1_LAST0_S2_SHIFT     4u
#define ZB_P1_LAST0_INT_MASK     0x0000FF00u
#define ZB_P1_LAST0_INT_SHIFT    8u
#define ZB_P1_LAST0_METRIC_MASK  0xFFFF0000u
#define ZB_P1_LAST0_METRIC_SHIFT 16u
#define ZB_P1_LAST1_FRAC_MASK    0x0000FFFFu
#define ZB_P1_LAST1_FRAC_SHIFT   0u
#define ZB_P1_LAST1_OK           0x00010000u
#define ZB_P1_LAST1_VALID        0x80000000u

/* =============================================================================
 * Front end, noise and acquisition
 * =============================================================================
 */
#define ZB_RATIO_RESET         0x10041893u
#define ZB_NCO_FREQ_RESET      0x00000000u
#define ZB_NOISE_VAR_RESET     0x00028F5Cu
#define ZB_L1PRE_MASK          0x0000FFFFu
#define ZB_L1PRE_RESET         0x00000730u
#define ZB_ACQ_GUARD_SYMS_MASK  0x000000FFu
#define ZB_ACQ_GUARD_SYMS_SHIFT 0u
#define ZB_ACQ_MISS_MAX_MASK    0x00000F00u
#define ZB_ACQ_MISS_MAX_SHIFT   8u
#define ZB_ACQ_RESET            0x00000304u
#define ZB_WIN_ADVANCE_MASK     0x000000FFu
#define ZB_WIN_ADVANCE_SHIFT    0u
#define ZB_WIN_ADVANCE_RESET    0x000000FFu

/* =============================================================================
 * Window control and pilot tracking settings and status
 * =============================================================================
 */
#define ZB_DP_CFG_INTERVAL_MASK    0x000000FFu
#define ZB_DP_CFG_INTERVAL_SHIFT   0u
#define ZB_DP_CFG_THRESH_MASK      0xFFFF0000u
#define ZB_DP_CFG_THRESH_SHIFT     16u
#define ZB_DP_CFG_RESET            0x08000008u
#define ZB_LOSS_CFG_SYMS_MASK      0x000000FFu
#define ZB_LOSS_CFG_SYMS_SHIFT     0u
#define ZB_LOSS_CFG_THRESH_MASK    0xFFFF0000u
#define ZB_LOSS_CFG_THRESH_SHIFT   16u
#define ZB_LOSS_CFG_RESET          0x24000002u

#define ZB_WIN_TIMING_FINE_MASK    0x0000FFFFu
#define ZB_WIN_TIMING_FINE_SHIFT   0u
#define ZB_WIN_TIMING_FRAC_MASK    0xFFFF0000u
#define ZB_WIN_TIMING_FRAC_SHIFT   16u
#define ZB_WIN_METRIC_GUARD_MASK   0x0000FFFFu
#define ZB_WIN_METRIC_GUARD_SHIFT  0u
#define ZB_WIN_PATHS_FIRST_MASK    0x0000FFFFu
#define ZB_WIN_PATHS_FIRST_SHIFT   0u
#define ZB_WIN_PATHS_LAST_MASK     0xFFFF0000u
#define ZB_WIN_PATHS_LAST_SHIFT    16u
#define ZB_TRACK_STAT_INT_MASK     0x000000FFu
#define ZB_TRACK_STAT_INT_SHIFT    0u

/* =============================================================================
 * MER (unsigned Q8.8 dB)
 * =============================================================================
 */
#define ZB_MER_VALUE_MASK   0x0000FFFFu
#define ZB_MER_VALUE_SHIFT  0u
#define ZB_MER_SYM_MASK     0x0FFF0000u
#define ZB_MER_SYM_SHIFT    16u
#define ZB_MER_FRAME_MASK   0xF0000000u
#define ZB_MER_FRAME_SHIFT  28u
#define ZB_MER_PTR_MASK     0x0000000Fu

/* =============================================================================
 * Shadow bank
 * =============================================================================
 */
#define ZB_MODE_FFT_MASK    0x00000007u
#define ZB_MODE_FFT_SHIFT   0u
#define ZB_MODE_GUARD_MASK  0x00000070u
#define ZB_MODE_GUARD_SHIFT 4u
#define ZB_MODE_MISO        0x00000100u
#define ZB_MODE_EXT         0x00000200u
#define ZB_MODE_DX_MASK     0x00003000u
#define ZB_MODE_DX_SHIFT    12u
#define ZB_MODE_DY_MASK     0x00030000u
#define ZB_MODE_DY_SHIFT    16u
#define ZB_MODE_FC          0x00100000u
#define ZB_MODE_NSEG_MASK   0x1F000000u
#define ZB_MODE_NSEG_SHIFT  24u

#define ZB_LEN_LDATA_MASK   0x00000FFFu
#define ZB_LEN_LDATA_SHIFT  0u
#define ZB_LEN_NP2_MASK     0x00FF0000u
#define ZB_LEN_NP2_SHIFT    16u

#define ZB_CELLS0_P2_MASK    0x0000FFFFu
#define ZB_CELLS0_P2_SHIFT   0u
#define ZB_CELLS0_DATA_MASK  0xFFFF0000u
#define ZB_CELLS0_DATA_SHIFT 16u
#define ZB_CELLS1_FC_MASK    0x0000FFFFu
#define ZB_CELLS1_FC_SHIFT   0u

#define ZB_FEF_LEN_MASK      0x00FFFFFFu
#define ZB_FEF_INT_MASK      0x000000FFu

#define ZB_BOOST0_SP_MASK    0x0000FFFFu
#define ZB_BOOST0_SP_SHIFT   0u
#define ZB_BOOST0_CP_MASK    0xFFFF0000u
#define ZB_BOOST0_CP_SHIFT   16u
#define ZB_BOOST1_P2_MASK    0x0000FFFFu
#define ZB_BOOST1_P2_SHIFT   0u
#define ZB_BOOST1_TI_MASK    0xFFFF0000u
#define ZB_BOOST1_TI_SHIFT   16u

#define ZB_SEG_START_MASK    0x003FFFFFu
#define ZB_SEG_CONS_MASK     0x00000007u
#define ZB_SEG_CONS_SHIFT    0u
#define ZB_SEG_ROTATED       0x00000010u
#define ZB_SEG_FEC_MASK      0xFFFF0000u
#define ZB_SEG_FEC_SHIFT     16u

/* mode codes */
#define ZB_FFT_1K   0u
#define ZB_FFT_2K   1u
#define ZB_FFT_4K   2u
#define ZB_FFT_8K   3u
#define ZB_FFT_16K  4u
#define ZB_FFT_32K  5u

#define ZB_GI_1_128  0u
#define ZB_GI_1_32   1u
#define ZB_GI_1_16   2u
#define ZB_GI_19_256 3u
#define ZB_GI_1_8    4u
#define ZB_GI_19_128 5u
#define ZB_GI_1_4    6u

#define ZB_DX_3   0u
#define ZB_DX_6   1u
#define ZB_DX_12  2u
#define ZB_DX_24  3u
#define ZB_DY_2   0u
#define ZB_DY_4   1u
#define ZB_DY_16  2u

#define ZB_CONST_BPSK   0u
#define ZB_CONST_QPSK   1u
#define ZB_CONST_16QAM  2u
#define ZB_CONST_64QAM  3u
#define ZB_CONST_256QAM 4u
#define ZB_CONST_CELL   5u

/* =============================================================================
 * Table windows (write-only, full 32-bit words)
 * =============================================================================
 */
#define ZB_TBL_P1_CDS    1u
#define ZB_TBL_P1_MSS    2u
#define ZB_TBL_P1_S1     3u
#define ZB_TBL_P1_S2     4u
#define ZB_TBL_CAR_REF   5u
#define ZB_TBL_SYM_REF   6u
#define ZB_TBL_CP_POS    7u
#define ZB_TBL_RES_POS   8u
#define ZB_TBL_FI_TAPS   9u
#define ZB_TBL_MISO_REF  10u

#define ZB_TBL_WORDS_P1_CDS        27u
#define ZB_TBL_WORDS_P1_MSS        12u
#define ZB_TBL_WORDS_P1_S1         16u
#define ZB_TBL_WORDS_P1_S2         128u
#define ZB_TBL_WORDS_CAR_REF_LARGE 871u
#define ZB_TBL_WORDS_CAR_REF_SMALL 427u
#define ZB_TBL_WORDS_SYM_REF       128u
#define ZB_TBL_WORDS_CP_POS        1024u
#define ZB_TBL_WORDS_RES_POS       512u
#define ZB_TBL_WORDS_FI_TAPS       256u
#define ZB_TBL_WORDS_MISO_REF_LARGE 871u
#define ZB_TBL_WORDS_MISO_REF_SMALL 427u

#define ZB_TBL_ADDR(id, word) (((unsigned)(id) << 16) | ((unsigned)(word) << 2))

#endif /* ZB_OFDM_REGS_H */
