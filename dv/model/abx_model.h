/* Abony-MXU reference model */

#ifndef ABX_MODEL_H
#define ABX_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Special codes */
#define ABX_FP32_NAN 0x7FC00000u
#define ABX_E4M3_NAN 0x7Fu
#define ABX_E4M3_MAX 0x7Eu
#define ABX_E8M0_NAN 0xFFu

/* Input formats */
#define ABX_IN_INT8 0
#define ABX_IN_INT4 1
#define ABX_IN_E4M3 2
#define ABX_IN_MXFP4 3

/* Output formats */
#define ABX_OUT_INT32 0
#define ABX_OUT_INT8 1
#define ABX_OUT_E4M3 2
#define ABX_OUT_FP32 3

/* Activations */
#define ABX_ACT_NONE 0
#define ABX_ACT_RELU 1
#define ABX_ACT_CLAMP 2

/* Format word fields */
#define ABX_FMT_IN_SHIFT 0
#define ABX_FMT_TRANS_A (1u << 2)
#define ABX_FMT_TRANS_B (1u << 3)
#define ABX_FMT_OUT_SHIFT 4
#define ABX_FMT_ACT_SHIFT 6
#define ABX_FMT_BIAS (1u << 8)
#define ABX_FMT_SCALE (1u << 9)
#define ABX_FMT_ORDERED (1u << 10)
#define ABX_FMT_RESERVED 0xF800u

/* Status codes */
#define ABX_ST_OK 0x00
#define ABX_ST_ABORTED 0x01
#define ABX_ST_BUDGET 0x02
#define ABX_ST_CHECKSUM 0x03
#define ABX_ST_POISON 0x04
#define ABX_ST_READ_ERROR 0x05
#define ABX_ST_WRITE_ERROR 0x06
#define ABX_ST_CHAIN_INDEX 0x10
#define ABX_ST_CHAIN_LENGTH 0x11
#define ABX_ST_CHAIN_INDIRECT 0x12
#define ABX_ST_CHAIN_DIRECTION 0x13
#define ABX_ST_CHAIN_SHORT 0x14
#define ABX_ST_CHAIN_DBUF 0x15
#define ABX_ST_CMD_ALIGN 0x16
#define ABX_ST_CMD_INVALID 0x17

/* Model failure, never a device status */
#define ABX_MODEL_LIMIT (-2)

/* Number formats */
int abx_fp32_is_nan(uint32_t bits);
uint32_t abx_fp32_round(int negative, uint64_t magnitude, int exponent);
int abx_fp32_less(uint32_t a, uint32_t b);
uint32_t abx_fp32_add(uint32_t a, uint32_t b);
uint32_t abx_fp32_mul(uint32_t a, uint32_t b);
uint32_t abx_fp32_from_int32(int32_t value);
uint32_t abx_fp32_from_fixed(int64_t value, int exponent);
int8_t abx_fp32_to_int8(uint32_t a);
uint8_t abx_fp32_to_e4m3(uint32_t a);
int abx_e4m3_is_nan(uint8_t code);
int32_t abx_e4m3_fixed(uint8_t code);
uint32_t abx_e4m3_to_fp32(uint8_t code);
int32_t abx_e2m1_fixed(uint8_t code);
uint32_t abx_e2m1_to_fp32(uint8_t code);
uint32_t abx_e8m0_to_fp32(uint8_t code);
int32_t abx_int4_value(uint8_t nibble);

/*
 * Host memory seen by the model. A read returns 0, or the AXI response (2
 * SLVERR, 3 DECERR) with the address of the first failing beat. A write check
 * does the same for a write the device would make.
 */
typedef int (*abx_read_fn)(void *context, uint64_t address, uint8_t *data, uint32_t length,
                           uint64_t *fault_beat);
typedef int (*abx_write_check_fn)(void *context, uint64_t address, uint64_t length,
                                  uint64_t *fault_beat);

typedef struct abx_mem_port {
    abx_read_fn read;
    abx_write_check_fn write_check;
    void *context;
    uint32_t beat_bytes;
} abx_mem_port;

