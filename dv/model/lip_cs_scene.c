/* Scenes and tables of the chirp-scaling build */
#include "lip_cs_scene.h"

#include <math.h>

#include "lip_cs.h"
#include "lip_geometry.h"

/* x at the centroid, the reference Doppler frequency of the scaling */
static long double reference_x(const struct lip_geometry *geometry)
{
    long double nu = geometry->wavelength * geometry->doppler_centroid /
                     (2.0L * geometry->velocity);

    return nu * nu;
}

double lip_cs_reference_d(const struct lip_geometry *geometry)
{
    return (double)sqrtl(1.0L - reference_x(geometry));
}

void lip_cs_geometry_words(const struct lip_geometry *geometry,
                           double reference_range, struct lip_job *job)
{
    long double spacing = lip_geometry_cell_spacing(geometry);
    long double sample_rate = geometry->sample_rate;
    long double chirp = geometry->chirp_rate / (2.0L * sample_rate *
                                                sample_rate);
    long double x = reference_x(geometry);
    long double d = sqrtl(1.0L - x);
    long double e = x / (1.0L + d);
    long double cells = reference_range / spacing;
    long double g = chirp * cells * geometry->wavelength / spacing;

    lip_geometry_words(geometry, job);
    lip_geometry_pair(job, LIP_GEO_CS_EREF, lip_fixed_unsigned(e, 64));
    lip_geometry_pair(job, LIP_GEO_CS_SREF, lip_fixed_unsigned(e / d, 64));
    lip_geometry_pair(job, LIP_GEO_CS_CELLREF, lip_fixed_unsigned(cells, 32));
    lip_geometry_pair(job, LIP_GEO_CS_G, (uint64_t)lip_fixed_signed(g, 48));
    lip_geometry_pair(job, LIP_GEO_CS_W,
                      (uint64_t)lip_fixed_signed(0.25L / chirp, 48));
}

void lip_cs_band_window(unsigned length, unsigned used, double sidelobe_db,
                        uint32_t *words)
{
    unsigned first = (length - used) / 2;
    unsigned i;

    for (i = 0; i < length; i++)
        words[i] = 0;
    lip_window_taylor(used, sidelobe_db, 5, &words[first]);
}

unsigned lip_cs_chirp_bins(const struct lip_geometry *geometry,
                           unsigned cells)
{
    double band = fabs(geometry->chirp_rate) * geometry->pulse_length;
    unsigned bins = (unsigned)ceil(band / geometry->sample_rate * cells);

    bins += bins & 1u;
    return bins > cells ? cells : bins;
}

/* splitmix64 */
static uint64_t next_random(uint64_t *state)
{
    uint64_t z = (*state += 0x9E3779B97F4A7C15ull);

    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

int lip_cs_point_targets(const struct lip_geometry *geometry,
                         const struct lip_job *job, uint64_t seed, int count,
                         struct lip_target *targets)
{
    double spacing = lip_geometry_cell_spacing(geometry);
    unsigned valid = lip_job_valid_cells(job);
    unsigned pulses = lip_job_pulses(job);
    uint64_t state = seed;
    int t;

    for (t = 0; t < count; t++) {
        double cell, pulse, range;

        if (t == 0) {
            cell = floor(valid / 4.0) + 0.25;
            pulse = pulses / 2;
        } else {
            cell = 24.0 + (double)(next_random(&state) % (valid - 48));
            pulse = job->aperture / 2 + 40 +
                    (double)(next_random(&state) %
                             (pulses - job->aperture - 80));
        }
        range = lip_cs_reference_d(geometry) *
                (geometry->range_first + cell * spacing);

        /* Beam centre mid-segment, shifted by the centroid's offset */
        targets[t].range = range;
        targets[t].pulse = pulse + geometry->doppler_centroid *
                                       geometry->wavelength * range /
                                       (2.0 * geometry->velocity *
                                        geometry->velocity) *
                                       geometry->prf;
        targets[t].amplitude = t == 0 ? 1.0 : 0.5;
    }
    return count;
}
