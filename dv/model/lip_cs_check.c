/* CS model self-test and the point-target runs that check_cs.py reads */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lip_cs.h"
#include "lip_cs_scene.h"
#include "lip_fp.h"
#include "lip_geometry.h"
#include "lip_measure.h"
#include "lip_model.h"
#include "lip_phase.h"
#include "lip_scene.h"

static int passed;
static int failed;

static void check(const char *name, int condition, double value)
{
    if (condition) {
        passed++;
        return;
    }
    failed++;
    printf("FAIL %s (%g)\n", name, value);
}

/* Ring image of CS ingest */

static uint32_t sample_word(uint32_t count, unsigned cell)
{
    return (count * 0x9E3779B1u) ^ (cell * 0x85EBCA6Bu) ^ 0x5A5A0000u;
}

struct ring_case {
    uint32_t count;
    unsigned samples;
};

/*
 * Packets of a channel with four-slot groups: P0 = 5,942 is not a multiple
 * of four, 5,947 is a duplicate, 5,950 jumps a gap of two, and with the
 * release point at 5,940 and 16 slots the pulses from 5,956 on overflow
 * inside their groups until the release point moves. The segment of a
 * queued job ends at 5,953, a flush count inside a group.
 */
static void test_ingest_ring(void)
{
    static const struct ring_case packets[] = {
        {5942, 256}, {5943, 256}, {5944, 256}, {5945, 200}, {5946, 256},
        {5947, 256}, {5947, 256}, {5950, 300}, {5951, 256}, {5952, 256},
        {5953, 256}, {5954, 256}, {5955, 256}, {5956, 256}, {5957, 256},
    };
    struct lip_channel channel;
    struct lip_cs_ingest ingest;
    struct lip_sparse_memory *sparse = lip_sparse_memory_new();
    struct lip_memory memory = lip_sparse_memory_port(sparse);
    uint32_t flush = 5953;
    uint32_t samples[300];
    uint32_t slot, old = 0xDEADBEEFu;
    unsigned i, r;
    int bad;

    memset(&channel, 0, sizeof channel);
    channel.log2_nr = 8;
    channel.log2_slots = 4;
    channel.ring_base = 0x100000;
    channel.status_base = 0x200000;

    /* Old ring contents that a drop must leave alone */
    for (slot = 0; slot < 16; slot++) {
        for (r = 0; r < 256; r++)
            lip_memory_write_word(&memory,
                                  lip_cs_ring_address(&channel, slot, r), old);
        lip_memory_write_word(&memory, channel.status_base + slot * 8, old);
        lip_memory_write_word(&memory, channel.status_base + slot * 8 + 4, 0);
    }

    lip_cs_ingest_init(&ingest, &channel);
    ingest.base.release_point = 5940;
    for (i = 0; i < sizeof packets / sizeof packets[0]; i++) {
        for (r = 0; r < packets[i].samples; r++)
            samples[r] = sample_word(packets[i].count, r);
        lip_cs_ingest_packet(&ingest, packets[i].count, samples,
                             packets[i].samples, &flush, 1, &memory);
    }

    check("ingest duplicates", ingest.base.stats.duplicates == 1,
          ingest.base.stats.duplicates);
    check("ingest gap pulses", ingest.base.stats.gap_pulses == 2,
          ingest.base.stats.gap_pulses);
    check("ingest overflows", ingest.base.stats.overflows == 2,
          ingest.base.stats.overflows);
    check("ingest dropped pulses gather nothing", ingest.accepted_mask == 0,
          ingest.accepted_mask);

    /* Every slot against the expected pulse or the old contents */
    bad = 0;
    for (slot = 0; slot < 16; slot++) {
        uint32_t count = slot >= 6 ? 5936 + slot : 5952 + slot;
        int written = count <= 5955;
        int zero = count == 5948 || count == 5949;
        unsigned length = count == 5945 ? 200 : 256;
        uint32_t flags = zero             ? LIP_SLOT_ZERO_FILLED
                         : count == 5945 ? LIP_SLOT_PADDED
                         : count == 5950 ? LIP_SLOT_TRUNCATED
                                         : 0;

        for (r = 0; r < 256; r++) {
            uint32_t got = lip_memory_read_word(
                &memory, lip_cs_ring_address(&channel, slot, r));
            uint32_t want = !written              ? old
                            : zero || r >= length ? 0
                                                  : sample_word(count, r);

            bad += got != want;
        }
        bad += lip_memory_read_word(&memory, channel.status_base + slot * 8) !=
               (written ? count : old);
        bad += lip_memory_read_word(&memory,
                                    channel.status_base + slot * 8 + 4) !=
               (written ? flags : 0);
    }
    check("ingest ring image", bad == 0, bad);

    /* A partial group stays gathered until it closes */
    for (r = 0; r < 256; r++)
        samples[r] = sample_word(5958, r);
    ingest.base.release_point = 5950;
    lip_cs_ingest_packet(&ingest, 5958, samples, 256, &flush, 0, &memory);
    check("ingest partial group held", ingest.pending == 1, ingest.pending);
    check("ingest partial group not written",
          lip_memory_read_word(&memory,
                               lip_cs_ring_address(&channel, 5958 & 15, 0)) ==
              sample_word(5942, 0),
          0);
    lip_cs_ingest_flush(&ingest, &memory);
    check("ingest partial group flushed",
          lip_memory_read_word(&memory,
                               lip_cs_ring_address(&channel, 5958 & 15, 3)) ==
              sample_word(5958, 3),
          0);
    check("ingest dropped slot keeps old samples",
          lip_memory_read_word(&memory,
                               lip_cs_ring_address(&channel, 5956 & 15, 5)) ==
              old,
          0);
    check("ingest partial group strobes",
          lip_memory_read_word(&memory,
                               lip_cs_ring_address(&channel, 5959 & 15, 3)) ==
              sample_word(5943, 3),
          0);

    lip_cs_ingest_free(&ingest);
    lip_sparse_memory_free(sparse);
}

