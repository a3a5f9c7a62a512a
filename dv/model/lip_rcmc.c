/* Range cell migration correction of pass C lines */
#include "lip_rcmc.h"

#include "lip_fp.h"
#include "lip_interp_table.h"

#define CENTRE_TAP 3

static uint32_t sum_tree(const uint32_t p[LIP_INTERP_TAPS])
{
    uint32_t low = lip_fp_add(lip_fp_add(p[0], p[1]), lip_fp_add(p[2], p[3]));
    uint32_t high = lip_fp_add(lip_fp_add(p[4], p[5]), lip_fp_add(p[6], p[7]));

    return lip_fp_add(low, high);
}

static double sum_tree_f64(const double p[LIP_INTERP_TAPS])
{
    return ((p[0] + p[1]) + (p[2] + p[3])) + ((p[4] + p[5]) + (p[6] + p[7]));
}

int lip_rcmc_line(const struct lip_bin_geometry *geometry, unsigned cells,
                  const uint32_t *input, uint32_t *output,
                  const double *input_f64, double *output_f64)
{
    static const uint32_t zero[2] = {0, 0};
    static const double zero_f64[2] = {0.0, 0.0};
    int saturated = 0;
    unsigned r, t;

    for (r = 0; r < cells; r++) {
        unsigned offset, phase;
        const uint32_t *coefficients;
        long first;

        lip_phase_shift(geometry, r, &offset, &phase, &saturated);
        coefficients = lip_interp_coef[phase];
        first = (long)r + (long)offset - CENTRE_TAP;

        /* Bit-true, taps off the line read +0 */
        if (input) {
            uint32_t real[LIP_INTERP_TAPS], imaginary[LIP_INTERP_TAPS];

            for (t = 0; t < LIP_INTERP_TAPS; t++) {
                long index = first + (long)t;
                const uint32_t *sample = index >= 0 && index < (long)cells
                                             ? &input[2 * index]
                                             : zero;
                uint32_t product[2];

                lip_cmul_real(sample, coefficients[t], product);
                real[t] = product[0];
                imaginary[t] = product[1];
            }
            output[2 * r] = sum_tree(real);
            output[2 * r + 1] = sum_tree(imaginary);
        }

        /* float64 with the same taps and table words */
        if (input_f64) {
            double real[LIP_INTERP_TAPS], imaginary[LIP_INTERP_TAPS];

            for (t = 0; t < LIP_INTERP_TAPS; t++) {
                long index = first + (long)t;
                const double *sample = index >= 0 && index < (long)cells
                                           ? &input_f64[2 * index]
                                           : zero_f64;
                double weight = lip_fp_to_double(coefficients[t]);

                real[t] = weight * sample[0];
                imaginary[t] = weight * sample[1];
            }
            output_f64[2 * r] = sum_tree_f64(real);
            output_f64[2 * r + 1] = sum_tree_f64(imaginary);
        }
    }
    return saturated;
}
