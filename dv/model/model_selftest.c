/* Reference model self test */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "abx_model.h"

static int passed;
static int failed;

static void check_equal(const char *name, unsigned long long got, unsigned long long expected)
{
    if (got == expected) {
        passed++;
    } else {
        failed++;
        printf("FAIL %s: got 0x%llx expected 0x%llx\n", name, got, expected);
    }
}

#define CHECK_EQ(name, got, expected)                                                        \
    check_equal(name, (unsigned long long)(got), (unsigned long long)(expected))

static uint32_t float_bits(float value)
{
    uint32_t bits;
    memcpy(&bits, &value, 4);
    return bits;
}

static float bits_float(uint32_t bits)
{
    float value;
    memcpy(&value, &bits, 4);
    return value;
}

/* Decode of the eight-bit and four-bit element codes */
static void test_decode(void)
{
    printf("element decode\n");

    /* E4M3 0x7E: exponent 15, mantissa 6, (1 + 6/8) x 2^(15-7) = 448 */
    CHECK_EQ("e4m3 0x7e", abx_e4m3_to_fp32(0x7E), float_bits(448.0f));
    /* E4M3 0x08: exponent 1, mantissa 0, 2^(1-7) = 2^-6 */
    CHECK_EQ("e4m3 0x08", abx_e4m3_to_fp32(0x08), 0x3C800000u);
    /* E4M3 0x01: subnormal, 1/8 x 2^-6 = 2^-9 */
    CHECK_EQ("e4m3 0x01", abx_e4m3_to_fp32(0x01), 0x3B000000u);
    /* E4M3 0x07: largest subnormal, 7/8 x 2^-6 = 7 x 2^-9 */
    CHECK_EQ("e4m3 0x07", abx_e4m3_to_fp32(0x07), float_bits(7.0f / 512.0f));
    /* E4M3 0x38: exponent 7 = bias, 1.0 */
    CHECK_EQ("e4m3 0x38", abx_e4m3_to_fp32(0x38), 0x3F800000u);
    /* E4M3 0xC0: sign, exponent 8, -2.0 */
    CHECK_EQ("e4m3 0xc0", abx_e4m3_to_fp32(0xC0), 0xC0000000u);
    /* E4M3 0x80: negative zero */
    CHECK_EQ("e4m3 0x80", abx_e4m3_to_fp32(0x80), 0x80000000u);
    /* E4M3 S.1111.111 is NaN, both signs */
    CHECK_EQ("e4m3 0x7f", abx_e4m3_to_fp32(0x7F), ABX_FP32_NAN);
    CHECK_EQ("e4m3 0xff", abx_e4m3_to_fp32(0xFF), ABX_FP32_NAN);
    /* E4M3 0x78: exponent 15, mantissa 0, 256 is a number, not infinity */
    CHECK_EQ("e4m3 0x78", abx_e4m3_to_fp32(0x78), float_bits(256.0f));

    /* E2M1 codes 0..7: 0, 0.5, 1, 1.5, 2, 3, 4, 6 */
    CHECK_EQ("e2m1 0x1", abx_e2m1_to_fp32(0x1), float_bits(0.5f));
    CHECK_EQ("e2m1 0x3", abx_e2m1_to_fp32(0x3), float_bits(1.5f));
    CHECK_EQ("e2m1 0x5", abx_e2m1_to_fp32(0x5), float_bits(3.0f));
    CHECK_EQ("e2m1 0x7", abx_e2m1_to_fp32(0x7), float_bits(6.0f));
    /* E2M1 0x9: sign with 0.5 */
    CHECK_EQ("e2m1 0x9", abx_e2m1_to_fp32(0x9), float_bits(-0.5f));
    CHECK_EQ("e2m1 0xf", abx_e2m1_to_fp32(0xF), float_bits(-6.0f));

    /* E8M0 127 = 2^0, 254 = 2^127, 0 = 2^-127 = 2^22 x 2^-149 (subnormal) */
    CHECK_EQ("e8m0 127", abx_e8m0_to_fp32(127), 0x3F800000u);
    CHECK_EQ("e8m0 254", abx_e8m0_to_fp32(254), 0x7F000000u);
    CHECK_EQ("e8m0 0", abx_e8m0_to_fp32(0), 0x00400000u);
    CHECK_EQ("e8m0 255", abx_e8m0_to_fp32(255), ABX_FP32_NAN);

    /* INT4 nibbles are two's complement */
    CHECK_EQ("int4 0x7", (uint32_t)abx_int4_value(0x7), 7u);
    CHECK_EQ("int4 0x8", (uint32_t)abx_int4_value(0x8), (uint32_t)-8);
    CHECK_EQ("int4 0xf", (uint32_t)abx_int4_value(0xF), (uint32_t)-1);
}