/* Ring layout: block (cp, sq) holds cells 2cp, 2cp+1 of slots 4sq to 4sq+3 */
static void test_ring_layout(void)
{
    struct lip_channel channel;

    memset(&channel, 0, sizeof channel);
    channel.log2_nr = 10;
    channel.log2_slots = 12;
    channel.ring_base = 0x4000;
    check("layout first", lip_cs_ring_address(&channel, 0, 0) == 0x4000, 0);
    check("layout odd cell", lip_cs_ring_address(&channel, 0, 1) == 0x4004,
          0);
    check("layout slot 3", lip_cs_ring_address(&channel, 3, 0) == 0x4018, 0);
    check("layout next group", lip_cs_ring_address(&channel, 4, 0) == 0x4020,
          0);
    check("layout next pair",
          lip_cs_ring_address(&channel, 0, 2) == 0x4000 + 1024 * 32, 0);
}

/* Recurrences against their closed form */
static void test_recurrence(void)
{
    struct lip_cs_recurrence run = {0x0123456789ABCDEFull,
                                     0xFEDCBA9876543210ull,
                                     0x0000000100000003ull};
    uint64_t phase = run.phase, step = run.step;
    unsigned n;
    int bad = 0;

    for (n = 0; n < 16384; n++) {
        bad += phase != lip_cs_phase_at(&run, n);
        phase += step;
        step += run.accel;
    }
    check("recurrence closed form", bad == 0, bad);
}

/* Worked example of the arithmetic specification, bin 800 */

static void set_pair(struct lip_job *job, int word, uint64_t value)
{
    job->geo[word] = (uint32_t)value;
    job->geo[word + 1] = (uint32_t)(value >> 32);
}

static void check_u64(const char *name, uint64_t got, uint64_t expected)
{
    if (got == expected) {
        passed++;
        return;
    }
    failed++;
    printf("FAIL %s: got 0x%016llX, expected 0x%016llX\n", name,
           (unsigned long long)got, (unsigned long long)expected);
}

