/* Image measures: SQNR, peak position, PSLR and ISLR */
#include "lip_measure.h"

#include <math.h>
#include <stdlib.h>

#define PI 3.14159265358979323846264338328
#define CUT_LENGTH 64
#define UPSAMPLE 32
#define FINE_LENGTH (CUT_LENGTH * UPSAMPLE)

double lip_sqnr(const double *image, const double *reference, size_t samples)
{
    double power = 0.0, error = 0.0;
    size_t i;

    for (i = 0; i < 2 * samples; i++) {
        double d = image[i] - reference[i];

        power += reference[i] * reference[i];
        error += d * d;
    }
    if (error == 0.0)
        return INFINITY;
    return 10.0 * log10(power / error);
}

/*
 * Band-limited interpolation of a 64-sample cut. The spectrum is rotated so
 * that its mean frequency sits at bin 0, because an azimuth cut with a
 * centroid near PRF/2 would otherwise be split at the fold.
 */
static void interpolate_cut(const double *cut, double *power)
{
    double spectrum[2 * CUT_LENGTH];
    double lag_re = 0.0, lag_im = 0.0;
    int centre, k, n, m;

    for (n = 0; n + 1 < CUT_LENGTH; n++) {
        lag_re += cut[2 * n + 2] * cut[2 * n] + cut[2 * n + 3] * cut[2 * n + 1];
        lag_im += cut[2 * n + 3] * cut[2 * n] - cut[2 * n + 2] * cut[2 * n + 1];
    }
    centre = (int)floor(atan2(lag_im, lag_re) / (2.0 * PI) * CUT_LENGTH + 0.5);

    for (k = 0; k < CUT_LENGTH; k++) {
        double re = 0.0, im = 0.0;

        for (n = 0; n < CUT_LENGTH; n++) {
            double angle = -2.0 * PI * (double)((k * n) % CUT_LENGTH) /
                           CUT_LENGTH;

            re += cut[2 * n] * cos(angle) - cut[2 * n + 1] * sin(angle);
            im += cut[2 * n] * sin(angle) + cut[2 * n + 1] * cos(angle);
        }
        spectrum[2 * k] = re / CUT_LENGTH;
        spectrum[2 * k + 1] = im / CUT_LENGTH;
    }

    for (m = 0; m < FINE_LENGTH; m++) {
        double t = (double)m / UPSAMPLE;
        double re = 0.0, im = 0.0;

        for (k = 0; k < CUT_LENGTH; k++) {
            int offset = ((k - centre) % CUT_LENGTH + CUT_LENGTH) % CUT_LENGTH;
            double frequency;
            double angle, c, s;

            if (offset >= CUT_LENGTH / 2)
                offset -= CUT_LENGTH;
            frequency = centre + offset;
            angle = 2.0 * PI * frequency * t / CUT_LENGTH;
            c = cos(angle);
            s = sin(angle);
            re += spectrum[2 * k] * c - spectrum[2 * k + 1] * s;
            im += spectrum[2 * k] * s + spectrum[2 * k + 1] * c;
        }
        power[m] = re * re + im * im;
    }
}

int lip_measure_cut(const double *line, size_t stride, unsigned length,
                    unsigned peak, struct lip_cut_measure *measure)
{
    double cut[2 * CUT_LENGTH];
    double *power = malloc(FINE_LENGTH * sizeof *power);
    double main_energy = 0.0, side_energy = 0.0, side_peak = 0.0;
    int start = (int)peak - CUT_LENGTH / 2;
    int top = 0, left, right, m;
    double offset = 0.0;

    if (start < 0 || start + CUT_LENGTH > (int)length) {
        free(power);
        return -1;
    }
    for (m = 0; m < CUT_LENGTH; m++) {
        cut[2 * m] = line[(size_t)(start + m) * stride * 2];
        cut[2 * m + 1] = line[(size_t)(start + m) * stride * 2 + 1];
    }
    interpolate_cut(cut, power);

    /* Peak near the centre, refined by a parabola */
    for (m = FINE_LENGTH / 4; m < 3 * FINE_LENGTH / 4; m++)
        if (power[m] > power[top])
            top = m;
    {
        double before = power[top - 1], here = power[top],
               after = power[top + 1];
        double curve = before - 2.0 * here + after;

        if (curve < 0.0)
            offset = 0.5 * (before - after) / curve;
    }
    measure->position = start + (top + offset) / UPSAMPLE;

    /* Main lobe out to the first minimum on each side */
    for (left = top; left > 0 && power[left - 1] < power[left]; left--)
        ;
    for (right = top; right < FINE_LENGTH - 1 && power[right + 1] < power[right];
         right++)
        ;

    /* Sidelobes within 16 cells of the peak */
    for (m = 0; m < FINE_LENGTH; m++) {
        if (abs(m - top) > 16 * UPSAMPLE)
            continue;
        if (m > left && m < right) {
            main_energy += power[m];
        } else {
            side_energy += power[m];
            if (power[m] > side_peak)
                side_peak = power[m];
        }
    }
    measure->pslr_db = 10.0 * log10(side_peak / power[top]);
    measure->islr_db = 10.0 * log10(side_energy / main_energy);
    free(power);
    return 0;
}

int lip_measure_point(const double *image, unsigned cells, unsigned samples,
                      unsigned cell_guess, unsigned sample_guess,
                      unsigned radius, struct lip_point_measure *measure)
{
    double best = -1.0;
    unsigned r, j;
    int result;

    for (r = cell_guess > radius ? cell_guess - radius : 0;
         r <= cell_guess + radius && r < cells; r++)
        for (j = sample_guess > radius ? sample_guess - radius : 0;
             j <= sample_guess + radius && j < samples; j++) {
            const double *x = &image[2 * ((size_t)r * samples + j)];
            double power = x[0] * x[0] + x[1] * x[1];

            if (power > best) {
                best = power;
                measure->cell = r;
                measure->sample = j;
            }
        }
    measure->peak_power = best;

    /* Range cut runs across lines at the peak sample */
    result = lip_measure_cut(&image[2 * (size_t)measure->sample], samples,
                             cells, measure->cell, &measure->range);
    result |= lip_measure_cut(&image[2 * (size_t)measure->cell * samples], 1,
                              samples, measure->sample, &measure->azimuth);
    return result;
}
