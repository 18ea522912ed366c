/* ============================================================================
 * ids_regs.h : Idstein-AVCD registers and memory structures
 * ============================================================================ */

#ifndef IDS_REGS_H
#define IDS_REGS_H

#include <stdint.h>

/* ==========================================================================
 * APB registers
 * ========================================================================== */
#define IDS_ID                    0x000u  /* RO */
#define IDS_BUILD                 0x004u  /* RO */
#define IDS_CTRL                  0x008u  /* RW */
#define IDS_STATUS                0x00Cu  /* RO */
#define IDS_QUEUE_BASE_LO         0x010u  /* RW */
#define IDS_QUEUE_BASE_HI         0x014u  /* RW */
#define IDS_QUEUE_TAIL            0x018u  /* RW */
#define IDS_QUEUE_HEAD            0x01Cu  /* RO */
#define IDS_IRQ_STATUS            0x020u  /* W1C */
#define IDS_IRQ_ENABLE            0x024u  /* RW */
#define IDS_DESC_ERROR            0x028u  /* RO, write clears */
#define IDS_BUSY_CYCLES           0x030u  /* RO, write clears */
#define IDS_MB_COUNT              0x034u  /* RO, write clears */
#define IDS_PIC_COUNT             0x038u  /* RO, write clears */
#define IDS_ERR_COUNT(c)          (0x040u + 4u * (uint32_t)(c))  /* RO, write clears */

#define IDS_ID_VALUE              0x49445301u

/* BUILD */
#define IDS_BUILD_SMALL            (1u << 0)
#define IDS_BUILD_MAX_WIDTH_MBS(v) (((v) >> 4) & 0x1FFu)
#define IDS_BUILD_CACHE_KB(v)      (((v) >> 16) & 0x3Fu)
#define IDS_BUILD_BINS(v)          (((v) >> 22) & 0x3u)
#define IDS_BUILD_MAX_READS(v)     (((v) >> 24) & 0x3Fu)

/* CTRL */
#define IDS_CTRL_ENABLE           (1u << 0)
#define IDS_CTRL_SOFT_RESET       (1u << 1)

/* STATUS */
#define IDS_STATUS_BUSY           (1u << 0)
#define IDS_STATUS_SOFT_RESET     (1u << 1)
#define IDS_STATUS_QUEUE_FULL     (1u << 2)
#define IDS_STATUS_QUEUE_EMPTY    (1u << 3)
#define IDS_STATUS_DESC_ERROR     (1u << 4)
#define IDS_STATUS_COUNT(v)       (((v) >> 8) & 0x7u)

/* Queue */
#define IDS_QUEUE_DEPTH           4u
#define IDS_QUEUE_COUNT_MASK      0x7u
#define IDS_QUEUE_BASE_LO_MASK    0xFFFFFFC0u
#define IDS_QUEUE_BASE_HI_MASK    0x000000FFu

/* IRQ_STATUS and IRQ_ENABLE */
#define IDS_IRQ_PIC_DONE          (1u << 0)
#define IDS_IRQ_PIC_ERROR         (1u << 1)
#define IDS_IRQ_DESC_ERROR        (1u << 2)
#define IDS_IRQ_SOFT_RESET_DONE   (1u << 3)

/* DESC_ERROR */
#define IDS_DESC_ERROR_HEAD(v)      ((v) & 0x7u)
#define IDS_DESC_ERROR_READ         (1u << 8)
#define IDS_DESC_ERROR_STATUS_ALIGN (1u << 9)
#define IDS_DESC_ERROR_VALID        (1u << 31)

/* Error classes */
#define IDS_ERR_TRUNC             0u
#define IDS_ERR_SYNTAX            1u
#define IDS_ERR_MB_COUNT          2u
#define IDS_ERR_CABAC_TERM        3u
#define IDS_ERR_RANGE             4u
#define IDS_ERR_AXI               5u
#define IDS_ERR_REJECT            6u
#define IDS_ERR_REF_MISSING       7u
#define IDS_ERR_SLICE_DROP        8u
#define IDS_ERR_UNSUPPORTED       9u
#define IDS_NUM_ERR               10u

/* ==========================================================================
 * Descriptor
 * ========================================================================== */
#define IDS_DESC_BYTES            64u

