/* Firmware-side geometry: scalar values into the job's geometry words */
#ifndef LIP_GEOMETRY_H
#define LIP_GEOMETRY_H

#include <stdint.h>

#include "lip_model.h"
#include "lip_scene.h"

/* Nearest integer of value * 2^bits */
uint64_t lip_fixed_unsigned(long double value, int bits);
int64_t lip_fixed_signed(long double value, int bits);

/* 64-bit value into geometry words word (low half) and word + 1 */
void lip_geometry_pair(struct lip_job *job, int word, uint64_t value);

/* Fills JOB_GEO0 to JOB_GEO15 of the job from the acquisition geometry */
void lip_geometry_words(const struct lip_geometry *geometry,
                        struct lip_job *job);

/* First valid azimuth output sample for the job's aperture and centroid */
uint32_t lip_geometry_azimuth_start(const struct lip_geometry *geometry,
                                    const struct lip_job *job);

#endif