/* FP32 arithmetic and conversions with round to nearest even */
static void test_fp32(void)
{
    printf("fp32 arithmetic\n");

    /* 1 + 2^-24 is halfway between 1 and 1 + 2^-23, ties to the even 1.0 */
    CHECK_EQ("add tie even", abx_fp32_add(0x3F800000u, 0x33800000u), 0x3F800000u);
    /* (1 + 2^-23) + 2^-24 ties between odd 1 + 2^-23 and even 1 + 2^-22 */
    CHECK_EQ("add tie up", abx_fp32_add(0x3F800001u, 0x33800000u), 0x3F800002u);
    /* 1 + 2^-24 + 2^-47 is above the tie, rounds up */
    CHECK_EQ("add sticky", abx_fp32_add(0x3F800000u, 0x33800001u), 0x3F800001u);
    /* 2^-126 - 2^-149 is the largest subnormal, exact */
    CHECK_EQ("add subnormal", abx_fp32_add(0x00800000u, 0x80000001u), 0x007FFFFFu);
    /* x + (-x) is +0 */
    CHECK_EQ("add cancel", abx_fp32_add(0x00000001u, 0x80000001u), 0x00000000u);
    /* (-0) + (-0) = -0, (+0) + (-0) = +0 */
    CHECK_EQ("add -0 -0", abx_fp32_add(0x80000000u, 0x80000000u), 0x80000000u);
    CHECK_EQ("add +0 -0", abx_fp32_add(0x00000000u, 0x80000000u), 0x00000000u);
    /* largest finite doubled overflows to infinity */
    CHECK_EQ("add overflow", abx_fp32_add(0x7F7FFFFFu, 0x7F7FFFFFu), 0x7F800000u);
    /* inf - inf and any NaN give the canonical NaN */
    CHECK_EQ("add inf-inf", abx_fp32_add(0x7F800000u, 0xFF800000u), ABX_FP32_NAN);
    CHECK_EQ("add snan", abx_fp32_add(0x7F800001u, 0x3F800000u), ABX_FP32_NAN);

    /* 2^-75 x 2^-75 = 2^-150, half the smallest subnormal, ties to 0 */
    CHECK_EQ("mul tie zero", abx_fp32_mul(0x1A000000u, 0x1A000000u), 0x00000000u);
    /* 1.5 x 2^-75 x 2^-75 = 0.75 x 2^-149, rounds to 2^-149 */
    CHECK_EQ("mul subnormal", abx_fp32_mul(0x1A400000u, 0x1A000000u), 0x00000001u);
    /* 3 x (1/3 as FP32 0x3EAAAAAB) = 1 + 2^-25 exactly before rounding, gives 1.0 */
    CHECK_EQ("mul third", abx_fp32_mul(0x40400000u, 0x3EAAAAABu), 0x3F800000u);
    CHECK_EQ("mul 0 x inf", abx_fp32_mul(0x00000000u, 0x7F800000u), ABX_FP32_NAN);
    CHECK_EQ("mul -0", abx_fp32_mul(0x80000000u, 0x3F800000u), 0x80000000u);

    /* 2^24 + 1 ties between 2^24 and 2^24 + 2, even is 2^24 */
    CHECK_EQ("int 2^24+1", abx_fp32_from_int32(16777217), 0x4B800000u);
    /* 2^24 + 3 ties between 2^24 + 2 (odd significand) and 2^24 + 4 */
    CHECK_EQ("int 2^24+3", abx_fp32_from_int32(16777219), 0x4B800002u);
    CHECK_EQ("int min", abx_fp32_from_int32((int32_t)0x80000000u), 0xCF000000u);
    CHECK_EQ("int -1", abx_fp32_from_int32(-1), 0xBF800000u);

    /* fixed point 1 x 2^-149 is the smallest subnormal, 1 x 2^-150 ties to 0 */
    CHECK_EQ("fixed 2^-149", abx_fp32_from_fixed(1, -149), 0x00000001u);
    CHECK_EQ("fixed 2^-150", abx_fp32_from_fixed(1, -150), 0x00000000u);
    /* 3 x 2^-151 = 0.75 x 2^-149, rounds up */
    CHECK_EQ("fixed 3x2^-151", abx_fp32_from_fixed(3, -151), 0x00000001u);
    /* 2^25 - 1 needs 25 bits, rounds up to 2^25 */
    CHECK_EQ("fixed 2^25-1", abx_fp32_from_fixed(0x1FFFFFF, 0), 0x4C000000u);
    /* -(2^-18) */
    CHECK_EQ("fixed -2^-18", abx_fp32_from_fixed(-1, -18), 0xB6800000u);
    /* 2^128 overflows to infinity */
    CHECK_EQ("fixed 2^128", abx_fp32_from_fixed(1, 128), 0x7F800000u);
}

/* FP32 to E4M3 and INT8 with saturation */
static void test_narrow(void)
{
    printf("narrowing conversions\n");

    CHECK_EQ("e4m3 448", abx_fp32_to_e4m3(float_bits(448.0f)), 0x7E);
    /* 464 ties between 448 (mantissa 110, even) and 480 (not finite), stays 448 */
    CHECK_EQ("e4m3 464", abx_fp32_to_e4m3(float_bits(464.0f)), 0x7E);
    /* 470 rounds toward 480, which saturates */
    CHECK_EQ("e4m3 470", abx_fp32_to_e4m3(float_bits(470.0f)), 0x7E);
    CHECK_EQ("e4m3 -1e6", abx_fp32_to_e4m3(float_bits(-1.0e6f)), 0xFE);
    CHECK_EQ("e4m3 inf", abx_fp32_to_e4m3(0x7F800000u), 0x7E);
    CHECK_EQ("e4m3 -inf", abx_fp32_to_e4m3(0xFF800000u), 0xFE);
    CHECK_EQ("e4m3 nan", abx_fp32_to_e4m3(ABX_FP32_NAN), 0x7F);
    CHECK_EQ("e4m3 -nan", abx_fp32_to_e4m3(0xFFC00000u), 0x7F);
    /* 2^-10 is half the smallest subnormal, ties to zero */
    CHECK_EQ("e4m3 2^-10", abx_fp32_to_e4m3(float_bits(1.0f / 1024.0f)), 0x00);
    /* 1.5 x 2^-10 = 0.75 x 2^-9 rounds up to 2^-9 */
    CHECK_EQ("e4m3 1.5x2^-10", abx_fp32_to_e4m3(float_bits(1.5f / 1024.0f)), 0x01);
    /* 7.5 x 2^-9 ties between odd 0x07 and even 0x08 = 2^-6 */
    CHECK_EQ("e4m3 7.5x2^-9", abx_fp32_to_e4m3(float_bits(7.5f / 512.0f)), 0x08);
    /* 1.0625 ties between 1.0 (0x38) and 1.125 (0x39), even is 0x38 */
    CHECK_EQ("e4m3 1.0625", abx_fp32_to_e4m3(float_bits(1.0625f)), 0x38);
    /* 1.1875 ties between 1.125 (0x39) and 1.25 (0x3A), even is 0x3A */
    CHECK_EQ("e4m3 1.1875", abx_fp32_to_e4m3(float_bits(1.1875f)), 0x3A);
    CHECK_EQ("e4m3 -0", abx_fp32_to_e4m3(0x80000000u), 0x80);

    /* INT8 ties go to even, then saturate */
    CHECK_EQ("int8 2.5", (uint8_t)abx_fp32_to_int8(float_bits(2.5f)), 2);
    CHECK_EQ("int8 3.5", (uint8_t)abx_fp32_to_int8(float_bits(3.5f)), 4);
    CHECK_EQ("int8 -2.5", (uint8_t)abx_fp32_to_int8(float_bits(-2.5f)), (uint8_t)-2);
    /* 127.5 ties to 128, which saturates to 127 */
    CHECK_EQ("int8 127.5", (uint8_t)abx_fp32_to_int8(float_bits(127.5f)), 127);
    /* -128.5 ties to -128 */
    CHECK_EQ("int8 -128.5", (uint8_t)abx_fp32_to_int8(float_bits(-128.5f)), 0x80);
    CHECK_EQ("int8 -129", (uint8_t)abx_fp32_to_int8(float_bits(-129.0f)), 0x80);
    CHECK_EQ("int8 300", (uint8_t)abx_fp32_to_int8(float_bits(300.0f)), 127);
    CHECK_EQ("int8 nan", (uint8_t)abx_fp32_to_int8(ABX_FP32_NAN), 0);
    CHECK_EQ("int8 inf", (uint8_t)abx_fp32_to_int8(0x7F800000u), 127);
    CHECK_EQ("int8 -inf", (uint8_t)abx_fp32_to_int8(0xFF800000u), 0x80);
    CHECK_EQ("int8 0.4999", (uint8_t)abx_fp32_to_int8(float_bits(0.4999f)), 0);
    CHECK_EQ("int8 -0.5", (uint8_t)abx_fp32_to_int8(float_bits(-0.5f)), 0);
    CHECK_EQ("int8 tiny", (uint8_t)abx_fp32_to_int8(0x00000001u), 0);
}