/* A failing access: status detail, burst address and first failing beat */
typedef struct abx_fault {
    uint8_t detail;
    uint64_t burst_address;
    uint64_t beat_address;
} abx_fault;

/* Detail byte of READ_ERROR */
#define ABX_READ_COMMAND 1
#define ABX_READ_A 2
#define ABX_READ_B 3
#define ABX_READ_A_SCALES 4
#define ABX_READ_B_SCALES 5
#define ABX_READ_BIAS 6
#define ABX_READ_SCALE 7
#define ABX_READ_INDIRECT 8

/* Sparse byte memory with error ranges */
typedef struct abx_mem abx_mem;

abx_mem *abx_mem_create(void);
void abx_mem_free(abx_mem *mem);
void abx_mem_clear(abx_mem *mem);
void abx_mem_write(abx_mem *mem, uint64_t address, const uint8_t *data, uint64_t length);
void abx_mem_read(const abx_mem *mem, uint64_t address, uint8_t *data, uint64_t length);

/* Error ranges answer reads (ABX_ERROR_READ), writes (ABX_ERROR_WRITE) or both */
#define ABX_ERROR_READ 1
#define ABX_ERROR_WRITE 2

int abx_mem_add_error(abx_mem *mem, uint64_t address, uint64_t length, int response,
                      int directions);
void abx_mem_clear_errors(abx_mem *mem);
void abx_mem_set_beat(abx_mem *mem, uint32_t beat_bytes);
uint64_t abx_mem_fault(const abx_mem *mem, uint64_t address, uint64_t length, int direction,
                       int *response);
void abx_mem_port_init(abx_mem_port *port, abx_mem *mem);

/* Burst address of a failing beat of one contiguous access, split only at 4 KiB */
uint64_t abx_burst_address(uint64_t start, uint64_t beat_address, uint32_t beat_bytes);

/* Command block */
typedef struct abx_cmd {
    uint32_t m;
    uint32_t n;
    uint32_t k;
    uint32_t format;
    uint32_t lda;
    uint32_t ldb;
    uint32_t ldd;
    uint32_t budget;
    uint64_t a_address;
    uint64_t b_address;
    uint64_t bias_address;
    uint64_t scale_address;
    uint32_t clamp_low;
    uint32_t clamp_high;
} abx_cmd;

void abx_cmd_decode(const uint8_t raw[64], abx_cmd *cmd);
void abx_cmd_encode(const abx_cmd *cmd, uint8_t raw[64]);
uint32_t abx_cmd_input_format(const abx_cmd *cmd);
uint32_t abx_cmd_output_format(const abx_cmd *cmd);
uint32_t abx_cmd_activation(const abx_cmd *cmd);
uint32_t abx_output_size(uint32_t output_format);

/* Build parameters that change what the device accepts */
typedef struct abx_build {
    uint32_t input_formats;  /* bit f set when input format f is supported */
    uint32_t queues;
    uint32_t beat_bytes;
} abx_build;

void abx_build_server(abx_build *build);
void abx_build_edge(abx_build *build);
void abx_build_small(abx_build *build);

/* Detail byte of CMD_INVALID: the lowest-numbered check that failed */
#define ABX_INVALID_DIMENSION 1
#define ABX_INVALID_RESERVED 2
#define ABX_INVALID_FORMAT 3
#define ABX_INVALID_ACTIVATION 4
#define ABX_INVALID_OUTPUT 5
#define ABX_INVALID_LDA 6
#define ABX_INVALID_LDB 7
#define ABX_INVALID_LDD 8
#define ABX_INVALID_ODD 9

/* Field check of a decoded command block; returns a status code and the detail byte */
int abx_cmd_check(const abx_cmd *cmd, const abx_build *build, uint8_t *detail);

/* Operand layout */
uint64_t abx_scale_address_a(const abx_cmd *cmd);
uint64_t abx_scale_address_b(const abx_cmd *cmd);

