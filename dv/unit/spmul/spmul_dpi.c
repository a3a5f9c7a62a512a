/* DPI access to the model's binary32 operators */
#include <stdint.h>

#include "lip_fp.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

uint32_t spmul_fp_mul(uint32_t a, uint32_t b) { return lip_fp_mul(a, b); }

void spmul_cmul(uint32_t x_re, uint32_t x_im, uint32_t w_re, uint32_t w_im,
                uint32_t *y_re, uint32_t *y_im)
{
    const uint32_t x[2] = {x_re, x_im};
    const uint32_t w[2] = {w_re, w_im};
    uint32_t y[2];

    lip_cmul(x, w, y);
    *y_re = y[0];
    *y_im = y[1];
}

#ifdef __cplusplus
}
#endif
