/* Bit-true binary32 operators of Lippe-IFP */
#include "lip_fp.h"

#include <math.h>
#include <stdint.h>
#include <string.h>

#define SIGN_BIT 0x80000000u
#define EXP_MASK 0x7F800000u
#define FRAC_MASK 0x007FFFFFu

static int is_nan(uint32_t a)
{
    return (a & EXP_MASK) == EXP_MASK && (a & FRAC_MASK) != 0;
}

static int is_inf(uint32_t a)
{
    return (a & ~SIGN_BIT) == EXP_MASK;
}

/* Subnormal and zero inputs both read as zero */
static int is_zero(uint32_t a)
{
    return (a & EXP_MASK) == 0;
}

/* Exact double of a normal or zero word, built from its fields */
static double finite_value(uint32_t a)
{
    uint64_t exponent = (a >> 23) & 0xFF;
    uint64_t bits;
    double value;

    if (exponent == 0)
        return (a & SIGN_BIT) ? -0.0 : 0.0;
    bits = ((uint64_t)(a & SIGN_BIT) << 32) | ((exponent + 896) << 52) |
           ((uint64_t)(a & FRAC_MASK) << 29);
    memcpy(&value, &bits, sizeof value);
    return value;
}

/*
 * Round a nonzero normal double to 24 significand bits at unbounded exponent
 * range, then flush or overflow. Every caller passes the correctly rounded
 * double of the exact result, and 53 >= 2*24 + 2 bits make that second
 * rounding give the same word as rounding the exact result once.
 */
static uint32_t round_binary32(double value)
{
    uint64_t bits;
    uint64_t significand;
    uint64_t rest;
    int exponent;
    uint32_t sign;

    memcpy(&bits, &value, sizeof bits);
    sign = (uint32_t)(bits >> 32) & SIGN_BIT;
    exponent = (int)((bits >> 52) & 0x7FF) - 1023 + 127;
    significand = (bits & 0x000FFFFFFFFFFFFFull) | 0x0010000000000000ull;
    rest = significand & 0x1FFFFFFFull;
    significand >>= 29;
    if (rest > 0x10000000ull || (rest == 0x10000000ull && (significand & 1)))
        significand++;
    if (significand == 0x1000000ull) {
        significand >>= 1;
        exponent++;
    }
    if (exponent < 1)
        return sign;
    if (exponent > 254)
        return sign | EXP_MASK;
    return sign | ((uint32_t)exponent << 23) |
           ((uint32_t)significand & FRAC_MASK);
}

static int is_normal(uint32_t a)
{
    uint32_t exponent = a & EXP_MASK;

    return exponent != 0 && exponent != EXP_MASK;
}

uint32_t lip_fp_add(uint32_t a, uint32_t b)
{
    double sum;

    /* Exact in double for exponent gaps up to 29, correctly rounded beyond */
    if (is_normal(a) && is_normal(b)) {
        sum = finite_value(a) + finite_value(b);
        return sum == 0.0 ? 0u : round_binary32(sum);
    }

    if (is_nan(a) || is_nan(b))
        return LIP_FP_QNAN;
    if (is_inf(a) && is_inf(b))
        return ((a ^ b) & SIGN_BIT) ? LIP_FP_QNAN : a;
    if (is_inf(a))
        return a;
    if (is_inf(b))
        return b;

    if (is_zero(a) && is_zero(b))
        return (a & b & SIGN_BIT) ? SIGN_BIT : 0u;
    return is_zero(a) ? b : a;
}

uint32_t lip_fp_neg(uint32_t a)
{
    return a ^ SIGN_BIT;
}

uint32_t lip_fp_sub(uint32_t a, uint32_t b)
{
    return lip_fp_add(a, lip_fp_neg(b));
}

