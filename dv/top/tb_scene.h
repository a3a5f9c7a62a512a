/* Scene geometries of the RD top-level tests */
#ifndef TB_SCENE_H
#define TB_SCENE_H

#include <stdint.h>

#include "lip_model.h"
#include "lip_scene.h"

enum tb_scene_variant {
    TB_SCENE_MIGRATION = 0,
    TB_SCENE_EDGE = 1,
    TB_SCENE_CENTROID_HIGH = 2,
    TB_SCENE_CENTROID_LOW = 3,
    TB_SCENE_SATURATE = 4,
    TB_SCENE_SHORT_PULSE = 5
};

#define TB_SCENE_TARGETS_MAX 4

/* RCMC shifts of a job, in cells */
struct tb_shifts {
    double largest;
    double in_band;
    long start_cells;
    long end_cells;
    long saturated_lines;
};

void tb_scene_geometry(int variant, unsigned log2_size,
                       struct lip_geometry *geometry);

/* Window over every Doppler bin rather than over the target band */
int tb_scene_full_window(int variant, int kind);

/* Point targets of the scene, at most TB_SCENE_TARGETS_MAX */
int tb_scene_targets(int variant, const struct lip_geometry *geometry,
                     unsigned cells, unsigned valid, unsigned pulses,
                     struct lip_target *targets);

/*
 * Largest shift over all bins and over the bins the window passes, and the
 * output cells whose taps run off the start or the end of their line.
 */
void tb_scene_shifts(const struct lip_job *job, const uint32_t *window,
                     struct tb_shifts *shifts);

#endif
