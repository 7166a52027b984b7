/* Abony-MXU register and memory layout */

#ifndef ABX_REGS_H
#define ABX_REGS_H

#include <stdint.h>

/* Identification */
#define ABX_ID_MAGIC 0x41425831u
#define ABX_VERSION_MAJOR_SHIFT 16u
#define ABX_VERSION_MAJOR_MASK 0xFFFF0000u
#define ABX_VERSION_MINOR_SHIFT 0u
#define ABX_VERSION_MINOR_MASK 0x0000FFFFu

/* Register pages */
#define ABX_PAGE_SIZE 0x1000u
#define ABX_QUEUE_PAGE(q) (ABX_PAGE_SIZE * ((uint32_t)(q) + 1u))

/* Global registers, page 0 */
#define ABX_ID 0x000u
#define ABX_VERSION 0x004u
#define ABX_BUILD0 0x008u
#define ABX_BUILD1 0x00Cu
#define ABX_CTRL 0x010u
#define ABX_STATUS 0x014u
#define ABX_ERR_INFO 0x020u
#define ABX_ERR_ADDR_LO 0x024u
#define ABX_ERR_ADDR_HI 0x028u
#define ABX_ERR_POP 0x02Cu
#define ABX_ERR_OVERFLOW 0x030u
#define ABX_ECC_CORRECTED 0x040u
#define ABX_ECC_UNCORRECTABLE 0x044u
#define ABX_CSUM_MISMATCH 0x048u
#define ABX_TILE_RETRY 0x04Cu
#define ABX_STRAY_RESPONSE 0x050u
#define ABX_SCRUB_CTRL 0x060u
#define ABX_SCRUB_COUNT 0x064u
#define ABX_SCRUB_CORRECTED 0x068u
#define ABX_SCRUB_UNCORRECTABLE 0x06Cu
#define ABX_ARRAY_BUSY_LO 0x070u
#define ABX_ARRAY_BUSY_HI 0x074u

/* BUILD0 fields */
#define ABX_BUILD0_ROWS_SHIFT 0u
#define ABX_BUILD0_ROWS_MASK 0x000000FFu
#define ABX_BUILD0_COLS_SHIFT 8u
#define ABX_BUILD0_COLS_MASK 0x0000FF00u
#define ABX_BUILD0_QUEUES_SHIFT 16u
#define ABX_BUILD0_QUEUES_MASK 0x000F0000u
#define ABX_BUILD0_FORMATS_SHIFT 20u
#define ABX_BUILD0_FORMATS_MASK 0x00F00000u
#define ABX_BUILD0_FORMAT_INT8 0x00100000u
#define ABX_BUILD0_FORMAT_INT4 0x00200000u
#define ABX_BUILD0_FORMAT_E4M3 0x00400000u
#define ABX_BUILD0_FORMAT_MXFP4 0x00800000u
#define ABX_BUILD0_SERVER 0x00F82040u
#define ABX_BUILD0_EDGE 0x00341020u

/* BUILD1 fields */
#define ABX_BUILD1_SPAD_KIB_SHIFT 0u
#define ABX_BUILD1_SPAD_KIB_MASK 0x0000FFFFu
#define ABX_BUILD1_DATA_BITS_SHIFT 16u
#define ABX_BUILD1_DATA_BITS_MASK 0xFFFF0000u
#define ABX_BUILD1_SERVER 0x02000400u
#define ABX_BUILD1_EDGE 0x01000100u

/* CTRL and STATUS fields */
#define ABX_CTRL_QUIESCE 0x00000001u
#define ABX_STATUS_IDLE 0x00000001u
#define ABX_STATUS_SPAD_READY 0x00000002u

/* ERR_INFO fields */
#define ABX_ERR_INFO_CODE_SHIFT 0u
#define ABX_ERR_INFO_CODE_MASK 0x000000FFu
#define ABX_ERR_INFO_QUEUE_SHIFT 8u
#define ABX_ERR_INFO_QUEUE_MASK 0x00000700u
#define ABX_ERR_INFO_VALID 0x00008000u
#define ABX_ERR_INFO_HEAD_SHIFT 16u
#define ABX_ERR_INFO_HEAD_MASK 0xFFFF0000u
#define ABX_ERR_LOG_DEPTH 16u

/* STRAY_RESPONSE log entry HEAD field */
#define ABX_STRAY_HEAD_ID_MASK 0x000Fu
#define ABX_STRAY_HEAD_B 0x0010u

/* SCRUB_CTRL fields */
#define ABX_SCRUB_CTRL_ENABLE 0x00000001u
#define ABX_SCRUB_CTRL_INTERVAL_SHIFT 8u
#define ABX_SCRUB_CTRL_INTERVAL_MASK 0xFFFFFF00u
#define ABX_SCRUB_CTRL_RESET 0x00100001u
#define ABX_SCRUB_INTERVAL_MIN 16u