/* Cross-check the integer FP32 core against the host FPU in its default mode */
static void test_host_fpu(void)
{
    uint64_t state = 0x243F6A8885A308D3ull;
    long mismatches = 0;
    long count = 0;
    long i;

    printf("host FPU cross-check\n");
    for (i = 0; i < 2000000; i++) {
        uint32_t a, b, expected;
        int32_t integer;

        /* draw operands, a third of them close together to force cancellation */
        state ^= state << 13;
        state ^= state >> 7;
        state ^= state << 17;
        a = (uint32_t)state;
        b = (uint32_t)(state >> 32);
        if (i % 3 == 0) {
            b = (a ^ 0x80000000u) + (uint32_t)(state % 7) - 3u;
        }
        if (i % 5 == 0) {
            a &= 0x807FFFFFu;
        }

        expected = float_bits(bits_float(a) + bits_float(b));
        if (isnan(bits_float(expected))) {
            expected = ABX_FP32_NAN;
        }
        mismatches += abx_fp32_add(a, b) != expected;
        expected = float_bits(bits_float(a) * bits_float(b));
        if (isnan(bits_float(expected))) {
            expected = ABX_FP32_NAN;
        }
        mismatches += abx_fp32_mul(a, b) != expected;
        integer = (int32_t)a >> (b % 32);
        mismatches += abx_fp32_from_int32(integer) != float_bits((float)integer);
        count += 3;
    }
    printf("  %ld operations, %ld mismatches\n", count, mismatches);
    CHECK_EQ("host FPU mismatches", mismatches, 0);
}

/* Host memory layout of the job tests */
#define DESC_TABLE 0x10000u
#define AVAIL_RING 0x20000u
#define USED_RING 0x30000u
#define COMMAND 0x40000u
#define OPERAND_A 0x50000u
#define OPERAND_B 0x60000u
#define D_BUFFER 0x70000u
#define STATUS 0x80000u
#define TABLE 0x90000u

static abx_mem *mem;
static abx_mem_port port;
static abx_build build;
static abx_queue_regs regs;
static abx_job_result result;

static void put(uint64_t address, uint64_t value, int bytes)
{
    uint8_t raw[8];
    int i;
    for (i = 0; i < bytes; i++) {
        raw[i] = (uint8_t)(value >> (8 * i));
    }
    abx_mem_write(mem, address, raw, (uint64_t)bytes);
}

static uint64_t get(uint64_t address, int bytes)
{
    uint8_t raw[8];
    uint64_t value = 0;
    int i;
    abx_mem_read(mem, address, raw, (uint64_t)bytes);
    for (i = bytes - 1; i >= 0; i--) {
        value = (value << 8) | raw[i];
    }
    return value;
}

static void put_desc(uint64_t table, uint32_t index, uint64_t address, uint32_t length,
                     uint16_t flags, uint16_t next)
{
    uint64_t entry = table + 16u * index;
    put(entry, address, 8);
    put(entry + 8, length, 4);
    put(entry + 12, flags, 2);
    put(entry + 14, next, 2);
}

/* Command block written byte by byte from the field table */
static void put_command(uint64_t address, uint16_t m, uint16_t n, uint16_t k, uint16_t format,
                        uint32_t lda, uint32_t ldb, uint32_t ldd)
{
    uint8_t zero[64];
    memset(zero, 0, sizeof(zero));
    abx_mem_write(mem, address, zero, 64);
    put(address + 0, m, 2);
    put(address + 2, n, 2);
    put(address + 4, k, 2);
    put(address + 6, format, 2);
    put(address + 8, lda, 4);
    put(address + 12, ldb, 4);
    put(address + 16, ldd, 4);
    put(address + 24, OPERAND_A, 8);
    put(address + 32, OPERAND_B, 8);
}

/* INT8 job 2x2x3 with INT32 output: A = [1 2 3; 4 5 6], B = [7 8; 9 10; 11 12] */
static void put_small_job(void)
{
    static const uint8_t a[6] = {1, 2, 3, 4, 5, 6};
    static const uint8_t b[6] = {7, 8, 9, 10, 11, 12};
    abx_mem_write(mem, OPERAND_A, a, 6);
    abx_mem_write(mem, OPERAND_B, b, 6);
    put_command(COMMAND, 2, 2, 3, 0, 3, 2, 2);
    put_desc(DESC_TABLE, 0, COMMAND, 64, ABX_DESC_NEXT, 1);
    put_desc(DESC_TABLE, 1, D_BUFFER, 16, ABX_DESC_NEXT | ABX_DESC_WRITE, 2);
    put_desc(DESC_TABLE, 2, STATUS, 16, ABX_DESC_WRITE, 0);
}

static void fresh_memory(uint32_t size)
{
    abx_mem_clear(mem);
    abx_build_server(&build);
    abx_mem_set_beat(mem, build.beat_bytes);
    abx_mem_port_init(&port, mem);
    regs.desc_address = DESC_TABLE;
    regs.avail_address = AVAIL_RING;
    regs.used_address = USED_RING;
    regs.size = size;
}

