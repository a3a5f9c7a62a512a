/* Raw scenes and expected lag-one sums for the lip_dce testbench */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

enum { BLOCK_CELLS = 64 };

enum scene_kind {
    SCENE_RANDOM = 0,
    SCENE_CORNERS = 1,
    SCENE_TONE = 2
};

static uint32_t *raw;
static unsigned cells;
static unsigned pulses;
static uint64_t *sums;
static uint64_t rng;

static uint64_t next_random(void)
{
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
}

static uint32_t pack(int32_t i, int32_t q)
{
    return ((uint32_t)(uint16_t)q << 16) | (uint16_t)i;
}

/* Uniform int16 with the two extremes drawn one time in eight each */
static int32_t random_int16(void)
{
    unsigned pick = (unsigned)(next_random() >> 40) & 15u;

    if (pick == 0)
        return -32768;
    if (pick == 1)
        return 32767;
    return (int16_t)(next_random() >> 48);
}

/*
 * Full-scale corners stepped by a quarter turn per pulse. The corner order is
 * a rotation by +90 degrees, so the block's direction picks whether the sums
 * grow along +re, +im, -re or -im at about 2^31 per cell and pulse.
 */
static uint32_t corner_sample(unsigned cell, unsigned pulse, unsigned start)
{
    static const int32_t corner_i[4] = {-32768, 32767, 32767, -32768};
    static const int32_t corner_q[4] = {-32768, -32768, 32767, 32767};
    unsigned k = (start + ((cell / BLOCK_CELLS) & 3) * pulse) & 3;

    return pack(corner_i[k], corner_q[k]);
}

static uint32_t tone_sample(unsigned cell, unsigned pulse, double doppler)
{
    double phase = 6.283185307179586 * (doppler * pulse + 0.01 * cell);
    int32_t noise_i = (int32_t)(next_random() >> 59) - 16;
    int32_t noise_q = (int32_t)(next_random() >> 59) - 16;

    return pack((int32_t)lrint(1000.0 * cos(phase)) + noise_i,
                (int32_t)lrint(1000.0 * sin(phase)) + noise_q);
}

void dce_scene(int seed, int kind, int log2_nr, int n_pulses)
{
    unsigned blocks;
    unsigned p, r;
    unsigned zero_pulse;
    unsigned *start;

    cells = 1u << log2_nr;
    pulses = (unsigned)n_pulses;
    blocks = cells / BLOCK_CELLS;
    rng = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(unsigned)seed << 17);
    free(raw);
    free(sums);
    raw = (uint32_t *)malloc((size_t)cells * pulses * sizeof *raw);
    sums = (uint64_t *)calloc(2 * blocks, sizeof *sums);
    start = (unsigned *)malloc(cells * sizeof *start);
    for (r = 0; r < cells; r++)
        start[r] = (unsigned)(next_random() >> 62);

    /* A zero-filled pulse, as ingest writes for a pulse-count gap */
    zero_pulse = 1 + (unsigned)(next_random() % (pulses - 1));

    for (p = 0; p < pulses; p++) {
        for (r = 0; r < cells; r++) {
            uint32_t word;

            switch (kind) {
            case SCENE_CORNERS:
                word = corner_sample(r, p, start[r]);
                break;
            case SCENE_TONE:
                word = tone_sample(r, p, 0.37);
                break;
            default:
                word = (p == zero_pulse) ? 0 : pack(random_int16(), random_int16());
                break;
            }
            raw[(size_t)p * cells + r] = word;
        }
    }
    free(start);

    /* Lag-one sums, wrapping modulo 2^64 */
    for (p = 1; p < pulses; p++) {
        for (r = 0; r < cells; r++) {
            uint32_t before = raw[(size_t)(p - 1) * cells + r];
            uint32_t now = raw[(size_t)p * cells + r];
            int64_t i0 = (int16_t)(before & 0xFFFFu);
            int64_t q0 = (int16_t)(before >> 16);
            int64_t i1 = (int16_t)(now & 0xFFFFu);
            int64_t q1 = (int16_t)(now >> 16);
            uint64_t *sum = &sums[2 * (r / BLOCK_CELLS)];

            sum[0] += (uint64_t)(i1 * i0 + q1 * q0);
            sum[1] += (uint64_t)(q1 * i0 - i1 * q0);
        }
    }
}

unsigned dce_sample(int pulse, int cell)
{
    return raw[(size_t)pulse * cells + (unsigned)cell];
}

long long dce_expect(int block, int part)
{
    return (long long)sums[2 * block + part];
}

/* Largest magnitude of any expected sum, to show a case exceeds 32 bits */
long long dce_peak(void)
{
    unsigned k;
    uint64_t peak = 0;

    for (k = 0; k < 2 * (cells / BLOCK_CELLS); k++) {
        int64_t value = (int64_t)sums[k];
        uint64_t magnitude = value < 0 ? 0 - (uint64_t)value : (uint64_t)value;

        if (magnitude > peak)
            peak = magnitude;
    }
    return (long long)peak;
}

#ifdef __cplusplus
}
#endif
