/* Abony-MXU reference model: number formats and GEMM */

#include <stdlib.h>
#include <string.h>

#include "abx_model.h"

/* FP32 field helpers */
#define FP32_SIGN 0x80000000u
#define FP32_EXP_MASK 0x7F800000u
#define FP32_FRAC_MASK 0x007FFFFFu
#define FP32_HIDDEN 0x00800000u
#define FP32_INF 0x7F800000u

static int msb64(uint64_t value)
{
    int position = -1;
    while (value != 0) {
        value >>= 1;
        position++;
    }
    return position;
}

int abx_fp32_is_nan(uint32_t bits)
{
    return (bits & FP32_EXP_MASK) == FP32_EXP_MASK && (bits & FP32_FRAC_MASK) != 0;
}

static int fp32_is_inf(uint32_t bits)
{
    return (bits & 0x7FFFFFFFu) == FP32_INF;
}

/*
 * Round magnitude * 2^exponent to at most precision significant bits with the
 * last kept bit no finer than 2^lsb_min, to nearest even. Returns the
 * significand (below 2^precision) and writes the exponent of its last bit.
 */
static uint64_t round_significand(uint64_t magnitude, int exponent, int precision, int lsb_min,
                                  int *lsb_exponent)
{
    int top = msb64(magnitude);
    int shift = top - (precision - 1);
    uint64_t kept;
    uint64_t rest;
    uint64_t half;

    if (lsb_min - exponent > shift) {
        shift = lsb_min - exponent;
    }
    if (shift <= 0) {
        *lsb_exponent = exponent + shift;
        return magnitude << -shift;
    }

    /* discard low bits, tie to even */
    if (shift > 64) {
        kept = 0;
        rest = magnitude;
        half = 0;
    } else if (shift == 64) {
        kept = 0;
        rest = magnitude;
        half = (uint64_t)1 << 63;
    } else {
        kept = magnitude >> shift;
        rest = magnitude & (((uint64_t)1 << shift) - 1);
        half = (uint64_t)1 << (shift - 1);
    }
    if (shift <= 64 && (rest > half || (rest == half && (kept & 1) != 0))) {
        kept++;
    }

    /* renormalize a carry out of the top bit */
    if (precision < 64 && (kept >> precision) != 0) {
        kept >>= 1;
        shift++;
    }
    *lsb_exponent = exponent + shift;
    return kept;
}

uint32_t abx_fp32_round(int negative, uint64_t magnitude, int exponent)
{
    uint32_t sign = negative ? FP32_SIGN : 0;
    int lsb_exponent;
    uint64_t significand;
    int biased;

    if (magnitude == 0) {
        return sign;
    }
    significand = round_significand(magnitude, exponent, 24, -149, &lsb_exponent);
    if (significand == 0) {
        return sign;
    }
    if (significand < FP32_HIDDEN) {
        return sign | (uint32_t)significand;
    }
    biased = lsb_exponent + 150;
    if (biased >= 255) {
        return sign | FP32_INF;
    }
    return sign | ((uint32_t)biased << 23) | ((uint32_t)significand & FP32_FRAC_MASK);
}

/* Split a finite FP32 value into sign, integer significand and exponent */
static void fp32_unpack(uint32_t bits, int *negative, uint64_t *significand, int *exponent)
{
    uint32_t field = (bits & FP32_EXP_MASK) >> 23;

    *negative = (bits & FP32_SIGN) != 0;
    if (field == 0) {
        *significand = bits & FP32_FRAC_MASK;
        *exponent = -149;
    } else {
        *significand = (bits & FP32_FRAC_MASK) | FP32_HIDDEN;
        *exponent = (int)field - 150;
    }
}

int abx_fp32_less(uint32_t a, uint32_t b)
{
    int a_negative = (a & FP32_SIGN) != 0;
    int b_negative = (b & FP32_SIGN) != 0;

    if (abx_fp32_is_nan(a) || abx_fp32_is_nan(b)) {
        return 0;
    }
    if (((a | b) & 0x7FFFFFFFu) == 0) {
        return 0;
    }
    if (a_negative != b_negative) {
        return a_negative;
    }
    return a_negative ? a > b : a < b;
}

