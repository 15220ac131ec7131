/* Anemone-CFAR registers, fields and record layout for software */
#ifndef ANM_CFAR_REGS_H
#define ANM_CFAR_REGS_H

#include <stdint.h>

/* Field access, MASK is in place */
#define ANM_FIELD_GET(value, name) \
    (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define ANM_FIELD_PREP(value, name) \
    (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* Sizes and limits */
#define ANM_MAX_LOOKS          4u
#define ANM_MAX_RANGE          512u
#define ANM_MAX_DOPPLER        256u
#define ANM_CHANNELS           192u
#define ANM_CELL_BYTES         768u
#define ANM_MAP_PITCH          2048u
#define ANM_RECORD_BYTES       32u
#define ANM_MAX_TR             32u
#define ANM_MAX_GR             4u
#define ANM_MAX_TD             8u
#define ANM_MAX_GD             3u
#define ANM_MAX_CAP            4096u
#define ANM_QUEUE_DEPTH        4u
#define ANM_ADDR_ALIGN         32u
#define ANM_TABLE_ENTRIES      4096u
#define ANM_TABLE_ROWS         32u
#define ANM_TABLE_ROW_ENTRIES  128u
#define ANM_TABLE_REGIONS      8u
#define ANM_TABLE_POOL_ENTRIES 512u
#define ANM_TABLE_ENTRY_MASK   0x00FFFFFFu
#define ANM_TABLE_FRAC_BITS    16u
#define ANM_WEIGHT_FRAC_BITS   14u
#define ANM_CM_PITCH           4096u
#define ANM_CM_WORD_BYTES      8u
#define ANM_CM_FRAC_BITS       32u
#define ANM_CM_TC_FRAC_BITS    16u
#define ANM_CM_SHIFT_MIN       1u
#define ANM_CM_SHIFT_MAX       8u
#define ANM_IF_TI_FRAC_BITS    16u
#define ANM_MASK_ALIGN         64u
#define ANM_MASK_LOOK_BYTES    64u
#define ANM_RHO_FRAC_BITS      16u
#define ANM_TAU_FRAC_BITS      5u
#define ANM_TABLE_SLOTS        8u

#define ANM_ID_VALUE           0x414E4D05u

/* Register offsets */
#define ANM_REG_ID             0x0000u
#define ANM_REG_CTRL           0x0004u
#define ANM_REG_STATUS         0x0008u
#define ANM_REG_IRQ_EN         0x000Cu
#define ANM_REG_IRQ_STATUS     0x0010u
#define ANM_REG_WATCHDOG       0x0014u
#define ANM_REG_ERR_INFO       0x0018u
#define ANM_REG_ERR_ADDR_LO    0x001Cu
#define ANM_REG_ERR_ADDR_HI    0x0020u
#define ANM_REG_OUTSTANDING    0x0024u
#define ANM_REG_RESULT_TAG     0x0028u
#define ANM_REG_RESULT_STATUS  0x002Cu
#define ANM_REG_RESULT_RECORDS 0x0030u
#define ANM_REG_RESULT_SAT     0x0034u
#define ANM_REG_TABLE_ADDR     0x0038u
#define ANM_REG_TABLE_DATA     0x003Cu
#define ANM_REG_CFG_ERR        0x0040u

/* Job staging */
#define ANM_REG_JOB_CTRL       0x0100u
#define ANM_REG_JOB_SIZE       0x0104u
#define ANM_REG_JOB_WINDOW     0x0108u
#define ANM_REG_JOB_INTEG      0x010Cu
#define ANM_REG_JOB_CENSOR     0x0110u
#define ANM_REG_JOB_OSRANK     0x0114u
#define ANM_REG_JOB_WEIGHTS    0x0118u
#define ANM_REG_JOB_CAP        0x011Cu
#define ANM_REG_JOB_TROWS      0x0120u
#define ANM_REG_JOB_TAG        0x0124u
#define ANM_REG_REC_BASE_LO    0x0128u
#define ANM_REG_REC_BASE_HI    0x012Cu
#define ANM_REG_SNAP_BASE_LO   0x0130u
#define ANM_REG_SNAP_BASE_HI   0x0134u
#define ANM_REG_JOB_CMAP       0x0138u
#define ANM_REG_JOB_CMAP_TC    0x013Cu
#define ANM_REG_CHMASK0        0x0140u
#define ANM_REG_CHMASK_COUNT   6u
#define ANM_REG_CHMASK(w)      (ANM_REG_CHMASK0 + 4u * (uint32_t)(w))
#define ANM_REG_JOB_INTF       0x0158u
#define ANM_REG_JOB_INTF_TI    0x015Cu
#define ANM_REG_JOB_INTF_PC    0x0160u
#define ANM_REG_MASK_BASE_LO   0x0164u
#define ANM_REG_MASK_BASE_HI   0x0168u
#define ANM_REG_JOB_STAGGER    0x016Cu
#define ANM_REG_JOB_RHO1       0x0170u
#define ANM_REG_JOB_RHO2       0x0174u
#define ANM_REG_JOB_RHO3       0x0178u
#define ANM_REG_JOB_RHO(l)     (ANM_REG_JOB_RHO1 + 4u * ((uint32_t)(l) - 1u))

/* Per-look address blocks, look l at ANM_REG_LOOK0 + l * ANM_REG_LOOK_STRIDE */
#define ANM_REG_LOOK0          0x0180u
#define ANM_REG_LOOK_STRIDE    0x0020u
#define ANM_REG_LOOK_CUBE_LO   0x0000u
#define ANM_REG_LOOK_CUBE_HI   0x0004u
#define ANM_REG_LOOK_DSTRIDE   0x0008u
#define ANM_REG_LOOK_RSTRIDE   0x000Cu
#define ANM_REG_LOOK_MAP_LO    0x0010u
#define ANM_REG_LOOK_MAP_HI    0x0014u
#define ANM_REG_LOOK_NFLOOR    0x0018u
#define ANM_REG_LOOK(l, reg) \
    (ANM_REG_LOOK0 + ANM_REG_LOOK_STRIDE * (uint32_t)(l) + (reg))

/* Per-look clutter map blocks, look l at ANM_REG_CMAP0 + l * ANM_REG_CMAP_STRIDE */
#define ANM_REG_CMAP0          0x0200u
#define ANM_REG_CMAP_STRIDE    0x0010u
#define ANM_REG_CMAP_IN_LO     0x0000u
#define ANM_REG_CMAP_IN_HI     0x0004u
#define ANM_REG_CMAP_OUT_LO    0x0008u
#define ANM_REG_CMAP_OUT_HI    0x000Cu
#define ANM_REG_CMAP(l, reg) \
    (ANM_REG_CMAP0 + ANM_REG_CMAP_STRIDE * (uint32_t)(l) + (reg))

/* HI halves of 40-bit addresses */
#define ANM_ADDR_HI_SHIFT      0u
#define ANM_ADDR_HI_MASK       0x000000FFu

/* CTRL actions, applied in the order ABORT, RESUME, POP, PUSH */
#define ANM_CTRL_PUSH          (1u << 0)
#define ANM_CTRL_ABORT         (1u << 1)
#define ANM_CTRL_RESUME        (1u << 2)
#define ANM_CTRL_POP           (1u << 3)

/* STATUS */
#define ANM_STATUS_BUSY        (1u << 0)
#define ANM_STATUS_HALTED      (1u << 1)
#define ANM_STATUS_TABLE_BUSY  (1u << 2)
#define ANM_STATUS_UNWINDING   (1u << 3)
#define ANM_STATUS_JOBQ_SHIFT  4u
#define ANM_STATUS_JOBQ_MASK   0x00000070u
#define ANM_STATUS_RESQ_SHIFT  8u
#define ANM_STATUS_RESQ_MASK   0x00000700u

/* IRQ_EN and IRQ_STATUS (write one to clear) */
#define ANM_IRQ_JOB_END        (1u << 0)
#define ANM_IRQ_ERROR          (1u << 1)
#define ANM_IRQ_TIMEOUT        (1u << 2)
#define ANM_IRQ_ALL            0x00000007u

/* ERR_INFO */
#define ANM_ERR_VALID          (1u << 0)
#define ANM_ERR_RESP_SHIFT     1u
#define ANM_ERR_RESP_MASK      0x00000006u
#define ANM_ERR_SOURCE_SHIFT   4u
#define ANM_ERR_SOURCE_MASK    0x00000070u
#define ANM_RESP_OKAY          0u
#define ANM_RESP_EXOKAY        1u
#define ANM_RESP_SLVERR        2u
#define ANM_RESP_DECERR        3u
#define ANM_ERR_SRC_CUBE       0u
#define ANM_ERR_SRC_SNAP       1u
#define ANM_ERR_SRC_MAP        2u
#define ANM_ERR_SRC_GATHER     3u
#define ANM_ERR_SRC_CM_RD      4u
#define ANM_ERR_SRC_CM_WR      5u
#define ANM_ERR_SRC_MASK       6u

/* OUTSTANDING */
#define ANM_OUTS_RD_SHIFT      0u
#define ANM_OUTS_RD_MASK       0x0000001Fu
#define ANM_OUTS_WR_SHIFT      16u
#define ANM_OUTS_WR_MASK       0x001F0000u

/* Result queue head */
#define ANM_RESULT_TAG_SHIFT     0u
#define ANM_RESULT_TAG_MASK      0x0000FFFFu
#define ANM_RESULT_CODE_SHIFT    0u
#define ANM_RESULT_CODE_MASK     0x00000007u
#define ANM_RESULT_OVF           (1u << 8)
#define ANM_RESULT_BLANK         (1u << 9)
#define ANM_RESULT_TOVF          (1u << 10)
#define ANM_RESULT_NBLANK_SHIFT  16u
#define ANM_RESULT_NBLANK_MASK   0x0FFF0000u
#define ANM_RESULT_VALID         (1u << 31)
#define ANM_RESULT_RECORDS_SHIFT 0u
#define ANM_RESULT_RECORDS_MASK  0x00001FFFu
#define ANM_RESULT_SAT_SHIFT     0u
#define ANM_RESULT_SAT_MASK      0x000FFFFFu

/* Result status codes */
#define ANM_RES_NONE           0u
#define ANM_RES_DONE           1u
#define ANM_RES_CONFIG         2u
#define ANM_RES_BUS            3u
#define ANM_RES_TIMEOUT        4u
#define ANM_RES_ABORTED        5u

/* Threshold table access */
#define ANM_TABLE_ADDR_SHIFT   0u
#define ANM_TABLE_ADDR_MASK    0x00000FFFu
#define ANM_TABLE_DATA_SHIFT   0u
#define ANM_TABLE_DATA_MASK    0x00FFFFFFu

/* CFG_ERR causes */
#define ANM_CFGERR_LOOKS       (1u << 0)
#define ANM_CFGERR_RANGE       (1u << 1)
#define ANM_CFGERR_DOPPLER     (1u << 2)
#define ANM_CFGERR_WINDOW      (1u << 3)
#define ANM_CFGERR_RSPAN       (1u << 4)
#define ANM_CFGERR_DSPAN       (1u << 5)
#define ANM_CFGERR_EST         (1u << 6)
#define ANM_CFGERR_FUSE        (1u << 7)
#define ANM_CFGERR_OSK         (1u << 8)
#define ANM_CFGERR_CAP         (1u << 9)
#define ANM_CFGERR_ALIGN       (1u << 10)
#define ANM_CFGERR_STRIDE      (1u << 11)
#define ANM_CFGERR_CMODE       (1u << 12)
#define ANM_CFGERR_CSHIFT      (1u << 13)
#define ANM_CFGERR_CALIGN      (1u << 14)
#define ANM_CFGERR_IMODE       (1u << 15)
#define ANM_CFGERR_ICROSS      (1u << 16)
#define ANM_CFGERR_IEST        (1u << 17)
#define ANM_CFGERR_IALIGN      (1u << 18)
#define ANM_CFGERR_SLOOKS      (1u << 19)
#define ANM_CFGERR_SPOOL       (1u << 20)
#define ANM_CFGERR_SALIAS      (1u << 21)
#define ANM_CFGERR_ALL         0x003FFFFFu

/* Estimators */
#define ANM_EST_CA             0u
#define ANM_EST_GO             1u
#define ANM_EST_SO             2u
#define ANM_EST_WCA            3u
#define ANM_EST_CC             4u
#define ANM_EST_OS             5u
#define ANM_EST_CMLD           6u
#define ANM_EST_OS2D           7u
#define ANM_EST_CMLD2D         8u

/* JOB_CTRL */
#define ANM_JC_LOOKS_SHIFT     0u
#define ANM_JC_LOOKS_MASK      0x00000007u
#define ANM_JC_EST_SHIFT       4u
#define ANM_JC_EST_MASK        0x000000F0u
#define ANM_JC_FUSE_K_SHIFT    8u
#define ANM_JC_FUSE_K_MASK     0x00000700u
#define ANM_JC_POOLED          (1u << 11)
#define ANM_JC_FILTER          (1u << 12)

/* JOB_SIZE */
#define ANM_JS_RANGE_SHIFT     0u
#define ANM_JS_RANGE_MASK      0x000003FFu
#define ANM_JS_DOPPLER_SHIFT   16u
#define ANM_JS_DOPPLER_MASK    0x01FF0000u

/* JOB_WINDOW */
#define ANM_JW_TR_SHIFT        0u
#define ANM_JW_TR_MASK         0x0000003Fu
#define ANM_JW_GR_SHIFT        8u
#define ANM_JW_GR_MASK         0x00000700u
#define ANM_JW_TD_SHIFT        16u
#define ANM_JW_TD_MASK         0x000F0000u
#define ANM_JW_GD_SHIFT        24u
#define ANM_JW_GD_MASK         0x03000000u

/* JOB_INTEG, JOB_OSRANK, JOB_WEIGHTS, JOB_CAP, JOB_TROWS, JOB_TAG */
#define ANM_JI_SHIFT_SHIFT     0u
#define ANM_JI_SHIFT_MASK      0x0000001Fu
#define ANM_JO_K_SHIFT         0u
#define ANM_JO_K_MASK          0x0000007Fu
#define ANM_JWT_A_SHIFT        0u
#define ANM_JWT_A_MASK         0x0000FFFFu
#define ANM_JWT_B_SHIFT        16u
#define ANM_JWT_B_MASK         0xFFFF0000u
#define ANM_JCAP_CAP_SHIFT     0u
#define ANM_JCAP_CAP_MASK      0x00001FFFu
#define ANM_JT_ROW_SHIFT       0u
#define ANM_JT_ROW_MASK        0x0000001Fu
#define ANM_JT_PREGION_SHIFT   8u
#define ANM_JT_PREGION_MASK    0x00000700u
#define ANM_JTAG_TAG_SHIFT     0u
#define ANM_JTAG_TAG_MASK      0x0000FFFFu

/* JOB_CMAP and JOB_CMAP_TC */
#define ANM_JCM_MODE_SHIFT     0u
#define ANM_JCM_MODE_MASK      0x00000007u
#define ANM_JCM_SHIFT_SHIFT    8u
#define ANM_JCM_SHIFT_MASK     0x00000F00u
#define ANM_JTC_TC_SHIFT       0u
#define ANM_JTC_TC_MASK        0x00FFFFFFu

/* Clutter map modes (CMODE) */
#define ANM_CM_OFF             0u
#define ANM_CM_INIT            1u
#define ANM_CM_LEARN           2u
#define ANM_CM_DETECT          3u
#define ANM_CM_ALONE           4u

/* JOB_INTF and JOB_INTF_TI */
#define ANM_JIF_MODE_SHIFT     0u
#define ANM_JIF_MODE_MASK      0x00000003u
#define ANM_JIF_TI_SHIFT       0u
#define ANM_JIF_TI_MASK        0x00FFFFFFu

/* Interference detection modes (IMODE) */
#define ANM_IF_OFF             0u
#define ANM_IF_ABSOLUTE        1u
#define ANM_IF_CROSS           2u

/* JOB_STAGGER and JOB_RHO1 to JOB_RHO3 */
#define ANM_JST_MODE           (1u << 0)
#define ANM_JST_FOLDS_SHIFT    8u
#define ANM_JST_FOLDS_MASK     0x00000700u
#define ANM_JST_TAU_SHIFT      16u
#define ANM_JST_TAU_MASK       0x00FF0000u
#define ANM_JRHO_RHO_SHIFT     0u
#define ANM_JRHO_RHO_MASK      0x0003FFFFu

/* Channel mask, a set bit includes the channel in the sum */
#define ANM_CHMASK_WORD(c)     ((uint32_t)(c) / 32u)
#define ANM_CHMASK_BIT(c)      (1u << ((uint32_t)(c) % 32u))

/* Memory addresses */
#define ANM_MAP_ROW_OFFSET(d)  ((uint64_t)(d) * ANM_MAP_PITCH)
#define ANM_RECORD_OFFSET(j)   ((uint64_t)(j) * ANM_RECORD_BYTES)
#define ANM_SNAPSHOT_OFFSET(j, looks, l) \
    (((uint64_t)(j) * (looks) + (l)) * ANM_CELL_BYTES)
#define ANM_CM_WORD_OFFSET(d, r) \
    ((uint64_t)(d) * ANM_CM_PITCH + (uint64_t)(r) * ANM_CM_WORD_BYTES)

/* Blanking mask, column r of look l is bit r % 8 of byte r / 8 */
#define ANM_MASK_LOOK_OFFSET(l) ((uint64_t)(l) * ANM_MASK_LOOK_BYTES)
#define ANM_MASK_BYTE(r)       ((uint32_t)(r) / 8u)
#define ANM_MASK_BIT(r)        (1u << ((uint32_t)(r) % 8u))

/* Record, eight little-endian 32-bit words */
#define ANM_REC_WORDS          8u
#define ANM_REC_W_POS          0u
#define ANM_REC_RANGE_SHIFT    0u
#define ANM_REC_RANGE_MASK     0x000003FFu
#define ANM_REC_DOPPLER_SHIFT  16u
#define ANM_REC_DOPPLER_MASK   0x01FF0000u
#define ANM_REC_BLANK_SHIFT    28u
#define ANM_REC_BLANK_MASK     0xF0000000u
#define ANM_REC_NACC_SHIFT     10u
#define ANM_REC_NACC_MASK      0x00003C00u
#define ANM_REC_MATCHED_SHIFT  25u
#define ANM_REC_MATCHED_MASK   0x0E000000u

#define ANM_REC_W_INFO         1u
#define ANM_REC_SNR_SHIFT      0u
#define ANM_REC_SNR_MASK       0x0000FFFFu
#define ANM_REC_MASK_SHIFT     16u
#define ANM_REC_MASK_MASK      0x000F0000u
#define ANM_REC_NPART_SHIFT    20u
#define ANM_REC_NPART_MASK     0x00700000u
#define ANM_REC_NOISE_ZERO     (1u << 24)
#define ANM_REC_CUT_ZERO       (1u << 25)
#define ANM_REC_FP_HI_SHIFT    28u
#define ANM_REC_FP_HI_MASK     0x30000000u
#define ANM_REC_STATE_SHIFT    26u
#define ANM_REC_STATE_MASK     0x0C000000u
#define ANM_REC_FOLD_SHIFT     28u
#define ANM_REC_FOLD_MASK      0xF0000000u

#define ANM_REC_W_OFFSET       2u
#define ANM_REC_ROFF_SHIFT     0u
#define ANM_REC_ROFF_MASK      0x0000FFFFu
#define ANM_REC_DOFF_SHIFT     16u
#define ANM_REC_DOFF_MASK      0xFFFF0000u
#define ANM_REC_OFFSET_FRAC    12u

#define ANM_REC_W_FP_LO        3u
#define ANM_REC_W_CUT0         4u
#define ANM_REC_W_CUT(l)       (ANM_REC_W_CUT0 + (uint32_t)(l))

/* Stagger records: word 3 holds the matched cell of looks 1 to 3 */
#define ANM_REC_W_MATCH        3u
#define ANM_REC_MATCH_D_SHIFT(l)    (10u * ((uint32_t)(l) - 1u))
#define ANM_REC_MATCH_D_MASK(l)     (0xFFu << ANM_REC_MATCH_D_SHIFT(l))
#define ANM_REC_MATCH_STEP_SHIFT(l) (10u * ((uint32_t)(l) - 1u) + 8u)
#define ANM_REC_MATCH_STEP_MASK(l)  (0x3u << ANM_REC_MATCH_STEP_SHIFT(l))

/* Stagger states (STATE) */
#define ANM_ST_UNRESOLVED      0u
#define ANM_ST_RESOLVED        1u
#define ANM_ST_AMBIGUOUS       2u

#define ANM_SNR_FRAC           8u
#define ANM_SNR_MAX            0x7FFF
#define ANM_SNR_MIN            (-0x7FFF - 1)

#endif /* ANM_CFAR_REGS_H */