uint32_t lip_fp_mul(uint32_t a, uint32_t b)
{
    uint32_t sign = (a ^ b) & SIGN_BIT;

    /* Two 24-bit significands, so the double product is exact */
    if (is_normal(a) && is_normal(b))
        return round_binary32(finite_value(a) * finite_value(b));

    if (is_nan(a) || is_nan(b))
        return LIP_FP_QNAN;
    if (is_inf(a) || is_inf(b)) {
        if (is_zero(a) || is_zero(b))
            return LIP_FP_QNAN;
        return sign | EXP_MASK;
    }
    return sign;
}

uint32_t lip_fp_scale_pow2(uint32_t a, int n)
{
    int biased = (int)((a >> 23) & 0xFF);

    if (biased == 0xFF || (a & ~SIGN_BIT) == 0)
        return a;
    biased -= n;
    if (biased <= 0)
        return a & SIGN_BIT;
    return (a & ~EXP_MASK) | ((uint32_t)biased << 23);
}

void lip_cmul(const uint32_t x[2], const uint32_t w[2], uint32_t y[2])
{
    uint32_t ac = lip_fp_mul(x[0], w[0]);
    uint32_t bd = lip_fp_mul(x[1], w[1]);
    uint32_t ad = lip_fp_mul(x[0], w[1]);
    uint32_t bc = lip_fp_mul(x[1], w[0]);

    y[0] = lip_fp_sub(ac, bd);
    y[1] = lip_fp_add(ad, bc);
}

void lip_cmul_real(const uint32_t x[2], uint32_t w, uint32_t y[2])
{
    uint32_t re = lip_fp_mul(w, x[0]);
    uint32_t im = lip_fp_mul(w, x[1]);

    y[0] = re;
    y[1] = im;
}

void lip_cadd(const uint32_t a[2], const uint32_t b[2], uint32_t y[2])
{
    uint32_t re = lip_fp_add(a[0], b[0]);
    uint32_t im = lip_fp_add(a[1], b[1]);

    y[0] = re;
    y[1] = im;
}

void lip_csub(const uint32_t a[2], const uint32_t b[2], uint32_t y[2])
{
    uint32_t re = lip_fp_sub(a[0], b[0]);
    uint32_t im = lip_fp_sub(a[1], b[1]);

    y[0] = re;
    y[1] = im;
}

void lip_conj(const uint32_t x[2], uint32_t y[2])
{
    y[0] = x[0];
    y[1] = lip_fp_neg(x[1]);
}

void lip_mul_minus_j(const uint32_t x[2], uint32_t y[2])
{
    uint32_t re = x[1];
    uint32_t im = lip_fp_neg(x[0]);

    y[0] = re;
    y[1] = im;
}

void lip_mul_plus_j(const uint32_t x[2], uint32_t y[2])
{
    uint32_t re = lip_fp_neg(x[1]);
    uint32_t im = x[0];

    y[0] = re;
    y[1] = im;
}

void lip_cscale_pow2(const uint32_t x[2], int n, uint32_t y[2])
{
    y[0] = lip_fp_scale_pow2(x[0], n);
    y[1] = lip_fp_scale_pow2(x[1], n);
}

uint32_t lip_fp_from_int(int32_t value)
{
    if (value == 0)
        return 0u;
    return round_binary32((double)value);
}

void lip_raw_to_complex(uint32_t raw, uint32_t y[2])
{
    int16_t in_phase = (int16_t)(raw & 0xFFFFu);
    int16_t quadrature = (int16_t)(raw >> 16);

    y[0] = lip_fp_from_int(in_phase);
    y[1] = lip_fp_from_int(quadrature);
}

/* Host doubles round once to binary32 with the same flush rules */
uint32_t lip_fp_from_double(double value)
{
    if (isnan(value))
        return LIP_FP_QNAN;
    if (isinf(value))
        return (value < 0.0 ? SIGN_BIT : 0u) | EXP_MASK;
    if (value == 0.0)
        return signbit(value) ? SIGN_BIT : 0u;
    return round_binary32(value);
}

double lip_fp_to_double(uint32_t a)
{
    float value;

    memcpy(&value, &a, sizeof value);
    return (double)value;
}
