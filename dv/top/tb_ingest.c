/* Ingest reference for the statistics test, both channels */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lip_ingest.h"
#include "lip_model.h"
#include "tb_top.h"

static struct lip_ingest ingest[2];
static struct tb_tracked_memory tracked;
static struct lip_memory memory;
static uint32_t given[2][16384 + 64];

/* Same hash as pattern_sample in tb_pkg */
uint32_t tb_pattern_sample(int channel, uint32_t count, int index)
{
    uint32_t x = (count * 0x9E3779B1u) ^ ((uint32_t)index * 0x85EBCA77u) ^
                 ((uint32_t)channel << 29);

    x ^= x >> 15;
    x *= 0x2C1B3C6Du;
    x ^= x >> 12;
    return x;
}

void tb_ingest_init(int channel, int log2_nr, int log2_slots,
                    long long ring_base, long long status_base, int gap_limit,
                    int dup_window)
{
    struct lip_channel config;

    if (!tracked.data)
        memory = tb_tracked_port(&tracked);
    memset(&config, 0, sizeof config);
    config.log2_nr = log2_nr;
    config.log2_slots = log2_slots;
    config.ring_base = (uint64_t)ring_base;
    config.status_base = (uint64_t)status_base;
    lip_ingest_init(&ingest[channel & 1], &config);
    ingest[channel & 1].gap_limit = (uint32_t)gap_limit;
    ingest[channel & 1].dup_window = (uint32_t)dup_window;
}

/* Memory of the model rings, for a segment preloaded into both */
const struct lip_memory *tb_ingest_memory(void)
{
    return tracked.data ? &memory : NULL;
}

void tb_ingest_release(int channel, int point)
{
    ingest[channel & 1].release_point = (uint32_t)point;
}

/* After enable the channel takes the next count as is */
void tb_ingest_unsync(int channel)
{
    ingest[channel & 1].synchronized = 0;
}

void tb_ingest_packet(int channel, int count, int length)
{
    uint32_t *samples = malloc(((size_t)length + 1) * sizeof *samples);
    int i;

    for (i = 0; i < length; i++)
        samples[i] = tb_pattern_sample(channel, (uint32_t)count, i);
    lip_ingest_packet(&ingest[channel & 1], (uint32_t)count, samples,
                      (unsigned)length, &memory);
    free(samples);
}

/* Samples of the next packet as the port took them */
void tb_ingest_sample(int channel, int index, int value)
{
    if (index >= 0 && index < (int)(sizeof given[0] / sizeof given[0][0]))
        given[channel & 1][index] = (uint32_t)value;
}

void tb_ingest_taken(int channel, int count, int length)
{
    unsigned kept = (unsigned)length;

    if (kept > sizeof given[0] / sizeof given[0][0])
        kept = sizeof given[0] / sizeof given[0][0];
    lip_ingest_packet(&ingest[channel & 1], (uint32_t)count,
                      given[channel & 1], kept, &memory);
}

/* Geometry taken at an enable, for the packets after it */
void tb_ingest_geometry(int channel, int log2_nr, int log2_slots,
                        long long ring_base, long long status_base)
{
    struct lip_channel config;

    memset(&config, 0, sizeof config);
    config.log2_nr = log2_nr;
    config.log2_slots = log2_slots;
    config.ring_base = (uint64_t)ring_base;
    config.status_base = (uint64_t)status_base;
    lip_ingest_set_channel(&ingest[channel & 1], &config);
}

/* Preset areas of both memories, and the bytes the model writes after */
void tb_ingest_fill(long long address, long long bytes, int value)
{
    if (!tracked.data)
        memory = tb_tracked_port(&tracked);
    tb_tracked_fill(&tracked, (uint64_t)address, (uint64_t)bytes,
                    (uint32_t)value);
}

void tb_ingest_forget(void)
{
    if (!tracked.data)
        memory = tb_tracked_port(&tracked);
    tb_tracked_forget(&tracked);
}

int tb_ingest_written(long long beat_address)
{
    return (int)tb_tracked_mask(&tracked, (uint64_t)beat_address);
}

long long tb_ingest_compare_area(long long address, long long bytes)
{
    if (!tracked.data)
        return -1;
    return tb_tracked_compare(&tracked, (uint64_t)address, (uint64_t)bytes,
                              "ingest model");
}

long long tb_ingest_stat(int channel, const char *name)
{
    const struct lip_ingest_stats *stats = &ingest[channel & 1].stats;

    if (!strcmp(name, "PULSES"))
        return (long long)stats->pulses;
    if (!strcmp(name, "SAMPLES"))
        return (long long)stats->samples;
    if (!strcmp(name, "GAP_EVENTS"))
        return stats->gap_events;
    if (!strcmp(name, "GAP_PULSES"))
        return stats->gap_pulses;
    if (!strcmp(name, "GAP_FIRST"))
        return stats->gap_first;
    if (!strcmp(name, "DUPLICATES"))
        return stats->duplicates;
    if (!strcmp(name, "RESYNCS"))
        return stats->resyncs;
    if (!strcmp(name, "SHORT"))
        return stats->short_pulses;
    if (!strcmp(name, "LONG"))
        return stats->long_pulses;
    if (!strcmp(name, "OVERFLOWS"))
        return stats->overflows;
    if (!strcmp(name, "WRITE_ERRORS"))
        return stats->write_errors;
    if (!strcmp(name, "LAST_COUNT"))
        return stats->last_count;
    if (!strcmp(name, "LAST_VALID"))
        return stats->last_valid;
    if (!strcmp(name, "SUM_I"))
        return (long long)stats->sum_i;
    if (!strcmp(name, "SUM_Q"))
        return (long long)stats->sum_q;
    if (!strcmp(name, "POWER"))
        return (long long)stats->power;
    return -1;
}

/* Ring and slot status words of a channel, in 32-bit words that differ */
long long tb_ingest_compare(int channel)
{
    const struct lip_channel *config = &ingest[channel & 1].channel;
    uint64_t slots = 1ull << config->log2_slots;
    struct lip_mismatch first;
    uint64_t bad, status_bad;

    if (!tracked.data)
        return -1;
    bad = lip_model_compare_region(&memory, tb_mem_port(), config->ring_base,
                                   slots << config->log2_nr << 2, &first);
    if (bad)
        printf("ch%d ring: %llu words differ, first at 0x%010llx: expected "
               "0x%08x, seen 0x%08x\n",
               channel, (unsigned long long)bad,
               (unsigned long long)first.address, first.expected,
               first.actual);
    status_bad = lip_model_compare_region(&memory, tb_mem_port(),
                                          config->status_base, slots * 8,
                                          &first);
    if (status_bad)
        printf("ch%d slot status: %llu words differ, first at 0x%010llx: "
               "expected 0x%08x, seen 0x%08x\n",
               channel, (unsigned long long)status_bad,
               (unsigned long long)first.address, first.expected,
               first.actual);
    return (long long)(bad + status_bad);
}
