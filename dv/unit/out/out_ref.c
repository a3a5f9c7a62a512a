/* Reference of the detected power arithmetic for the lip_out unit test,
 * written from the arithmetic specification: binary32 add and multiply with
 * round to nearest even, flush to zero and one quiet NaN, and the uint16
 * conversion. Sums and products are formed in double, where a product of
 * two binary32 values is exact and a sum is rounded once to 53 bits, which
 * leaves the rounding to 24 bits unchanged. */
#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

static const uint32_t QNAN = 0x7FC00000u;

static int is_nan(uint32_t x) { return (x & 0x7F800000u) == 0x7F800000u && (x & 0x007FFFFFu); }

/* A subnormal operand reads as zero of its sign */
static double operand(uint32_t x)
{
    float f;

    if ((x & 0x7F800000u) == 0) x &= 0x80000000u;
    memcpy(&f, &x, sizeof f);
    return (double)f;
}

/* Round an exact or once-rounded double to binary32 as if the exponent were
 * unbounded, then flush below 2^-126 and overflow to infinity. */
static uint32_t round_binary32(double value)
{
    uint32_t sign = signbit(value) ? 0x80000000u : 0;
    double magnitude = fabs(value);
    double mantissa;
    int exponent;
    double scaled;
    float f;
    uint32_t bits;

    if (isnan(value)) return QNAN;
    if (isinf(value)) return sign | 0x7F800000u;
    if (magnitude == 0.0) return sign;

    mantissa = frexp(magnitude, &exponent); /* magnitude = mantissa * 2^exponent */
    scaled = nearbyint(ldexp(mantissa, 24));  /* default mode: ties to even */
    magnitude = ldexp(scaled, exponent - 24);

    if (magnitude < ldexp(1.0, -126)) return sign;
    if (magnitude >= ldexp(1.0, 128)) return sign | 0x7F800000u;
    f = (float)magnitude;
    memcpy(&bits, &f, sizeof bits);
    return sign | bits;
}

uint32_t out_ref_add(uint32_t a, uint32_t b)
{
    double x = operand(a);
    double y = operand(b);

    if (is_nan(a) || is_nan(b)) return QNAN;
    if (isinf(x) && isinf(y) && signbit(x) != signbit(y)) return QNAN;
    if (x == 0.0 && y == 0.0) return (signbit(x) && signbit(y)) ? 0x80000000u : 0;
    if (x + y == 0.0 && !isinf(x)) return 0;
    return round_binary32(x + y);
}

uint32_t out_ref_mul(uint32_t a, uint32_t b)
{
    double x = operand(a);
    double y = operand(b);

    if (is_nan(a) || is_nan(b)) return QNAN;
    if ((isinf(x) && y == 0.0) || (isinf(y) && x == 0.0)) return QNAN;
    return round_binary32(x * y);
}

/* uint16 pixel of a binary32 value; *saturated tells whether it was clamped */
uint32_t out_ref_u16(uint32_t v, int *saturated)
{
    double x = operand(v);
    double n;

    *saturated = 0;
    if (is_nan(v)) {
        *saturated = 1;
        return 65535;
    }
    if (isinf(x)) {
        *saturated = 1;
        return x > 0 ? 65535 : 0;
    }
    n = nearbyint(x);
    if (n > 65535.0) {
        *saturated = 1;
        return 65535;
    }
    if (n < 0.0) {
        *saturated = 1;
        return 0;
    }
    return (uint32_t)n;
}

#ifdef __cplusplus
}
#endif