uint32_t abx_fp32_add(uint32_t a, uint32_t b)
{
    int a_negative, b_negative;
    uint64_t a_sig, b_sig;
    int a_exp, b_exp;
    int distance;
    uint64_t big, small, lost;
    int negative;
    uint64_t sum;

    /* handle NaN and infinity */
    if (abx_fp32_is_nan(a) || abx_fp32_is_nan(b)) {
        return ABX_FP32_NAN;
    }
    if (fp32_is_inf(a) && fp32_is_inf(b)) {
        return ((a ^ b) & FP32_SIGN) ? ABX_FP32_NAN : a;
    }
    if (fp32_is_inf(a)) {
        return a;
    }
    if (fp32_is_inf(b)) {
        return b;
    }

    fp32_unpack(a, &a_negative, &a_sig, &a_exp);
    fp32_unpack(b, &b_negative, &b_sig, &b_exp);

    /* signed zeros */
    if (a_sig == 0 && b_sig == 0) {
        return (a_negative && b_negative) ? FP32_SIGN : 0;
    }
    if (a_sig == 0) {
        return b;
    }
    if (b_sig == 0) {
        return a;
    }

    /* order by magnitude so the larger operand sets sign and exponent */
    if (b_exp > a_exp || (b_exp == a_exp && b_sig > a_sig)) {
        uint32_t swap_bits = a;
        a = b;
        b = swap_bits;
        fp32_unpack(a, &a_negative, &a_sig, &a_exp);
        fp32_unpack(b, &b_negative, &b_sig, &b_exp);
    }

    /*
     * Align with 39 spare bits below the larger significand. Bits shifted out
     * of the smaller one are ORed into bit 0 as a sticky bit, which sits far
     * below any rounding position the result can have.
     */
    big = a_sig << 39;
    distance = a_exp - b_exp;
    if (distance >= 63) {
        small = 1;
    } else {
        small = b_sig << 39;
        lost = small & (((uint64_t)1 << distance) - 1);
        small >>= distance;
        if (lost != 0) {
            small |= 1;
        }
    }

    negative = a_negative;
    if (a_negative == b_negative) {
        sum = big + small;
    } else {
        sum = big - small;
        if (sum == 0) {
            return 0;
        }
    }
    return abx_fp32_round(negative, sum, a_exp - 39);
}

uint32_t abx_fp32_mul(uint32_t a, uint32_t b)
{
    int a_negative, b_negative;
    uint64_t a_sig, b_sig;
    int a_exp, b_exp;
    uint32_t sign = (a ^ b) & FP32_SIGN;
    int a_zero = (a & 0x7FFFFFFFu) == 0;
    int b_zero = (b & 0x7FFFFFFFu) == 0;

    /* handle NaN, infinity and zero */
    if (abx_fp32_is_nan(a) || abx_fp32_is_nan(b)) {
        return ABX_FP32_NAN;
    }
    if (fp32_is_inf(a) || fp32_is_inf(b)) {
        if (a_zero || b_zero) {
            return ABX_FP32_NAN;
        }
        return sign | FP32_INF;
    }
    if (a_zero || b_zero) {
        return sign;
    }

    /* round the exact 48-bit product once */
    fp32_unpack(a, &a_negative, &a_sig, &a_exp);
    fp32_unpack(b, &b_negative, &b_sig, &b_exp);
    return abx_fp32_round(sign != 0, a_sig * b_sig, a_exp + b_exp);
}

uint32_t abx_fp32_from_int32(int32_t value)
{
    uint64_t magnitude = value < 0 ? (uint64_t)(-(int64_t)value) : (uint64_t)value;
    return abx_fp32_round(value < 0, magnitude, 0);
}

uint32_t abx_fp32_from_fixed(int64_t value, int exponent)
{
    uint64_t magnitude = value < 0 ? (uint64_t)0 - (uint64_t)value : (uint64_t)value;
    if (value == 0) {
        return 0;
    }
    return abx_fp32_round(value < 0, magnitude, exponent);
}

