/* Scenes and the reference model for the chain tests */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lip_format.h"
#include "lip_fp.h"
#include "lip_cs.h"
#include "lip_cs_scene.h"
#include "lip_geometry.h"
#include "lip_measure.h"
#include "lip_model.h"
#include "lip_scene.h"
#include "tb_scene.h"
#include "tb_top.h"

static struct lip_geometry geometry;
static struct lip_job job;
static struct lip_channel channel;
static struct lip_model model;
static int model_ready;
static struct lip_sparse_memory *sparse;
static struct lip_memory model_memory;

static uint32_t *scene[2];
static int scene_variant;
static int scene_full_window;
static double target_pulse;
static struct tb_shifts shifts;

static struct {
    int valid;
    int point_valid;
    double sqnr;
    struct lip_point_measure seen;
    struct lip_point_measure expected;
} figures;
static unsigned scene_cells[2];
static unsigned scene_pulses[2];

/* Mode of the next setup, and where the measured target images */
static int chain_mode = LIP_MODE_RD;
static int generated_chirp;
static unsigned target_cell;
static unsigned target_sample;

void tb_cs_geometry(struct lip_geometry *geometry);
unsigned tb_cs_aperture(const struct lip_geometry *geometry, unsigned cells);
void tb_cs_tables(const struct lip_geometry *geometry, unsigned cells,
                  unsigned pulses, uint32_t *range_table,
                  uint32_t *azimuth_table);

void tb_chain_mode(int mode)
{
    chain_mode = mode;
}

/*
 * RD setups after this call stage a generated reference chirp (REPLICA 0)
 * with its Taylor window in the range table, or the replica again
 */
void tb_chain_generated(int on)
{
    generated_chirp = on;
}

static void write_ring(const uint32_t *rows, const struct lip_memory *memory)
{
    if (job.mode == LIP_MODE_CS)
        lip_cs_write_ring(&channel, job.p0, lip_job_pulses(&job), rows,
                          memory);
    else
        lip_scene_write_ring(&channel, job.p0, lip_job_pulses(&job), rows,
                             memory);
}

int tb_scene_word(int channel_no, int row, int cell)
{
    if (channel_no < 0 || channel_no > 1 || !scene[channel_no] ||
        (unsigned)row >= scene_pulses[channel_no] ||
        (unsigned)cell >= scene_cells[channel_no])
        return 0;
    return (int)scene[channel_no][(size_t)row * scene_cells[channel_no] + cell];
}

/* Both memories get the same inputs */
static void write_both(uint64_t address, uint32_t value)
{
    tb_mem_write_bytes(address, &value, sizeof value);
    lip_memory_write_word(&model_memory, address, value);
}

/* Scene variant of the next setup, from enum tb_scene_variant */
void tb_chain_variant(int variant)
{
    scene_variant = variant;
}

/* Doppler band of a target as a fraction of the PRF */
static double doppler_fraction(void)
{
    return 2.0 * geometry.velocity * geometry.beamwidth /
           (geometry.wavelength * geometry.prf);
}

/* Pulses in the beam at the far edge of the swath, rounded up to 8 */
static unsigned aperture_pulses(unsigned cells)
{
    double far = geometry.range_first +
                 cells * lip_geometry_cell_spacing(&geometry);
    double pulses = geometry.beamwidth * far / geometry.velocity * geometry.prf;

    return ((unsigned)ceil(pulses) + 1 + 7) / 8 * 8;
}

/*
 * Taylor window over the targets' Doppler band and zero elsewhere. Entry
 * pulses / 2 is the centroid, so the band is centred there.
 */
static void azimuth_window_words(unsigned pulses, uint32_t *words)
{
    unsigned band = (unsigned)floor(doppler_fraction() * pulses + 0.5);
    unsigned first, i;

    if (scene_full_window || band > pulses)
        band = pulses;
    first = pulses / 2 - band / 2;
    for (i = 0; i < pulses; i++)
        words[i] = 0;
    lip_window_taylor(band, -35.0, 5, &words[first]);
}

