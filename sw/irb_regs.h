/* Irbid-LDPC registers, descriptors and completion records */
#ifndef IRB_REGS_H
#define IRB_REGS_H

#include <stdint.h>

#define IRB_FIELD_PREP(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)
#define IRB_FIELD_GET(field, word) (((uint32_t)(word) & field##_MASK) >> field##_SHIFT)

/* Register offsets */
#define IRB_REG_ID            0x000u
#define IRB_REG_VERSION       0x004u
#define IRB_REG_BUILD         0x008u
#define IRB_REG_SIZES         0x00Cu
#define IRB_REG_LIMITS        0x010u
#define IRB_REG_CTRL          0x020u
#define IRB_REG_STATUS        0x024u
#define IRB_REG_ERR           0x028u
#define IRB_REG_TIMESTAMP     0x02Cu
#define IRB_REG_SEQ           0x030u
#define IRB_REG_SLOTS         0x034u
#define IRB_REG_BULK_BASE     0x040u
#define IRB_REG_BULK_SIZE     0x044u
#define IRB_REG_BULK_HEAD     0x048u
#define IRB_REG_BULK_TAIL     0x04Cu
#define IRB_REG_BULK_LOAD     0x050u
#define IRB_REG_URG_BASE      0x060u
#define IRB_REG_URG_SIZE      0x064u
#define IRB_REG_URG_HEAD      0x068u
#define IRB_REG_URG_TAIL      0x06Cu
#define IRB_REG_CPL_BASE      0x080u
#define IRB_REG_CPL_SIZE      0x084u
#define IRB_REG_CPL_HEAD      0x088u
#define IRB_REG_CPL_TAIL      0x08Cu
#define IRB_REG_IRQ_THRESH    0x0A0u
#define IRB_REG_IRQ_TIMER     0x0A4u
#define IRB_REG_IRQ_COUNT     0x0A8u
#define IRB_REG_IRQ_ACK       0x0ACu
#define IRB_REG_DROP_COUNT    0x0C0u
#define IRB_REG_JOB_ERR_COUNT 0x0C4u
#define IRB_REG_RD_ERR_COUNT  0x0C8u
#define IRB_REG_WR_ERR_COUNT  0x0CCu
#define IRB_REG_CUT_COUNT     0x0D0u
#define IRB_REG_HARQ_BASE(p)  (0x100u + 4u * (uint32_t)(p))

#define IRB_HARQ_PROCESSES 16u

/* Identification */
#define IRB_ID_VALUE          0x43425249u
#define IRB_VERSION_VALUE     0x00010001u
#define IRB_VERSION_MAJOR_SHIFT 16
#define IRB_VERSION_MAJOR_MASK  0xFFFF0000u
#define IRB_VERSION_MINOR_SHIFT 0
#define IRB_VERSION_MINOR_MASK  0x0000FFFFu

/* BUILD */
#define IRB_BUILD_PIPES_SHIFT        0
#define IRB_BUILD_PIPES_MASK         0x0000000Fu
#define IRB_BUILD_GF64_SHIFT         4
#define IRB_BUILD_GF64_MASK          0x00000010u
#define IRB_BUILD_GF256_SHIFT        5
#define IRB_BUILD_GF256_MASK         0x00000020u
#define IRB_BUILD_DC_MAX_SHIFT       8
#define IRB_BUILD_DC_MAX_MASK        0x00000F00u
#define IRB_BUILD_DV_MAX_SHIFT       12
#define IRB_BUILD_DV_MAX_MASK        0x0000F000u
#define IRB_BUILD_BANKS_SHIFT        16
#define IRB_BUILD_BANKS_MASK         0x000F0000u
#define IRB_BUILD_SLOTS_SHIFT        20
#define IRB_BUILD_SLOTS_MASK         0x00F00000u
#define IRB_BUILD_LOADS_MAX_SHIFT    24
#define IRB_BUILD_LOADS_MAX_MASK     0x0F000000u
#define IRB_BUILD_STREAM_QUEUE_SHIFT 28
#define IRB_BUILD_STREAM_QUEUE_MASK  0xF0000000u

#define IRB_BUILD_VALUE_SMALL  0x44464612u
#define IRB_BUILD_VALUE_LARGE  0x44484834u

/* SIZES and LIMITS */
#define IRB_SIZES_N_MAX_SHIFT       0
#define IRB_SIZES_N_MAX_MASK        0x0000FFFFu
#define IRB_SIZES_M_MAX_SHIFT       16
#define IRB_SIZES_M_MAX_MASK        0xFFFF0000u
#define IRB_LIMITS_E_MAX_SHIFT      0
#define IRB_LIMITS_E_MAX_MASK       0x0000FFFFu
#define IRB_LIMITS_BANK_DEPTH_SHIFT 16
#define IRB_LIMITS_BANK_DEPTH_MASK  0x00FF0000u
#define IRB_LIMITS_HARQ_SHIFT       24
#define IRB_LIMITS_HARQ_MASK        0xFF000000u

