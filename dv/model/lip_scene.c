/* Raw scenes, window tables and replicas for Lippe-IFP tests */
#include "lip_scene.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lip_fp.h"

#define PI 3.14159265358979323846264338328

double lip_geometry_cell_spacing(const struct lip_geometry *geometry)
{
    return LIP_SPEED_OF_LIGHT / (2.0 * geometry->sample_rate);
}

unsigned lip_geometry_chirp_samples(const struct lip_geometry *geometry)
{
    return (unsigned)floor(geometry->pulse_length * geometry->sample_rate +
                           0.5);
}

void lip_geometry_strip(struct lip_geometry *geometry, double wavelength,
                        double range_first, double centroid_ratio,
                        double sample_rate)
{
    memset(geometry, 0, sizeof *geometry);
    geometry->wavelength = wavelength;
    geometry->velocity = 7500.0;
    geometry->prf = 2000.0;
    geometry->sample_rate = sample_rate;
    geometry->chirp_rate = 1.25e14;
    geometry->pulse_length = 0.64e-6;
    geometry->range_first = range_first;
    geometry->doppler_centroid = centroid_ratio * geometry->prf;
    geometry->beamwidth = 0.8 * geometry->prf * geometry->wavelength /
                          (2.0 * geometry->velocity);
}

static double chirp_phase(const struct lip_geometry *geometry, double time)
{
    double centred = time - 0.5 * geometry->pulse_length;

    return PI * geometry->chirp_rate * centred * centred;
}

void lip_scene_echo(const struct lip_geometry *geometry,
                    const struct lip_target *targets, int target_count,
                    unsigned cells, unsigned pulses, double *echo)
{
    double speed = geometry->velocity;
    double start = 2.0 * geometry->range_first / LIP_SPEED_OF_LIGHT;
    size_t i;
    unsigned p, n;
    int t;

    for (i = 0; i < (size_t)2 * cells * pulses; i++)
        echo[i] = 0.0;

    for (t = 0; t < target_count; t++) {
        const struct lip_target *target = &targets[t];
        double range0 = target->range;

        /* Beam centre is where the target Doppler equals the centroid */
        double centre_time = target->pulse / geometry->prf -
                             geometry->doppler_centroid *
                                 geometry->wavelength * range0 /
                                 (2.0 * speed * speed);
        double half_beam = 0.5 * geometry->beamwidth * range0 / speed;

        for (p = 0; p < pulses; p++) {
            double slow = p / geometry->prf;
            double along = speed * (slow - target->pulse / geometry->prf);
            double range = sqrt(range0 * range0 + along * along);
            double delay = 2.0 * range / LIP_SPEED_OF_LIGHT - start;
            double carrier = -4.0 * PI * range / geometry->wavelength;
            int first, last, k;

            if (fabs(slow - centre_time) > half_beam)
                continue;
            first = (int)ceil(delay * geometry->sample_rate);
            last = (int)floor((delay + geometry->pulse_length) *
                              geometry->sample_rate);
            if (first < 0)
                first = 0;
            if (last > (int)cells - 1)
                last = (int)cells - 1;

            for (k = first; k <= last; k++) {
                double time = k / geometry->sample_rate - delay;
                double phase;

                if (time < 0.0 || time >= geometry->pulse_length)
                    continue;
                phase = carrier + chirp_phase(geometry, time);
                n = (unsigned)k;
                echo[2 * ((size_t)p * cells + n)] +=
                    target->amplitude * cos(phase);
                echo[2 * ((size_t)p * cells + n) + 1] +=
                    target->amplitude * sin(phase);
            }
        }
    }
}

static int16_t saturate(double value)
{
    double rounded = floor(value + 0.5);

    if (rounded > 32767.0)
        return 32767;
    if (rounded < -32768.0)
        return -32768;
    return (int16_t)rounded;
}

void lip_scene_quantize(const double *echo, double scale, size_t samples,
                        uint32_t *raw)
{
    size_t i;

    for (i = 0; i < samples; i++) {
        uint16_t in_phase = (uint16_t)saturate(scale * echo[2 * i]);
        uint16_t quadrature = (uint16_t)saturate(scale * echo[2 * i + 1]);

        raw[i] = (uint32_t)in_phase | ((uint32_t)quadrature << 16);
    }
}

