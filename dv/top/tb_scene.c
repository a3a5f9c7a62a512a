/* Scene geometries of the RD top-level tests */
#include "tb_scene.h"

#include <math.h>
#include <string.h>

#include "lip_phase.h"

/*
 * Aperture in pulses we aim at, as a fraction of N_p. SUBMIT needs L_sa below
 * N_p/2, and the rounding in the testbench adds up to nine pulses.
 */
#define APERTURE_FRACTION 0.41

static void beam_for_aperture(struct lip_geometry *geometry,
                              unsigned log2_size)
{
    double far = geometry->range_first +
                 (1u << log2_size) * lip_geometry_cell_spacing(geometry);

    geometry->beamwidth = APERTURE_FRACTION * (1u << log2_size) *
                          geometry->velocity / (far * geometry->prf);
}

void tb_scene_geometry(int variant, unsigned log2_size,
                       struct lip_geometry *geometry)
{
    memset(geometry, 0, sizeof *geometry);
    geometry->velocity = 7500.0;
    geometry->chirp_rate = 1.25e14;
    geometry->pulse_length = 0.64e-6;

    switch (variant) {
    case TB_SCENE_CENTROID_HIGH:
    case TB_SCENE_CENTROID_LOW:
        /*
         * X band with a 16 m antenna. The centroid sits 0.03 PRF inside the
         * band edge, one ambiguity out on either side.
         */
        geometry->wavelength = 0.031;
        geometry->prf = 1500.0;
        geometry->sample_rate = 100e6;
        geometry->range_first = 600e3;
        geometry->beamwidth = geometry->wavelength / 16.0;
        geometry->doppler_centroid =
            (variant == TB_SCENE_CENTROID_HIGH ? 1.47 : -1.47) *
            geometry->prf;
        break;
    case TB_SCENE_EDGE:
    case TB_SCENE_SATURATE:
        /*
         * L band at 450 km and 0.6 m cells. At 1,500 Hz the outer bins shift
         * by 54 cells, and at 2,000 Hz by 96, past the 64-cell limit.
         */
        geometry->wavelength = 0.24;
        geometry->prf = variant == TB_SCENE_EDGE ? 1500.0 : 2000.0;
        geometry->sample_rate = 250e6;
        geometry->range_first = 450e3;
        beam_for_aperture(geometry, log2_size);
        break;
    case TB_SCENE_SHORT_PULSE:
        /*
         * The default strip with half the pulse, so that the chirp of 80
         * samples fits the 128 that a 256-cell line allows.
         */
        geometry->pulse_length = 0.32e-6;
        geometry->wavelength = 0.24;
        geometry->prf = 1000.0;
        geometry->sample_rate = 250e6;
        geometry->range_first = 450e3;
        beam_for_aperture(geometry, log2_size);
        break;
    default:
        /*
         * L band at 450 km and 0.6 m cells, 1,000 Hz. The beam fills 41
         * percent of the segment, so on 2,048 pulses the Doppler band is 0.87
         * PRF and its edges shift by about 18 cells.
         */
        geometry->wavelength = 0.24;
        geometry->prf = 1000.0;
        geometry->sample_rate = 250e6;
        geometry->range_first = 450e3;
        beam_for_aperture(geometry, log2_size);
        break;
    }
}

int tb_scene_full_window(int variant, int kind)
{
    return kind != 0 || variant == TB_SCENE_EDGE ||
           variant == TB_SCENE_SATURATE;
}

int tb_scene_targets(int variant, const struct lip_geometry *geometry,
                     unsigned cells, unsigned valid, unsigned pulses,
                     struct lip_target *targets)
{
    double spacing = lip_geometry_cell_spacing(geometry);
    double range;
    int count = 0;

    /* Measured target, beam centre mid-segment */
    range = geometry->range_first + (cells / 4) * spacing;
    targets[count].range = range;
    targets[count].pulse =
        floor(pulses / 2 + geometry->doppler_centroid * geometry->wavelength *
                               range /
                               (2.0 * geometry->velocity *
                                geometry->velocity) *
                               geometry->prf +
              0.5);
    targets[count++].amplitude = 1.0;

    targets[count].range = geometry->range_first + (cells / 2 + 17) * spacing;
    targets[count].pulse = targets[0].pulse - pulses / 4 + 0.5;
    targets[count++].amplitude = 0.5;
    if (variant == TB_SCENE_CENTROID_HIGH || variant == TB_SCENE_CENTROID_LOW)
        return count;

    /* Near the first and the last valid range cell */
    targets[count].range = geometry->range_first + 2 * spacing;
    targets[count].pulse = targets[0].pulse + pulses / 8;
    targets[count++].amplitude = 0.5;
    targets[count].range = geometry->range_first + (valid - 3) * spacing;
    targets[count].pulse = targets[0].pulse - pulses / 8 + 0.25;
    targets[count++].amplitude = 0.5;
    return count;
}

void tb_scene_shifts(const struct lip_job *job, const uint32_t *window,
                     struct tb_shifts *shifts)
{
    unsigned pulses = lip_job_pulses(job);
    unsigned valid = lip_job_valid_cells(job);
    unsigned bin, r;

    memset(shifts, 0, sizeof *shifts);
    for (bin = 0; bin < pulses; bin++) {
        struct lip_bin_geometry geometry;
        double largest;
        int saturated = 0;

        lip_phase_bin(job, bin, &geometry);
        largest = (double)geometry.h0_high +
                  ldexp((double)geometry.h0_low, -64) +
                  (valid - 1) * ldexp((double)geometry.h1, -64);
        if (largest > shifts->largest)
            shifts->largest = largest;
        if (window[geometry.window_index] != 0 && largest > shifts->in_band)
            shifts->in_band = largest;

        for (r = 0; r < valid; r++) {
            unsigned offset, phase;

            lip_phase_shift(&geometry, r, &offset, &phase, &saturated);
            shifts->start_cells += (long)r + (long)offset < 3;
            shifts->end_cells += r + offset + 4 >= valid;
        }
        shifts->saturated_lines += saturated;
    }
}
