/* DPI access to the reference FFT for the lip_fft testbench */
#include <stdint.h>
#include <string.h>

#include "lip_fft.h"
#include "lip_fp.h"

#define MAX_WORDS (2 << LIP_FFT_LOG2_MAX)

static uint32_t line_in[MAX_WORDS];
static uint32_t line_bt[MAX_WORDS];
static double line_in_f64[MAX_WORDS];
static double line_f64[MAX_WORDS];

void fft_tb_put(int index, unsigned re, unsigned im)
{
    line_in[2 * index] = re;
    line_in[2 * index + 1] = im;
}

void fft_tb_run(int log2n, int inverse)
{
    int words = 2 << log2n;
    int i;

    lip_fft_bt(log2n, inverse, line_in, line_bt);
    for (i = 0; i < words; i++)
        line_in_f64[i] = lip_fp_to_double(line_in[i]);
    lip_fft_f64(log2n, inverse, line_in_f64, line_f64);
}

unsigned fft_tb_expected(int index, int part)
{
    return line_bt[2 * index + part];
}

double fft_tb_reference(int index, int part)
{
    return line_f64[2 * index + part];
}

unsigned fft_tb_to_word(double value)
{
    return lip_fp_from_double(value);
}

double fft_tb_to_real(unsigned word)
{
    return lip_fp_to_double(word);
}