/* Output sample of the measured target under the job's AZ_START */
static void place_target(void)
{
    long pulses = (long)lip_job_pulses(&job);

    target_sample =
        (unsigned)((((long)floor(target_pulse) - (long)job.azimuth_start) %
                        pulses +
                    pulses) %
                   pulses);
}

/*
 * Sets up one RD job of the model. Kind 0 is a two-target scene, kind 1 a
 * random scene. With preload set the ring and its status words are written
 * into the testbench memory as well, otherwise the scene is kept for the
 * digitizer and only the model memory holds the ring.
 */
int tb_chain_setup(int kind, int preload, int channel_no, int log2_nr,
                   int log2_np, int log2_slots, int p0, long long ring_base,
                   long long status_base, long long work_base,
                   long long out_base, long long table_base, int seed)
{
    struct lip_target targets[TB_SCENE_TARGETS_MAX];
    unsigned cells, pulses, chirp, i;
    int target_count;
    uint32_t *window, *replica, *azimuth_window;
    double *echo;

    if (model_ready)
        lip_model_free(&model);
    model_ready = 0;
    if (sparse)
        lip_sparse_memory_free(sparse);
    sparse = lip_sparse_memory_new();
    model_memory = lip_sparse_memory_port(sparse);
    tb_scene_geometry(scene_variant, (unsigned)log2_np, &geometry);
    scene_full_window = tb_scene_full_window(scene_variant, kind);
    if (chain_mode == LIP_MODE_CS)
        tb_cs_geometry(&geometry);

    memset(&job, 0, sizeof job);
    memset(&channel, 0, sizeof channel);
    job.tag = (uint16_t)(0x100 + kind);
    job.channel = channel_no;
    job.mode = chain_mode;
    job.replica = chain_mode == LIP_MODE_RD && !generated_chirp;
    job.format = LIP_FORMAT_SLC;
    job.looks_range = 1;
    job.looks_azimuth = 1;
    job.log2_nr = log2_nr;
    job.log2_np = log2_np;
    job.chirp_length = lip_geometry_chirp_samples(&geometry);
    job.aperture = aperture_pulses(1u << log2_nr);
    job.azimuth_start = job.aperture / 2;
    job.p0 = (uint32_t)p0;
    job.work_base = (uint64_t)work_base;
    job.out_base = (uint64_t)out_base;
    job.rtable_base = (uint64_t)table_base;
    job.atable_base = (uint64_t)table_base + 0x40000;
    job.dce_base = (uint64_t)table_base + 0x80000;
    job.aux_base = (uint64_t)work_base + 0x80000000ull;
    channel.log2_nr = log2_nr;
    channel.log2_slots = log2_slots;
    channel.ring_base = (uint64_t)ring_base;
    channel.status_base = (uint64_t)status_base;

    if (job.mode == LIP_MODE_CS) {
        job.aperture = tb_cs_aperture(&geometry, 1u << log2_nr);
        lip_cs_geometry_words(
            &geometry,
            lip_cs_reference_d(&geometry) *
                (geometry.range_first +
                 0.5 * ((1u << log2_nr) - job.chirp_length) *
                     lip_geometry_cell_spacing(&geometry)),
            &job);
    } else {
        lip_geometry_words(&geometry, &job);
    }
    job.azimuth_start = lip_geometry_azimuth_start(&geometry, &job);
    cells = lip_job_range_cells(&job);
    pulses = lip_job_pulses(&job);
    chirp = job.chirp_length;
    job.out_stride = (lip_job_output_samples(&job) * 8 + 63) / 64 * 64;

    /* Scene */
    free(scene[channel_no]);
    scene[channel_no] = malloc((size_t)cells * pulses * sizeof(uint32_t));
    scene_cells[channel_no] = cells;
    scene_pulses[channel_no] = pulses;
    if (kind == 0) {
        if (job.mode == LIP_MODE_CS) {
            double spacing = lip_geometry_cell_spacing(&geometry);
            double d_ref = lip_cs_reference_d(&geometry);
            int t;

            targets[0].range = geometry.range_first + (cells / 4) * spacing;
            targets[0].pulse = pulses / 2;
            targets[0].amplitude = 1.0;
            targets[1].range =
                geometry.range_first + (cells / 2 + 17) * spacing;
            targets[1].pulse = pulses / 4 + 0.5;
            targets[1].amplitude = 0.5;
            target_count = 2;

            /*
             * A CS image cell holds the closest-approach range over D_ref,
             * and the centroid moves each target's beam centre ahead of its
             * closest approach, so both targets move to keep their images in
             * place.
             */
            for (t = 0; t < 2; t++) {
                double offset = geometry.doppler_centroid *
                                geometry.wavelength * targets[t].range /
                                (2.0 * geometry.velocity * geometry.velocity) *
                                geometry.prf;

                targets[t].range *= d_ref;
                targets[t].pulse += floor(offset + 0.5);
            }
        } else {
            target_count = tb_scene_targets(scene_variant, &geometry, cells,
                                            lip_job_valid_cells(&job), pulses,
                                            targets);
        }
        target_pulse = targets[0].pulse;
        target_cell = cells / 4;
        place_target();
        echo = malloc((size_t)2 * cells * pulses * sizeof *echo);
        lip_scene_echo(&geometry, targets, target_count, cells, pulses, echo);
        lip_scene_quantize(echo, 8000.0, (size_t)cells * pulses,
                           scene[channel_no]);
        free(echo);
    } else {
        lip_scene_random((uint64_t)seed, 2000.0, (size_t)cells * pulses,
                         scene[channel_no]);
    }
    write_ring(scene[channel_no], &model_memory);
    if (preload)
        write_ring(scene[channel_no], tb_mem_port());

    /* Tables, Taylor windows in both directions */
    if (job.mode == LIP_MODE_CS) {
        uint32_t *range_table = malloc(cells * sizeof *range_table);

        azimuth_window = malloc(pulses * sizeof *azimuth_window);
        tb_cs_tables(&geometry, cells, pulses, range_table, azimuth_window);
        for (i = 0; i < cells; i++)
            write_both(job.rtable_base + 4 * i, range_table[i]);
        for (i = 0; i < pulses; i++)
            write_both(job.atable_base + 4 * i, azimuth_window[i]);
        free(range_table);
        free(azimuth_window);
        if (lip_job_check(&job, &channel, LIP_MODE_CS, job.p0) != LIP_RSN_OK) {
            printf("CS job of the setup fails its own SUBMIT checks\n");
            return -1;
        }
        if (lip_model_init(&model, &job, &channel, &model_memory))
            return -1;
        model_ready = 1;
        return 0;
    }
    window = malloc(chirp * sizeof *window);
    replica = malloc(2 * chirp * sizeof *replica);
    azimuth_window = malloc(pulses * sizeof *azimuth_window);
    lip_window_taylor(chirp, -35.0, 5, window);
    lip_scene_replica(&geometry, chirp, window, replica);
    azimuth_window_words(pulses, azimuth_window);
    if (job.replica)
        for (i = 0; i < 2 * chirp; i++)
            write_both(job.rtable_base + 4 * i, replica[i]);
    else
        for (i = 0; i < chirp; i++)
            write_both(job.rtable_base + 4 * i, window[i]);
    for (i = 0; i < pulses; i++)
        write_both(job.atable_base + 4 * i, azimuth_window[i]);
    tb_scene_shifts(&job, azimuth_window, &shifts);
    free(window);
    free(replica);
    free(azimuth_window);

    if (lip_model_init(&model, &job, &channel, &model_memory))
        return -1;
    model_ready = 1;
    return 0;
}