static void test_worked_example(void)
{
    struct lip_job job;
    struct lip_cs_values values;
    struct lip_cs_bin seeds;
    struct lip_bin_geometry geometry;

    memset(&job, 0, sizeof job);
    job.mode = LIP_MODE_CS;
    job.log2_nr = 10;
    job.log2_np = 10;
    job.chirp_length = 512;
    set_pair(&job, 0, 0x0020000000000000ull);
    job.geo[2] = 0x01B371F8u;
    job.geo[3] = 0x40000000u;
    job.geo[4] = 3;
    set_pair(&job, 5, 0x01D362E6A1710250ull);
    set_pair(&job, 7, 0x0000005A071B9E2Cull);
    set_pair(&job, 9, 0x0005310B6089C3A4ull);
    set_pair(&job, LIP_GEO_CS_EREF, 0x000F4823D261A206ull);
    set_pair(&job, LIP_GEO_CS_SREF, 0x000F490D68DA1000ull);
    set_pair(&job, LIP_GEO_CS_CELLREF, 0x0005330B6089C3A4ull);
    set_pair(&job, LIP_GEO_CS_G, 0x0003B23A84222D7Aull);
    set_pair(&job, LIP_GEO_CS_W, 0x0200000000000000ull);

    lip_phase_bin(&job, 800, &geometry);
    lip_cs_bin_values(&job, 800, &values);
    lip_cs_bin_seeds(&job, 800, &seeds);
    check("example idx", values.window_index == 32, values.window_index);
    check("example n", values.frequency == 2848, (double)values.frequency);
    check_u64("example X", geometry.x, 0x16615F749679A7ull);
    check_u64("example D", geometry.d_low, 0xFFF4CF11A6C9CE29ull);
    check_u64("example S", geometry.s, 0xB316B9C85F189ull);
    check_u64("example Y", (uint64_t)values.y, 0x52C3CA929B0860ull);
    check("example AL", values.al == -(__int128)1151614993896673ll,
          (double)values.al);
    check("example P1", values.p1 == -(__int128)563023045347ll,
          (double)values.p1);
    check("example P3", values.p3 == -(__int128)562987896284ll,
          (double)values.p3);
    check_u64("example NR", (uint64_t)values.nr, 0x33A3271D6FAull);
    check_u64("example R0", (uint64_t)values.r0, 0x24F797E9F58ull);
    check_u64("example q", (uint64_t)values.q, 0x1FF62A4AD928AAull);
    check_u64("example l", (uint64_t)values.l, 0x3AAE3CCDE89ACA2Dull);
    check_u64("example DD", (uint64_t)values.dd, 0xFFE58798D9B35266ull);

    check_u64("example phi1 phase", seeds.phi1.phase, 0xFAAA9E9F2BDBD302ull);
    check_u64("example phi1 step", seeds.phi1.step, 0x00034D9FA17F62F6ull);
    check_u64("example phi1 accel", seeds.phi1.accel, 0xFFFFFEF9D26C3A3Aull);
    check_u64("example phi1 phase 1", lip_cs_phase_at(&seeds.phi1, 1),
              0xFAADEC3ECD5B35F8ull);
    check_u64("example phi1 phase 2", lip_cs_phase_at(&seeds.phi1, 2),
              0xFAB138D84146D328ull);
    check_u64("example phi2 step", seeds.phi2[0].step, 0x3ACE32F83373F2D7ull);
    check_u64("example phi2 accel", seeds.phi2[0].accel,
              0x003FEC5495B25154ull);
    check_u64("example phi2 bin 511", lip_cs_phase_at(&seeds.phi2[0], 511),
              0x7ABBD766D5D8107Dull);
    check_u64("example phi2 upper phase", seeds.phi2[1].phase,
              0x7C2F8F936D13A600ull);
    check_u64("example phi2 upper step", seeds.phi2[1].step,
              0xBAF589CCCED14AD7ull);
    check_u64("example phi2 bin 513", lip_cs_phase_at(&seeds.phi2[1], 1),
              0x372519603BE4F0D7ull);
    check_u64("example phi3 phase", seeds.phi3.phase, 0xC61184F73E3D9646ull);
    check_u64("example phi3 step", seeds.phi3.step, 0xFDCA308FC6EAA507ull);
    check_u64("example phi3 accel", seeds.phi3.accel, 0x0000010629631BB8ull);
    check_u64("example phi3 phase 1", lip_cs_phase_at(&seeds.phi3, 1),
              0xC3DBB58705283B4Dull);
}

