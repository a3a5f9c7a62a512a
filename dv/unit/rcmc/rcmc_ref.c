/* Reference interpolation of one pass C line for the lip_rcmc testbench */
#include <stdint.h>

#include "lip_fp.h"
#include "lip_interp_table.h"

#define MAX_CELLS 16384
#define MAX_OFFSET 64
#define CENTER_TAP 3

typedef unsigned __int128 u128;

static uint32_t line_in[MAX_CELLS][2];
static uint32_t line_out[MAX_CELLS][2];

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

void rcmc_ref_put(int cell, uint32_t re, uint32_t im)
{
    line_in[cell][0] = re;
    line_in[cell][1] = im;
}

uint32_t rcmc_ref_get(int cell, int part)
{
    return line_out[cell][part];
}

/*
 * Interpolates the stored line of `cells` cells with the shift
 * start + r * slope (Q32.64 start, Q0.64 slope). Returns 1 when some cell's
 * shift is above 64 cells.
 */
int rcmc_ref_run(int cells, uint32_t start_int, uint64_t start_frac,
                 uint64_t slope)
{
    const u128 limit = (u128)MAX_OFFSET << 64;
    int saturated = 0;
    int r;

    for (r = 0; r < cells; r++) {
        u128 shift = (((u128)start_int << 64) | start_frac) + (u128)r * slope;
        unsigned offset, phase;
        uint32_t product[8][2];
        uint32_t pair[4][2];
        uint32_t quad[2][2];
        int t;

        if (shift > limit)
            saturated = 1;
        if (shift >= limit) {
            offset = MAX_OFFSET;
            phase = 0;
        } else {
            offset = (unsigned)(shift >> 64);
            phase = (unsigned)((uint64_t)shift >> 58);
        }

        for (t = 0; t < 8; t++) {
            int source = r + (int)offset + t - CENTER_TAP;
            uint32_t x[2] = {0, 0};

            if (source >= 0 && source < cells) {
                x[0] = line_in[source][0];
                x[1] = line_in[source][1];
            }
            lip_cmul_real(x, lip_interp_coef[phase][t], product[t]);
        }
        for (t = 0; t < 4; t++)
            lip_cadd(product[2 * t], product[2 * t + 1], pair[t]);
        lip_cadd(pair[0], pair[1], quad[0]);
        lip_cadd(pair[2], pair[3], quad[1]);
        lip_cadd(quad[0], quad[1], line_out[r]);
    }
    return saturated;
}

#ifdef __cplusplus
}
#endif
