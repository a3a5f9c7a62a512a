/* CS build: scenes, the CS ingest model and ring comparison */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lip_cs.h"
#include "lip_cs_scene.h"
#include "lip_geometry.h"
#include "lip_measure.h"
#include "lip_model.h"
#include "lip_scene.h"
#include "tb_top.h"

/* Ingest model per channel, on its own memory that starts as zeros */

static struct lip_cs_ingest ingest[2];
static int ingest_ready[2];
static struct tb_tracked_memory ingest_tracked;
static struct lip_memory ingest_memory;
static uint32_t packet[2][16384 + 64];

int tb_cs_ingest_init(int channel_no, int log2_nr, int log2_slots,
                      long long ring_base, long long status_base,
                      int gap_limit, int dup_window)
{
    struct lip_channel channel;

    if (channel_no < 0 || channel_no > 1)
        return -1;
    if (!ingest_tracked.data)
        ingest_memory = tb_tracked_port(&ingest_tracked);
    if (ingest_ready[channel_no])
        lip_cs_ingest_free(&ingest[channel_no]);
    memset(&channel, 0, sizeof channel);
    channel.log2_nr = log2_nr;
    channel.log2_slots = log2_slots;
    channel.ring_base = (uint64_t)ring_base;
    channel.status_base = (uint64_t)status_base;
    lip_cs_ingest_init(&ingest[channel_no], &channel);
    ingest[channel_no].base.gap_limit = (uint32_t)gap_limit;
    ingest[channel_no].base.dup_window = (uint32_t)dup_window;
    ingest_ready[channel_no] = 1;
    return 0;
}

const struct lip_memory *tb_cs_ingest_memory(void)
{
    return ingest_tracked.data ? &ingest_memory : NULL;
}

void tb_cs_ingest_sample(int channel_no, int index, int value)
{
    if (channel_no >= 0 && channel_no <= 1 && index >= 0 &&
        index < (int)(sizeof packet[0] / sizeof packet[0][0]))
        packet[channel_no][index] = (uint32_t)value;
}

/*
 * One packet whose samples were given by tb_cs_ingest_sample. The release
 * point is the one the block checks this header against, and flush is the
 * last count of a pending job of the channel (flush_valid 0 for none).
 */
void tb_cs_ingest_packet(int channel_no, int count, int length,
                         int release_point, int flush, int flush_valid)
{
    uint32_t flush_count = (uint32_t)flush;
    unsigned kept = (unsigned)length;

    if (channel_no < 0 || channel_no > 1 || !ingest_ready[channel_no])
        return;
    if (kept > sizeof packet[0] / sizeof packet[0][0])
        kept = sizeof packet[0] / sizeof packet[0][0];
    ingest[channel_no].base.release_point = (uint32_t)release_point;
    lip_cs_ingest_packet(&ingest[channel_no], (uint32_t)count,
                         packet[channel_no], kept, &flush_count,
                         flush_valid ? 1 : 0, &ingest_memory);
}

/* Reset of the block: the open group is lost, counters are cleared */
void tb_cs_ingest_reset(int channel_no)
{
    if (channel_no >= 0 && channel_no <= 1 && ingest_ready[channel_no])
        lip_cs_ingest_reset(&ingest[channel_no]);
}

/* CHn_GAP_LIMIT and CHn_DUP_WINDOW written again, for example after a reset */
void tb_cs_ingest_limits(int channel_no, int gap_limit, int dup_window)
{
    if (channel_no < 0 || channel_no > 1 || !ingest_ready[channel_no])
        return;
    ingest[channel_no].base.gap_limit = (uint32_t)gap_limit;
    ingest[channel_no].base.dup_window = (uint32_t)dup_window;
}

/* ENABLE fell after the cut pulse, which was given as a short packet */
void tb_cs_ingest_disable(int channel_no)
{
    if (channel_no >= 0 && channel_no <= 1 && ingest_ready[channel_no])
        lip_cs_ingest_disable(&ingest[channel_no], &ingest_memory);
}

/* Geometry taken at an enable, for the packets after it */
void tb_cs_ingest_geometry(int channel_no, int log2_nr, int log2_slots,
                           long long ring_base, long long status_base)
{
    struct lip_channel channel;

    if (channel_no < 0 || channel_no > 1 || !ingest_ready[channel_no])
        return;
    memset(&channel, 0, sizeof channel);
    channel.log2_nr = log2_nr;
    channel.log2_slots = log2_slots;
    channel.ring_base = (uint64_t)ring_base;
    channel.status_base = (uint64_t)status_base;
    lip_cs_ingest_set_channel(&ingest[channel_no], &channel, &ingest_memory);
}

/* Preset areas of both memories, and the bytes the model writes after */
void tb_cs_ingest_fill(long long address, long long bytes, int value)
{
    if (!ingest_tracked.data)
        ingest_memory = tb_tracked_port(&ingest_tracked);
    tb_tracked_fill(&ingest_tracked, (uint64_t)address, (uint64_t)bytes,
                    (uint32_t)value);
}