static int run(uint16_t head)
{
    return abx_job_run(&build, &regs, head, &port, &result);
}

/* Check code, detail, used len and whether a status block is written */
static void expect_job(const char *name, uint8_t code, uint8_t detail, uint32_t used_len)
{
    char label[96];
    snprintf(label, sizeof(label), "%s code", name);
    CHECK_EQ(label, result.code, code);
    snprintf(label, sizeof(label), "%s detail", name);
    CHECK_EQ(label, result.detail, detail);
    snprintf(label, sizeof(label), "%s used len", name);
    CHECK_EQ(label, result.used_len, used_len);
    snprintf(label, sizeof(label), "%s status write", name);
    CHECK_EQ(label, result.status_valid && !result.status_write_failed, used_len != 0);
}

/* Faulting address field of the expected status block */
static uint64_t get_status_address(void)
{
    uint64_t value = 0;
    int i;
    for (i = 15; i >= 8; i--) {
        value = (value << 8) | result.status[i];
    }
    return value;
}

/* First four D bytes as an FP32 pattern */
static uint32_t get_d32(void)
{
    return result.write_count > 0 ? (uint32_t)(result.data[0] | result.data[1] << 8 |
                                               result.data[2] << 16 |
                                               (uint32_t)result.data[3] << 24)
                                  : 0xDEADBEEFu;
}

static void test_job_ok(void)
{
    uint32_t i;
    uint64_t d_address = 0;

    printf("job: valid chains\n");
    fresh_memory(8);
    put_small_job();

    /* D = [58 64; 139 154] as INT32, used len 2 x 2 x 4 + 16 = 32 */
    run(0);
    expect_job("int8 2x2x3", ABX_ST_OK, 0, 32);
    CHECK_EQ("int8 2x2x3 used id", result.used_id, 0);
    CHECK_EQ("int8 2x2x3 writes", result.write_count, 3);
    abx_job_apply(&result, mem);
    CHECK_EQ("D[0][0]", get(D_BUFFER + 0, 4), 58);
    CHECK_EQ("D[0][1]", get(D_BUFFER + 4, 4), 64);
    CHECK_EQ("D[1][0]", get(D_BUFFER + 8, 4), 139);
    CHECK_EQ("D[1][1]", get(D_BUFFER + 12, 4), 154);
    CHECK_EQ("status code byte", get(STATUS, 1), 0);
    CHECK_EQ("status cycles unknown", result.status_known[4], 0);

    /*
     * Three rows over two D descriptors with ldd 4: W = 8, R = 16, so a
     * 24-byte descriptor holds 1 + (24 - 8) / 16 = 2 rows and row 2 starts
     * the second descriptor.
     */
    fresh_memory(8);
    put_small_job();
    put(OPERAND_A + 6, 0x0201FF, 3);
    put_command(COMMAND, 3, 2, 3, 0, 3, 2, 4);
    put_desc(DESC_TABLE, 1, D_BUFFER, 24, ABX_DESC_NEXT | ABX_DESC_WRITE, 5);
    put_desc(DESC_TABLE, 5, D_BUFFER + 0x100, 8, ABX_DESC_NEXT | ABX_DESC_WRITE, 2);
    run(0);
    expect_job("two D descriptors", ABX_ST_OK, 0, 3 * 2 * 4 + 16);
    CHECK_EQ("row 1 address", result.writes[1].address, D_BUFFER + 16);
    CHECK_EQ("row 2 address", result.writes[2].address, D_BUFFER + 0x100);
    /* row 2 of A is (-1, 1, 2): -7 + 9 + 22 = 24, -8 + 10 + 24 = 26 */
    abx_job_apply(&result, mem);
    CHECK_EQ("D[2][0]", get(D_BUFFER + 0x100, 4), 24);
    CHECK_EQ("D[2][1]", get(D_BUFFER + 0x104, 4), 26);

    /* indirect head whose table entries chain 0 -> 2 -> 1 */
    fresh_memory(8);
    put_small_job();
    put_desc(DESC_TABLE, 3, TABLE, 48, ABX_DESC_INDIRECT | ABX_DESC_WRITE, 0);
    put_desc(TABLE, 0, COMMAND, 64, ABX_DESC_NEXT, 2);
    put_desc(TABLE, 2, D_BUFFER + 0x200, 16, ABX_DESC_NEXT | ABX_DESC_WRITE, 1);
    put_desc(TABLE, 1, STATUS + 0x40, 16, ABX_DESC_WRITE, 0);
    run(3);
    expect_job("indirect", ABX_ST_OK, 0, 32);
    CHECK_EQ("indirect used id", result.used_id, 3);
    CHECK_EQ("indirect D address", result.writes[0].address, D_BUFFER + 0x200);
    CHECK_EQ("indirect status address", result.status_address, STATUS + 0x40);

    /* ten descriptors is the longest chain: command, eight D, status */
    fresh_memory(16);
    put_small_job();
    put_command(COMMAND, 2, 2, 3, 0, 3, 2, 2);
    put_desc(DESC_TABLE, 1, D_BUFFER, 8, ABX_DESC_NEXT | ABX_DESC_WRITE, 3);
    for (i = 3; i < 10; i++) {
        put_desc(DESC_TABLE, i, D_BUFFER + 0x40 * i, 8, ABX_DESC_NEXT | ABX_DESC_WRITE,
                 (uint16_t)(i + 1));
    }
    put_desc(DESC_TABLE, 10, STATUS, 16, ABX_DESC_WRITE, 0);
    run(0);
    expect_job("ten descriptors", ABX_ST_OK, 0, 32);
    for (i = 0; i < result.write_count; i++) {
        if (result.writes[i].address == D_BUFFER + 0xC0) {
            d_address = result.writes[i].address;
        }
    }
    CHECK_EQ("row 1 in third D descriptor", d_address, D_BUFFER + 0xC0);
}