int8_t abx_fp32_to_int8(uint32_t a)
{
    int negative;
    uint64_t significand;
    int exponent;
    int lsb_exponent;
    uint64_t rounded;

    if (abx_fp32_is_nan(a)) {
        return 0;
    }
    if (fp32_is_inf(a)) {
        return (a & FP32_SIGN) ? -128 : 127;
    }
    fp32_unpack(a, &negative, &significand, &exponent);
    if (significand == 0) {
        return 0;
    }

    /* anything of 2^8 or more saturates */
    if (msb64(significand) + exponent >= 8) {
        return negative ? -128 : 127;
    }
    if (exponent >= 0) {
        rounded = significand << exponent;
    } else {
        rounded = round_significand(significand, exponent, 64, 0, &lsb_exponent);
    }
    if (negative) {
        return rounded >= 128 ? -128 : (int8_t)(-(int)rounded);
    }
    return rounded >= 127 ? 127 : (int8_t)rounded;
}

uint8_t abx_fp32_to_e4m3(uint32_t a)
{
    int negative;
    uint64_t significand;
    int exponent;
    int lsb_exponent;
    uint64_t rounded;
    uint8_t sign;
    int field;

    if (abx_fp32_is_nan(a)) {
        return ABX_E4M3_NAN;
    }
    sign = (a & FP32_SIGN) ? 0x80 : 0x00;
    if (fp32_is_inf(a)) {
        return sign | ABX_E4M3_MAX;
    }
    fp32_unpack(a, &negative, &significand, &exponent);
    if (significand == 0) {
        return sign;
    }

    /* round to four significant bits, last bit no finer than 2^-9 */
    rounded = round_significand(significand, exponent, 4, -9, &lsb_exponent);
    if (rounded == 0) {
        return sign;
    }
    if (rounded < 8) {
        return sign | (uint8_t)rounded;
    }
    field = lsb_exponent + 10;

    /* saturate past 448 = 1.75 x 2^8 */
    if (field > 15 || (field == 15 && rounded > 14)) {
        return sign | ABX_E4M3_MAX;
    }
    return sign | (uint8_t)(field << 3) | (uint8_t)(rounded - 8);
}

int abx_e4m3_is_nan(uint8_t code)
{
    return (code & 0x7F) == 0x7F;
}

int32_t abx_e4m3_fixed(uint8_t code)
{
    int field = (code >> 3) & 0xF;
    int mantissa = code & 0x7;
    int32_t magnitude;

    if (field == 0) {
        magnitude = mantissa;
    } else {
        magnitude = (int32_t)(8 + mantissa) << (field - 1);
    }
    return (code & 0x80) ? -magnitude : magnitude;
}

uint32_t abx_e4m3_to_fp32(uint8_t code)
{
    if (abx_e4m3_is_nan(code)) {
        return ABX_FP32_NAN;
    }
    if ((code & 0x7F) == 0) {
        return (code & 0x80) ? FP32_SIGN : 0;
    }
    return abx_fp32_from_fixed(abx_e4m3_fixed(code), -9);
}

int32_t abx_e2m1_fixed(uint8_t code)
{
    static const int32_t magnitude[8] = {0, 1, 2, 3, 4, 6, 8, 12};
    int32_t value = magnitude[code & 0x7];
    return (code & 0x8) ? -value : value;
}

uint32_t abx_e2m1_to_fp32(uint8_t code)
{
    if ((code & 0x7) == 0) {
        return (code & 0x8) ? FP32_SIGN : 0;
    }
    return abx_fp32_from_fixed(abx_e2m1_fixed(code), -1);
}

uint32_t abx_e8m0_to_fp32(uint8_t code)
{
    if (code == ABX_E8M0_NAN) {
        return ABX_FP32_NAN;
    }
    return abx_fp32_round(0, 1, (int)code - 127);
}

int32_t abx_int4_value(uint8_t nibble)
{
    return (nibble & 0x8) ? (int32_t)(nibble & 0xF) - 16 : (int32_t)(nibble & 0xF);
}

