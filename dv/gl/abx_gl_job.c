/* Gate-level job image */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "abx_model.h"

/* Host memory window of the gate-level testbench */
#define MEM_BYTES 0x10000u

#define DESC_ADDRESS 0x1000u
#define AVAIL_ADDRESS 0x2000u
#define USED_ADDRESS 0x3000u
#define CMD_ADDRESS 0x4000u
#define A_ADDRESS 0x5000u
#define B_ADDRESS 0x6000u
#define BIAS_ADDRESS 0x7000u
#define SCALE_ADDRESS 0x7400u
#define D_ADDRESS 0x8000u
#define STATUS_ADDRESS 0x9000u
#define QUEUE_SIZE 4u

#define JOB_M 16u
#define JOB_N 16u
#define JOB_K 32u

static uint8_t image[MEM_BYTES];

static void store_le(uint32_t address, uint64_t value, unsigned bytes)
{
    for (unsigned i = 0; i < bytes; i++) {
        image[address + i] = (uint8_t)(value >> (8 * i));
    }
}

static void store_desc(unsigned index, uint32_t address, uint32_t length, uint16_t flags,
                       uint16_t next)
{
    uint32_t base = DESC_ADDRESS + 16u * index;
    store_le(base, address, 8);
    store_le(base + 8, length, 4);
    store_le(base + 12, flags, 2);
    store_le(base + 14, next, 2);
}

/* Fixed-seed generator, so the image is the same on every run */
static uint32_t seed = 2026u;
static uint32_t next_random(void)
{
    seed = seed * 1664525u + 1013904223u;
    return seed >> 8;
}

static int write_image(const char *path, const uint8_t *bytes)
{
    FILE *file = fopen(path, "w");
    if (file == NULL) {
        perror(path);
        return -1;
    }
    for (uint32_t i = 0; i < MEM_BYTES; i++) {
        fprintf(file, "%02x\n", bytes[i]);
    }
    return fclose(file);
}

int main(int argc, char **argv)
{
    abx_cmd cmd;
    abx_build build;
    abx_queue_regs regs;
    abx_queue queue;
    abx_job_result result;
    abx_mem *mem;
    uint8_t raw[64];
    uint8_t expect[MEM_BYTES];
    uint32_t scale_bits;
    FILE *checks;
    int step;

    if (argc != 4) {
        fprintf(stderr, "usage: %s IMAGE EXPECT CHECKS\n", argv[0]);
        return 2;
    }

    /* Fill the window, so bytes the job must not write are known */
    for (uint32_t i = 0; i < MEM_BYTES; i++) {
        image[i] = 0xA5;
    }

    /* Operands, bias and scale */
    for (uint32_t i = 0; i < JOB_M * JOB_K; i++) {
        image[A_ADDRESS + i] = (uint8_t)((int)(next_random() % 15u) - 7);
    }
    for (uint32_t i = 0; i < JOB_K * JOB_N; i++) {
        image[B_ADDRESS + i] = (uint8_t)((int)(next_random() % 15u) - 7);
    }
    for (uint32_t n = 0; n < JOB_N; n++) {
        /* bias -8 to 7 and scale 2^-3 or 2^-2 in FP32 */
        int32_t bias = (int32_t)(next_random() % 16u) - 8;
        store_le(BIAS_ADDRESS + 4u * n, abx_fp32_from_int32(bias), 4);
        scale_bits = (next_random() & 1u) ? 0x3E800000u : 0x3E000000u;
        store_le(SCALE_ADDRESS + 4u * n, scale_bits, 4);
    }

    /* Command block: INT8 in, INT8 out, scale and bias */
    memset(&cmd, 0, sizeof(cmd));
    cmd.m = JOB_M;
    cmd.n = JOB_N;
    cmd.k = JOB_K;
    cmd.format = (ABX_IN_INT8 << ABX_FMT_IN_SHIFT) | (ABX_OUT_INT8 << ABX_FMT_OUT_SHIFT) |
                 ABX_FMT_BIAS | ABX_FMT_SCALE;
    cmd.lda = JOB_K;
    cmd.ldb = JOB_N;
    cmd.ldd = JOB_N;
    cmd.a_address = A_ADDRESS;
    cmd.b_address = B_ADDRESS;
    cmd.bias_address = BIAS_ADDRESS;
    cmd.scale_address = SCALE_ADDRESS;
    abx_cmd_encode(&cmd, raw);
    memcpy(&image[CMD_ADDRESS], raw, sizeof(raw));

    /* Chain of command, one D buffer and status */
    store_desc(0, CMD_ADDRESS, 64, ABX_DESC_NEXT, 1);
    store_desc(1, D_ADDRESS, JOB_M * JOB_N, ABX_DESC_WRITE | ABX_DESC_NEXT, 2);
    store_desc(2, STATUS_ADDRESS, 16, ABX_DESC_WRITE, 0);

    /* Rings: one available entry, used ring cleared */
    store_le(AVAIL_ADDRESS, 0, 2);
    store_le(AVAIL_ADDRESS + 2, 1, 2);
    store_le(AVAIL_ADDRESS + 4, 0, 2);
    store_le(USED_ADDRESS, 0, 2);
    store_le(USED_ADDRESS + 2, 0, 2);
    memset(&image[USED_ADDRESS + 4], 0, 8u * QUEUE_SIZE);

    /* Run the job in the reference model */
    mem = abx_mem_create();
    /* The gate-level build has the edge build's formats and line width */
    abx_build_edge(&build);
    abx_mem_set_beat(mem, build.beat_bytes);
    abx_mem_write(mem, 0, image, MEM_BYTES);
    regs.desc_address = DESC_ADDRESS;
    regs.avail_address = AVAIL_ADDRESS;
    regs.used_address = USED_ADDRESS;
    regs.size = QUEUE_SIZE;
    abx_queue_init(&queue, &regs);
    abx_job_result_init(&result);
    step = abx_queue_step(&queue, &build, mem, &result);
    if (step != 1 || result.code != ABX_ST_OK) {
        fprintf(stderr, "model: step %d, status 0x%02x\n", step, result.code);
        return 1;
    }
    abx_mem_read(mem, 0, expect, MEM_BYTES);
    printf("model: job 0 status 0x%02x, used id %u len %u\n", result.code, result.used_id,
           result.used_len);

    /* Bytes the testbench compares: D buffer, status, used element and used.idx */
    checks = fopen(argv[3], "w");
    if (checks == NULL) {
        perror(argv[3]);
        return 1;
    }
    for (uint32_t i = 0; i < JOB_M * JOB_N; i++) {
        fprintf(checks, "%04x %02x\n", D_ADDRESS + i, expect[D_ADDRESS + i]);
    }
    /* Cycles used (status bytes 4 to 7) is checked by the testbench against its own span */
    for (uint32_t i = 0; i < 16u; i++) {
        if (i < 4u || i >= 8u) {
            fprintf(checks, "%04x %02x\n", STATUS_ADDRESS + i, expect[STATUS_ADDRESS + i]);
        }
    }
    for (uint32_t i = 0; i < 8u; i++) {
        fprintf(checks, "%04x %02x\n", USED_ADDRESS + 4u + i, expect[USED_ADDRESS + 4u + i]);
    }
    for (uint32_t i = 0; i < 2u; i++) {
        fprintf(checks, "%04x %02x\n", USED_ADDRESS + 2u + i, expect[USED_ADDRESS + 2u + i]);
    }
    fclose(checks);

    abx_job_result_free(&result);
    abx_mem_free(mem);
    if (write_image(argv[1], image) != 0 || write_image(argv[2], expect) != 0) {
        return 1;
    }
    return 0;
}
