/* Point-target runs of the model whose files check_model.py reads */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lip_fft.h"
#include "lip_fp.h"
#include "lip_geometry.h"
#include "lip_measure.h"
#include "lip_model.h"
#include "lip_phase.h"
#include "lip_scene.h"

struct check_scene {
    const char *name;
    int replica;
    int taylor;
    double wavelength;
    double range_first;
    double centroid_ratio;
    double sample_rate;
    int log2_np;
    unsigned aperture;
    int target_count;
};

/*
 * The L-band pair migrates by up to 7.6 cells inside the window band. Its
 * second target sits three cells from the end of the line, so its
 * interpolation windows run off the end.
 */
static const struct check_scene scenes[] = {
    {"rectangular", 0, 0, 0.031, 100e3, 0.0, 100e6, 8, 96, 1},
    {"taylor", 1, 1, 0.0086, 100e3, 1.45, 100e6, 8, 96, 1},
    {"migration", 0, 1, 0.24, 70e3, 0.0, 200e6, 10, 496, 2},
};

/* Taylor weights over the used middle entries of a table, zero outside */
static void band_window(unsigned length, unsigned used, int taylor,
                        uint32_t *words)
{
    unsigned first = (length - used) / 2;
    unsigned i;

    for (i = 0; i < length; i++)
        words[i] = 0;
    if (taylor)
        lip_window_taylor(used, -35.0, 5, &words[first]);
    else
        lip_window_rectangular(used, &words[first]);
}