/* Little-endian field access */
static uint64_t get_le(const uint8_t *bytes, int count)
{
    uint64_t value = 0;
    int i;
    for (i = count - 1; i >= 0; i--) {
        value = (value << 8) | bytes[i];
    }
    return value;
}

static void put_le(uint8_t *bytes, uint64_t value, int count)
{
    int i;
    for (i = 0; i < count; i++) {
        bytes[i] = (uint8_t)(value >> (8 * i));
    }
}

void abx_cmd_decode(const uint8_t raw[64], abx_cmd *cmd)
{
    cmd->m = (uint32_t)get_le(raw + 0, 2);
    cmd->n = (uint32_t)get_le(raw + 2, 2);
    cmd->k = (uint32_t)get_le(raw + 4, 2);
    cmd->format = (uint32_t)get_le(raw + 6, 2);
    cmd->lda = (uint32_t)get_le(raw + 8, 4);
    cmd->ldb = (uint32_t)get_le(raw + 12, 4);
    cmd->ldd = (uint32_t)get_le(raw + 16, 4);
    cmd->budget = (uint32_t)get_le(raw + 20, 4);
    cmd->a_address = get_le(raw + 24, 8);
    cmd->b_address = get_le(raw + 32, 8);
    cmd->bias_address = get_le(raw + 40, 8);
    cmd->scale_address = get_le(raw + 48, 8);
    cmd->clamp_low = (uint32_t)get_le(raw + 56, 4);
    cmd->clamp_high = (uint32_t)get_le(raw + 60, 4);
}

void abx_cmd_encode(const abx_cmd *cmd, uint8_t raw[64])
{
    put_le(raw + 0, cmd->m, 2);
    put_le(raw + 2, cmd->n, 2);
    put_le(raw + 4, cmd->k, 2);
    put_le(raw + 6, cmd->format, 2);
    put_le(raw + 8, cmd->lda, 4);
    put_le(raw + 12, cmd->ldb, 4);
    put_le(raw + 16, cmd->ldd, 4);
    put_le(raw + 20, cmd->budget, 4);
    put_le(raw + 24, cmd->a_address, 8);
    put_le(raw + 32, cmd->b_address, 8);
    put_le(raw + 40, cmd->bias_address, 8);
    put_le(raw + 48, cmd->scale_address, 8);
    put_le(raw + 56, cmd->clamp_low, 4);
    put_le(raw + 60, cmd->clamp_high, 4);
}

uint32_t abx_cmd_input_format(const abx_cmd *cmd)
{
    return (cmd->format >> ABX_FMT_IN_SHIFT) & 3u;
}

uint32_t abx_cmd_output_format(const abx_cmd *cmd)
{
    return (cmd->format >> ABX_FMT_OUT_SHIFT) & 3u;
}

uint32_t abx_cmd_activation(const abx_cmd *cmd)
{
    return (cmd->format >> ABX_FMT_ACT_SHIFT) & 3u;
}

uint32_t abx_output_size(uint32_t output_format)
{
    static const uint32_t size[4] = {4, 1, 1, 4};
    return size[output_format & 3u];
}

static int four_bit(uint32_t input_format)
{
    return input_format == ABX_IN_INT4 || input_format == ABX_IN_MXFP4;
}

static uint32_t ceil_div(uint32_t value, uint32_t divisor)
{
    return (value + divisor - 1) / divisor;
}

/* Stored shape of A and B: rows, leading dimension, contiguous extent */
static void stored_shape_a(const abx_cmd *cmd, uint32_t *rows, uint32_t *extent)
{
    if (cmd->format & ABX_FMT_TRANS_A) {
        *rows = cmd->k;
        *extent = cmd->m;
    } else {
        *rows = cmd->m;
        *extent = cmd->k;
    }
}

static void stored_shape_b(const abx_cmd *cmd, uint32_t *rows, uint32_t *extent)
{
    if (cmd->format & ABX_FMT_TRANS_B) {
        *rows = cmd->n;
        *extent = cmd->k;
    } else {
        *rows = cmd->k;
        *extent = cmd->n;
    }
}