/* splitmix64, so scenes do not depend on the C library */
static uint64_t next_random(uint64_t *state)
{
    uint64_t z = (*state += 0x9E3779B97F4A7C15ull);

    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

static double uniform_open(uint64_t *state)
{
    return ((double)(next_random(state) >> 11) + 0.5) / 9007199254740992.0;
}

void lip_scene_random(uint64_t seed, double sigma, size_t samples,
                      uint32_t *raw)
{
    uint64_t state = seed;
    size_t i;

    for (i = 0; i < samples; i++) {
        double radius = sigma * sqrt(-2.0 * log(uniform_open(&state)));
        double angle = 2.0 * PI * uniform_open(&state);
        uint16_t in_phase = (uint16_t)saturate(radius * cos(angle));
        uint16_t quadrature = (uint16_t)saturate(radius * sin(angle));

        raw[i] = (uint32_t)in_phase | ((uint32_t)quadrature << 16);
    }
}

void lip_scene_write_ring(const struct lip_channel *channel, uint32_t p0,
                          unsigned pulses, const uint32_t *raw,
                          const struct lip_memory *memory)
{
    unsigned cells = 1u << channel->log2_nr;
    uint32_t slot_mask = (uint32_t)((1ull << channel->log2_slots) - 1);
    uint8_t *bytes = malloc((size_t)cells * 4);
    unsigned p, r;

    for (p = 0; p < pulses; p++) {
        uint32_t count = p0 + p;
        uint32_t slot = count & slot_mask;

        for (r = 0; r < cells; r++) {
            uint32_t word = raw[(size_t)p * cells + r];

            bytes[4 * r] = (uint8_t)word;
            bytes[4 * r + 1] = (uint8_t)(word >> 8);
            bytes[4 * r + 2] = (uint8_t)(word >> 16);
            bytes[4 * r + 3] = (uint8_t)(word >> 24);
        }
        memory->write(memory->context,
                      channel->ring_base + (uint64_t)slot * cells * 4, bytes,
                      (size_t)cells * 4);
        lip_memory_write_word(memory, channel->status_base + slot * 8ull,
                              count);
        lip_memory_write_word(memory, channel->status_base + slot * 8ull + 4,
                              0);
    }
    free(bytes);
}

/*
 * Taylor window by its Fourier coefficients, sampled at cell centres and
 * normalized to a peak of one.
 */
void lip_window_taylor(unsigned length, double sidelobe_db, int nbar,
                       uint32_t *words)
{
    double eta = pow(10.0, fabs(sidelobe_db) / 20.0);
    double a = acosh(eta) / PI;
    double sigma2 = (double)nbar * nbar / (a * a + (nbar - 0.5) * (nbar - 0.5));
    double *coefficient = calloc((size_t)nbar, sizeof *coefficient);
    double *value = malloc(length * sizeof *value);
    double peak = 0.0;
    unsigned i;
    int m, k;

    for (m = 1; m < nbar; m++) {
        double numerator = 1.0, denominator = 1.0;

        for (k = 1; k < nbar; k++) {
            numerator *= 1.0 - (double)m * m / (sigma2 * (a * a + (k - 0.5) *
                                                                      (k - 0.5)));
            if (k != m)
                denominator *= 1.0 - (double)m * m / ((double)k * k);
        }
        coefficient[m] = (m % 2 ? 1.0 : -1.0) * numerator / (2.0 * denominator);
    }

    for (i = 0; i < length; i++) {
        double x = ((double)i + 0.5) / length - 0.5;

        value[i] = 1.0;
        for (m = 1; m < nbar; m++)
            value[i] += 2.0 * coefficient[m] * cos(2.0 * PI * m * x);
        if (value[i] > peak)
            peak = value[i];
    }
    for (i = 0; i < length; i++)
        words[i] = lip_fp_from_double(value[i] / peak);
    free(coefficient);
    free(value);
}

void lip_window_rectangular(unsigned length, uint32_t *words)
{
    unsigned i;

    for (i = 0; i < length; i++)
        words[i] = LIP_FP_ONE;
}

void lip_scene_replica(const struct lip_geometry *geometry, unsigned length,
                       const uint32_t *window, uint32_t *words)
{
    unsigned i;

    for (i = 0; i < length; i++) {
        double phase = chirp_phase(geometry, i / geometry->sample_rate);
        double weight = window ? lip_fp_to_double(window[i]) : 1.0;

        words[2 * i] = lip_fp_from_double(weight * cos(phase));
        words[2 * i + 1] = lip_fp_from_double(weight * sin(phase));
    }
}

int lip_scene_write_file(const char *directory, const char *name,
                         const void *data, size_t bytes)
{
    char path[1024];
    FILE *file;
    size_t written;

    snprintf(path, sizeof path, "%s/%s", directory, name);
    file = fopen(path, "wb");
    if (!file)
        return -1;
    written = fwrite(data, 1, bytes, file);
    fclose(file);
    return written == bytes ? 0 : -1;
}