static int run_scene(const struct check_scene *scene, const char *root)
{
    struct lip_geometry geometry;
    struct lip_target targets[2];
    struct lip_channel channel;
    struct lip_job job;
    struct lip_model model;
    struct lip_point_measure measure_f64, measure_bt;
    struct lip_sparse_memory *sparse = lip_sparse_memory_new();
    struct lip_memory memory = lip_sparse_memory_port(sparse);
    unsigned cells, pulses, valid, samples, chirp, used, bin, i;
    double *echo, *work, *image;
    uint32_t *raw, *table, *azimuth_table, *phasors;
    double *phasors_f64;
    uint64_t *bins;
    size_t work_bytes, image_bytes;
    char directory[1024];
    char path[1100];
    unsigned target_sample;
    int result = 0;
    FILE *info;

    snprintf(directory, sizeof directory, "%s/check-%s", root, scene->name);

    lip_geometry_strip(&geometry, scene->wavelength, scene->range_first,
                       scene->centroid_ratio, scene->sample_rate);

    /* Job */
    memset(&job, 0, sizeof job);
    memset(&channel, 0, sizeof channel);
    job.mode = LIP_MODE_RD;
    job.replica = scene->replica;
    job.format = LIP_FORMAT_SLC;
    job.looks_range = 1;
    job.looks_azimuth = 1;
    job.log2_nr = 9;
    job.log2_np = scene->log2_np;
    job.chirp_length = lip_geometry_chirp_samples(&geometry);
    job.aperture = scene->aperture;
    job.p0 = 0xFFFFFF80u;
    job.work_base = 0x1000000000ull;
    job.out_base = 0x2000000000ull;
    job.rtable_base = 0x0300000000ull;
    job.atable_base = 0x0300010000ull;
    job.dce_base = 0x0300020000ull;
    channel.log2_nr = job.log2_nr;
    channel.log2_slots = 10;
    channel.ring_base = 0x0400000000ull;
    channel.status_base = 0x0500000000ull;
    lip_geometry_words(&geometry, &job);
    job.azimuth_start = lip_geometry_azimuth_start(&geometry, &job);

    cells = lip_job_range_cells(&job);
    pulses = lip_job_pulses(&job);
    valid = lip_job_valid_cells(&job);
    samples = lip_job_output_samples(&job);
    chirp = job.chirp_length;
    job.out_stride = (samples * 8 + 63) / 64 * 64;
    if (lip_job_check(&job, &channel, 0, job.p0) != LIP_RSN_OK) {
        fprintf(stderr, "%s: job rejected\n", scene->name);
        return 1;
    }

    /* Targets, the measured one with its beam centre mid-segment */
    targets[0].range = geometry.range_first +
                       100.0 * lip_geometry_cell_spacing(&geometry);
    targets[0].pulse = pulses / 2 + geometry.doppler_centroid *
                                        geometry.wavelength *
                                        targets[0].range /
                                        (2.0 * geometry.velocity *
                                         geometry.velocity) *
                                        geometry.prf;
    targets[0].pulse = (double)(long)(targets[0].pulse + 0.5);
    targets[0].amplitude = 1.0;
    target_sample = (unsigned)((long)targets[0].pulse -
                               (long)job.azimuth_start + (long)pulses) %
                    pulses;
    targets[1] = targets[0];
    targets[1].range = geometry.range_first +
                       (valid - 3) * lip_geometry_cell_spacing(&geometry);
    targets[1].pulse -= pulses / 4;
    echo = malloc((size_t)2 * cells * pulses * sizeof *echo);
    raw = malloc((size_t)cells * pulses * sizeof *raw);
    lip_scene_echo(&geometry, targets, scene->target_count, cells, pulses,
                   echo);
    lip_scene_quantize(echo, 8000.0, (size_t)cells * pulses, raw);
    lip_scene_write_ring(&channel, job.p0, pulses, raw, &memory);

    /* Tables */
    table = malloc(2 * chirp * sizeof *table);
    azimuth_table = malloc(pulses * sizeof *azimuth_table);
    band_window(chirp, chirp, scene->taylor, table);
    if (scene->replica) {
        uint32_t *window = malloc(chirp * sizeof *window);

        memcpy(window, table, chirp * sizeof *window);
        lip_scene_replica(&geometry, chirp, window, table);
        free(window);
    }
    for (i = 0; i < (scene->replica ? 2 : 1) * chirp; i++)
        lip_memory_write_word(&memory, job.rtable_base + 4 * i, table[i]);
    used = (unsigned)(0.8 * pulses) & ~1u;
    band_window(pulses, used, scene->taylor, azimuth_table);
    for (i = 0; i < pulses; i++)
        lip_memory_write_word(&memory, job.atable_base + 4 * i,
                              azimuth_table[i]);

    /* Passes, with the memory image after each */
    work_bytes = (size_t)2 * valid * pulses * sizeof(double);
    image_bytes = (size_t)2 * valid * samples * sizeof(double);
    work = malloc(work_bytes);
    image = malloc(image_bytes);
    if (lip_model_init(&model, &job, &channel, &memory))
        return 1;
    result |= lip_model_run_pass(&model, LIP_PASS_R);
    result |= lip_model_run_pass(&model, LIP_PASS_A);
    result |= lip_scene_write_file(directory, "range_f64.bin",
                                   lip_model_work_f64(&model), work_bytes);
    lip_model_read_work(&model, &memory, work);
    result |= lip_scene_write_file(directory, "range_bt.bin", work, work_bytes);
    result |= lip_model_run_pass(&model, LIP_PASS_W);
    result |= lip_model_run_pass(&model, LIP_PASS_B);
    result |= lip_scene_write_file(directory, "azimuth_f64.bin",
                                   lip_model_work_f64(&model), work_bytes);
    lip_model_read_work(&model, &memory, work);
    result |= lip_scene_write_file(directory, "azimuth_bt.bin", work,
                                   work_bytes);
    result |= lip_model_run_pass(&model, LIP_PASS_C);
    result |= lip_scene_write_file(directory, "filter_f64.bin",
                                   lip_model_work_f64(&model), work_bytes);
    lip_model_read_work(&model, &memory, work);
    result |= lip_scene_write_file(directory, "filter_bt.bin", work,
                                   work_bytes);
    result |= lip_model_run_pass(&model, LIP_PASS_D);
    result |= lip_scene_write_file(directory, "image_f64.bin",
                                   lip_model_image_f64(&model), image_bytes);
    lip_model_read_image(&model, &memory, image);
    result |= lip_scene_write_file(directory, "image_bt.bin", image,
                                   image_bytes);

    /* Inputs and phase path values */
    result |= lip_scene_write_file(directory, "raw.bin", raw,
                                   (size_t)cells * pulses * sizeof *raw);
    result |= lip_scene_write_file(
        directory, "rtable.bin", table,
        (scene->replica ? 2 : 1) * chirp * sizeof *table);
    result |= lip_scene_write_file(directory, "atable.bin", azimuth_table,
                                   pulses * sizeof *azimuth_table);
    phasors = malloc(2 * chirp * sizeof *phasors);
    phasors_f64 = malloc(2 * chirp * sizeof *phasors_f64);
    lip_phase_chirp_line(&job, phasors, phasors_f64);
    result |= lip_scene_write_file(directory, "chirp.bin", phasors,
                                   2 * chirp * sizeof *phasors);
    bins = malloc((size_t)12 * pulses * sizeof *bins);
    for (bin = 0; bin < pulses; bin++) {
        struct lip_bin_geometry values;
        uint64_t *row = &bins[(size_t)12 * bin];

        lip_phase_bin(&job, bin, &values);
        row[0] = (uint64_t)values.frequency;
        row[1] = values.window_index;
        row[2] = values.x;
        row[3] = values.d_low;
        row[4] = values.d_high;
        row[5] = values.e;
        row[6] = values.s;
        row[7] = values.f0;
        row[8] = values.f1;
        row[9] = values.h0_low;
        row[10] = values.h0_high;
        row[11] = values.h1;
    }
    result |= lip_scene_write_file(directory, "bins.bin", bins,
                                   (size_t)12 * pulses * sizeof *bins);

    /* Point measures of both paths */
    result |= lip_measure_point(lip_model_image_f64(&model), valid, samples,
                                100, target_sample, 4, &measure_f64);
    result |= lip_measure_point(image, valid, samples, 100, target_sample, 4,
                                &measure_bt);

    snprintf(path, sizeof path, "%s/scene.txt", directory);
    info = fopen(path, "w");
    if (!info)
        return 1;
    fprintf(info, "cells %u\npulses %u\nchirp %u\nvalid %u\nsamples %u\n",
            cells, pulses, chirp, valid, samples);
    fprintf(info, "replica %d\nazimuth_start %u\nslot_bad %u\n", job.replica,
            job.azimuth_start, model.status.slot_bad_count);
    fprintf(info, "shift_saturated %d\nshift_saturated_lines %u\n",
            model.status.shift_saturated,
            model.status.shift_saturated_lines);
    for (i = 0; i < LIP_GEO_WORDS; i++)
        fprintf(info, "geo%u %u\n", i, job.geo[i]);
    fprintf(info, "target_cell 100\ntarget_sample %u\n", target_sample);
    fprintf(info, "range_position_f64 %.6f\nrange_pslr_f64 %.4f\n",
            measure_f64.range.position, measure_f64.range.pslr_db);
    fprintf(info, "range_islr_f64 %.4f\nazimuth_position_f64 %.6f\n",
            measure_f64.range.islr_db, measure_f64.azimuth.position);
    fprintf(info, "azimuth_pslr_f64 %.4f\nazimuth_islr_f64 %.4f\n",
            measure_f64.azimuth.pslr_db, measure_f64.azimuth.islr_db);
    fprintf(info, "range_position_bt %.6f\nrange_pslr_bt %.4f\n",
            measure_bt.range.position, measure_bt.range.pslr_db);
    fprintf(info, "range_islr_bt %.4f\nazimuth_position_bt %.6f\n",
            measure_bt.range.islr_db, measure_bt.azimuth.position);
    fprintf(info, "azimuth_pslr_bt %.4f\nazimuth_islr_bt %.4f\n",
            measure_bt.azimuth.pslr_db, measure_bt.azimuth.islr_db);
    fclose(info);

    lip_model_free(&model);
    lip_sparse_memory_free(sparse);
    free(echo);
    free(raw);
    free(table);
    free(azimuth_table);
    free(phasors);
    free(phasors_f64);
    free(bins);
    free(work);
    free(image);
    return result != 0;
}

int main(int argc, char **argv)
{
    const char *root = argc > 1 ? argv[1] : ".";
    size_t s;
    int result = 0;

    for (s = 0; s < sizeof scenes / sizeof scenes[0]; s++) {
        if (argc > 2 && strcmp(argv[2], scenes[s].name) != 0)
            continue;
        result |= run_scene(&scenes[s], root);
    }
    return result;
}
