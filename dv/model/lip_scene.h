/* Raw scenes, window tables and replicas for Lippe-IFP tests */
#ifndef LIP_SCENE_H
#define LIP_SCENE_H

#include <stdint.h>

#include "lip_model.h"

#define LIP_SPEED_OF_LIGHT 299792458.0

/* Acquisition geometry in SI units, fast time starting at the first cell */
struct lip_geometry {
    double wavelength;
    double velocity;
    double prf;
    double sample_rate;
    double chirp_rate;
    double pulse_length;
    double range_first;
    double doppler_centroid;
    double beamwidth;
};

/* Point target at closest-approach range and pulse index (fractional) */
struct lip_target {
    double range;
    double pulse;
    double amplitude;
};

double lip_geometry_cell_spacing(const struct lip_geometry *geometry);
unsigned lip_geometry_chirp_samples(const struct lip_geometry *geometry);

/*
 * Strip geometry of the model checks: 7.5 km/s at a PRF of 2 kHz, the 0.64 us
 * chirp of 1.25e14 Hz/s, and a Doppler bandwidth of 80 percent of the PRF
 */
void lip_geometry_strip(struct lip_geometry *geometry, double wavelength,
                        double range_first, double centroid_ratio,
                        double sample_rate);

/*
 * Echo of the targets as complex doubles, pulses by cells, pulse-major. The
 * chirp phase is pi*K*(t - T/2)^2 over its T seconds.
 */
void lip_scene_echo(const struct lip_geometry *geometry,
                    const struct lip_target *targets, int target_count,
                    unsigned cells, unsigned pulses, double *echo);

/* Round to int16 with saturation and pack raw words, I low and Q high */
void lip_scene_quantize(const double *echo, double scale, size_t samples,
                        uint32_t *raw);

/* Complex Gaussian raw samples of a given standard deviation per part */
void lip_scene_random(uint64_t seed, double sigma, size_t samples,
                      uint32_t *raw);

/* Raw pulses into the ring with clean status words */
void lip_scene_write_ring(const struct lip_channel *channel, uint32_t p0,
                          unsigned pulses, const uint32_t *raw,
                          const struct lip_memory *memory);

/* Window tables as binary32 words: Taylor and rectangular */
void lip_window_taylor(unsigned length, double sidelobe_db, int nbar,
                       uint32_t *words);
void lip_window_rectangular(unsigned length, uint32_t *words);

/* Chirp replica of the scene's pulse, windowed, interleaved binary32 */
void lip_scene_replica(const struct lip_geometry *geometry, unsigned length,
                       const uint32_t *window, uint32_t *words);

/* Bytes into directory/name for the NumPy checks, 0 on success */
int lip_scene_write_file(const char *directory, const char *name,
                         const void *data, size_t bytes);

#endif