typedef struct {
  uint64_t stream_addr;
  uint32_t stream_len;
  uint32_t cur_slot;
  uint64_t param_addr;
  uint64_t dpb_addr;
  uint64_t status_addr;           /* 256-byte aligned */
  int32_t  prev_poc_msb;
  uint32_t prev_poc_lsb;
  uint32_t prev_frame_num_offset;
  uint32_t prev_frame_num;
  uint32_t tag;
  uint32_t reserved;
} ids_desc_t;

/* ==========================================================================
 * Parameter block
 * ========================================================================== */
#define IDS_PARAM_BYTES           1536u
#define IDS_PARAM_SIZE            0x00u
#define IDS_PARAM_PITCH           0x04u
#define IDS_PARAM_SEQ             0x08u
#define IDS_PARAM_POC_CYCLE_LEN   0x0Cu
#define IDS_PARAM_OFFSET_NON_REF  0x10u
#define IDS_PARAM_OFFSET_T2B      0x14u
#define IDS_PARAM_EXPECTED_DELTA  0x18u
#define IDS_PARAM_PIC             0x1Cu
#define IDS_PARAM_QP              0x20u
#define IDS_PARAM_SPILL_BASE      0x28u
#define IDS_PARAM_SCALING4X4(i)   (0x40u + 16u * (uint32_t)(i))
#define IDS_PARAM_SCALING8X8(i)   (0xA0u + 64u * (uint32_t)(i))
#define IDS_PARAM_POC_TABLE       0x200u

/* SIZE word */
#define IDS_SIZE_WIDTH_MBS_SHIFT  0
#define IDS_SIZE_HEIGHT_MBS_SHIFT 16

/* SEQ word */
#define IDS_SEQ_FRAME_MBS_ONLY                  (1u << 0)
#define IDS_SEQ_MBAFF                           (1u << 1)
#define IDS_SEQ_DIRECT_8X8_INFERENCE            (1u << 2)
#define IDS_SEQ_LOG2_MAX_FRAME_NUM_MINUS4_SHIFT 4
#define IDS_SEQ_POC_TYPE_SHIFT                  8
#define IDS_SEQ_LOG2_MAX_POC_LSB_MINUS4_SHIFT   12
#define IDS_SEQ_DELTA_POC_ALWAYS_ZERO           (1u << 16)
#define IDS_SEQ_MAX_NUM_REF_FRAMES_SHIFT        24

/* PIC word */
#define IDS_PIC_ENTROPY_CODING_MODE        (1u << 0)
#define IDS_PIC_BOTTOM_FIELD_POC_PRESENT   (1u << 1)
#define IDS_PIC_WEIGHTED_PRED              (1u << 2)
#define IDS_PIC_WEIGHTED_BIPRED_SHIFT      3
#define IDS_PIC_DEBLOCKING_CONTROL_PRESENT (1u << 5)
#define IDS_PIC_CONSTRAINED_INTRA_PRED     (1u << 6)
#define IDS_PIC_REDUNDANT_PIC_CNT_PRESENT  (1u << 7)
#define IDS_PIC_TRANSFORM_8X8_MODE         (1u << 8)
#define IDS_PIC_NUM_REF_IDX_L0_SHIFT       16
#define IDS_PIC_NUM_REF_IDX_L1_SHIFT       24

/* QP word, signed fields */
#define IDS_QP_PIC_INIT_QP_MINUS26_SHIFT  0
#define IDS_QP_CHROMA_OFFSET_SHIFT        8
#define IDS_QP_SECOND_CHROMA_OFFSET_SHIFT 16

/* Scaling matrix order */
#define IDS_SCALING4X4_INTRA_Y    0u
#define IDS_SCALING4X4_INTRA_CB   1u
#define IDS_SCALING4X4_INTRA_CR   2u
#define IDS_SCALING4X4_INTER_Y    3u
#define IDS_SCALING4X4_INTER_CB   4u
#define IDS_SCALING4X4_INTER_CR   5u
#define IDS_SCALING8X8_INTRA_Y    0u
#define IDS_SCALING8X8_INTER_Y    1u

/* ==========================================================================
 * DPB table
 * ========================================================================== */
#define IDS_NUM_SLOTS             17u
#define IDS_DPB_SLOT_BYTES        64u

#define IDS_SLOT_VALID            (1u << 0)
#define IDS_SLOT_LONG_TERM        (1u << 1)
#define IDS_SLOT_REF_TOP          (1u << 2)
#define IDS_SLOT_REF_BOTTOM       (1u << 3)