void tb_cs_ingest_forget(void)
{
    if (!ingest_tracked.data)
        ingest_memory = tb_tracked_port(&ingest_tracked);
    tb_tracked_forget(&ingest_tracked);
}

int tb_cs_ingest_written(long long beat_address)
{
    return (int)tb_tracked_mask(&ingest_tracked, (uint64_t)beat_address);
}

long long tb_cs_ingest_compare_area(long long address, long long bytes)
{
    if (!ingest_tracked.data)
        return -1;
    return tb_tracked_compare(&ingest_tracked, (uint64_t)address,
                              (uint64_t)bytes, "CS ingest model");
}

/* Same address range as the memory's error injection, inclusive */
int tb_cs_ingest_error(int channel_no, long long low, long long high)
{
    if (channel_no < 0 || channel_no > 1 || !ingest_ready[channel_no])
        return 0;
    return lip_cs_ingest_add_error(&ingest[channel_no], (uint64_t)low,
                                   (uint64_t)high);
}

void tb_cs_ingest_clear_errors(int channel_no)
{
    if (channel_no >= 0 && channel_no <= 1 && ingest_ready[channel_no])
        lip_cs_ingest_clear_errors(&ingest[channel_no]);
}

long long tb_cs_ingest_stat(int channel_no, const char *name)
{
    const struct lip_ingest_stats *stats;

    if (channel_no < 0 || channel_no > 1 || !ingest_ready[channel_no])
        return -1;
    stats = &ingest[channel_no].base.stats;
    if (!strcmp(name, "pulses"))
        return (long long)stats->pulses;
    if (!strcmp(name, "samples"))
        return (long long)stats->samples;
    if (!strcmp(name, "gap_events"))
        return stats->gap_events;
    if (!strcmp(name, "gap_pulses"))
        return stats->gap_pulses;
    if (!strcmp(name, "duplicates"))
        return stats->duplicates;
    if (!strcmp(name, "resyncs"))
        return stats->resyncs;
    if (!strcmp(name, "overflows"))
        return stats->overflows;
    if (!strcmp(name, "short"))
        return stats->short_pulses;
    if (!strcmp(name, "long"))
        return stats->long_pulses;
    if (!strcmp(name, "last_count"))
        return stats->last_count;
    if (!strcmp(name, "last_valid"))
        return stats->last_valid;
    if (!strcmp(name, "gap_first"))
        return stats->gap_first;
    if (!strcmp(name, "write_errors"))
        return stats->write_errors;
    if (!strcmp(name, "sum_i"))
        return (long long)stats->sum_i;
    if (!strcmp(name, "sum_q"))
        return (long long)stats->sum_q;
    if (!strcmp(name, "power"))
        return (long long)stats->power;
    if (!strcmp(name, "pending"))
        return ingest[channel_no].accepted_mask != 0;
    fprintf(stderr, "tb_cs_ingest_stat: unknown field %s\n", name);
    return -1;
}

/* Ring and status words of a channel, model against testbench memory */
long long tb_cs_ingest_compare(int channel_no)
{
    const struct lip_channel *channel;
    struct lip_mismatch first;
    uint64_t ring_bytes, mismatches, status_mismatches;

    if (channel_no < 0 || channel_no > 1 || !ingest_ready[channel_no])
        return -1;
    channel = &ingest[channel_no].base.channel;
    ring_bytes = (4ull << channel->log2_nr) << channel->log2_slots;
    memset(&first, 0, sizeof first);
    mismatches = lip_model_compare_region(&ingest_memory, tb_mem_port(),
                                          channel->ring_base, ring_bytes,
                                          &first);
    if (mismatches)
        printf("ch%d ring: %llu words differ, first at 0x%010llx: expected "
               "0x%08x, seen 0x%08x\n",
               channel_no, (unsigned long long)mismatches,
               (unsigned long long)first.address, first.expected,
               first.actual);
    status_mismatches = lip_model_compare_region(
        &ingest_memory, tb_mem_port(), channel->status_base,
        8ull << channel->log2_slots, &first);
    if (status_mismatches)
        printf("ch%d slot status: %llu words differ, first in slot %llu: "
               "expected 0x%08x, seen 0x%08x\n",
               channel_no, (unsigned long long)status_mismatches,
               (unsigned long long)((first.address - channel->status_base) /
                                    8),
               first.expected, first.actual);
    return (long long)(mismatches + status_mismatches);
}

/* Slots of a segment whose status record in the model is not clean */
int tb_cs_ingest_slot_bad(int channel_no, int p0, int pulses)
{
    const struct lip_channel *channel;
    uint32_t slot_mask;
    int bad = 0, p;

    if (channel_no < 0 || channel_no > 1 || !ingest_ready[channel_no])
        return -1;
    channel = &ingest[channel_no].base.channel;
    slot_mask = (uint32_t)((1ull << channel->log2_slots) - 1);
    for (p = 0; p < pulses; p++) {
        uint32_t count = (uint32_t)p0 + (uint32_t)p;
        uint64_t status = channel->status_base + (count & slot_mask) * 8ull;

        if (lip_memory_read_word(&ingest_memory, status) != count ||
            lip_memory_read_word(&ingest_memory, status + 4) != 0)
            bad++;
    }
    return bad;
}

