/* Radix-2^2 FFT of Lippe-IFP, bit-true and float64 */
#include "lip_fft.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "lip_fp.h"
#include "lip_tables.h"

#define TWO_PI 6.283185307179586476925286766559

enum stage_type { STAGE_R2, STAGE_BF2I, STAGE_BF2II };

static enum stage_type stage_type_of(int log2n, int stage)
{
    int m = log2n - 1 - stage;

    if ((log2n & 1) && stage == 0)
        return STAGE_R2;
    return (m & 1) ? STAGE_BF2I : STAGE_BF2II;
}

unsigned lip_bitrev(unsigned value, int bits)
{
    unsigned result = 0;
    int b;

    for (b = 0; b < bits; b++) {
        result = (result << 1) | (value & 1u);
        value >>= 1;
    }
    return result;
}

/* Exponent e of W_N^e applied to element i after a stage, or -1 for none */
static int twiddle_exponent(int log2n, int stage, unsigned i, int *log2_base)
{
    int m = log2n - 1 - stage;
    unsigned h = 1u << m;
    enum stage_type type = stage_type_of(log2n, stage);

    if (stage == log2n - 1 || type == STAGE_BF2I)
        return -1;
    if (type == STAGE_R2) {
        *log2_base = log2n;
        return (i & h) ? (int)(i & (h - 1)) : 0;
    }
    if (m < 2)
        return -1;
    {
        unsigned p = i & (4 * h - 1);
        unsigned k1 = (p >> (m + 1)) & 1u;
        unsigned k2 = (p >> m) & 1u;
        unsigned q = p & (h - 1);

        *log2_base = m + 2;
        return (int)(q * (k1 + 2 * k2));
    }
}

static unsigned table_index(int log2_base, unsigned exponent)
{
    return (exponent << (14 - log2_base)) & (LIP_TWIDDLE_COUNT - 1);
}

/*
 * The forward twiddle is the table pair with the sine word sign-flipped, so
 * W^0 is (1, -0) there. We read "-s[k]" as a sign flip because negation is
 * specified as one for zeros as well.
 */
void lip_twiddle_bt(int log2n, int inverse, unsigned exponent, uint32_t w[2])
{
    unsigned k = table_index(log2n, exponent);

    w[0] = lip_twiddle_cos[k];
    w[1] = inverse ? lip_twiddle_sin[k] : lip_fp_neg(lip_twiddle_sin[k]);
}

void lip_fft_bt(int log2n, int inverse, const uint32_t *in, uint32_t *out)
{
    unsigned n = 1u << log2n;
    uint32_t *x = malloc(2 * n * sizeof *x);
    int stage;
    unsigned i;
    unsigned k;

    memcpy(x, in, 2 * n * sizeof *x);

    for (stage = 0; stage < log2n; stage++) {
        int m = log2n - 1 - stage;
        unsigned h = 1u << m;
        enum stage_type type = stage_type_of(log2n, stage);

        /* Butterflies */
        for (i = 0; i < n; i++) {
            uint32_t a[2];
            uint32_t b[2];

            if (i & h)
                continue;
            a[0] = x[2 * i];
            a[1] = x[2 * i + 1];
            b[0] = x[2 * (i + h)];
            b[1] = x[2 * (i + h) + 1];
            if (type == STAGE_BF2II && (i & (2 * h))) {
                if (inverse)
                    lip_mul_plus_j(b, b);
                else
                    lip_mul_minus_j(b, b);
            }
            lip_cadd(a, b, &x[2 * i]);
            lip_csub(a, b, &x[2 * (i + h)]);
        }

        /* Twiddles */
        for (i = 0; i < n; i++) {
            int log2_base = 0;
            int e = twiddle_exponent(log2n, stage, i, &log2_base);
            uint32_t w[2];

            if (e < 0)
                continue;
            lip_twiddle_bt(log2_base, inverse, (unsigned)e, w);
            lip_cmul(&x[2 * i], w, &x[2 * i]);
        }
    }

    /* Natural order and inverse scaling */
    for (k = 0; k < n; k++) {
        unsigned source = lip_bitrev(k, log2n);

        out[2 * k] = x[2 * source];
        out[2 * k + 1] = x[2 * source + 1];
        if (inverse)
            lip_cscale_pow2(&out[2 * k], log2n, &out[2 * k]);
    }
    free(x);
}

/* libm cos and sin of 2*pi*k/16384, computed once */
static const double *libm_twiddles(void)
{
    static double table[2 * LIP_TWIDDLE_COUNT];
    static int ready;
    unsigned k;

    if (!ready) {
        for (k = 0; k < LIP_TWIDDLE_COUNT; k++) {
            double angle = TWO_PI * (double)k / LIP_TWIDDLE_COUNT;

            table[2 * k] = cos(angle);
            table[2 * k + 1] = sin(angle);
        }
        ready = 1;
    }
    return table;
}

void lip_fft_f64(int log2n, int inverse, const double *in, double *out)
{
    const double *twiddles = libm_twiddles();
    unsigned n = 1u << log2n;
    double *x = malloc(2 * n * sizeof *x);
    int stage;
    unsigned i;
    unsigned k;

    memcpy(x, in, 2 * n * sizeof *x);

    for (stage = 0; stage < log2n; stage++) {
        int m = log2n - 1 - stage;
        unsigned h = 1u << m;
        enum stage_type type = stage_type_of(log2n, stage);

        /* Butterflies */
        for (i = 0; i < n; i++) {
            double a_re, a_im, b_re, b_im;

            if (i & h)
                continue;
            a_re = x[2 * i];
            a_im = x[2 * i + 1];
            b_re = x[2 * (i + h)];
            b_im = x[2 * (i + h) + 1];
            if (type == STAGE_BF2II && (i & (2 * h))) {
                double t = b_re;

                if (inverse) {
                    b_re = -b_im;
                    b_im = t;
                } else {
                    b_re = b_im;
                    b_im = -t;
                }
            }
            x[2 * i] = a_re + b_re;
            x[2 * i + 1] = a_im + b_im;
            x[2 * (i + h)] = a_re - b_re;
            x[2 * (i + h) + 1] = a_im - b_im;
        }

        /* Twiddles */
        for (i = 0; i < n; i++) {
            int log2_base = 0;
            int e = twiddle_exponent(log2n, stage, i, &log2_base);
            unsigned k;
            double c, s, re, im;

            if (e < 0)
                continue;
            k = table_index(log2_base, (unsigned)e);
            c = twiddles[2 * k];
            s = inverse ? twiddles[2 * k + 1] : -twiddles[2 * k + 1];
            re = x[2 * i] * c - x[2 * i + 1] * s;
            im = x[2 * i] * s + x[2 * i + 1] * c;
            x[2 * i] = re;
            x[2 * i + 1] = im;
        }
    }

    /* Natural order and inverse scaling */
    for (k = 0; k < n; k++) {
        unsigned source = lip_bitrev(k, log2n);

        out[2 * k] = x[2 * source];
        out[2 * k + 1] = x[2 * source + 1];
        if (inverse) {
            out[2 * k] = ldexp(out[2 * k], -log2n);
            out[2 * k + 1] = ldexp(out[2 * k + 1], -log2n);
        }
    }
    free(x);
}