/* Post-processing of one accumulated value (FP32 bits, or INT32 for integer inputs) */
uint32_t abx_post_value(const abx_cmd *cmd, uint32_t value, int is_integer, uint32_t scale,
                        uint32_t bias);

/*
 * Compute D for a valid command into d (M rows of N packed outputs). Returns
 * ABX_ST_OK, ABX_ST_READ_ERROR with the failing read in fault, or
 * ABX_MODEL_LIMIT when the operands do not fit the model's memory. Reads are
 * made in the order A, B, A scales, B scales, bias, scale vector.
 */
int abx_gemm(const abx_cmd *cmd, const abx_mem_port *mem, uint8_t *d, abx_fault *fault);

/* Queue registers and a per-queue ring model */
#define ABX_MAX_DBUFS 8
#define ABX_MAX_CHAIN 10
#define ABX_DESC_NEXT 0x1u
#define ABX_DESC_WRITE 0x2u
#define ABX_DESC_INDIRECT 0x4u
#define ABX_USED_NO_NOTIFY 0x1u

typedef struct abx_queue_regs {
    uint64_t desc_address;
    uint64_t avail_address;
    uint64_t used_address;
    uint32_t size;
} abx_queue_regs;

/*
 * One write the device makes for a job: length bytes of data from offset.
 * Unspecified ranges (D rows of a job that did not end OK) reuse the record
 * without data.
 */
typedef struct abx_write {
    uint64_t address;
    uint64_t length;
    uint64_t offset;
} abx_write;

/* Queue faults that put the queue into needs-reset, by error-log code */
#define ABX_RING_OK 0
#define ABX_RING_CORRUPT 0x20
#define ABX_RING_READ_ERROR 0x21
#define ABX_RING_WRITE_ERROR 0x22

typedef struct abx_job_result {
    uint16_t head;
    int ring_fault;
    uint64_t ring_fault_address;
    uint8_t code;
    uint8_t detail;
    abx_fault fault;
    int operand_reads;
    int cmd_valid;
    abx_cmd cmd;
    uint32_t dbuf_count;
    uint64_t dbuf_address[ABX_MAX_DBUFS];
    uint32_t dbuf_length[ABX_MAX_DBUFS];
    uint32_t dbuf_first_row[ABX_MAX_DBUFS];
    int status_valid;
    int status_write_failed;
    uint64_t status_address;
    uint64_t status_fault_address;
    uint8_t status[16];
    uint8_t status_known[16];
    uint32_t used_id;
    uint32_t used_len;
    uint32_t write_count;
    abx_write *writes;
    uint8_t *data;
    uint64_t data_length;
    uint32_t unspecified_count;
    abx_write *unspecified;
} abx_job_result;

void abx_job_result_init(abx_job_result *result);
void abx_job_result_free(abx_job_result *result);

/*
 * Walk the chain at head and compute the job. Returns the status code,
 * ABX_MODEL_LIMIT when the job is too large for the model, or -1 for a ring
 * fault, which is reported in result->ring_fault and returns no used element.
 */
int abx_job_run(const abx_build *build, const abx_queue_regs *regs, uint16_t head,
                const abx_mem_port *mem, abx_job_result *result);

/* Copy the job's D and status writes into a memory image */
void abx_job_apply(const abx_job_result *result, abx_mem *mem);

typedef struct abx_queue {
    abx_queue_regs regs;
    uint16_t last_avail;
    uint16_t used_idx;
    uint16_t avail_idx;
    int needs_reset;
    int fault;
    uint64_t fault_address;
} abx_queue;

/* Set up a queue as after a queue reset, with the given ring registers */
void abx_queue_init(abx_queue *queue, const abx_queue_regs *regs);

/*
 * Consume the next available entry, run its job, apply its D and status
 * writes, its used element and used.idx to mem. Returns 1 when a job was
 * returned, 0 when the ring holds no new entry, -1 once the queue needs a
 * reset, or ABX_MODEL_LIMIT.
 */
int abx_queue_step(abx_queue *queue, const abx_build *build, abx_mem *mem, abx_job_result *result);

#ifdef __cplusplus
}
#endif

#endif
