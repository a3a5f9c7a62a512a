/* Phase path of Lippe-IFP: chirp, sincos, geometry engine, pass C */
#include "lip_phase.h"

#include <math.h>
#include <stdlib.h>

#include "lip_fp.h"
#include "lip_sincos_table.h"

#define TWO_PI 6.283185307179586476925286766559

/* Unsigned 128-bit arithmetic in plain C99 */

struct wide {
    uint64_t high;
    uint64_t low;
};

static struct wide wide_make(uint64_t high, uint64_t low)
{
    struct wide value;

    value.high = high;
    value.low = low;
    return value;
}

static struct wide wide_mul(uint64_t a, uint64_t b)
{
    uint64_t a_low = a & 0xFFFFFFFFu, a_high = a >> 32;
    uint64_t b_low = b & 0xFFFFFFFFu, b_high = b >> 32;
    uint64_t low_low = a_low * b_low;
    uint64_t high_low = a_high * b_low;
    uint64_t low_high = a_low * b_high;
    uint64_t high_high = a_high * b_high;
    uint64_t middle = (low_low >> 32) + (high_low & 0xFFFFFFFFu) +
                      (low_high & 0xFFFFFFFFu);

    return wide_make(high_high + (high_low >> 32) + (low_high >> 32) +
                         (middle >> 32),
                     (middle << 32) | (low_low & 0xFFFFFFFFu));
}

static struct wide wide_add(struct wide a, struct wide b)
{
    uint64_t low = a.low + b.low;

    return wide_make(a.high + b.high + (low < a.low), low);
}

static struct wide wide_sub(struct wide a, struct wide b)
{
    return wide_make(a.high - b.high - (a.low < b.low), a.low - b.low);
}

static int wide_less(struct wide a, struct wide b)
{
    return a.high < b.high || (a.high == b.high && a.low < b.low);
}

static struct wide wide_shift_right(struct wide a, unsigned bits)
{
    if (bits == 0)
        return a;
    if (bits >= 64)
        return wide_make(0, a.high >> (bits - 64));
    return wide_make(a.high >> bits, (a.low >> bits) | (a.high << (64 - bits)));
}

static struct wide wide_shift_left(struct wide a, unsigned bits)
{
    if (bits == 0)
        return a;
    if (bits >= 64)
        return wide_make(a.low << (bits - 64), 0);
    return wide_make((a.high << bits) | (a.low >> (64 - bits)), a.low << bits);
}

/* (a * b) >> bits, for results known to fit 64 bits */
static uint64_t mul_shift(uint64_t a, uint64_t b, unsigned bits)
{
    return wide_shift_right(wide_mul(a, b), bits).low;
}

/* Truncating quotient by restoring division, the divisor below 2^126 */
static struct wide wide_divide(struct wide numerator, struct wide divisor)
{
    struct wide quotient = wide_make(0, 0);
    struct wide remainder = wide_make(0, 0);
    int bit;

    for (bit = 127; bit >= 0; bit--) {
        uint64_t next = bit >= 64 ? (numerator.high >> (bit - 64)) & 1u
                                  : (numerator.low >> bit) & 1u;

        remainder = wide_shift_left(remainder, 1);
        remainder.low |= next;
        quotient = wide_shift_left(quotient, 1);
        if (!wide_less(remainder, divisor)) {
            remainder = wide_sub(remainder, divisor);
            quotient.low |= 1u;
        }
    }
    return quotient;
}

/* Truncating square root, digit by digit */
static uint64_t wide_sqrt(struct wide radicand)
{
    struct wide root = wide_make(0, 0);
    struct wide remainder = wide_make(0, 0);
    int pair;

    for (pair = 63; pair >= 0; pair--) {
        struct wide trial;
        uint64_t digits = pair >= 32
                              ? (radicand.high >> (2 * (pair - 32))) & 3u
                              : (radicand.low >> (2 * pair)) & 3u;

        remainder = wide_shift_left(remainder, 2);
        remainder.low |= digits;
        trial = wide_shift_left(root, 2);
        trial.low |= 1u;
        root = wide_shift_left(root, 1);
        if (!wide_less(remainder, trial)) {
            remainder = wide_sub(remainder, trial);
            root.low |= 1u;
        }
    }
    return root.low;
}

/* Geometry words */

uint64_t lip_geo_pair(const struct lip_job *job, int word)
{
    return (uint64_t)job->geo[word] | ((uint64_t)job->geo[word + 1] << 32);
}

