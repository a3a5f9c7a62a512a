/* Detected power output, bit-true */
#include "lip_format.h"

#include <math.h>
#include <stdlib.h>

#include "lip_fp.h"

unsigned lip_format_rows(const struct lip_job *job)
{
    unsigned cells = lip_job_valid_cells(job);

    return job->format == LIP_FORMAT_SLC ? cells : cells / job->looks_range;
}

unsigned lip_format_pixels(const struct lip_job *job)
{
    unsigned samples = lip_job_output_samples(job);

    return job->format == LIP_FORMAT_SLC ? samples
                                         : samples / job->looks_azimuth;
}

unsigned lip_format_element_bytes(const struct lip_job *job)
{
    switch (job->format) {
    case LIP_FORMAT_POWER_FP32:
        return 4;
    case LIP_FORMAT_POWER_U16:
        return 2;
    default:
        return 8;
    }
}

uint16_t lip_format_u16(uint32_t value, int *saturated)
{
    double rounded;

    /* NaN */
    if ((value & 0x7F800000u) == 0x7F800000u && (value & 0x007FFFFFu)) {
        *saturated = 1;
        return 0xFFFF;
    }

    /* Ties to even, exact because every binary32 value is a double */
    rounded = nearbyint(lip_fp_to_double(value));
    if (rounded > 65535.0) {
        *saturated = 1;
        return 0xFFFF;
    }
    if (rounded < 0.0) {
        *saturated = 1;
        return 0;
    }
    return (uint16_t)rounded;
}

static uint32_t power(const uint32_t *sample)
{
    return lip_fp_add(lip_fp_mul(sample[0], sample[0]),
                      lip_fp_mul(sample[1], sample[1]));
}

uint32_t lip_format_power(const struct lip_job *job, const uint32_t *image,
                          const struct lip_memory *memory)
{
    unsigned samples = lip_job_output_samples(job);
    unsigned rows = lip_format_rows(job);
    unsigned pixels = lip_format_pixels(job);
    unsigned element = lip_format_element_bytes(job);
    unsigned looks_range = (unsigned)job->looks_range;
    unsigned looks_azimuth = (unsigned)job->looks_azimuth;
    uint8_t *bytes = malloc((size_t)pixels * element + 4);
    uint32_t saturated_pixels = 0;
    unsigned row, pixel, i, k;

    for (row = 0; row < rows; row++) {
        for (pixel = 0; pixel < pixels; pixel++) {
            uint32_t sum = 0;
            uint32_t value;

            /* Azimuth looks per cell, then range looks */
            for (i = 0; i < looks_range; i++) {
                const uint32_t *line =
                    image + (size_t)2 * (looks_range * row + i) * samples;
                uint32_t look = power(&line[2 * (looks_azimuth * pixel)]);

                for (k = 1; k < looks_azimuth; k++)
                    look = lip_fp_add(
                        look, power(&line[2 * (looks_azimuth * pixel + k)]));
                sum = i == 0 ? look : lip_fp_add(sum, look);
            }
            value = lip_fp_mul(sum, job->out_scale);

            if (job->format == LIP_FORMAT_POWER_U16) {
                int saturated = 0;
                uint16_t word = lip_format_u16(value, &saturated);

                saturated_pixels += (uint32_t)saturated;
                bytes[2 * pixel] = (uint8_t)word;
                bytes[2 * pixel + 1] = (uint8_t)(word >> 8);
            } else {
                bytes[4 * pixel] = (uint8_t)value;
                bytes[4 * pixel + 1] = (uint8_t)(value >> 8);
                bytes[4 * pixel + 2] = (uint8_t)(value >> 16);
                bytes[4 * pixel + 3] = (uint8_t)(value >> 24);
            }
        }
        memory->write(memory->context,
                      job->out_base + (uint64_t)row * job->out_stride, bytes,
                      (size_t)pixels * element);
    }
    free(bytes);
    return saturated_pixels;
}
