/* DPI access to the model's binary32 operators for the unit tests */
#include <stdint.h>

#include "lip_fp.h"

/* Verilator builds this file and the model as C++ */
#ifdef __cplusplus
extern "C" {
#endif

uint32_t common_fp_add(uint32_t a, uint32_t b) { return lip_fp_add(a, b); }

uint32_t common_fp_mul(uint32_t a, uint32_t b) { return lip_fp_mul(a, b); }

void common_cmul(uint32_t x_re, uint32_t x_im, uint32_t w_re, uint32_t w_im,
                 uint32_t *y_re, uint32_t *y_im)
{
    const uint32_t x[2] = {x_re, x_im};
    const uint32_t w[2] = {w_re, w_im};
    uint32_t y[2];

    lip_cmul(x, w, y);
    *y_re = y[0];
    *y_im = y[1];
}

void common_cmul_real(uint32_t x_re, uint32_t x_im, uint32_t w, uint32_t *y_re, uint32_t *y_im)
{
    const uint32_t x[2] = {x_re, x_im};
    uint32_t y[2];

    lip_cmul_real(x, w, y);
    *y_re = y[0];
    *y_im = y[1];
}

void common_i2f(uint32_t raw, uint32_t *y_re, uint32_t *y_im)
{
    uint32_t y[2];

    lip_raw_to_complex(raw, y);
    *y_re = y[0];
    *y_im = y[1];
}

#ifdef __cplusplus
}
#endif
