/* Phase path of Lippe-IFP: chirp, sincos, geometry engine, pass C */
#ifndef LIP_PHASE_H
#define LIP_PHASE_H

#include <stdint.h>

#include "lip_model.h"

/* Geometry word indices */
enum lip_geo_word {
    LIP_GEO_CHIRP_A = 0,
    LIP_GEO_BETA = 2,
    LIP_GEO_DC_FRAC = 3,
    LIP_GEO_DC_AMBIG = 4,
    LIP_GEO_PHASE0 = 5,
    LIP_GEO_PHASE1 = 7,
    LIP_GEO_CELL0 = 9
};

uint64_t lip_geo_pair(const struct lip_job *job, int word);

/* Binary32 (cos, sin) of a 32-bit phase in cycles times 2^32 */
void lip_sincos(uint32_t phase, uint32_t result[2]);

/* Phasors of the chirp samples 0 to N_c - 1, bit-true and float64 */
void lip_phase_chirp_line(const struct lip_job *job, uint32_t *phasors,
                          double *phasors_f64);

/*
 * Per-bin values of the geometry engine. D is 65 bits (d_high is its bit 64)
 * and the RCMC start H0 is Q32.64 (h0_high holds the integer cells).
 */
struct lip_bin_geometry {
    int64_t frequency;
    unsigned window_index;
    uint64_t x;
    uint64_t d_low;
    unsigned d_high;
    uint64_t e;
    uint64_t s;
    uint64_t f0;
    uint64_t f1;
    uint64_t h0_low;
    uint64_t h0_high;
    uint64_t h1;
};

void lip_phase_bin(const struct lip_job *job, unsigned bin,
                   struct lip_bin_geometry *geometry);

/* RCMC shift of a cell: integer offset and phase index, saturated at 64 */
void lip_phase_shift(const struct lip_bin_geometry *geometry, unsigned cell,
                     unsigned *offset, unsigned *phase, int *saturated);

/*
 * Azimuth filter of pass C on one Doppler bin. The column holds the bin's
 * samples in cell order and is replaced by window times phasor times data.
 * RCMC, when enabled, runs ahead of this in lip_rcmc_line. The shifts are
 * evaluated here as well and flag saturation.
 */
int lip_phase_filter_bin(const struct lip_job *job, const uint32_t *window,
                         const double *window_f64, unsigned bin,
                         unsigned cells, uint32_t *column, double *column_f64,
                         int *saturated);

#endif