/* Queue registers, offsets within ABX_QUEUE_PAGE(q) */
#define ABX_Q_DESC_LO 0x000u
#define ABX_Q_DESC_HI 0x004u
#define ABX_Q_AVAIL_LO 0x008u
#define ABX_Q_AVAIL_HI 0x00Cu
#define ABX_Q_USED_LO 0x010u
#define ABX_Q_USED_HI 0x014u
#define ABX_Q_SIZE 0x018u
#define ABX_Q_CTRL 0x020u
#define ABX_Q_DOORBELL 0x024u
#define ABX_Q_STATUS 0x028u
#define ABX_Q_IRQ_CTRL 0x030u
#define ABX_Q_IRQ_TIMER 0x034u
#define ABX_Q_IRQ_STATUS 0x038u
#define ABX_Q_IRQ_ACK 0x03Cu
#define ABX_Q_LAST_AVAIL 0x040u
#define ABX_Q_USED_IDX 0x044u

/* Queue SIZE and ring alignment */
#define ABX_Q_SIZE_MASK 0x0000FFFFu
#define ABX_Q_SIZE_MAX 32768u
#define ABX_DESC_TABLE_ALIGN 16u
#define ABX_AVAIL_RING_ALIGN 2u
#define ABX_USED_RING_ALIGN 4u

/* Queue CTRL fields */
#define ABX_Q_CTRL_ENABLE 0x00000001u
#define ABX_Q_CTRL_RESET 0x00000002u

/* Queue STATUS fields */
#define ABX_Q_STATUS_ENABLED 0x00000001u
#define ABX_Q_STATUS_ACTIVE 0x00000002u
#define ABX_Q_STATUS_NEEDS_RESET 0x00000004u
#define ABX_Q_STATUS_RESETTING 0x00000008u
#define ABX_Q_STATUS_RESET_DONE 0x00000010u
#define ABX_Q_STATUS_ENABLE_FAILED 0x00000020u
#define ABX_Q_STATUS_LAST_ERROR_SHIFT 8u
#define ABX_Q_STATUS_LAST_ERROR_MASK 0x0000FF00u

/* Interrupt coalescing fields */
#define ABX_Q_IRQ_CTRL_ENABLE 0x00000001u
#define ABX_Q_IRQ_CTRL_THRESHOLD_SHIFT 16u
#define ABX_Q_IRQ_CTRL_THRESHOLD_MASK 0xFFFF0000u
#define ABX_Q_IRQ_STATUS_PENDING_SHIFT 0u
#define ABX_Q_IRQ_STATUS_PENDING_MASK 0x0000FFFFu
#define ABX_Q_IRQ_STATUS_ERROR 0x00010000u
#define ABX_Q_IRQ_STATUS_TIMER_EXPIRED 0x00020000u
#define ABX_Q_IRQ_STATUS_IRQ 0x00040000u
#define ABX_Q_IRQ_ACK_COUNT_SHIFT 0u
#define ABX_Q_IRQ_ACK_COUNT_MASK 0x0000FFFFu
#define ABX_Q_IRQ_ACK_ERROR 0x00010000u

/* Index registers */
#define ABX_Q_INDEX_MASK 0x0000FFFFu

/* Split-ring layout */
#define ABX_DESC_SIZE 16u
#define ABX_DESC_ADDR 0u
#define ABX_DESC_LEN 8u
#define ABX_DESC_FLAGS 12u
#define ABX_DESC_NEXT 14u
#define ABX_DESC_F_NEXT 0x0001u
#define ABX_DESC_F_WRITE 0x0002u
#define ABX_DESC_F_INDIRECT 0x0004u
#define ABX_AVAIL_FLAGS 0u
#define ABX_AVAIL_IDX 2u
#define ABX_AVAIL_RING 4u
#define ABX_AVAIL_ENTRY_SIZE 2u
#define ABX_USED_FLAGS 0u
#define ABX_USED_IDX 2u
#define ABX_USED_RING 4u
#define ABX_USED_ELEM_SIZE 8u
#define ABX_USED_ELEM_ID 0u
#define ABX_USED_ELEM_LEN 4u
#define ABX_USED_F_NO_NOTIFY 0x0001u

/* Chain limits */
#define ABX_CHAIN_MAX_DESC 10u
#define ABX_CHAIN_MAX_DBUF 8u
#define ABX_QUEUE_MAX_ACCEPTED 4u
#define ABX_CONTEXTS 8u

/* Command block */
#define ABX_CMD_SIZE 64u
#define ABX_CMD_ALIGN 64u
#define ABX_CMD_M 0u
#define ABX_CMD_N 2u
#define ABX_CMD_K 4u
#define ABX_CMD_FORMAT 6u
#define ABX_CMD_LDA 8u
#define ABX_CMD_LDB 12u
#define ABX_CMD_LDD 16u
#define ABX_CMD_BUDGET 20u
#define ABX_CMD_A_ADDR 24u
#define ABX_CMD_B_ADDR 32u
#define ABX_CMD_BIAS_ADDR 40u
#define ABX_CMD_SCALE_ADDR 48u
#define ABX_CMD_CLAMP_LOW 56u
#define ABX_CMD_CLAMP_HIGH 60u
#define ABX_CMD_BUDGET_UNIT 256u
#define ABX_MX_BLOCK 32u