typedef struct {
  uint32_t flags;
  uint32_t frame_num;             /* FrameNum or LongTermFrameIdx */
  int32_t  poc_top;
  int32_t  poc_bottom;
  uint64_t luma_base;             /* 64-byte aligned */
  uint64_t chroma_base;           /* 64-byte aligned */
  uint64_t motion_base;           /* 256-byte aligned */
  uint32_t reserved[6];
} ids_dpb_slot_t;

/* ==========================================================================
 * Status record
 * ========================================================================== */
#define IDS_STATUS_RECORD_BYTES   256u
#define IDS_MAX_MMCO              12u

#define IDS_RESULT_DONE           (1u << 0)
#define IDS_RESULT_REJECTED       (1u << 1)
#define IDS_RESULT_ERROR          (1u << 2)

#define IDS_REJECT_PARAM_READ     (1u << 0)
#define IDS_REJECT_DPB_READ       (1u << 1)
#define IDS_REJECT_WIDTH          (1u << 2)
#define IDS_REJECT_HEIGHT         (1u << 3)
#define IDS_REJECT_PITCH          (1u << 4)
#define IDS_REJECT_ALIGN          (1u << 5)
#define IDS_REJECT_SLOT           (1u << 6)
#define IDS_REJECT_CUR_REF        (1u << 7)

#define IDS_PIC_INFO_FRAME_NUM(v)   ((v) & 0xFFFFu)
#define IDS_PIC_INFO_NAL_REF_IDC(v) (((v) >> 16) & 0x3u)
#define IDS_PIC_INFO_IDR            (1u << 18)

#define IDS_MARKING_NO_OUTPUT     (1u << 0)
#define IDS_MARKING_LONG_TERM_REF (1u << 1)
#define IDS_MARKING_ADAPTIVE      (1u << 2)
#define IDS_MARKING_OVERFLOW      (1u << 3)
#define IDS_MARKING_MMCO_COUNT(v) (((v) >> 8) & 0xFu)

typedef struct {
  uint8_t  op;
  uint8_t  arg1;
  uint16_t reserved;
  uint32_t arg0;
} ids_mmco_t;

typedef struct {
  uint32_t   result;
  uint32_t   err_flags;
  uint32_t   reject_reason;
  uint32_t   tag;
  int32_t    poc_top;
  int32_t    poc_bottom;
  uint32_t   pic_info;
  uint32_t   marking;
  uint32_t   slice_count;
  uint32_t   concealed;
  uint32_t   cycles;
  uint32_t   reserved0[5];
  ids_mmco_t mmco[IDS_MAX_MMCO];
  uint32_t   reserved1[24];
} ids_status_record_t;

/* ==========================================================================
 * Co-located motion record
 * ========================================================================== */
#define IDS_COL_RECORD_BYTES      128u

#define IDS_COL_REF_SLOT_MASK     0x1Fu
#define IDS_COL_REF_PARITY        (1u << 5)
#define IDS_COL_REF_LIST          (1u << 6)
#define IDS_COL_REF_PRED          (1u << 7)
#define IDS_COL_MB_INTRA          (1u << 0)
#define IDS_COL_MB_FIELD          (1u << 1)

typedef struct {
  int16_t mv_x;
  int16_t mv_y;
  uint8_t ref_idx;
  uint8_t ref;                    /* slot, parity, list, pred */
  uint8_t mb_flags;               /* intra, field */
  uint8_t reserved;
} ids_col_block_t;

typedef struct {
  ids_col_block_t block[16];      /* 4x4 luma block index order */
} ids_col_record_t;

/* ==========================================================================
 * Layout checks
 * ========================================================================== */
#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(ids_desc_t) == IDS_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(ids_dpb_slot_t) == IDS_DPB_SLOT_BYTES, "DPB slot size");
_Static_assert(sizeof(ids_status_record_t) == IDS_STATUS_RECORD_BYTES, "status size");
_Static_assert(sizeof(ids_col_record_t) == IDS_COL_RECORD_BYTES, "record size");
#elif defined(__cplusplus) && __cplusplus >= 201103L
static_assert(sizeof(ids_desc_t) == IDS_DESC_BYTES, "descriptor size");
static_assert(sizeof(ids_dpb_slot_t) == IDS_DPB_SLOT_BYTES, "DPB slot size");
static_assert(sizeof(ids_status_record_t) == IDS_STATUS_RECORD_BYTES, "status size");
static_assert(sizeof(ids_col_record_t) == IDS_COL_RECORD_BYTES, "record size");
#endif

#endif /* IDS_REGS_H */