/* Job fields the firmware needs, by name */
long long tb_chain_get(const char *name)
{
    if (!strcmp(name, "tag"))
        return job.tag;
    if (!strcmp(name, "chirp_length"))
        return job.chirp_length;
    if (!strcmp(name, "aperture"))
        return job.aperture;
    if (!strcmp(name, "azimuth_start"))
        return job.azimuth_start;
    if (!strcmp(name, "out_stride"))
        return job.out_stride;
    if (!strcmp(name, "rtable_base"))
        return (long long)job.rtable_base;
    if (!strcmp(name, "atable_base"))
        return (long long)job.atable_base;
    if (!strcmp(name, "dce_base"))
        return (long long)job.dce_base;
    if (!strcmp(name, "aux_base"))
        return (long long)job.aux_base;
    if (!strcmp(name, "mode"))
        return job.mode;
    if (!strcmp(name, "replica"))
        return job.replica;
    if (!strcmp(name, "target_cell"))
        return target_cell;
    if (!strcmp(name, "target_sample"))
        return target_sample;
    if (!strcmp(name, "dce_re") || !strcmp(name, "dce_im")) {
        int64_t total[2] = {0, 0};

        if (model_ready)
            lip_model_dce_total(&model, total);
        return total[name[4] == 'i'];
    }
    if (!strcmp(name, "shift_saturated"))
        return model_ready ? model.status.shift_saturated : -1;
    if (!strcmp(name, "nonfinite"))
        return model_ready ? model.status.nonfinite_count : -1;
    if (!strncmp(name, "geo", 3))
        return job.geo[atoi(name + 3) & (LIP_GEO_WORDS - 1)];
    fprintf(stderr, "tb_chain_get: unknown field %s\n", name);
    return -1;
}