/* Format word fields */
#define ABX_FMT_IN_SHIFT 0u
#define ABX_FMT_IN_MASK 0x0003u
#define ABX_FMT_A_TRANS 0x0004u
#define ABX_FMT_B_TRANS 0x0008u
#define ABX_FMT_OUT_SHIFT 4u
#define ABX_FMT_OUT_MASK 0x0030u
#define ABX_FMT_ACT_SHIFT 6u
#define ABX_FMT_ACT_MASK 0x00C0u
#define ABX_FMT_BIAS 0x0100u
#define ABX_FMT_SCALE 0x0200u
#define ABX_FMT_ORDERED 0x0400u
#define ABX_FMT_RESERVED_MASK 0xF800u

/* Format word values */
#define ABX_IN_INT8 0u
#define ABX_IN_INT4 1u
#define ABX_IN_E4M3 2u
#define ABX_IN_MXFP4 3u
#define ABX_OUT_INT32 0u
#define ABX_OUT_INT8 1u
#define ABX_OUT_E4M3 2u
#define ABX_OUT_FP32 3u
#define ABX_ACT_NONE 0u
#define ABX_ACT_RELU 1u
#define ABX_ACT_CLAMP 2u
#define ABX_ACT_INVALID 3u

/* Status block */
#define ABX_STATUS_BLOCK_SIZE 16u
#define ABX_SB_CODE 0u
#define ABX_SB_DETAIL 1u
#define ABX_SB_RETRIES 2u
#define ABX_SB_CYCLES 4u
#define ABX_SB_ADDR 8u

/* Status codes */
#define ABX_ST_OK 0x00u
#define ABX_ST_ABORTED 0x01u
#define ABX_ST_BUDGET 0x02u
#define ABX_ST_CHECKSUM 0x03u
#define ABX_ST_POISON 0x04u
#define ABX_ST_READ_ERROR 0x05u
#define ABX_ST_WRITE_ERROR 0x06u
#define ABX_ST_CHAIN_INDEX 0x10u
#define ABX_ST_CHAIN_LENGTH 0x11u
#define ABX_ST_CHAIN_INDIRECT 0x12u
#define ABX_ST_CHAIN_DIRECTION 0x13u
#define ABX_ST_CHAIN_SHORT 0x14u
#define ABX_ST_CHAIN_DBUF 0x15u
#define ABX_ST_CMD_ALIGN 0x16u
#define ABX_ST_CMD_INVALID 0x17u

/* Error log codes beyond the status codes */
#define ABX_LOG_RING_CORRUPT 0x20u
#define ABX_LOG_RING_READ_ERROR 0x21u
#define ABX_LOG_RING_WRITE_ERROR 0x22u
#define ABX_LOG_ENABLE_FAILED 0x23u
#define ABX_LOG_REG_LOCKED 0x24u
#define ABX_LOG_STRAY_RESPONSE 0x25u
#define ABX_LOG_NOT_RETURNED 0x26u

/* CMD_INVALID detail */
#define ABX_INV_ZERO_DIM 1u
#define ABX_INV_RESERVED 2u
#define ABX_INV_FORMAT 3u
#define ABX_INV_ACTIVATION 4u
#define ABX_INV_INT32_OUT 5u
#define ABX_INV_LDA 6u
#define ABX_INV_LDB 7u
#define ABX_INV_LDD 8u
#define ABX_INV_ODD_LD 9u

/* READ_ERROR, WRITE_ERROR and CHECKSUM detail */
#define ABX_RD_COMMAND 1u
#define ABX_RD_A 2u
#define ABX_RD_B 3u
#define ABX_RD_A_SCALES 4u
#define ABX_RD_B_SCALES 5u
#define ABX_RD_BIAS 6u
#define ABX_RD_SCALE 7u
#define ABX_RD_INDIRECT 8u
#define ABX_WR_D 1u
#define ABX_CSUM_RETRY_MISMATCH 1u
#define ABX_CSUM_WRITEBACK_PARITY 2u

/* Memory images, valid on a little-endian host */
struct abx_desc {
    uint64_t addr;
    uint32_t len;
    uint16_t flags;
    uint16_t next;
};

struct abx_used_elem {
    uint32_t id;
    uint32_t len;
};

struct abx_cmd {
    uint16_t m;
    uint16_t n;
    uint16_t k;
    uint16_t format;
    uint32_t lda;
    uint32_t ldb;
    uint32_t ldd;
    uint32_t budget;
    uint64_t a_addr;
    uint64_t b_addr;
    uint64_t bias_addr;
    uint64_t scale_addr;
    uint32_t clamp_low;
    uint32_t clamp_high;
};

struct abx_status_block {
    uint8_t code;
    uint8_t detail;
    uint8_t retries;
    uint8_t reserved;
    uint32_t cycles;
    uint64_t addr;
};

#endif /* ABX_REGS_H */