static int geometry_variant;

/* 0 for the squinted L-band strip, 1 for the X-band one near +PRF/2 */
void tb_cs_variant(int variant)
{
    geometry_variant = variant;
}

/*
 * CS geometry of the chain tests. The L-band strip has a centroid of 0.3
 * PRF, so migration runs to tens of cells and the scaling matters. The
 * X-band strip has a centroid of 1.45 PRF, ambiguity number 1 and a
 * fraction near +1/2.
 */
void tb_cs_geometry(struct lip_geometry *geometry)
{
    if (geometry_variant == 1)
        lip_geometry_strip(geometry, 0.031, 70e3, 1.45, 100e6);
    else
        lip_geometry_strip(geometry, 0.24, 70e3, 0.3, 100e6);
}

/* Aperture of the far edge in pulses, rounded up to 8 */
unsigned tb_cs_aperture(const struct lip_geometry *geometry, unsigned cells)
{
    double far = geometry->range_first +
                 cells * lip_geometry_cell_spacing(geometry);
    double pulses = geometry->beamwidth * far / geometry->velocity *
                    geometry->prf;

    return ((unsigned)ceil(pulses) + 1 + 7) / 8 * 8;
}

/* Window tables of a CS job, written to both memories by the caller */
void tb_cs_tables(const struct lip_geometry *geometry, unsigned cells,
                  unsigned pulses, uint32_t *range_table,
                  uint32_t *azimuth_table)
{
    lip_cs_band_window(cells, lip_cs_chirp_bins(geometry, cells), -35.0,
                       range_table);
    lip_cs_band_window(pulses, (unsigned)(0.8 * pulses) & ~1u, -35.0,
                       azimuth_table);
}

/*
 * Doppler centroid from the lag-one sums of every block, added up over the
 * swath: the phase gives the fraction of the PRF, and the scene sets the
 * ambiguity number. Firmware and the model's own update both use this.
 */
double tb_cs_centroid(long long real_sum, long long imaginary_sum,
                      int ambiguity)
{
    struct lip_geometry geometry;
    double turns = atan2((double)imaginary_sum, (double)real_sum) /
                   6.28318530717958647692;

    tb_cs_geometry(&geometry);
    return geometry.prf * (turns + ambiguity);
}

/* Geometry words of a CS job for a centroid, and AZ_START as word 32 */
static void centroid_job(double centroid, struct lip_job *job)
{
    struct lip_geometry geometry;
    unsigned cells = lip_job_range_cells(job);

    tb_cs_geometry(&geometry);
    geometry.doppler_centroid = centroid;
    lip_cs_geometry_words(
        &geometry,
        lip_cs_reference_d(&geometry) *
            (geometry.range_first + 0.5 * (cells - job->chirp_length) *
                                        lip_geometry_cell_spacing(&geometry)),
        job);
    job->azimuth_start = lip_geometry_azimuth_start(&geometry, job);
}

int tb_cs_geometry_word(double centroid, int log2_nr, int log2_np,
                        int chirp_length, int aperture, int word)
{
    struct lip_job job;

    memset(&job, 0, sizeof job);
    job.mode = LIP_MODE_CS;
    job.log2_nr = log2_nr;
    job.log2_np = log2_np;
    job.chirp_length = (uint32_t)chirp_length;
    job.aperture = (uint32_t)aperture;
    centroid_job(centroid, &job);
    if (word == LIP_GEO_WORDS)
        return (int)job.azimuth_start;
    return (int)job.geo[word & (LIP_GEO_WORDS - 1)];
}

/*
 * The model's firmware at the hold after S1: before S2 it estimates the
 * centroid from the model's own sums and updates the job with it, as
 * UPDATE does in the block.
 */
static int update_ambiguity;

static void update_before_s2(struct lip_model *model, enum lip_pass pass,
                             void *context)
{
    unsigned blocks = lip_job_range_cells(&model->job) / LIP_DCE_BLOCK;
    uint64_t real_sum = 0, imaginary_sum = 0;
    double centroid;
    unsigned b;

    (void)context;
    if (pass != LIP_PASS_S2)
        return;
    for (b = 0; b < blocks; b++) {
        real_sum += (uint64_t)model->dce[2 * b];
        imaginary_sum += (uint64_t)model->dce[2 * b + 1];
    }
    centroid = tb_cs_centroid((long long)real_sum, (long long)imaginary_sum,
                              update_ambiguity);
    centroid_job(centroid, &model->job);
    printf("model: centroid %.3f Hz from its own sums, AZ_START %u\n",
           centroid, model->job.azimuth_start);
    lip_cs_set_pass_hook(NULL, NULL);
}

void tb_cs_model_update(int ambiguity)
{
    update_ambiguity = ambiguity;
    lip_cs_set_pass_hook(update_before_s2, NULL);
}