uint64_t abx_scale_address_a(const abx_cmd *cmd)
{
    uint32_t rows, extent;
    stored_shape_a(cmd, &rows, &extent);
    return cmd->a_address + (uint64_t)rows * cmd->lda / 2;
}

uint64_t abx_scale_address_b(const abx_cmd *cmd)
{
    uint32_t rows, extent;
    stored_shape_b(cmd, &rows, &extent);
    return cmd->b_address + (uint64_t)rows * cmd->ldb / 2;
}

uint64_t abx_burst_address(uint64_t start, uint64_t beat_address, uint32_t beat_bytes)
{
    uint64_t first_beat = start - start % beat_bytes;
    uint64_t page = beat_address & ~(uint64_t)4095;
    return first_beat > page ? first_beat : page;
}

/* Apply ReLU or clamp to an FP32 value */
static uint32_t activate(const abx_cmd *cmd, uint32_t value)
{
    uint32_t activation = abx_cmd_activation(cmd);

    if (abx_fp32_is_nan(value)) {
        return ABX_FP32_NAN;
    }
    if (activation == ABX_ACT_RELU) {
        return (value & FP32_SIGN) ? 0 : value;
    }
    if (activation == ABX_ACT_CLAMP) {
        if (abx_fp32_less(value, cmd->clamp_low)) {
            return cmd->clamp_low;
        }
        if (abx_fp32_less(cmd->clamp_high, value)) {
            return cmd->clamp_high;
        }
    }
    return value;
}

uint32_t abx_post_value(const abx_cmd *cmd, uint32_t value, int is_integer, uint32_t scale,
                        uint32_t bias)
{
    uint32_t output_format = abx_cmd_output_format(cmd);
    uint32_t real;

    if (output_format == ABX_OUT_INT32) {
        return value;
    }
    real = is_integer ? abx_fp32_from_int32((int32_t)value) : value;
    if (cmd->format & ABX_FMT_SCALE) {
        real = abx_fp32_mul(real, scale);
    }
    if (cmd->format & ABX_FMT_BIAS) {
        real = abx_fp32_add(real, bias);
    }
    real = activate(cmd, real);
    switch (output_format) {
    case ABX_OUT_INT8:
        return (uint8_t)abx_fp32_to_int8(real);
    case ABX_OUT_E4M3:
        return abx_fp32_to_e4m3(real);
    default:
        return real;
    }
}

/* Element grid of one operand, decoded to fixed point, indexed [outer][k] */
typedef struct operand {
    uint32_t outer;
    uint32_t k;
    int32_t *value;
    uint8_t *nan_block;   /* [outer][block], E4M3 NaN element seen in the block */
    uint8_t *scale;       /* [outer][block], MXFP4 only */
} operand;

static void operand_free(operand *op)
{
    free(op->value);
    free(op->nan_block);
    free(op->scale);
    memset(op, 0, sizeof(*op));
}

/* Decode one element code to the fixed-point value the array sees */
static int32_t element_value(uint32_t input_format, uint8_t code, int *is_nan)
{
    *is_nan = 0;
    switch (input_format) {
    case ABX_IN_INT8:
        return (int8_t)code;
    case ABX_IN_INT4:
        return abx_int4_value(code);
    case ABX_IN_E4M3:
        if (abx_e4m3_is_nan(code)) {
            *is_nan = 1;
            return 0;
        }
        return abx_e4m3_fixed(code);
    default:
        return abx_e2m1_fixed(code);
    }
}

/* Read one contiguous segment, recording a failing read */
static int segment_read(const abx_mem_port *mem, uint64_t address, uint8_t *data, uint32_t length,
                        uint8_t detail, abx_fault *fault)
{
    uint64_t beat;
    if (length == 0 || mem->read(mem->context, address, data, length, &beat) == 0) {
        return ABX_ST_OK;
    }
    fault->detail = detail;
    fault->beat_address = beat;
    fault->burst_address = abx_burst_address(address, beat, mem->beat_bytes);
    return ABX_ST_READ_ERROR;
}

/*
 * Read one operand into [outer][k] order. The stored matrix has rows of
 * extent elements ld apart; k_major says a stored row runs along K.
 */
