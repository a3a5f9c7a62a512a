/* Phase path written from the arithmetic specification, for the phgen testbench */
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "lip_fp.h"
#include "lip_sincos_table.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;

static uint32_t fixed_to_fp32(uint64_t y)
{
    if (y == 0)
        return 0;
    int top = 63 - __builtin_clzll(y);
    uint64_t mant;
    if (top <= 23) {
        mant = y << (23 - top);
    } else {
        int shift = top - 23;
        uint64_t rest = y & ((1ull << shift) - 1);
        uint64_t half = 1ull << (shift - 1);
        mant = y >> shift;
        if (rest > half || (rest == half && (mant & 1)))
            mant++;
        if (mant == (1ull << 24)) {
            mant >>= 1;
            top++;
        }
    }
    return (uint32_t)((top - 62 + 127) << 23) | (uint32_t)(mant & 0x7FFFFF);
}

static uint32_t negate(uint32_t w) { return w ? w ^ 0x80000000u : 0; }

void ref_sincos(uint32_t phase, uint32_t *cos_word, uint32_t *sin_word)
{
    unsigned octant = phase >> 29;
    uint32_t f = phase & 0x1FFFFFFFu;
    uint32_t t = (octant & 1) ? (1u << 29) - f : f;
    unsigned k = t >> 20;
    uint64_t e = t & 0xFFFFF;

    uint64_t angle = e * LIP_SC_ANGLE;
    uint64_t u = angle >> 10;
    uint64_t v = angle >> 32;
    uint64_t half = (v * v) >> 19;
    uint64_t third = (uint64_t)(((u128)half * LIP_SC_THIRD) >> 32);
    uint64_t cube = (uint64_t)(((u128)third * v) >> 40);
    uint64_t sin_e = u - cube;

    uint64_t c = lip_sc_cos[k];
    uint64_t s = lip_sc_sin[k];
    uint64_t ys = (s << 22) - (uint64_t)(((u128)s * half) >> 40) + (uint64_t)(((u128)c * sin_e) >> 40);
    uint64_t yc = (c << 22) - (uint64_t)(((u128)c * half) >> 40) - (uint64_t)(((u128)s * sin_e) >> 40);
    uint32_t fs = fixed_to_fp32(ys);
    uint32_t fc = fixed_to_fp32(yc);

    switch (octant) {
    case 0: *cos_word = fc; *sin_word = fs; break;
    case 1: *cos_word = fs; *sin_word = fc; break;
    case 2: *cos_word = negate(fs); *sin_word = fc; break;
    case 3: *cos_word = negate(fc); *sin_word = fs; break;
    case 4: *cos_word = negate(fc); *sin_word = negate(fs); break;
    case 5: *cos_word = negate(fs); *sin_word = negate(fc); break;
    case 6: *cos_word = fs; *sin_word = negate(fc); break;
    default: *cos_word = fc; *sin_word = negate(fs); break;
    }
}

/* Error of a binary32 word against libm, in ulp of the exact value times 1000 */
static int ulp_error_milli(uint32_t word, double exact)
{
    float value;
    memcpy(&value, &word, sizeof value);
    if (fabs(exact) < 1e-300)
        return value == 0.0f ? 0 : 1000000;
    int exponent;
    frexp(exact, &exponent);
    double ulp = ldexp(1.0, exponent - 24);
    return (int)ceil(fabs((double)value - exact) / ulp * 1000.0);
}

int ref_sincos_libm_milli(uint32_t phase, uint32_t cos_word, uint32_t sin_word)
{
    /* Fold exactly in integers first, because a double angle near a zero of
       cos or sin carries more error than the binary32 result */
    unsigned octant = phase >> 29;
    uint32_t f = phase & 0x1FFFFFFFu;
    uint32_t t = (octant & 1) ? (1u << 29) - f : f;
    double angle = 2.0 * M_PI * (double)t / 4294967296.0;
    double c = cos(angle);
    double s = sin(angle);
    double exact_cos;
    double exact_sin;

    switch (octant) {
    case 0: exact_cos = c; exact_sin = s; break;
    case 1: exact_cos = s; exact_sin = c; break;
    case 2: exact_cos = -s; exact_sin = c; break;
    case 3: exact_cos = -c; exact_sin = s; break;
    case 4: exact_cos = -c; exact_sin = -s; break;
    case 5: exact_cos = -s; exact_sin = -c; break;
    case 6: exact_cos = s; exact_sin = -c; break;
    default: exact_cos = c; exact_sin = -s; break;
    }

    int ec = ulp_error_milli(cos_word, exact_cos);
    int es = ulp_error_milli(sin_word, exact_sin);
    return ec > es ? ec : es;
}

uint64_t ref_chirp_phase(uint64_t a, uint32_t chirp_len, uint32_t index)
{
    int64_t offset = (int64_t)index - (int64_t)(chirp_len / 2);
    return a * (uint64_t)(offset * offset);
}

static uint64_t isqrt_shifted(uint64_t x)
{
    /* floor(sqrt((2^64 - x) * 2^64)), below 2^64 for x > 0 */
    u128 radicand = (u128)(0 - x) << 64;
    uint64_t root = (uint64_t)sqrtl((long double)radicand);
    while ((u128)root * root > radicand)
        root--;
    while ((u128)(root + 1) * (root + 1) <= radicand)
        root++;
    return root;
}

void ref_geometry(uint32_t bin, uint32_t log2_np, uint32_t beta, uint32_t dc_frac,
                  uint32_t dc_ambig, uint64_t phase0, uint64_t phase1, uint64_t cell0,
                  uint32_t *win_idx, uint64_t *phase_start, uint64_t *phase_slope,
                  uint64_t *shift_start_low, uint32_t *shift_start_high,
                  uint64_t *shift_slope)
{
    int64_t np = 1ll << log2_np;
    int64_t dc = (int32_t)dc_frac;
    int64_t step = 1ll << (32 - log2_np);
    int64_t ceil_dc = dc >= 0 ? (dc + step - 1) / step : -((-dc) / step);
    int64_t k_low = ceil_dc - np / 2;
    int64_t idx = (((int64_t)bin - k_low) % np + np) % np;
    int64_t n = (int64_t)(int8_t)dc_ambig * np + k_low + idx;
    uint64_t n_abs = (uint64_t)(n < 0 ? -n : n);

    uint64_t b = (uint64_t)(((u128)beta * n_abs) << (32 - log2_np));
    uint64_t x = (uint64_t)(((u128)b * b) >> 64);
    int root_is_one = x == 0;
    uint64_t d = root_is_one ? 0 : isqrt_shifted(x);
    u128 d_full = root_is_one ? ((u128)1 << 64) : d;
    uint64_t e = (uint64_t)(((u128)x << 64) / (((u128)1 << 64) + d_full));
    u128 s_full = ((u128)e << 64) / d_full;
    uint64_t s = s_full >> 64 ? ~0ull : (uint64_t)s_full;

    *win_idx = (uint32_t)idx;
    *phase_start = (uint64_t)(((u128)phase0 * d) >> 32) + (root_is_one ? phase0 << 32 : 0);
    *phase_slope = (uint64_t)(((u128)phase1 * d) >> 32) + (root_is_one ? phase1 << 32 : 0);
    u128 shift = ((u128)cell0 * s) >> 32;
    *shift_start_low = (uint64_t)shift;
    *shift_start_high = (uint32_t)(shift >> 64);
    *shift_slope = s;
}

uint32_t ref_fp_mul(uint32_t a, uint32_t b) { return lip_fp_mul(a, b); }

#ifdef __cplusplus
}
#endif