/* Decode and encode against the byte table of put_command */
static void test_command_codec(void)
{
    uint8_t raw[64], again[64];
    abx_cmd cmd;

    printf("command block codec\n");
    fresh_memory(8);
    put_command(COMMAND, 300, 5, 70000 & 0xFFFF, 0x0733, 0x12345678, 6, 65536);
    put(COMMAND + 20, 0xCAFE, 4);
    put(COMMAND + 56, 0xC2C80000u, 4);
    abx_mem_read(mem, COMMAND, raw, 64);
    abx_cmd_decode(raw, &cmd);
    CHECK_EQ("decode M", cmd.m, 300);
    CHECK_EQ("decode K", cmd.k, 70000 & 0xFFFF);
    CHECK_EQ("decode format", cmd.format, 0x0733);
    CHECK_EQ("decode lda", cmd.lda, 0x12345678);
    CHECK_EQ("decode ldd", cmd.ldd, 65536);
    CHECK_EQ("decode budget", cmd.budget, 0xCAFE);
    CHECK_EQ("decode B address", cmd.b_address, OPERAND_B);
    CHECK_EQ("decode clamp low", cmd.clamp_low, 0xC2C80000u);
    CHECK_EQ("decode input format", abx_cmd_input_format(&cmd), ABX_IN_MXFP4);
    CHECK_EQ("decode output format", abx_cmd_output_format(&cmd), ABX_OUT_FP32);
    CHECK_EQ("decode activation", abx_cmd_activation(&cmd), ABX_ACT_NONE);
    abx_cmd_encode(&cmd, again);
    CHECK_EQ("encode round trip", memcmp(raw, again, 64), 0);
}

static void test_job_malformed(void)
{
    printf("job: malformed chains\n");

    /* head 8 of a queue of 8 */
    fresh_memory(8);
    put_small_job();
    run(8);
    expect_job("head out of range", ABX_ST_CHAIN_INDEX, 0, 0);
    CHECK_EQ("head out of range writes", result.write_count, 0);

    /* next index 9 of a queue of 8 */
    put_desc(DESC_TABLE, 1, D_BUFFER, 16, ABX_DESC_NEXT | ABX_DESC_WRITE, 9);
    run(0);
    expect_job("next out of range", ABX_ST_CHAIN_INDEX, 0, 0);

    /* WRITE on the command descriptor */
    fresh_memory(8);
    put_small_job();
    put_desc(DESC_TABLE, 0, COMMAND, 64, ABX_DESC_NEXT | ABX_DESC_WRITE, 1);
    run(0);
    expect_job("writable command", ABX_ST_CHAIN_DIRECTION, 0, 0);

    /* readable D descriptor */
    fresh_memory(8);
    put_small_job();
    put_desc(DESC_TABLE, 1, D_BUFFER, 16, ABX_DESC_NEXT, 2);
    run(0);
    expect_job("readable D", ABX_ST_CHAIN_DIRECTION, 0, 0);

    /* a NEXT loop stops at L = min(10, S) */
    fresh_memory(16);
    put_small_job();
    put_desc(DESC_TABLE, 1, D_BUFFER, 16, ABX_DESC_NEXT | ABX_DESC_WRITE, 1);
    run(0);
    expect_job("NEXT loop", ABX_ST_CHAIN_LENGTH, 0, 0);

    /* queue of 2: NEXT at position 2 = L */
    fresh_memory(2);
    put_small_job();
    put_desc(DESC_TABLE, 1, D_BUFFER, 16, ABX_DESC_NEXT | ABX_DESC_WRITE, 0);
    run(0);
    expect_job("longer than queue", ABX_ST_CHAIN_LENGTH, 0, 0);

    /* indirect head with NEXT, with a length of 24, nested, and not at the head */
    fresh_memory(8);
    put_small_job();
    put_desc(DESC_TABLE, 3, TABLE, 48, ABX_DESC_INDIRECT | ABX_DESC_NEXT, 0);
    run(3);
    expect_job("indirect with NEXT", ABX_ST_CHAIN_INDIRECT, 0, 0);
    put_desc(DESC_TABLE, 3, TABLE, 24, ABX_DESC_INDIRECT, 0);
    run(3);
    expect_job("indirect length 24", ABX_ST_CHAIN_INDIRECT, 0, 0);
    put_desc(DESC_TABLE, 3, TABLE, 48, ABX_DESC_INDIRECT, 0);
    put_desc(TABLE, 0, TABLE, 48, ABX_DESC_INDIRECT, 0);
    run(3);
    expect_job("nested indirect", ABX_ST_CHAIN_INDIRECT, 0, 0);
    put_desc(DESC_TABLE, 1, TABLE, 16, ABX_DESC_NEXT | ABX_DESC_WRITE | ABX_DESC_INDIRECT, 2);
    run(0);
    expect_job("indirect at position 2", ABX_ST_CHAIN_INDIRECT, 0, 0);

    /* table of 3 entries, entry 0 names entry 3 */
    fresh_memory(8);
    put_small_job();
    put_desc(DESC_TABLE, 3, TABLE, 48, ABX_DESC_INDIRECT, 0);
    put_desc(TABLE, 0, COMMAND, 64, ABX_DESC_NEXT, 3);
    run(3);
    expect_job("table index out of range", ABX_ST_CHAIN_INDEX, 0, 0);

    /* command alone */
    fresh_memory(8);
    put_small_job();
    put_desc(DESC_TABLE, 0, COMMAND, 64, 0, 0);
    run(0);
    expect_job("command alone", ABX_ST_CHAIN_SHORT, 0, 0);

    /* command of 32 bytes with a good status buffer gets a status */
    fresh_memory(8);
    put_small_job();
    put_desc(DESC_TABLE, 0, COMMAND, 32, ABX_DESC_NEXT, 1);
    run(0);
    expect_job("short command", ABX_ST_CHAIN_SHORT, 0, 16);
    CHECK_EQ("short command cycles known", result.status_known[4], 1);

    /* status buffer of 15 bytes */
    fresh_memory(8);
    put_small_job();
    put_desc(DESC_TABLE, 2, STATUS, 15, ABX_DESC_WRITE, 0);
    run(0);
    expect_job("short status", ABX_ST_CHAIN_SHORT, 0, 0);

    /* command at 0x40020 */
    fresh_memory(8);
    put_small_job();
    put_command(COMMAND + 0x20, 2, 2, 3, 0, 3, 2, 2);
    put_desc(DESC_TABLE, 0, COMMAND + 0x20, 64, ABX_DESC_NEXT, 1);
    run(0);
    expect_job("misaligned command", ABX_ST_CMD_ALIGN, 0, 16);
    CHECK_EQ("misaligned command address", get_status_address(), COMMAND + 0x20);

    /* command and status only */
    fresh_memory(8);
    put_small_job();
    put_desc(DESC_TABLE, 0, COMMAND, 64, ABX_DESC_NEXT, 2);
    run(0);
    expect_job("no D descriptor", ABX_ST_CHAIN_DBUF, 0, 16);

    /* D descriptor of 15 bytes holds no row of W = 16 */
    fresh_memory(8);
    put_small_job();
    put_command(COMMAND, 2, 4, 3, 0, 3, 4, 4);
    put_desc(DESC_TABLE, 1, D_BUFFER, 15, ABX_DESC_NEXT | ABX_DESC_WRITE, 2);
    run(0);
    expect_job("D holds no row", ABX_ST_CHAIN_DBUF, 0, 16);

    /* W = 16, R = 32: 47 bytes hold 1 + 31 / 32 = 1 row of the 2 needed */
    put_command(COMMAND, 2, 4, 3, 0, 3, 4, 8);
    put_desc(DESC_TABLE, 1, D_BUFFER, 47, ABX_DESC_NEXT | ABX_DESC_WRITE, 2);
    run(0);
    expect_job("D one row short", ABX_ST_CHAIN_DBUF, 0, 16);
    put_desc(DESC_TABLE, 1, D_BUFFER, 48, ABX_DESC_NEXT | ABX_DESC_WRITE, 2);
    run(0);
    CHECK_EQ("D exactly two rows", result.code, ABX_ST_OK);
}