static int operand_load(operand *op, const abx_cmd *cmd, const abx_mem_port *mem, uint64_t address,
                        uint32_t ld, uint32_t outer, int k_major, uint8_t detail,
                        abx_fault *fault)
{
    uint32_t input_format = abx_cmd_input_format(cmd);
    int nibbles = four_bit(input_format);
    uint32_t blocks = ceil_div(cmd->k, 32);
    uint32_t rows = k_major ? outer : cmd->k;
    uint32_t extent = k_major ? cmd->k : outer;
    uint64_t row_bytes = nibbles ? ((uint64_t)extent + 1) / 2 : extent;
    uint64_t element_count = (uint64_t)outer * cmd->k;
    uint8_t *line = NULL;
    uint32_t row, column;

    memset(op, 0, sizeof(*op));
    if (element_count > ((uint64_t)1 << 28)) {
        return ABX_MODEL_LIMIT;
    }
    op->outer = outer;
    op->k = cmd->k;
    op->value = (int32_t *)malloc((size_t)element_count * sizeof(int32_t));
    op->nan_block = (uint8_t *)calloc((size_t)outer * blocks, 1);
    line = (uint8_t *)malloc((size_t)row_bytes);
    if (op->value == NULL || op->nan_block == NULL || line == NULL) {
        free(line);
        operand_free(op);
        return ABX_MODEL_LIMIT;
    }

    /* read stored rows, one row segment at a time */
    for (row = 0; row < rows; row++) {
        uint64_t element = (uint64_t)row * ld;
        uint64_t row_address = address + (nibbles ? element / 2 : element);
        if (segment_read(mem, row_address, line, (uint32_t)row_bytes, detail, fault) != 0) {
            free(line);
            operand_free(op);
            return ABX_ST_READ_ERROR;
        }
        for (column = 0; column < extent; column++) {
            uint8_t code = nibbles ? (uint8_t)((line[column / 2] >> (4 * (column & 1))) & 0xF)
                                   : line[column];
            uint32_t index_outer = k_major ? row : column;
            uint32_t index_k = k_major ? column : row;
            int is_nan;
            op->value[(uint64_t)index_outer * cmd->k + index_k] =
                element_value(input_format, code, &is_nan);
            if (is_nan) {
                op->nan_block[(uint64_t)index_outer * blocks + index_k / 32] = 1;
            }
        }
    }
    free(line);
    return ABX_ST_OK;
}

/*
 * Read the MXFP4 block scales that follow the element matrix. Along K they
 * have row pitch ceil(ld / 32), across K the same pitch ld as the elements.
 */
static int scales_load(operand *op, const abx_mem_port *mem, uint64_t address, uint32_t ld,
                       int k_major, uint8_t detail, abx_fault *fault)
{
    uint32_t blocks = ceil_div(op->k, 32);
    uint32_t rows = k_major ? op->outer : blocks;
    uint32_t extent = k_major ? blocks : op->outer;
    uint64_t pitch = k_major ? ceil_div(ld, 32) : ld;
    uint8_t *line;
    uint32_t row, column;

    op->scale = (uint8_t *)malloc((size_t)op->outer * blocks);
    line = (uint8_t *)malloc(extent);
    if (op->scale == NULL || line == NULL) {
        free(line);
        return ABX_MODEL_LIMIT;
    }
    for (row = 0; row < rows; row++) {
        if (segment_read(mem, address + row * pitch, line, extent, detail, fault) != 0) {
            free(line);
            return ABX_ST_READ_ERROR;
        }
        for (column = 0; column < extent; column++) {
            uint32_t index_outer = k_major ? row : column;
            uint32_t block = k_major ? column : row;
            op->scale[(uint64_t)index_outer * blocks + block] = line[column];
        }
    }
    free(line);
    return ABX_ST_OK;
}