void tb_chain_preload(void)
{
    int channel_no = job.channel;

    if (scene[channel_no])
        write_ring(scene[channel_no], tb_mem_port());
}

/*
 * The model takes the whole ring and slot status area of the job's channel
 * as the testbench memory holds it. Tests call this only after the ring has
 * been compared with an ingest model, so that the job reads what ingest
 * left, flagged slots included.
 */
void tb_chain_take_ring(void)
{
    uint64_t slots = 1ull << channel.log2_slots;
    uint64_t ring_words = slots << channel.log2_nr;
    uint32_t *words = malloc(ring_words * sizeof *words);

    lip_memory_read_words(tb_mem_port(), channel.ring_base, words, ring_words);
    lip_memory_write_words(&model_memory, channel.ring_base, words, ring_words);
    lip_memory_read_words(tb_mem_port(), channel.status_base, words, 2 * slots);
    lip_memory_write_words(&model_memory, channel.status_base, words,
                           2 * slots);
    free(words);
}

/*
 * The same segment into the ring of the ingest model, which must have been
 * set up for the channel, so that its whole ring compares with memory
 */
void tb_chain_preload_ingest(void)
{
    const struct lip_memory *ingest = job.mode == LIP_MODE_CS
                                          ? tb_cs_ingest_memory()
                                          : tb_ingest_memory();

    if (scene[job.channel] && ingest)
        write_ring(scene[job.channel], ingest);
}

/*
 * Runs one pass of the model and, with compare set, compares every region it
 * wrote with the testbench memory. Returns the mismatching word count, or -1
 * when the model cannot run the pass.
 */
static long long run_and_compare(int pass, int compare,
                                 const struct lip_memory *actual)
{
    struct lip_mismatch first;
    uint64_t mismatches;

    if (!model_ready)
        return -1;
    if (lip_model_run_pass(&model, (enum lip_pass)pass)) {
        printf("model: pass %d did not run\n", pass);
        return -1;
    }
    if (!compare)
        return 0;
    if (!actual) {
        printf("pass %d: no copy of memory to compare with\n", pass);
        return -1;
    }
    memset(&first, 0, sizeof first);
    mismatches =
        lip_model_compare_pass(&model, (enum lip_pass)pass, actual, &first);
    if (mismatches)
        printf("pass %d: %llu words differ, first at 0x%010llx: "
               "expected 0x%08x, seen 0x%08x\n",
               pass, (unsigned long long)mismatches,
               (unsigned long long)first.address, first.expected,
               first.actual);
    return (long long)mismatches;
}

long long tb_chain_pass(int pass, int compare)
{
    return run_and_compare(pass, compare, tb_mem_port());
}

/* The same against a copy that the AXI model took at a pass boundary */
long long tb_chain_pass_snapshot(int pass, int index)
{
    return run_and_compare(pass, 1, tb_mem_snapshot_port(index));
}

