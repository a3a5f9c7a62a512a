/* Range cell migration correction of pass C lines */
#ifndef LIP_RCMC_H
#define LIP_RCMC_H

#include <stdint.h>

#include "lip_phase.h"

/*
 * Resamples one Doppler-bin line of valid cells (interleaved complex) at the
 * shifts of its bin. The output must not overlap the input, because taps read
 * ahead of the cell being written. A NULL input skips that path. Returns 1
 * when the shift of some cell of the line exceeds 64 cells.
 */
int lip_rcmc_line(const struct lip_bin_geometry *geometry, unsigned cells,
                  const uint32_t *input, uint32_t *output,
                  const double *input_f64, double *output_f64);

#endif
