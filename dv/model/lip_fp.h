/* Bit-true binary32 operators of Lippe-IFP */
#ifndef LIP_FP_H
#define LIP_FP_H

#include <stdint.h>

#define LIP_FP_QNAN 0x7FC00000u
#define LIP_FP_ONE 0x3F800000u

uint32_t lip_fp_add(uint32_t a, uint32_t b);
uint32_t lip_fp_sub(uint32_t a, uint32_t b);
uint32_t lip_fp_mul(uint32_t a, uint32_t b);
uint32_t lip_fp_neg(uint32_t a);

/* Multiply by 2^-n with an exponent decrement, n >= 0 */
uint32_t lip_fp_scale_pow2(uint32_t a, int n);

/* Complex values are two words, index 0 the real part */
void lip_cmul(const uint32_t x[2], const uint32_t w[2], uint32_t y[2]);
void lip_cmul_real(const uint32_t x[2], uint32_t w, uint32_t y[2]);
void lip_cadd(const uint32_t a[2], const uint32_t b[2], uint32_t y[2]);
void lip_csub(const uint32_t a[2], const uint32_t b[2], uint32_t y[2]);
void lip_conj(const uint32_t x[2], uint32_t y[2]);
void lip_mul_minus_j(const uint32_t x[2], uint32_t y[2]);
void lip_mul_plus_j(const uint32_t x[2], uint32_t y[2]);
void lip_cscale_pow2(const uint32_t x[2], int n, uint32_t y[2]);

/* Raw sample word, I in bits 15:0 and Q in bits 31:16 */
void lip_raw_to_complex(uint32_t raw, uint32_t y[2]);

/* Conversions between words and host values */
uint32_t lip_fp_from_int(int32_t value);
uint32_t lip_fp_from_double(double value);
double lip_fp_to_double(uint32_t a);

#endif