/* Read N FP32 values */
static int vector_load(const abx_mem_port *mem, uint64_t address, uint32_t count, uint32_t *value,
                       uint8_t detail, abx_fault *fault)
{
    uint8_t *bytes = (uint8_t *)malloc((size_t)count * 4);
    uint32_t i;

    if (bytes == NULL) {
        return ABX_MODEL_LIMIT;
    }
    if (segment_read(mem, address, bytes, count * 4, detail, fault) != 0) {
        free(bytes);
        return ABX_ST_READ_ERROR;
    }
    for (i = 0; i < count; i++) {
        value[i] = (uint32_t)get_le(bytes + 4 * i, 4);
    }
    free(bytes);
    return ABX_ST_OK;
}

/* Integer dot product with INT32 wrap-around */
static uint32_t dot_integer(const int32_t *a, const int32_t *b, uint32_t k)
{
    uint32_t sum = 0;
    uint32_t i;
    for (i = 0; i < k; i++) {
        sum += (uint32_t)(a[i] * b[i]);
    }
    return sum;
}

/* Block-exact dot product folded into FP32 in ascending K */
static uint32_t dot_blocks(const operand *a, const operand *b, uint32_t row, uint32_t column,
                           uint32_t input_format)
{
    uint32_t blocks = ceil_div(a->k, 32);
    const int32_t *a_row = a->value + (uint64_t)row * a->k;
    const int32_t *b_column = b->value + (uint64_t)column * b->k;
    uint32_t sum = 0;
    uint32_t block;

    for (block = 0; block < blocks; block++) {
        uint32_t first = block * 32;
        uint32_t last = first + 32 < a->k ? first + 32 : a->k;
        int64_t exact = 0;
        int exponent;
        int is_nan = a->nan_block[(uint64_t)row * blocks + block] ||
                     b->nan_block[(uint64_t)column * blocks + block];
        uint32_t i;
        uint32_t block_value;

        /* exact block sum */
        for (i = first; i < last; i++) {
            exact += (int64_t)a_row[i] * b_column[i];
        }

        /* apply the block scales, E4M3 products are in units of 2^-18 */
        if (input_format == ABX_IN_E4M3) {
            exponent = -18;
        } else {
            uint8_t scale_a = a->scale[(uint64_t)row * blocks + block];
            uint8_t scale_b = b->scale[(uint64_t)column * blocks + block];
            if (scale_a == ABX_E8M0_NAN || scale_b == ABX_E8M0_NAN) {
                is_nan = 1;
            }
            exponent = -2 + (int)scale_a + (int)scale_b - 254;
        }
        block_value = is_nan ? ABX_FP32_NAN : abx_fp32_from_fixed(exact, exponent);
        sum = abx_fp32_add(sum, block_value);
    }
    return sum;
}

int abx_gemm(const abx_cmd *cmd, const abx_mem_port *mem, uint8_t *d, abx_fault *fault)
{
    uint32_t input_format = abx_cmd_input_format(cmd);
    uint32_t output_format = abx_cmd_output_format(cmd);
    uint32_t output_size = abx_output_size(output_format);
    int is_integer = input_format == ABX_IN_INT8 || input_format == ABX_IN_INT4;
    int a_k_major = (cmd->format & ABX_FMT_TRANS_A) == 0;
    int b_k_major = (cmd->format & ABX_FMT_TRANS_B) != 0;
    operand a, b;
    uint32_t *bias = NULL;
    uint32_t *scale = NULL;
    uint32_t row, column;
    int result;

    memset(&a, 0, sizeof(a));
    memset(&b, 0, sizeof(b));
    memset(fault, 0, sizeof(*fault));

    /* load operands, scales and vectors */
    result = operand_load(&a, cmd, mem, cmd->a_address, cmd->lda, cmd->m, a_k_major, ABX_READ_A,
                          fault);
    if (result == ABX_ST_OK) {
        result = operand_load(&b, cmd, mem, cmd->b_address, cmd->ldb, cmd->n, b_k_major,
                              ABX_READ_B, fault);
    }
    if (result == ABX_ST_OK && input_format == ABX_IN_MXFP4) {
        result = scales_load(&a, mem, abx_scale_address_a(cmd), cmd->lda, a_k_major,
                             ABX_READ_A_SCALES, fault);
        if (result == ABX_ST_OK) {
            result = scales_load(&b, mem, abx_scale_address_b(cmd), cmd->ldb, b_k_major,
                                 ABX_READ_B_SCALES, fault);
        }
    }
    bias = (uint32_t *)calloc(cmd->n, sizeof(uint32_t));
    scale = (uint32_t *)calloc(cmd->n, sizeof(uint32_t));
    if (result == ABX_ST_OK && (bias == NULL || scale == NULL)) {
        result = ABX_MODEL_LIMIT;
    }
    if (result == ABX_ST_OK && (cmd->format & ABX_FMT_BIAS)) {
        result = vector_load(mem, cmd->bias_address, cmd->n, bias, ABX_READ_BIAS, fault);
    }
    if (result == ABX_ST_OK && (cmd->format & ABX_FMT_SCALE)) {
        result = vector_load(mem, cmd->scale_address, cmd->n, scale, ABX_READ_SCALE, fault);
    }

    /* compute and post-process every output */
    if (result == ABX_ST_OK) {
        for (row = 0; row < cmd->m; row++) {
            for (column = 0; column < cmd->n; column++) {
                uint32_t value;
                uint8_t *out = d + ((uint64_t)row * cmd->n + column) * output_size;
                if (is_integer) {
                    value = dot_integer(a.value + (uint64_t)row * cmd->k,
                                        b.value + (uint64_t)column * cmd->k, cmd->k);
                } else {
                    value = dot_blocks(&a, &b, row, column, input_format);
                }
                value = abx_post_value(cmd, value, is_integer, scale[column], bias[column]);
                put_le(out, value, (int)output_size);
            }
        }
    }

    operand_free(&a);
    operand_free(&b);
    free(bias);
    free(scale);
    return result;
}

