/* ============================================================================
 * snd_fp_ref.c : FP32 and FP64 add reference for the testbench
 * ============================================================================ */

#include <stdint.h>
#include <string.h>

#define SND_QNAN32 0x7fc00000u
#define SND_QNAN64 0x7ff8000000000000ull

/* Some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* The host adds in SSE with round to nearest-even and subnormals kept. Any
 * NaN result is replaced by the canonical quiet NaN, as RISC-V requires. */

uint32_t snd_fp_add32(uint32_t a, uint32_t b)
{
    volatile float x;
    volatile float y;
    float          sum;
    uint32_t       bits;

    memcpy((void *)&x, &a, sizeof(x));
    memcpy((void *)&y, &b, sizeof(y));
    sum = x + y;
    if (sum != sum) {
        return SND_QNAN32;
    }
    memcpy(&bits, &sum, sizeof(bits));
    return bits;
}

uint64_t snd_fp_add64(uint64_t a, uint64_t b)
{
    volatile double x;
    volatile double y;
    double          sum;
    uint64_t        bits;

    memcpy((void *)&x, &a, sizeof(x));
    memcpy((void *)&y, &b, sizeof(y));
    sum = x + y;
    if (sum != sum) {
        return SND_QNAN64;
    }
    memcpy(&bits, &sum, sizeof(bits));
    return bits;
}

#ifdef __cplusplus
}
#endif