/* Point-target scenes */

struct cs_scene {
    const char *name;
    double wavelength;
    double range_first;
    double centroid_ratio;
    double sample_rate;
    int log2_nr;
    int log2_np;
    unsigned aperture;
    int target_count;
};

static const struct cs_scene scenes[] = {
    {"squint", 0.24, 70e3, 0.30, 200e6, 10, 10, 496, 5},
    {"ambiguous", 0.031, 100e3, 1.45, 100e6, 9, 8, 96, 3},
};

static int run_scene(const struct cs_scene *scene, const char *root)
{
    struct lip_geometry geometry;
    struct lip_target targets[8];
    struct lip_channel channel;
    struct lip_job job;
    struct lip_model model;
    struct lip_point_measure measure_f64, measure_bt;
    struct lip_sparse_memory *sparse = lip_sparse_memory_new();
    struct lip_memory memory = lip_sparse_memory_port(sparse);
    unsigned cells, pulses, valid, samples, bin, i, target_cell;
    unsigned target_sample;
    double *echo, *image, spacing, sqnr;
    uint32_t *raw, *range_table, *azimuth_table;
    uint64_t *seeds;
    char directory[1024], path[1100];
    FILE *info;
    int result = 0;

    snprintf(directory, sizeof directory, "%s/cs-%s", root, scene->name);

    lip_geometry_strip(&geometry, scene->wavelength, scene->range_first,
                       scene->centroid_ratio, scene->sample_rate);
    spacing = lip_geometry_cell_spacing(&geometry);

    memset(&job, 0, sizeof job);
    memset(&channel, 0, sizeof channel);
    job.mode = LIP_MODE_CS;
    job.format = LIP_FORMAT_SLC;
    job.looks_range = 1;
    job.looks_azimuth = 1;
    job.log2_nr = scene->log2_nr;
    job.log2_np = scene->log2_np;
    job.chirp_length = lip_geometry_chirp_samples(&geometry);
    job.aperture = scene->aperture;
    job.p0 = 5942;
    job.work_base = 0x1000000000ull;
    job.out_base = 0x2000000000ull;
    job.aux_base = 0x3000000000ull;
    job.rtable_base = 0x0300000000ull;
    job.atable_base = 0x0300010000ull;
    job.dce_base = 0x0300020000ull;
    channel.log2_nr = job.log2_nr;
    channel.log2_slots = scene->log2_np + 1;
    channel.ring_base = 0x0400000000ull;
    channel.status_base = 0x0500000000ull;

    cells = lip_job_range_cells(&job);
    pulses = lip_job_pulses(&job);
    valid = lip_job_valid_cells(&job);
    samples = lip_job_output_samples(&job);
    lip_cs_geometry_words(&geometry,
                          lip_cs_reference_d(&geometry) *
                              (geometry.range_first + 0.5 * valid * spacing),
                          &job);
    job.azimuth_start = lip_geometry_azimuth_start(&geometry, &job);
    job.out_stride = (samples * 8 + 63) / 64 * 64;
    if (lip_job_check(&job, &channel, LIP_MODE_CS, job.p0) != LIP_RSN_OK) {
        fprintf(stderr, "%s: job rejected\n", scene->name);
        return 1;
    }

    /* Targets, the first one on a whole pulse to measure */
    lip_cs_point_targets(&geometry, &job, 0x5EED0000u + scene->log2_nr,
                         scene->target_count, targets);
    targets[0].pulse = floor(targets[0].pulse + 0.5);
    target_cell = (unsigned)floor(
        (targets[0].range / lip_cs_reference_d(&geometry) -
         geometry.range_first) / spacing + 0.5);
    target_sample = (unsigned)((long)targets[0].pulse -
                               (long)job.azimuth_start + (long)pulses) %
                    pulses;
    echo = malloc((size_t)2 * cells * pulses * sizeof *echo);
    raw = malloc((size_t)cells * pulses * sizeof *raw);
    lip_scene_echo(&geometry, targets, scene->target_count, cells, pulses,
                   echo);
    lip_scene_quantize(echo, 6000.0, (size_t)cells * pulses, raw);
    lip_cs_write_ring(&channel, job.p0, pulses, raw, &memory);

    /* Windows, -35 dB Taylor over the chirp band and 80 % of the PRF */
    range_table = malloc(cells * sizeof *range_table);
    azimuth_table = malloc(pulses * sizeof *azimuth_table);
    lip_cs_band_window(cells, lip_cs_chirp_bins(&geometry, cells), -35.0,
                       range_table);
    lip_cs_band_window(pulses, (unsigned)(0.8 * pulses) & ~1u, -35.0,
                       azimuth_table);
    for (i = 0; i < cells; i++)
        lip_memory_write_word(&memory, job.rtable_base + 4 * i,
                              range_table[i]);
    for (i = 0; i < pulses; i++)
        lip_memory_write_word(&memory, job.atable_base + 4 * i,
                              azimuth_table[i]);

    if (lip_model_init(&model, &job, &channel, &memory))
        return 1;
    result |= lip_model_run(&model);
    image = malloc((size_t)2 * valid * samples * sizeof *image);
    lip_model_read_image(&model, &memory, image);
    sqnr = lip_sqnr(image, lip_model_image_f64(&model),
                    (size_t)valid * samples);
    result |= lip_measure_point(lip_model_image_f64(&model), valid, samples,
                                target_cell, target_sample, 4, &measure_f64);
    result |= lip_measure_point(image, valid, samples, target_cell,
                                target_sample, 4, &measure_bt);
    check("scene runs", result == 0, result);
    check("slots clean", model.status.slot_bad_count == 0,
          model.status.slot_bad_count);
    check("bit-true SQNR at least 110 dB", sqnr >= 110.0, sqnr);
    check("range position within 0.02 cell",
          fabs(measure_bt.range.position - measure_f64.range.position) <= 0.02,
          measure_bt.range.position - measure_f64.range.position);
    check("azimuth position within 0.02 cell",
          fabs(measure_bt.azimuth.position - measure_f64.azimuth.position) <=
              0.02,
          measure_bt.azimuth.position - measure_f64.azimuth.position);
    check("focused range PSLR", measure_f64.range.pslr_db <= -16.0,
          measure_f64.range.pslr_db);
    check("focused azimuth PSLR", measure_f64.azimuth.pslr_db <= -16.0,
          measure_f64.azimuth.pslr_db);
    /* Every target of the swath focused where its geometry puts it */
    for (i = 1; i < (unsigned)scene->target_count; i++) {
        struct lip_point_measure other;
        double cell = (targets[i].range / lip_cs_reference_d(&geometry) -
                       geometry.range_first) / spacing;
        long pulse = (long)floor(targets[i].pulse + 0.5);
        unsigned sample = (unsigned)((pulse - (long)job.azimuth_start +
                                      (long)pulses) %
                                     (long)pulses);
        double along;

        check("swath target measured",
              lip_measure_point(lip_model_image_f64(&model), valid, samples,
                                (unsigned)floor(cell + 0.5), sample, 4,
                                &other) == 0,
              sample);
        along = other.azimuth.position - (targets[i].pulse - pulse + sample);
        check("swath target range position",
              fabs(other.range.position - cell) < 0.1,
              other.range.position - cell);
        check("swath target azimuth position", fabs(along) < 0.1, along);
        check("swath target PSLR",
              other.range.pslr_db <= -16.0 && other.azimuth.pslr_db <= -16.0,
              other.range.pslr_db);
    }

    printf("cs-%s: SQNR %.2f dB, peak %.4f %.4f (target %u %u), "
           "PSLR %.3f %.3f dB, ISLR %.3f %.3f dB\n",
           scene->name, sqnr, measure_f64.range.position,
           measure_f64.azimuth.position, target_cell, target_sample,
           measure_f64.range.pslr_db, measure_f64.azimuth.pslr_db,
           measure_f64.range.islr_db, measure_f64.azimuth.islr_db);

    /* Files for the NumPy check */
    result |= lip_scene_write_file(directory, "raw.bin", raw,
                                   (size_t)cells * pulses * sizeof *raw);
    result |= lip_scene_write_file(directory, "rtable.bin", range_table,
                                   cells * sizeof *range_table);
    result |= lip_scene_write_file(directory, "atable.bin", azimuth_table,
                                   pulses * sizeof *azimuth_table);
    result |= lip_scene_write_file(
        directory, "aux_f64.bin", model.aux_f64,
        (size_t)2 * cells * pulses * sizeof(double));
    result |= lip_scene_write_file(
        directory, "image_f64.bin", lip_model_image_f64(&model),
        (size_t)2 * valid * samples * sizeof(double));
    result |= lip_scene_write_file(
        directory, "dce.bin", model.dce,
        (size_t)2 * (cells / LIP_DCE_BLOCK) * sizeof(int64_t));
    result |= lip_scene_write_file(
        directory, "image_bt.bin", image,
        (size_t)2 * valid * samples * sizeof(double));
    seeds = malloc((size_t)14 * pulses * sizeof *seeds);
    for (bin = 0; bin < pulses; bin++) {
        struct lip_cs_bin values;
        uint64_t *row = &seeds[(size_t)14 * bin];

        lip_cs_bin_seeds(&job, bin, &values);
        row[0] = (uint64_t)values.frequency;
        row[1] = values.window_index;
        row[2] = values.phi1.phase;
        row[3] = values.phi1.step;
        row[4] = values.phi1.accel;
        row[5] = values.phi2[0].phase;
        row[6] = values.phi2[0].step;
        row[7] = values.phi2[0].accel;
        row[8] = values.phi2[1].phase;
        row[9] = values.phi2[1].step;
        row[10] = values.phi2[1].accel;
        row[11] = values.phi3.phase;
        row[12] = values.phi3.step;
        row[13] = values.phi3.accel;
    }
    result |= lip_scene_write_file(directory, "seeds.bin", seeds,
                                   (size_t)14 * pulses * sizeof *seeds);

    snprintf(path, sizeof path, "%s/scene.txt", directory);
    info = fopen(path, "w");
    if (!info)
        return 1;
    fprintf(info, "cells %u\npulses %u\nchirp %u\nvalid %u\nsamples %u\n",
            cells, pulses, job.chirp_length, valid, samples);
    fprintf(info, "azimuth_start %u\ntarget_cell %u\ntarget_sample %u\n",
            job.azimuth_start, target_cell, target_sample);
    for (i = 0; i < LIP_GEO_WORDS; i++)
        fprintf(info, "geo%u %u\n", i, job.geo[i]);
    fprintf(info, "sqnr_bt %.4f\n", sqnr);
    fprintf(info, "range_position_f64 %.6f\nazimuth_position_f64 %.6f\n",
            measure_f64.range.position, measure_f64.azimuth.position);
    fprintf(info, "range_pslr_f64 %.4f\nazimuth_pslr_f64 %.4f\n",
            measure_f64.range.pslr_db, measure_f64.azimuth.pslr_db);
    fprintf(info, "range_islr_f64 %.4f\nazimuth_islr_f64 %.4f\n",
            measure_f64.range.islr_db, measure_f64.azimuth.islr_db);
    fclose(info);

    lip_model_free(&model);
    lip_sparse_memory_free(sparse);
    free(echo);
    free(raw);
    free(range_table);
    free(azimuth_table);
    free(image);
    free(seeds);
    return result != 0;
}

int main(int argc, char **argv)
{
    const char *root = argc > 1 ? argv[1] : ".";
    char command[1100];
    size_t s;

    test_ring_layout();
    test_recurrence();
    test_worked_example();
    test_ingest_ring();
    for (s = 0; s < sizeof scenes / sizeof scenes[0]; s++) {
        snprintf(command, sizeof command, "mkdir -p %s/cs-%s", root,
                 scenes[s].name);
        if (system(command) != 0)
            failed++;
        if (run_scene(&scenes[s], root))
            failed++;
    }
    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}