void abx_build_server(abx_build *build)
{
    build->input_formats = 0xFu;
    build->queues = 8;
    build->beat_bytes = 64;
}

void abx_build_edge(abx_build *build)
{
    build->input_formats = (1u << ABX_IN_INT8) | (1u << ABX_IN_INT4);
    build->queues = 4;
    build->beat_bytes = 32;
}

void abx_build_small(abx_build *build)
{
    build->input_formats = 0xFu;
    build->queues = 4;
    build->beat_bytes = 32;
}

int abx_cmd_check(const abx_cmd *cmd, const abx_build *build, uint8_t *detail)
{
    uint32_t input_format = abx_cmd_input_format(cmd);
    int is_integer = input_format == ABX_IN_INT8 || input_format == ABX_IN_INT4;
    uint32_t a_extent = (cmd->format & ABX_FMT_TRANS_A) ? cmd->m : cmd->k;
    uint32_t b_extent = (cmd->format & ABX_FMT_TRANS_B) ? cmd->k : cmd->n;
    int failed = 0;

    /* lowest-numbered failing check */
    if (cmd->m == 0 || cmd->n == 0 || cmd->k == 0) {
        failed = ABX_INVALID_DIMENSION;
    } else if (cmd->format & ABX_FMT_RESERVED) {
        failed = ABX_INVALID_RESERVED;
    } else if ((build->input_formats & (1u << input_format)) == 0) {
        failed = ABX_INVALID_FORMAT;
    } else if (abx_cmd_activation(cmd) == 3) {
        failed = ABX_INVALID_ACTIVATION;
    } else if (abx_cmd_output_format(cmd) == ABX_OUT_INT32 &&
               (!is_integer || (cmd->format & (ABX_FMT_SCALE | ABX_FMT_BIAS)) != 0 ||
                abx_cmd_activation(cmd) != ABX_ACT_NONE)) {
        failed = ABX_INVALID_OUTPUT;
    } else if (cmd->lda < a_extent) {
        failed = ABX_INVALID_LDA;
    } else if (cmd->ldb < b_extent) {
        failed = ABX_INVALID_LDB;
    } else if (cmd->ldd < cmd->n) {
        failed = ABX_INVALID_LDD;
    } else if (four_bit(input_format) && ((cmd->lda | cmd->ldb) & 1u) != 0) {
        failed = ABX_INVALID_ODD;
    }
    *detail = (uint8_t)failed;
    return failed ? ABX_ST_CMD_INVALID : ABX_ST_OK;
}