static void test_job_validity(void)
{
    static const struct {
        const char *name;
        uint16_t m;
        uint16_t format;
        uint32_t lda;
        uint32_t ldb;
        uint32_t ldd;
        uint8_t detail;
    } cases[] = {
        {"M zero", 0, 0x0000, 3, 2, 2, 1},
        {"reserved bit 11", 2, 0x0800, 3, 2, 2, 2},
        {"activation 3", 2, 0x00C0, 3, 2, 2, 4},
        {"INT32 from E4M3", 2, 0x0002, 3, 2, 2, 5},
        {"INT32 with ReLU", 2, 0x0040, 3, 2, 2, 5},
        {"INT32 with bias", 2, 0x0100, 3, 2, 2, 5},
        {"lda below K", 2, 0x0000, 2, 2, 2, 6},
        {"lda below M transposed", 2, 0x0004, 1, 2, 2, 6},
        {"ldb below N", 2, 0x0000, 3, 1, 2, 7},
        {"ldb below K transposed", 2, 0x0008, 3, 2, 2, 7},
        {"ldd below N", 2, 0x0000, 3, 2, 1, 8},
        {"odd lda in INT4", 2, 0x0001, 3, 2, 2, 9},
        {"odd ldb in MXFP4", 2, 0x0033, 4, 3, 2, 9},
    };
    char label[64];
    size_t i;

    printf("job: command validity\n");
    for (i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
        fresh_memory(8);
        put_small_job();
        put_command(COMMAND, cases[i].m, 2, 3, cases[i].format, cases[i].lda, cases[i].ldb,
                    cases[i].ldd);
        run(0);
        snprintf(label, sizeof(label), "invalid: %s", cases[i].name);
        expect_job(label, ABX_ST_CMD_INVALID, cases[i].detail, 16);
    }

    /* E4M3 on the edge build fails check 3, INT4 passes */
    fresh_memory(8);
    abx_build_edge(&build);
    put_small_job();
    put_command(COMMAND, 2, 2, 3, 0x0032, 3, 2, 2);
    run(0);
    expect_job("invalid: E4M3 on edge", ABX_ST_CMD_INVALID, 3, 16);
    put_command(COMMAND, 2, 2, 3, 0x0001, 4, 2, 2);
    run(0);
    expect_job("INT4 on edge", ABX_ST_OK, 0, 32);
}

static void test_job_errors(void)
{
    printf("job: error responses\n");

    /* command block read fails at its own address */
    fresh_memory(8);
    put_small_job();
    abx_mem_add_error(mem, COMMAND + 60, 1, 2, ABX_ERROR_READ);
    run(0);
    expect_job("command read error", ABX_ST_READ_ERROR, ABX_READ_COMMAND, 16);
    CHECK_EQ("command read error address", get_status_address(), COMMAND);
    CHECK_EQ("command read error cycles known", result.status_known[4], 1);

    /* B row 0 is two bytes, but its whole 64-byte beat is read */
    fresh_memory(8);
    put_small_job();
    abx_mem_add_error(mem, OPERAND_B + 40, 1, 3, ABX_ERROR_READ);
    run(0);
    expect_job("B read error", ABX_ST_READ_ERROR, ABX_READ_B, 16);
    CHECK_EQ("B read error burst", result.fault.burst_address, OPERAND_B);
    CHECK_EQ("B read error D unspecified", result.unspecified_count, 2);
    CHECK_EQ("B read error cycles unknown", result.status_known[4], 0);

    /* an error range in an untouched beat changes nothing */
    abx_mem_clear_errors(mem);
    abx_mem_add_error(mem, OPERAND_B + 64, 64, 2, ABX_ERROR_READ);
    run(0);
    expect_job("untouched error beat", ABX_ST_OK, 0, 32);

    /* bias vector read */
    abx_mem_clear_errors(mem);
    put_command(COMMAND, 2, 2, 3, 0x0130, 3, 2, 2);
    put(COMMAND + 40, 0xA0010, 8);
    abx_mem_add_error(mem, 0xA0010, 4, 2, ABX_ERROR_READ);
    run(0);
    expect_job("bias read error", ABX_ST_READ_ERROR, ABX_READ_BIAS, 16);
    CHECK_EQ("bias read error burst", result.fault.burst_address, 0xA0000);

    /* indirect table entry 1 in a failing beat */
    fresh_memory(8);
    put_small_job();
    put_desc(DESC_TABLE, 3, TABLE, 48, ABX_DESC_INDIRECT, 0);
    put_desc(TABLE, 0, COMMAND, 64, ABX_DESC_NEXT, 1);
    abx_mem_add_error(mem, TABLE + 16, 16, 2, ABX_ERROR_READ);
    run(3);
    expect_job("indirect read error", ABX_ST_READ_ERROR, ABX_READ_INDIRECT, 0);
    CHECK_EQ("indirect read error address", get_status_address(), TABLE);

    /* a descriptor-table read error is a ring fault, not a job status */
    fresh_memory(8);
    put_small_job();
    abx_mem_add_error(mem, DESC_TABLE + 32, 16, 2, ABX_ERROR_READ);
    CHECK_EQ("descriptor read error", run(0), -1);
    CHECK_EQ("descriptor read error kind", result.ring_fault, ABX_RING_READ_ERROR);
    CHECK_EQ("descriptor read error address", result.ring_fault_address, DESC_TABLE);

    /* D row 1 write fails; row 0 does not strobe the failing bytes */
    fresh_memory(8);
    put_small_job();
    abx_mem_add_error(mem, D_BUFFER + 8, 8, 2, ABX_ERROR_WRITE);
    run(0);
    expect_job("D write error", ABX_ST_WRITE_ERROR, 1, 16);
    CHECK_EQ("D write error burst", result.fault.burst_address, D_BUFFER);

    /* a failed status write leaves the used element as it was */
    abx_mem_clear_errors(mem);
    abx_mem_add_error(mem, STATUS, 16, 2, ABX_ERROR_WRITE);
    run(0);
    CHECK_EQ("status write error code", result.code, ABX_ST_OK);
    CHECK_EQ("status write error used len", result.used_len, 32);
    CHECK_EQ("status write error flagged", result.status_write_failed, 1);
    CHECK_EQ("status write error writes", result.write_count, 2);
}