int tb_chain_slot_bad(void)
{
    return model_ready ? (int)model.status.slot_bad_count : -1;
}

/* Image measures of the testbench memory against the float64 path */
int tb_chain_measure(int point)
{
    unsigned cells = lip_job_valid_cells(&job);
    unsigned samples = lip_job_output_samples(&job);
    size_t count = (size_t)cells * samples;
    double *image;
    const double *reference;
    unsigned cell_guess, sample_guess;
    int result = 0;

    memset(&figures, 0, sizeof figures);
    if (!model_ready)
        return -1;
    image = malloc(2 * count * sizeof *image);
    lip_model_read_image(&model, tb_mem_port(), image);
    reference = lip_model_image_f64(&model);
    figures.sqnr = lip_sqnr(image, reference, count);
    figures.valid = 1;
    printf("SQNR against float64: %.2f dB\n", figures.sqnr);
    if (point) {
        cell_guess = target_cell;
        sample_guess = target_sample;
        if (lip_measure_point(image, cells, samples, cell_guess, sample_guess,
                              16, &figures.seen) ||
            lip_measure_point(reference, cells, samples, cell_guess,
                              sample_guess, 16, &figures.expected)) {
            printf("point measure failed near cell %u sample %u\n",
                   cell_guess, sample_guess);
            result = -1;
        } else {
            const struct lip_point_measure *seen = &figures.seen;
            const struct lip_point_measure *expected = &figures.expected;

            figures.point_valid = 1;
            printf("peak range %.4f (float64 %.4f), azimuth %.4f (float64 "
                   "%.4f)\n",
                   seen->range.position, expected->range.position,
                   seen->azimuth.position, expected->azimuth.position);
            printf("PSLR range %.3f dB (float64 %.3f), azimuth %.3f dB "
                   "(float64 %.3f)\n",
                   seen->range.pslr_db, expected->range.pslr_db,
                   seen->azimuth.pslr_db, expected->azimuth.pslr_db);
            printf("ISLR range %.3f dB (float64 %.3f), azimuth %.3f dB "
                   "(float64 %.3f)\n",
                   seen->range.islr_db, expected->range.islr_db,
                   seen->azimuth.islr_db, expected->azimuth.islr_db);
        }
    }
    free(image);
    return result;
}

/*
 * One figure of the last measure by name, such as "azimuth_pslr" for the
 * design or "azimuth_pslr_f64" for the float64 path. NaN when it was not
 * measured.
 */
double tb_chain_figure(const char *name)
{
    const struct lip_point_measure *point = &figures.seen;
    const struct lip_cut_measure *cut;
    size_t length = strlen(name);

    if (!figures.valid)
        return NAN;
    if (!strcmp(name, "sqnr"))
        return figures.sqnr;
    if (!figures.point_valid)
        return NAN;
    if (length > 4 && !strcmp(name + length - 4, "_f64")) {
        point = &figures.expected;
        length -= 4;
    }
    if (!strncmp(name, "range_", 6)) {
        cut = &point->range;
        name += 6;
        length -= 6;
    } else if (!strncmp(name, "azimuth_", 8)) {
        cut = &point->azimuth;
        name += 8;
        length -= 8;
    } else {
        return NAN;
    }
    if (length == 8 && !strncmp(name, "position", 8))
        return cut->position;
    if (length == 4 && !strncmp(name, "pslr", 4))
        return cut->pslr_db;
    if (length == 4 && !strncmp(name, "islr", 4))
        return cut->islr_db;
    return NAN;
}

/*
 * Prints the RCMC shifts of the job and returns one of them by name:
 * "largest" and "in_band" in cells, "start" and "end" as the output cells
 * whose taps run off that end of their line, "saturated" as lines.
 */
