/* Radix-2^2 FFT of Lippe-IFP, bit-true and float64 */
#ifndef LIP_FFT_H
#define LIP_FFT_H

#include <stdint.h>

#define LIP_FFT_LOG2_MIN 8
#define LIP_FFT_LOG2_MAX 14
#define LIP_TWIDDLE_COUNT 16384

/*
 * Lines are interleaved (re, im) pairs, 2 << log2n values, natural order in
 * and out. The inverse includes the 2^-log2n scaling. in and out may alias.
 */
void lip_fft_bt(int log2n, int inverse, const uint32_t *in, uint32_t *out);
void lip_fft_f64(int log2n, int inverse, const double *in, double *out);

/* Twiddle W_N^e as used by the bit-true path */
void lip_twiddle_bt(int log2n, int inverse, unsigned exponent, uint32_t w[2]);

unsigned lip_bitrev(unsigned value, int bits);

#endif