static void test_ring(void)
{
    abx_queue queue;

    printf("ring model\n");

    /* two entries, the second with head 8 out of range */
    fresh_memory(4);
    put_small_job();
    abx_queue_init(&queue, &regs);
    put(AVAIL_RING + 2, 2, 2);
    put(AVAIL_RING + 4, 0, 2);
    put(AVAIL_RING + 6, 8, 2);
    CHECK_EQ("ring step 1", abx_queue_step(&queue, &build, mem, &result), 1);
    CHECK_EQ("ring step 2", abx_queue_step(&queue, &build, mem, &result), 1);
    CHECK_EQ("ring step 3", abx_queue_step(&queue, &build, mem, &result), 0);
    CHECK_EQ("used[0] id", get(USED_RING + 4, 4), 0);
    CHECK_EQ("used[0] len", get(USED_RING + 8, 4), 32);
    CHECK_EQ("used[1] id", get(USED_RING + 12, 4), 8);
    CHECK_EQ("used[1] len", get(USED_RING + 16, 4), 0);
    CHECK_EQ("used.idx", get(USED_RING + 2, 2), 2);
    CHECK_EQ("D by ring", get(D_BUFFER + 12, 4), 154);

    /* indices 65535 and 0 land in slots 3 and 0, used.idx wraps to 1 */
    fresh_memory(4);
    put_small_job();
    abx_queue_init(&queue, &regs);
    queue.last_avail = 65535;
    queue.used_idx = 65535;
    queue.avail_idx = 65535;
    put(AVAIL_RING + 2, 1, 2);
    put(AVAIL_RING + 4 + 2 * 3, 0, 2);
    put(AVAIL_RING + 4 + 2 * 0, 9, 2);
    CHECK_EQ("wrap step 1", abx_queue_step(&queue, &build, mem, &result), 1);
    CHECK_EQ("wrap used.idx 0", get(USED_RING + 2, 2), 0);
    CHECK_EQ("wrap step 2", abx_queue_step(&queue, &build, mem, &result), 1);
    CHECK_EQ("wrap slot 3 id", get(USED_RING + 4 + 8 * 3, 4), 0);
    CHECK_EQ("wrap slot 3 len", get(USED_RING + 8 + 8 * 3, 4), 32);
    CHECK_EQ("wrap slot 0 id", get(USED_RING + 4, 4), 9);
    CHECK_EQ("wrap used.idx 1", get(USED_RING + 2, 2), 1);
    CHECK_EQ("wrap LAST_AVAIL", queue.last_avail, 1);

    /* avail.idx five ahead of LAST_AVAIL on a queue of 4 */
    fresh_memory(4);
    abx_queue_init(&queue, &regs);
    put(AVAIL_RING + 2, 5, 2);
    CHECK_EQ("avail ahead", abx_queue_step(&queue, &build, mem, &result), -1);
    CHECK_EQ("avail ahead fault", queue.fault, ABX_RING_CORRUPT);

    /* previous read 10, LAST_AVAIL 8, then 9: within S of LAST_AVAIL but backwards */
    abx_queue_init(&queue, &regs);
    queue.last_avail = 8;
    queue.avail_idx = 10;
    put(AVAIL_RING + 2, 9, 2);
    CHECK_EQ("avail backwards", abx_queue_step(&queue, &build, mem, &result), -1);
    CHECK_EQ("avail backwards fault", queue.fault, ABX_RING_CORRUPT);

    /* used element write fails */
    fresh_memory(4);
    put_small_job();
    abx_queue_init(&queue, &regs);
    put(AVAIL_RING + 2, 1, 2);
    abx_mem_add_error(mem, USED_RING + 4, 8, 2, ABX_ERROR_WRITE);
    CHECK_EQ("used write error", abx_queue_step(&queue, &build, mem, &result), -1);
    CHECK_EQ("used write error fault", queue.fault, ABX_RING_WRITE_ERROR);
    CHECK_EQ("used write error used.idx", get(USED_RING + 2, 2), 0);
}

/* One-output FP job: A row and B column given as element bytes */
static void put_fp_job(uint16_t k, uint16_t format, uint32_t lda, uint32_t ldb)
{
    put_small_job();
    put_command(COMMAND, 1, 1, k, format, lda, ldb, 1);
    put_desc(DESC_TABLE, 1, D_BUFFER, 4, ABX_DESC_NEXT | ABX_DESC_WRITE, 2);
}

