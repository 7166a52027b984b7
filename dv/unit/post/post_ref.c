/* Reference post path for the post-processing testbench */

#include <stdint.h>
#include <string.h>

#include "abx_model.h"

#ifdef __cplusplus
extern "C" uint32_t post_ref_value(uint32_t format, uint32_t clamp_low, uint32_t clamp_high,
                                   uint32_t value, int is_integer, uint32_t scale, uint32_t bias);
#endif

/* Post-process one value with the reference model's rules */
uint32_t post_ref_value(uint32_t format, uint32_t clamp_low, uint32_t clamp_high, uint32_t value,
                        int is_integer, uint32_t scale, uint32_t bias)
{
    abx_cmd cmd;

    memset(&cmd, 0, sizeof cmd);
    cmd.format = format;
    cmd.clamp_low = clamp_low;
    cmd.clamp_high = clamp_high;
    return abx_post_value(&cmd, value, is_integer, scale, bias);
}
