/* Firmware-side geometry: scalar values into the job's geometry words */
#include "lip_geometry.h"

#include <math.h>

void lip_geometry_pair(struct lip_job *job, int word, uint64_t value)
{
    job->geo[word] = (uint32_t)value;
    job->geo[word + 1] = (uint32_t)(value >> 32);
}

uint64_t lip_fixed_unsigned(long double value, int bits)
{
    return (uint64_t)floorl(ldexpl(value, bits) + 0.5L);
}

int64_t lip_fixed_signed(long double value, int bits)
{
    return (int64_t)floorl(ldexpl(value, bits) + 0.5L);
}

void lip_geometry_words(const struct lip_geometry *geometry,
                        struct lip_job *job)
{
    long double wavelength = geometry->wavelength;
    long double range_first = geometry->range_first;
    long double spacing = lip_geometry_cell_spacing(geometry);
    long double sample_rate = geometry->sample_rate;
    long double chirp = geometry->chirp_rate / (2.0L * sample_rate *
                                                sample_rate);
    long double ratio = geometry->doppler_centroid / (long double)geometry->prf;
    long double ambiguity = floorl(ratio + 0.5L);
    int64_t centroid = lip_fixed_signed(ratio - ambiguity, 32);
    int word;

    for (word = 0; word < LIP_GEO_WORDS; word++)
        job->geo[word] = 0;

    /* A centroid just below +1/2 can round up to it, so it wraps to -1/2 */
    if (centroid >= 0x80000000ll) {
        centroid -= 0x100000000ll;
        ambiguity += 1.0L;
    }

    lip_geometry_pair(job, 0, (uint64_t)lip_fixed_signed(chirp, 64));
    job->geo[2] = (uint32_t)lip_fixed_unsigned(
        wavelength * geometry->prf / (2.0L * geometry->velocity), 32);
    job->geo[3] = (uint32_t)centroid;
    job->geo[4] = (uint32_t)((int32_t)ambiguity & 0xFF);
    lip_geometry_pair(job, 5,
                      lip_fixed_unsigned(2.0L * range_first / wavelength, 32));
    lip_geometry_pair(job, 7,
                      lip_fixed_unsigned(2.0L * spacing / wavelength, 32));
    lip_geometry_pair(job, 9, lip_fixed_unsigned(range_first / spacing, 32));
}

uint32_t lip_geometry_azimuth_start(const struct lip_geometry *geometry,
                                    const struct lip_job *job)
{
    unsigned pulses = lip_job_pulses(job);
    double middle = geometry->range_first +
                    0.5 * lip_job_valid_cells(job) *
                        lip_geometry_cell_spacing(geometry);
    double rate = 2.0 * geometry->velocity * geometry->velocity /
                  (geometry->wavelength * middle);
    double offset = geometry->doppler_centroid / rate * geometry->prf;
    long start = (long)(job->aperture / 2) + (long)floor(offset + 0.5);

    return (uint32_t)(((start % (long)pulses) + (long)pulses) % (long)pulses);
}