double tb_chain_shifts(const char *name)
{
    if (!model_ready)
        return NAN;
    if (!strcmp(name, "report")) {
        printf("RCMC shift: largest %.2f cells, %.2f cells inside the window "
               "band, %ld cells off the line start, %ld off its end, %ld "
               "lines saturated\n",
               shifts.largest, shifts.in_band, shifts.start_cells,
               shifts.end_cells, shifts.saturated_lines);
        return shifts.largest;
    }
    if (!strcmp(name, "largest"))
        return shifts.largest;
    if (!strcmp(name, "in_band"))
        return shifts.in_band;
    if (!strcmp(name, "start"))
        return (double)shifts.start_cells;
    if (!strcmp(name, "end"))
        return (double)shifts.end_cells;
    if (!strcmp(name, "saturated"))
        return (double)shifts.saturated_lines;
    return NAN;
}

/* Output format of the job set up last, before it runs */
void tb_chain_format(int format, int looks_range, int looks_azimuth,
                     int scale)
{
    job.format = format;
    job.looks_range = looks_range;
    job.looks_azimuth = looks_azimuth;
    job.out_scale = (uint32_t)scale;
    job.out_stride =
        (lip_format_pixels(&job) * lip_format_element_bytes(&job) + 63) / 64 *
        64;
    if (model_ready)
        model.job = job;
}

/*
 * Mean power of the SLC samples, from a scratch run of every pass before the
 * output pass on the model memory (R to C, or T to S2). The job's own model
 * reruns those passes from the ring, so the scratch results are simply
 * overwritten.
 */
double tb_chain_mean_power(void)
{
    const enum lip_pass *pass;
    struct lip_model scratch;
    unsigned pulses = lip_job_pulses(&job);
    size_t count = (size_t)lip_job_valid_cells(&job) * pulses;
    double *work, sum = 0.0;
    size_t i;

    if (!model_ready || lip_model_init(&scratch, &job, &channel, &model_memory))
        return -1.0;
    for (pass = lip_model_program(&job); pass[1] != LIP_PASS_NONE; pass++)
        if (lip_model_run_pass(&scratch, *pass)) {
            lip_model_free(&scratch);
            return -1.0;
        }
    work = malloc(2 * count * sizeof *work);
    lip_model_read_work(&scratch, &model_memory, work);
    for (i = 0; i < 2 * count; i++)
        sum += work[i] * work[i];
    free(work);
    lip_model_free(&scratch);

    /* Parseval with the 1/N of the inverse FFT */
    return sum / (double)count / (double)pulses;
}

/* Binary32 word of a double, for the scale register */
int tb_chain_float_word(double value)
{
    return (int)lip_fp_from_double(value);
}

int tb_chain_out_saturated(void)
{
    return model_ready ? (int)model.status.out_saturated_pixels : -1;
}

/* A pattern over an area of both memories, so stray writes show */
void tb_chain_fill(long long address, long long bytes, int value)
{
    long long offset;

    for (offset = 0; offset + 4 <= bytes; offset += 4)
        write_both((uint64_t)(address + offset), (uint32_t)value);
}

/* Words that differ between the memories over an area */
long long tb_chain_compare_area(long long address, long long bytes)
{
    struct lip_mismatch first;
    uint64_t bad = lip_model_compare_region(&model_memory, tb_mem_port(),
                                            (uint64_t)address,
                                            (uint64_t)bytes, &first);

    if (bad)
        printf("area at 0x%010llx: %llu words differ, first at 0x%010llx: "
               "expected 0x%08x, seen 0x%08x\n",
               (unsigned long long)address, (unsigned long long)bad,
               (unsigned long long)first.address, first.expected,
               first.actual);
    return (long long)bad;
}

/*
 * Centroid estimate of the firmware from the lag-one sums of every range
 * block. The phase gives the centroid as a fraction of the PRF, and the
 * ambiguity number is the one that puts it nearest the scene's centroid.
 * Words and AZ_START then follow as for a known centroid.
 */
static double estimate_centroid(int64_t re, int64_t im,
                                struct lip_job *target)
{
    struct lip_geometry estimate = geometry;
    double fraction = atan2((double)im, (double)re) / (2.0 * M_PI);
    double ambiguity =
        floor(geometry.doppler_centroid / geometry.prf - fraction + 0.5);