#define IRB_SIZES_VALUE_SMALL   0x006000C0u
#define IRB_SIZES_VALUE_LARGE   0x00C00180u
#define IRB_LIMITS_VALUE_SMALL  0x10200240u
#define IRB_LIMITS_VALUE_LARGE  0x10300600u

/* CTRL */
#define IRB_CTRL_EN_SHIFT 0
#define IRB_CTRL_EN_MASK  0x00000001u

/* STATUS */
#define IRB_STATUS_BUSY_SHIFT        0
#define IRB_STATUS_BUSY_MASK         0x00000001u
#define IRB_STATUS_FATAL_SHIFT       1
#define IRB_STATUS_FATAL_MASK        0x00000002u
#define IRB_STATUS_CPL_FULL_SHIFT    2
#define IRB_STATUS_CPL_FULL_MASK     0x00000004u
#define IRB_STATUS_STREAM_WAIT_SHIFT 3
#define IRB_STATUS_STREAM_WAIT_MASK  0x00000008u
#define IRB_STATUS_LOADS_SHIFT       4
#define IRB_STATUS_LOADS_MASK        0x00000070u

/* ERR, write 1 to clear */
#define IRB_ERR_LOAD_REFUSED_SHIFT 0
#define IRB_ERR_LOAD_REFUSED_MASK  0x00000001u
#define IRB_ERR_RING_FULL_SHIFT    1  /* bulk ring full or 16 doorbells not yet requested */
#define IRB_ERR_RING_FULL_MASK     0x00000002u
#define IRB_ERR_BAD_INDEX_SHIFT    2
#define IRB_ERR_BAD_INDEX_MASK     0x00000004u
#define IRB_ERR_CFG_BUSY_SHIFT     3
#define IRB_ERR_CFG_BUSY_MASK      0x00000008u
#define IRB_ERR_CPL_WRITE_SHIFT    4
#define IRB_ERR_CPL_WRITE_MASK     0x00000010u
#define IRB_ERR_BAD_ACCESS_SHIFT   5
#define IRB_ERR_BAD_ACCESS_MASK    0x00000020u

/* SEQ and SLOTS */
#define IRB_SEQ_VALUE_SHIFT  0
#define IRB_SEQ_VALUE_MASK   0x0000FFFFu
#define IRB_SLOTS_VALID_SHIFT 0
#define IRB_SLOTS_VALID_MASK  0x0000000Fu
#define IRB_SLOTS_GF256_SHIFT 4
#define IRB_SLOTS_GF256_MASK  0x000000F0u

/* Rings */
#define IRB_RING_BULK_BASE_MASK 0xFFFFFFC0u
#define IRB_RING_URG_BASE_MASK  0xFFFFFFC0u
#define IRB_RING_CPL_BASE_MASK  0xFFFFFFE0u
#define IRB_RING_SIZE_SHIFT     0
#define IRB_RING_SIZE_MASK      0x0000000Fu
#define IRB_RING_SIZE_MIN       2u
#define IRB_RING_SIZE_MAX       12u
#define IRB_RING_INDEX_SHIFT    0
#define IRB_RING_INDEX_MASK     0x00000FFFu
#define IRB_BULK_LOAD_SLOT_SHIFT 0
#define IRB_BULK_LOAD_SLOT_MASK  0x00000003u
#define IRB_LOADS_MAX            4u
#define IRB_DOORBELL_LOG_DEPTH   16u
#define IRB_STREAM_QUEUE_DEPTH   4u

/* Interrupt */
#define IRB_IRQ_THRESH_SHIFT 0
#define IRB_IRQ_THRESH_MASK  0x0000FFFFu
#define IRB_IRQ_COUNT_SHIFT  0
#define IRB_IRQ_COUNT_MASK   0x0000FFFFu
#define IRB_IRQ_ACK_SHIFT    0
#define IRB_IRQ_ACK_MASK     0x0000FFFFu

/* HARQ process bases */
#define IRB_HARQ_BASE_MASK      0xFFFFFFF0u
#define IRB_HARQ_RECORD_BYTES_GF64  8u
#define IRB_HARQ_RECORD_BYTES_GF256 16u

/* Memory port read IDs */
#define IRB_ARID_DESCRIPTOR 0u
#define IRB_ARID_TABLE      1u
#define IRB_ARID_SAMPLES    2u
#define IRB_ARID_ENCODER    3u
#define IRB_ARID_URGENT     4u

