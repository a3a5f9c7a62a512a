/* Image measures: SQNR, peak position, PSLR and ISLR */
#ifndef LIP_MEASURE_H
#define LIP_MEASURE_H

#include <stddef.h>

/* SQNR in dB of complex samples against a reference */
double lip_sqnr(const double *image, const double *reference, size_t samples);

/* One cut through a point response */
struct lip_cut_measure {
    double position;
    double pslr_db;
    double islr_db;
};

struct lip_point_measure {
    unsigned cell;
    unsigned sample;
    double peak_power;
    struct lip_cut_measure range;
    struct lip_cut_measure azimuth;
};

/*
 * Image is complex, cells by samples, cell-major (azimuth lines). The peak is
 * searched within radius of the guess, and each cut is 64 samples centred on
 * the peak, interpolated 32 times after its spectrum is centred.
 */
int lip_measure_point(const double *image, unsigned cells, unsigned samples,
                      unsigned cell_guess, unsigned sample_guess,
                      unsigned radius, struct lip_point_measure *measure);

/* The same on one complex line, position in samples of the line */
int lip_measure_cut(const double *line, size_t stride, unsigned length,
                    unsigned peak, struct lip_cut_measure *measure);

#endif
