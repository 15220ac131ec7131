/* Anemone-CFAR angle block registers, fields and angle record for software */
#ifndef ANM_ANGLE_REGS_H
#define ANM_ANGLE_REGS_H

#include <stdint.h>

/* Field access, MASK is in place */
#define ANG_FIELD_GET(value, name) \
    (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define ANG_FIELD_PREP(value, name) \
    (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* Sizes and limits */
#define ANG_MAX_RECORDS        4096u
#define ANG_MAX_LOOKS          4u
#define ANG_CHANNELS           192u
#define ANG_COEFS              768u
#define ANG_BANKS              2u
#define ANG_QUEUE_DEPTH        4u
#define ANG_MAX_NA             128u
#define ANG_MIN_NA             16u
#define ANG_MAX_NE             8u
#define ANG_MAX_SLOTS          16u
#define ANG_MAX_DSIZE          256u
#define ANG_RECORD_BYTES       32u
#define ANG_SNAP_BYTES         768u
#define ANG_ADDR_ALIGN         32u
#define ANG_RHO_FRAC           16u
#define ANG_THR_FRAC           16u
#define ANG_SCALE_FRAC         32u
#define ANG_COEF_FRAC          15u
#define ANG_OFFSET_FRAC        12u
#define ANG_DB_FRAC            8u

#define ANG_ID_VALUE           0x414E4701u

/* Register offsets */
#define ANG_REG_ID             0x0000u
#define ANG_REG_CTRL           0x0004u
#define ANG_REG_STATUS         0x0008u
#define ANG_REG_IRQ_EN         0x000Cu
#define ANG_REG_IRQ_STATUS     0x0010u
#define ANG_REG_WATCHDOG       0x0014u
#define ANG_REG_ERR_INFO       0x0018u
#define ANG_REG_ERR_ADDR_LO    0x001Cu
#define ANG_REG_ERR_ADDR_HI    0x0020u
#define ANG_REG_OUTSTANDING    0x0024u
#define ANG_REG_RESULT_TAG     0x0028u
#define ANG_REG_RESULT_STATUS  0x002Cu
#define ANG_REG_RESULT_RECORDS 0x0030u
#define ANG_REG_TABLE_ADDR     0x0038u
#define ANG_REG_TABLE_DATA     0x003Cu
#define ANG_REG_CFG_ERR        0x0040u

/* Job staging */
#define ANG_REG_JOB_CTRL       0x0100u
#define ANG_REG_JOB_GRID       0x0104u
#define ANG_REG_JOB_COMP       0x0108u
#define ANG_REG_JOB_SCALE      0x010Cu
#define ANG_REG_JOB_THRESH     0x0110u
#define ANG_REG_JOB_TAG        0x0114u
#define ANG_REG_JOB_RHO1       0x0118u
#define ANG_REG_JOB_RHO2       0x011Cu
#define ANG_REG_JOB_RHO3       0x0120u
#define ANG_REG_JOB_RHO(l)     (ANG_REG_JOB_RHO1 + 4u * ((uint32_t)(l) - 1u))
#define ANG_REG_REC_BASE_LO    0x0128u
#define ANG_REG_REC_BASE_HI    0x012Cu
#define ANG_REG_SNAP_BASE_LO   0x0130u
#define ANG_REG_SNAP_BASE_HI   0x0134u
#define ANG_REG_ANG_BASE_LO    0x0138u
#define ANG_REG_ANG_BASE_HI    0x013Cu

/* HI halves of 40-bit addresses */
#define ANG_ADDR_HI_SHIFT      0u
#define ANG_ADDR_HI_MASK       0x000000FFu

/* CTRL actions, applied in the order ABORT, RESUME, POP, PUSH */
#define ANG_CTRL_PUSH          (1u << 0)
#define ANG_CTRL_ABORT         (1u << 1)
#define ANG_CTRL_RESUME        (1u << 2)
#define ANG_CTRL_POP           (1u << 3)

/* STATUS */
#define ANG_STATUS_BUSY        (1u << 0)
#define ANG_STATUS_HALTED      (1u << 1)
#define ANG_STATUS_CHECKING    (1u << 2)
#define ANG_STATUS_UNWINDING   (1u << 3)
#define ANG_STATUS_JOBQ_SHIFT  4u
#define ANG_STATUS_JOBQ_MASK   0x00000070u
#define ANG_STATUS_RESQ_SHIFT  8u
#define ANG_STATUS_RESQ_MASK   0x00000700u
#define ANG_STATUS_BANK_USE_SHIFT 12u
#define ANG_STATUS_BANK_USE_MASK  0x00003000u

/* IRQ_EN and IRQ_STATUS (write one to clear) */
#define ANG_IRQ_JOB_END        (1u << 0)
#define ANG_IRQ_ERROR          (1u << 1)
#define ANG_IRQ_TIMEOUT        (1u << 2)
#define ANG_IRQ_ALL            0x00000007u

/* ERR_INFO */
#define ANG_ERR_VALID          (1u << 0)
#define ANG_ERR_RESP_SHIFT     1u
#define ANG_ERR_RESP_MASK      0x00000006u
#define ANG_ERR_SOURCE_SHIFT   4u
#define ANG_ERR_SOURCE_MASK    0x00000070u
#define ANG_RESP_OKAY          0u
#define ANG_RESP_EXOKAY        1u
#define ANG_RESP_SLVERR        2u
#define ANG_RESP_DECERR        3u
#define ANG_ERR_SRC_REC_READ   0u
#define ANG_ERR_SRC_SNAP_READ  1u
#define ANG_ERR_SRC_ANG_WRITE  3u

/* OUTSTANDING */
#define ANG_OUTS_RD_SHIFT      0u
#define ANG_OUTS_RD_MASK       0x0000001Fu
#define ANG_OUTS_WR_SHIFT      16u
#define ANG_OUTS_WR_MASK       0x001F0000u

/* Head of the result queue */
#define ANG_RESULT_TAG_SHIFT     0u
#define ANG_RESULT_TAG_MASK      0x0000FFFFu
#define ANG_RESULT_CODE_SHIFT    0u
#define ANG_RESULT_CODE_MASK     0x00000007u
#define ANG_RESULT_VALID         (1u << 31)
#define ANG_RESULT_RECORDS_SHIFT 0u
#define ANG_RESULT_RECORDS_MASK  0x00001FFFu

/* Result codes */
#define ANG_RES_DONE           1u
#define ANG_RES_CONFIG         2u
#define ANG_RES_BUS            3u
#define ANG_RES_TIMEOUT        4u
#define ANG_RES_ABORTED        5u

/* CFG_ERR */
#define ANG_CFGERR_COUNT       (1u << 0)
#define ANG_CFGERR_LOOKS       (1u << 1)
#define ANG_CFGERR_MASK        (1u << 2)
#define ANG_CFGERR_GRID        (1u << 3)
#define ANG_CFGERR_COMP        (1u << 4)
#define ANG_CFGERR_ALIGN       (1u << 5)
#define ANG_CFGERR_POS         (1u << 6)
#define ANG_CFGERR_ALL         0x0000007Fu

/* TABLE_ADDR */
#define ANG_TABLE_INDEX_SHIFT  0u
#define ANG_TABLE_INDEX_MASK   0x000003FFu
#define ANG_TABLE_KIND         (1u << 12)
#define ANG_TABLE_BANK         (1u << 13)
#define ANG_TABLE_COEF_INDEX(l, c) (ANG_CHANNELS * (uint32_t)(l) + (uint32_t)(c))

/* Channel entry in TABLE_DATA */
#define ANG_ENTRY_APOS_SHIFT   0u
#define ANG_ENTRY_APOS_MASK    0x0000007Fu
#define ANG_ENTRY_EPOS_SHIFT   8u
#define ANG_ENTRY_EPOS_MASK    0x00000700u
#define ANG_ENTRY_SLOT_SHIFT   16u
#define ANG_ENTRY_SLOT_MASK    0x000F0000u
#define ANG_ENTRY_EN           (1u << 31)

/* Coefficient in TABLE_DATA, signed Q1.15 parts */
#define ANG_COEF_CR_SHIFT      0u
#define ANG_COEF_CR_MASK       0x0000FFFFu
#define ANG_COEF_CI_SHIFT      16u
#define ANG_COEF_CI_MASK       0xFFFF0000u

/* JOB_CTRL */
#define ANG_JOB_CTRL_COUNT_SHIFT 0u
#define ANG_JOB_CTRL_COUNT_MASK  0x00001FFFu
#define ANG_JOB_CTRL_LOOKS_SHIFT 16u
#define ANG_JOB_CTRL_LOOKS_MASK  0x00070000u
#define ANG_JOB_CTRL_MASK_SHIFT  20u
#define ANG_JOB_CTRL_MASK_MASK   0x00F00000u
#define ANG_JOB_CTRL_STAGGER     (1u << 24)
#define ANG_JOB_CTRL_BANK        (1u << 25)
#define ANG_JOB_CTRL_COMP        (1u << 26)

/* JOB_GRID, JOB_COMP */
#define ANG_JOB_GRID_NA_LOG2_SHIFT 0u
#define ANG_JOB_GRID_NA_LOG2_MASK  0x00000007u
#define ANG_JOB_GRID_NE_LOG2_SHIFT 4u
#define ANG_JOB_GRID_NE_LOG2_MASK  0x00000070u
#define ANG_JOB_COMP_SLOTS_SHIFT   0u
#define ANG_JOB_COMP_SLOTS_MASK    0x0000001Fu
#define ANG_JOB_COMP_DSIZE_SHIFT   16u
#define ANG_JOB_COMP_DSIZE_MASK    0x01FF0000u

/* JOB_SCALE, JOB_THRESH, JOB_TAG, JOB_RHO1 to JOB_RHO3 */
#define ANG_JOB_SCALE_S_SHIFT      0u
#define ANG_JOB_SCALE_S_MASK       0xFFFFFFFFu
#define ANG_JOB_THRESH_THR_SHIFT   0u
#define ANG_JOB_THRESH_THR_MASK    0x0000FFFFu
#define ANG_JOB_TAG_TAG_SHIFT      0u
#define ANG_JOB_TAG_TAG_MASK       0x0000FFFFu
#define ANG_JOB_RHO_RHO_SHIFT      0u
#define ANG_JOB_RHO_RHO_MASK       0x0003FFFFu

/* Memory addresses */
#define ANG_RECORD_OFFSET(j)   ((uint64_t)(j) * ANG_RECORD_BYTES)
#define ANG_SNAPSHOT_OFFSET(j, looks, l) \
    (((uint64_t)(j) * (looks) + (l)) * ANG_SNAP_BYTES)

/* Angle record, eight little-endian 32-bit words */
#define ANG_AREC_WORDS           8u
#define ANG_AREC_LOOKS_WORD      0u
#define ANG_AREC_LOOKS_SHIFT     0u
#define ANG_AREC_LOOKS_MASK      0x0000000Fu
#define ANG_AREC_EMPTY_WORD      0u
#define ANG_AREC_EMPTY           (1u << 4)
#define ANG_AREC_VALID1_WORD     0u
#define ANG_AREC_VALID1          (1u << 5)
#define ANG_AREC_VALID2_WORD     0u
#define ANG_AREC_VALID2          (1u << 6)
#define ANG_AREC_INDEX_WORD      0u
#define ANG_AREC_INDEX_SHIFT     16u
#define ANG_AREC_INDEX_MASK      0x1FFF0000u

#define ANG_AREC_AZ1_WORD        1u
#define ANG_AREC_AZ1_SHIFT       0u
#define ANG_AREC_AZ1_MASK        0x0000007Fu
#define ANG_AREC_EL1_WORD        1u
#define ANG_AREC_EL1_SHIFT       8u
#define ANG_AREC_EL1_MASK        0x00000700u
#define ANG_AREC_DB1_WORD        1u
#define ANG_AREC_DB1_SHIFT       16u
#define ANG_AREC_DB1_MASK        0xFFFF0000u
#define ANG_AREC_AOFF1_WORD      2u
#define ANG_AREC_AOFF1_SHIFT     0u
#define ANG_AREC_AOFF1_MASK      0x0000FFFFu
#define ANG_AREC_EOFF1_WORD      2u
#define ANG_AREC_EOFF1_SHIFT     16u
#define ANG_AREC_EOFF1_MASK      0xFFFF0000u

#define ANG_AREC_AZ2_WORD        3u
#define ANG_AREC_AZ2_SHIFT       0u
#define ANG_AREC_AZ2_MASK        0x0000007Fu
#define ANG_AREC_EL2_WORD        3u
#define ANG_AREC_EL2_SHIFT       8u
#define ANG_AREC_EL2_MASK        0x00000700u
#define ANG_AREC_DB2_WORD        3u
#define ANG_AREC_DB2_SHIFT       16u
#define ANG_AREC_DB2_MASK        0xFFFF0000u
#define ANG_AREC_AOFF2_WORD      4u
#define ANG_AREC_AOFF2_SHIFT     0u
#define ANG_AREC_AOFF2_MASK      0x0000FFFFu
#define ANG_AREC_EOFF2_WORD      4u
#define ANG_AREC_EOFF2_SHIFT     16u
#define ANG_AREC_EOFF2_MASK      0xFFFF0000u

#define ANG_AREC_CWORD0_WORD     5u
#define ANG_AREC_CWORD0_SHIFT    0u
#define ANG_AREC_CWORD0_MASK     0xFFFFFFFFu
#define ANG_AREC_CWORD1_WORD     6u
#define ANG_AREC_CWORD1_SHIFT    0u
#define ANG_AREC_CWORD1_MASK     0xFFFFFFFFu

#endif /* ANM_ANGLE_REGS_H */