/* Descriptor */
#define IRB_DESC_BYTES 64u
#define IRB_DESC_WORDS 16u

#define IRB_DESC_W_CTRL     0u
#define IRB_DESC_W_RATE     1u
#define IRB_DESC_W_E        2u
#define IRB_DESC_W_DEADLINE 3u
#define IRB_DESC_W_SRC_ADDR 4u
#define IRB_DESC_W_SRC_LEN  5u
#define IRB_DESC_W_DST_ADDR 6u

#define IRB_DESC_TYPE_SHIFT         0
#define IRB_DESC_TYPE_MASK          0x0000000Fu
#define IRB_DESC_SLOT_SHIFT         4
#define IRB_DESC_SLOT_MASK          0x00000030u
#define IRB_DESC_TAG_SHIFT          8
#define IRB_DESC_TAG_MASK           0x0000FF00u
#define IRB_DESC_SRC_STREAM_SHIFT   16
#define IRB_DESC_SRC_STREAM_MASK    0x00010000u
#define IRB_DESC_DST_STREAM_SHIFT   17
#define IRB_DESC_DST_STREAM_MASK    0x00020000u
#define IRB_DESC_HARQ_EN_SHIFT      18
#define IRB_DESC_HARQ_EN_MASK       0x00040000u
#define IRB_DESC_HARQ_COMBINE_SHIFT 19
#define IRB_DESC_HARQ_COMBINE_MASK  0x00080000u
#define IRB_DESC_HARQ_PROC_SHIFT    20
#define IRB_DESC_HARQ_PROC_MASK     0x00F00000u
#define IRB_DESC_MAX_ITER_SHIFT     24
#define IRB_DESC_MAX_ITER_MASK      0x3F000000u
#define IRB_DESC_RV_SHIFT           30
#define IRB_DESC_RV_MASK            0xC0000000u

#define IRB_DESC_S_SHIFT  0
#define IRB_DESC_S_MASK   0x0000FFFFu
#define IRB_DESC_PN_SHIFT 16
#define IRB_DESC_PN_MASK  0xFFFF0000u
#define IRB_DESC_E_SHIFT   0
#define IRB_DESC_E_MASK    0x0000FFFFu
#define IRB_DESC_MOD_SHIFT 16
#define IRB_DESC_MOD_MASK  0x00030000u

#define IRB_JOB_DECODE 1u
#define IRB_JOB_ENCODE 2u
#define IRB_JOB_LOAD   3u

#define IRB_MOD_BPSK  0u
#define IRB_MOD_QAM16 1u
#define IRB_MOD_QAM64 2u

#define IRB_MAX_ITER_MAX 63u

struct irb_desc {
    uint32_t ctrl;
    uint32_t rate;
    uint32_t e;
    uint32_t deadline;
    uint32_t src_addr;
    uint32_t src_len;
    uint32_t dst_addr;
    uint32_t reserved[9];
};

_Static_assert(sizeof(struct irb_desc) == IRB_DESC_BYTES, "descriptor is 64 bytes");

/* Completion record */
#define IRB_CPL_BYTES 32u
#define IRB_CPL_WORDS 8u

#define IRB_CPL_W_JOB      0u
#define IRB_CPL_W_STATUS   1u
#define IRB_CPL_W_RESULT   2u
#define IRB_CPL_W_START_TS 3u
#define IRB_CPL_W_STOP_TS  4u
#define IRB_CPL_W_END_TS   5u
#define IRB_CPL_W_SEQ      6u

#define IRB_CPL_TYPE_SHIFT         0
#define IRB_CPL_TYPE_MASK          0x0000000Fu
#define IRB_CPL_SLOT_SHIFT         4
#define IRB_CPL_SLOT_MASK          0x00000030u
#define IRB_CPL_QUEUE_SHIFT        6
#define IRB_CPL_QUEUE_MASK         0x00000040u
#define IRB_CPL_TAG_SHIFT          8
#define IRB_CPL_TAG_MASK           0x0000FF00u
#define IRB_CPL_INDEX_SHIFT        16
#define IRB_CPL_INDEX_MASK         0x0FFF0000u

#define IRB_CPL_CONVERGED_SHIFT    0
#define IRB_CPL_CONVERGED_MASK     0x00000001u
#define IRB_CPL_DEADLINE_CUT_SHIFT 1
#define IRB_CPL_DEADLINE_CUT_MASK  0x00000002u
#define IRB_CPL_ITERATIONS_SHIFT   8
#define IRB_CPL_ITERATIONS_MASK    0x0000FF00u
#define IRB_CPL_ERROR_SHIFT        16
#define IRB_CPL_ERROR_MASK         0x00FF0000u
#define IRB_CPL_DETAIL_SHIFT       24
#define IRB_CPL_DETAIL_MASK        0xFF000000u

