/* Scenes and tables of the chirp-scaling build */
#ifndef LIP_CS_SCENE_H
#define LIP_CS_SCENE_H

#include <stdint.h>

#include "lip_model.h"
#include "lip_scene.h"

/* D at the centroid, where the scaling takes its reference */
double lip_cs_reference_d(const struct lip_geometry *geometry);

/*
 * Geometry words of a CS job, with the scaling reference at this
 * closest-approach range. An image cell r then holds the closest-approach
 * range D_ref * (R_0 + r dr).
 */
void lip_cs_geometry_words(const struct lip_geometry *geometry,
                           double reference_range, struct lip_job *job);

/*
 * Window table over a band of used entries in the middle of the table, zero
 * outside. The range table of a CS job has N_r entries from -fs/2 up, and
 * the azimuth table N_p entries from the lowest bin around the centroid.
 */
void lip_cs_band_window(unsigned length, unsigned used, double sidelobe_db,
                        uint32_t *words);

/* Range FFT bins that the chirp occupies, rounded up to even */
unsigned lip_cs_chirp_bins(const struct lip_geometry *geometry,
                           unsigned cells);

/*
 * Point targets whose whole aperture lies in the segment. The first images a
 * quarter into the valid cells with its beam centre mid-segment, and the
 * others are spread over the swath from a fixed seed.
 */
int lip_cs_point_targets(const struct lip_geometry *geometry,
                         const struct lip_job *job, uint64_t seed, int count,
                         struct lip_target *targets);

#endif