    estimate.doppler_centroid = (ambiguity + fraction) * geometry.prf;
    lip_geometry_words(&estimate, target);
    target->azimuth_start = lip_geometry_azimuth_start(&estimate, target);
    return ambiguity + fraction;
}

/* Firmware side: the words it stages from the sums it read */
void tb_chain_centroid(long long re, long long im, int *dc_fraction,
                       int *dc_ambiguity, int *azimuth_start)
{
    struct lip_job estimate = job;

    estimate_centroid(re, im, &estimate);
    *dc_fraction = (int)estimate.geo[3];
    *dc_ambiguity = (int)estimate.geo[4];
    *azimuth_start = (int)estimate.azimuth_start;
}

/* The model's view of an UPDATE that changes only the centroid */
void tb_chain_update(int dc_fraction, int dc_ambiguity, int azimuth_start)
{
    job.geo[3] = (uint32_t)dc_fraction;
    job.geo[4] = (uint32_t)dc_ambiguity;
    job.azimuth_start = (uint32_t)azimuth_start;
    place_target();
    if (model_ready)
        lip_model_update(&model, &job);
}

/*
 * Model side: the same estimate from the model's own sums, applied to its
 * job. Returns the estimate's error against the scene, in PRF.
 */
double tb_chain_model_centroid(void)
{
    int64_t total[2];
    double ratio;

    if (!model_ready)
        return NAN;
    lip_model_dce_total(&model, total);
    ratio = estimate_centroid(total[0], total[1], &job);
    place_target();
    lip_model_update(&model, &job);
    printf("centroid from the DCE sums %.5f PRF, scene %.5f PRF\n", ratio,
           geometry.doppler_centroid / geometry.prf);
    return ratio - geometry.doppler_centroid / geometry.prf;
}

/*
 * Output images of the model job kept by index, so that jobs run on the
 * same scene at other bases can be compared with them after the model has
 * run its output pass again with another AZ_START
 */
#define KEPT_IMAGES 2
static uint32_t *kept_image[KEPT_IMAGES];
static unsigned kept_rows[KEPT_IMAGES];
static unsigned kept_row_words[KEPT_IMAGES];
static uint32_t kept_stride[KEPT_IMAGES];

int tb_chain_keep_output(int index)
{
    unsigned rows, words, row;

    if (!model_ready || index < 0 || index >= KEPT_IMAGES)
        return -1;
    rows = lip_format_rows(&job);
    words = lip_format_pixels(&job) * lip_format_element_bytes(&job) / 4;
    free(kept_image[index]);
    kept_image[index] = malloc((size_t)rows * words * sizeof(uint32_t));
    for (row = 0; row < rows; row++)
        lip_memory_read_words(&model_memory,
                              job.out_base + (uint64_t)row * job.out_stride,
                              &kept_image[index][(size_t)row * words], words);
    kept_rows[index] = rows;
    kept_row_words[index] = words;
    kept_stride[index] = job.out_stride;
    return 0;
}

/* Words of the image at out_base that differ from a kept image, or -1 */
long long tb_chain_compare_kept(int index, long long out_base)
{
    unsigned row, word, words;
    uint32_t *line;
    long long bad = 0;

    if (index < 0 || index >= KEPT_IMAGES || !kept_image[index])
        return -1;
    words = kept_row_words[index];
    line = malloc((size_t)words * sizeof *line);
    for (row = 0; row < kept_rows[index]; row++) {
        uint64_t address = (uint64_t)out_base + (uint64_t)row * kept_stride[index];
        const uint32_t *expected = &kept_image[index][(size_t)row * words];

        tb_mem_read_bytes(address, line, (size_t)words * sizeof *line);
        for (word = 0; word < words; word++) {
            if (line[word] == expected[word])
                continue;
            if (!bad)
                printf("image at 0x%010llx: first difference at 0x%010llx, "
                       "expected 0x%08x, seen 0x%08x\n",
                       (unsigned long long)out_base,
                       (unsigned long long)(address + 4 * word),
                       expected[word], line[word]);
            bad++;
        }
    }
    free(line);
    return bad;
}