static int64_t floor_shift(int64_t value, unsigned bits)
{
    int64_t divisor = (int64_t)1 << bits;
    int64_t quotient = value / divisor;

    if (value % divisor != 0 && value < 0)
        quotient--;
    return quotient;
}

/* Sincos */

/* Binary32 of value * 2^-62 for 0 <= value <= 2^62, ties to even */
static uint32_t fixed_to_binary32(uint64_t value)
{
    int top = 63;
    uint64_t significand, rest, half;
    int shift, exponent;

    if (value == 0)
        return 0;
    while (!((value >> top) & 1u))
        top--;
    shift = top - 23;
    if (shift <= 0) {
        significand = value << -shift;
    } else {
        significand = value >> shift;
        rest = value & ((1ull << shift) - 1);
        half = 1ull << (shift - 1);
        if (rest > half || (rest == half && (significand & 1u)))
            significand++;
        if (significand == (1ull << 24)) {
            significand >>= 1;
            top++;
        }
    }
    exponent = top - 62 + 127;
    return ((uint32_t)exponent << 23) | ((uint32_t)significand & 0x7FFFFFu);
}

static uint32_t negate_nonzero(uint32_t word)
{
    return word ? word ^ 0x80000000u : word;
}

void lip_sincos(uint32_t phase, uint32_t result[2])
{
    unsigned octant = phase >> 29;
    uint64_t f = phase & 0x1FFFFFFFu;
    uint64_t t = (octant & 1u) ? (1ull << 29) - f : f;
    unsigned k = (unsigned)(t >> 20);
    uint64_t e = t & 0xFFFFFu;
    uint64_t angle = e * LIP_SC_ANGLE;
    uint64_t u = angle >> 10;
    uint64_t v = angle >> 32;
    uint64_t half = (v * v) >> 19;
    uint64_t cube = mul_shift(mul_shift(half, LIP_SC_THIRD, 32), v, 40);
    uint64_t sin_e = u - cube;
    uint64_t c = lip_sc_cos[k];
    uint64_t s = lip_sc_sin[k];
    uint64_t sin_fixed = (s << 22) - mul_shift(s, half, 40) +
                         mul_shift(c, sin_e, 40);
    uint64_t cos_fixed = (c << 22) - mul_shift(c, half, 40) -
                         mul_shift(s, sin_e, 40);
    uint32_t ys = fixed_to_binary32(sin_fixed);
    uint32_t yc = fixed_to_binary32(cos_fixed);

    switch (octant) {
    case 0:
        result[0] = yc;
        result[1] = ys;
        break;
    case 1:
        result[0] = ys;
        result[1] = yc;
        break;
    case 2:
        result[0] = negate_nonzero(ys);
        result[1] = yc;
        break;
    case 3:
        result[0] = negate_nonzero(yc);
        result[1] = ys;
        break;
    case 4:
        result[0] = negate_nonzero(yc);
        result[1] = negate_nonzero(ys);
        break;
    case 5:
        result[0] = negate_nonzero(ys);
        result[1] = negate_nonzero(yc);
        break;
    case 6:
        result[0] = ys;
        result[1] = negate_nonzero(yc);
        break;
    default:
        result[0] = yc;
        result[1] = negate_nonzero(ys);
        break;
    }
}

static void phasor_f64(uint64_t phase, double result[2])
{
    double angle = TWO_PI * ldexp((double)(phase >> 11), -53);

    result[0] = cos(angle);
    result[1] = sin(angle);
}

/* Range chirp */

void lip_phase_chirp_line(const struct lip_job *job, uint32_t *phasors,
                          double *phasors_f64)
{
    uint64_t a = lip_geo_pair(job, LIP_GEO_CHIRP_A);
    uint64_t length = job->chirp_length;
    uint64_t phase = a * (length * length / 4);
    uint64_t step = a * (1u - length);
    unsigned n;

    for (n = 0; n < length; n++) {
        lip_sincos((uint32_t)(phase >> 32), &phasors[2 * n]);
        phasor_f64(phase, &phasors_f64[2 * n]);
        phase += step;
        step += 2 * a;
    }
}

/* Geometry engine */

