/* Output formats of the output pass */
#ifndef LIP_FORMAT_H
#define LIP_FORMAT_H

#include <stdint.h>

#include "lip_model.h"

/* Rows, pixels per row and bytes per pixel of the job's format */
unsigned lip_format_rows(const struct lip_job *job);
unsigned lip_format_pixels(const struct lip_job *job);
unsigned lip_format_element_bytes(const struct lip_job *job);

/* uint16 conversion of a scaled power value, saturated sets *saturated */
uint16_t lip_format_u16(uint32_t value, int *saturated);

/*
 * Detected power of a trimmed SLC image (valid cells by kept samples,
 * cell-major, interleaved binary32) written in the job's power format.
 * Returns the number of saturated uint16 pixels.
 */
uint32_t lip_format_power(const struct lip_job *job, const uint32_t *image,
                          const struct lip_memory *memory);

#endif