#define IRB_CPL_ROWS_SHIFT         0
#define IRB_CPL_ROWS_MASK          0x0000FFFFu
#define IRB_CPL_SYND_WEIGHT_SHIFT  16
#define IRB_CPL_SYND_WEIGHT_MASK   0xFFFF0000u

#define IRB_CPL_SEQ_SHIFT          0
#define IRB_CPL_SEQ_MASK           0x0000FFFFu

#define IRB_QUEUE_BULK   0u
#define IRB_QUEUE_URGENT 1u

struct irb_cpl {
    uint32_t job;
    uint32_t status;
    uint32_t result;
    uint32_t start_ts;
    uint32_t stop_ts;
    uint32_t end_ts;
    uint32_t seq;
    uint32_t reserved;
};

_Static_assert(sizeof(struct irb_cpl) == IRB_CPL_BYTES, "completion record is 32 bytes");

/* Error codes */
#define IRB_ERROR_NONE            0x00u
#define IRB_ERROR_READ            0x01u
#define IRB_ERROR_WRITE           0x02u
#define IRB_ERROR_JOB_TYPE        0x03u
#define IRB_ERROR_LOAD_DOORBELL   0x04u
#define IRB_ERROR_SLOT_INVALID    0x05u
#define IRB_ERROR_FIELD           0x06u
#define IRB_ERROR_LENGTH          0x07u
#define IRB_ERROR_TABLE           0x08u
#define IRB_ERROR_STREAM_LENGTH   0x09u
#define IRB_ERROR_MISSING_PACKET  0x0Au
#define IRB_ERROR_DEADLINE_PASSED 0x0Bu

/* READ details */
#define IRB_READ_DESCRIPTOR  1u
#define IRB_READ_IMAGE       2u
#define IRB_READ_SAMPLES     3u
#define IRB_READ_HARQ        4u
#define IRB_READ_INFORMATION 5u

/* WRITE details */
#define IRB_WRITE_OUTPUT 1u
#define IRB_WRITE_HARQ   2u

/* LOAD_DOORBELL details */
#define IRB_LOAD_DB_NOT_ANNOUNCED 1u
#define IRB_LOAD_DB_NOT_LOAD      2u
#define IRB_LOAD_DB_OTHER_SLOT    3u

/* FIELD details */
#define IRB_FIELD_S            1u
#define IRB_FIELD_PN           2u
#define IRB_FIELD_E            3u
#define IRB_FIELD_MAX_ITER     4u
#define IRB_FIELD_COMBINE      5u
#define IRB_FIELD_BULK_STREAM  6u
#define IRB_FIELD_ENCODE_STREAM 7u

/* LENGTH details */
#define IRB_LENGTH_SAMPLES     1u
#define IRB_LENGTH_INFORMATION 2u

/* STREAM_LENGTH details */
#define IRB_STREAM_SHORT 1u
#define IRB_STREAM_LONG  2u

/* MISSING_PACKET details */
#define IRB_MISSING_SKIPPED  1u
#define IRB_MISSING_DEADLINE 2u

/* DEADLINE_PASSED details */
#define IRB_PASSED_WAITING 1u
#define IRB_PASSED_LOADED  2u

/* TABLE sub-codes */
#define IRB_TABLE_MAGIC      0x01u
#define IRB_TABLE_WORD_COUNT 0x02u
#define IRB_TABLE_FIELD      0x03u
#define IRB_TABLE_N_RANGE    0x04u
#define IRB_TABLE_M_RANGE    0x05u
#define IRB_TABLE_K_VALUE    0x06u
#define IRB_TABLE_DC_MAX     0x07u
#define IRB_TABLE_DV_MAX     0x08u
#define IRB_TABLE_PARAMS     0x09u
#define IRB_TABLE_ROW_WEIGHT 0x10u
#define IRB_TABLE_COLUMN     0x11u
#define IRB_TABLE_COL_WEIGHT 0x12u
#define IRB_TABLE_BANK       0x13u
#define IRB_TABLE_ADDRESS    0x14u
#define IRB_TABLE_BANK_ADDR  0x15u
#define IRB_TABLE_ROW_BANK   0x16u
#define IRB_TABLE_ROW_ORDER  0x17u
#define IRB_TABLE_STAIRCASE  0x18u
#define IRB_TABLE_INVERSE    0x19u
#define IRB_TABLE_LENGTH     0x1Au

/* Code table image */
#define IRB_IMAGE_MAGIC 0x31425249u
#define IRB_IMAGE_WORDS_SMALL 872u
#define IRB_IMAGE_WORDS_LARGE 2120u

#endif