static void test_fp_jobs(void)
{
    uint8_t a[40], b[40];
    int i;

    printf("job: block accumulation order\n");

    /*
     * One block: 448 x 448 + 2^-9 x 2^-9 - 448 x 448 is exactly 2^-18, which
     * an FP32 running sum would lose.
     */
    fresh_memory(8);
    memset(a, 0, sizeof(a));
    memset(b, 0, sizeof(b));
    a[0] = 0x7E; a[1] = 0x01; a[2] = 0x7E;
    b[0] = 0x7E; b[1] = 0x01; b[2] = 0xFE;
    put_fp_job(3, 0x0032, 3, 1);
    abx_mem_write(mem, OPERAND_A, a, 3);
    abx_mem_write(mem, OPERAND_B, b, 3);
    run(0);
    CHECK_EQ("E4M3 exact block code", result.code, ABX_ST_OK);
    CHECK_EQ("E4M3 exact block", get_d32(), 0x36800000u);

    /*
     * Across blocks: block 0 is 200704 + 2^-18, which rounds to 200704
     * (ulp 2^-6), block 1 is -200704, so the fold gives +0.
     */
    fresh_memory(8);
    memset(a, 0, sizeof(a));
    memset(b, 0, sizeof(b));
    a[0] = 0x7E; a[1] = 0x01; a[32] = 0x7E;
    b[0] = 0x7E; b[1] = 0x01; b[32] = 0xFE;
    put_fp_job(33, 0x0032, 33, 1);
    abx_mem_write(mem, OPERAND_A, a, 33);
    abx_mem_write(mem, OPERAND_B, b, 33);
    run(0);
    CHECK_EQ("E4M3 two blocks", get_d32(), 0x00000000u);

    /* a NaN element of A meets a zero of B and still makes the block NaN */
    a[5] = 0xFF;
    abx_mem_write(mem, OPERAND_A, a, 33);
    run(0);
    CHECK_EQ("E4M3 NaN block", get_d32(), ABX_FP32_NAN);

    /*
     * MXFP4, K = 33, every element 1.0 (code 2). A: lda 34, 17 bytes with a
     * padding nibble 7 at k = 33, scales at A + 17 with pitch ceil(34/32) = 2:
     * block 0 scale 127, block 1 scale 128. B: K x 1 with ldb 2, one byte a
     * row, scales at B + 33 with pitch 2: 127, 127. Result 32 + 1 x 2 = 34.
     */
    fresh_memory(8);
    put_fp_job(33, 0x0033, 34, 2);
    memset(a, 0x22, 16);
    a[16] = 0x72;
    a[17] = 127;
    a[18] = 128;
    abx_mem_write(mem, OPERAND_A, a, 19);
    for (i = 0; i < 33; i++) {
        b[i] = 0x52;
    }
    abx_mem_write(mem, OPERAND_B, b, 33);
    put(OPERAND_B + 33, 127, 1);
    put(OPERAND_B + 35, 127, 1);
    run(0);
    CHECK_EQ("MXFP4 scaled blocks code", result.code, ABX_ST_OK);
    CHECK_EQ("MXFP4 scaled blocks", get_d32(), 0x42080000u);

    /* a NaN scale on block 1 of A */
    put(OPERAND_A + 18, 0xFF, 1);
    run(0);
    CHECK_EQ("MXFP4 NaN scale", get_d32(), ABX_FP32_NAN);
}

static void test_post(void)
{
    printf("job: post path\n");

    /*
     * Raw D = [58 64; 139 154]. Scale [-1, 0.5], bias [0, -32], clamp to
     * [-100, 50], INT8 output: row 0 = (-58, 0), row 1 = (-100, 45).
     */
    fresh_memory(8);
    put_small_job();
    put_command(COMMAND, 2, 2, 3, 0x0390, 3, 2, 2);
    put(COMMAND + 40, 0xA0000, 8);
    put(COMMAND + 48, 0xB0000, 8);
    put(COMMAND + 56, float_bits(-100.0f), 4);
    put(COMMAND + 60, float_bits(50.0f), 4);
    put(0xA0000, float_bits(0.0f), 4);
    put(0xA0004, float_bits(-32.0f), 4);
    put(0xB0000, float_bits(-1.0f), 4);
    put(0xB0004, float_bits(0.5f), 4);
    put_desc(DESC_TABLE, 1, D_BUFFER, 4, ABX_DESC_NEXT | ABX_DESC_WRITE, 2);
    run(0);
    expect_job("post INT8", ABX_ST_OK, 0, 2 * 2 + 16);
    abx_job_apply(&result, mem);
    CHECK_EQ("post INT8 row 0", get(D_BUFFER, 2), 0x00C6);
    CHECK_EQ("post INT8 row 1", get(D_BUFFER + 2, 2), 0x2D9C);

    /* a NaN low bound has no effect, so -139 saturates to -128 */
    put(COMMAND + 56, ABX_FP32_NAN, 4);
    run(0);
    abx_job_apply(&result, mem);
    CHECK_EQ("post NaN bound", get(D_BUFFER + 2, 1), 0x80);

    /*
     * ReLU to FP32: -58 and -139 give +0, 64 x 0.5 - 32 = +0, and
     * 154 x 0.5 - 32 = 45 (0x42340000).
     */
    put_command(COMMAND, 2, 2, 3, 0x0370, 3, 2, 2);
    put(COMMAND + 40, 0xA0000, 8);
    put(COMMAND + 48, 0xB0000, 8);
    put_desc(DESC_TABLE, 1, D_BUFFER, 16, ABX_DESC_NEXT | ABX_DESC_WRITE, 2);
    run(0);
    abx_job_apply(&result, mem);
    CHECK_EQ("ReLU negative", get(D_BUFFER + 8, 4), 0);
    CHECK_EQ("ReLU zero", get(D_BUFFER + 4, 4), 0);
    CHECK_EQ("ReLU positive", get(D_BUFFER + 12, 4), 0x42340000u);

    /* E4M3 output: 45 lies between 44 (0x63) and 48, nearer 44 */
    put_command(COMMAND, 2, 2, 3, 0x0360, 3, 2, 2);
    put(COMMAND + 40, 0xA0000, 8);
    put(COMMAND + 48, 0xB0000, 8);
    run(0);
    abx_job_apply(&result, mem);
    CHECK_EQ("E4M3 output", get(D_BUFFER + 3, 1), 0x63);
    CHECK_EQ("E4M3 output -0", get(D_BUFFER + 0, 1), 0x00);
}

int main(void)
{
    test_decode();
    test_fp32();
    test_narrow();
    test_host_fpu();

    mem = abx_mem_create();
    abx_job_result_init(&result);
    test_command_codec();
    test_job_ok();
    test_job_malformed();
    test_job_validity();
    test_job_errors();
    test_ring();
    test_fp_jobs();
    test_post();
    abx_job_result_free(&result);
    abx_mem_free(mem);

    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}