void lip_phase_bin(const struct lip_job *job, unsigned bin,
                   struct lip_bin_geometry *geometry)
{
    int log2_np = job->log2_np;
    int64_t pulses = (int64_t)1 << log2_np;
    int64_t centroid = (int32_t)job->geo[LIP_GEO_DC_FRAC];
    int64_t ambiguity = (int8_t)(job->geo[LIP_GEO_DC_AMBIG] & 0xFFu);
    uint64_t beta = job->geo[LIP_GEO_BETA];
    int64_t low_bin = floor_shift(centroid + ((int64_t)1 << (32 - log2_np)) - 1,
                                  32 - log2_np) -
                      pulses / 2;
    int64_t index = ((int64_t)bin - low_bin) % pulses;
    uint64_t magnitude, b;
    struct wide quotient;

    if (index < 0)
        index += pulses;
    geometry->window_index = (unsigned)index;
    geometry->frequency = ambiguity * pulses + low_bin + index;

    magnitude = (uint64_t)(geometry->frequency < 0 ? -geometry->frequency
                                                   : geometry->frequency);
    b = (beta * magnitude) << (32 - log2_np);
    geometry->x = wide_mul(b, b).high;

    /* D = sqrt(1 - x), with the radicand 2^128 when x is zero */
    if (geometry->x == 0) {
        geometry->d_high = 1;
        geometry->d_low = 0;
    } else {
        geometry->d_high = 0;
        geometry->d_low = wide_sqrt(wide_make(0 - geometry->x, 0));
    }

    /* 1 - D as x / (1 + D) */
    geometry->e =
        wide_divide(wide_make(geometry->x, 0),
                    wide_make(1u + geometry->d_high, geometry->d_low))
            .low;

    /* 1/D - 1 as (1 - D) / D, saturating */
    quotient = wide_divide(wide_make(geometry->e, 0),
                           wide_make(geometry->d_high, geometry->d_low));
    geometry->s = quotient.high ? UINT64_MAX : quotient.low;

    /* Line start values and slopes */
    {
        uint64_t phase0 = lip_geo_pair(job, LIP_GEO_PHASE0);
        uint64_t phase1 = lip_geo_pair(job, LIP_GEO_PHASE1);
        uint64_t cell0 = lip_geo_pair(job, LIP_GEO_CELL0);
        struct wide product0 = wide_mul(phase0, geometry->d_low);
        struct wide product1 = wide_mul(phase1, geometry->d_low);
        struct wide start;

        if (geometry->d_high) {
            product0.high += phase0;
            product1.high += phase1;
        }
        geometry->f0 = wide_shift_right(product0, 32).low;
        geometry->f1 = wide_shift_right(product1, 32).low;
        start = wide_shift_right(wide_mul(cell0, geometry->s), 32);
        geometry->h0_high = start.high;
        geometry->h0_low = start.low;
        geometry->h1 = geometry->s;
    }
}

void lip_phase_shift(const struct lip_bin_geometry *geometry, unsigned cell,
                     unsigned *offset, unsigned *phase, int *saturated)
{
    struct wide shift = wide_add(wide_make(geometry->h0_high, geometry->h0_low),
                                 wide_mul(cell, geometry->h1));
    struct wide limit = wide_make(64, 0);

    if (wide_less(limit, shift))
        *saturated = 1;
    if (!wide_less(shift, limit)) {
        *offset = 64;
        *phase = 0;
        return;
    }
    *offset = (unsigned)shift.high;
    *phase = (unsigned)(shift.low >> 58);
}

/* Azimuth filter of pass C */

int lip_phase_filter_bin(const struct lip_job *job, const uint32_t *window,
                         const double *window_f64, unsigned bin,
                         unsigned cells, uint32_t *column, double *column_f64,
                         int *saturated)
{
    struct lip_bin_geometry geometry;
    uint64_t phase;
    unsigned r;

    lip_phase_bin(job, bin, &geometry);
    phase = geometry.f0;
    for (r = 0; r < cells; r++) {
        uint32_t phasor[2], filter[2];
        double ideal[2], weight = window_f64[geometry.window_index];
        double a = column_f64[2 * r], b = column_f64[2 * r + 1];
        double c, d;
        unsigned offset, shift_phase;

        lip_phase_shift(&geometry, r, &offset, &shift_phase, saturated);

        lip_sincos((uint32_t)(phase >> 32), phasor);
        lip_cmul_real(phasor, window[geometry.window_index], filter);
        lip_cmul(&column[2 * r], filter, &column[2 * r]);

        phasor_f64(phase, ideal);
        c = weight * ideal[0];
        d = weight * ideal[1];
        column_f64[2 * r] = a * c - b * d;
        column_f64[2 * r + 1] = a * d + b * c;
        phase += geometry.f1;
    }
    return 0;
}
