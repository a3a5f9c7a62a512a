/* Ingest of one digitizer channel at pulse level */
#include "lip_ingest.h"

#include <stdlib.h>
#include <string.h>

void lip_ingest_init(struct lip_ingest *ingest,
                     const struct lip_channel *channel)
{
    memset(ingest, 0, sizeof *ingest);
    ingest->channel = *channel;
    ingest->gap_limit = 64;
    ingest->dup_window = 16;
}

void lip_ingest_set_channel(struct lip_ingest *ingest,
                            const struct lip_channel *channel)
{
    ingest->channel = *channel;
}

static int slot_free(const struct lip_ingest *ingest, uint32_t count)
{
    uint32_t ahead = count - ingest->release_point;

    return ahead < (1u << ingest->channel.log2_slots) || ahead >= 0x80000000u;
}

static void finish(struct lip_ingest *ingest, uint32_t count)
{
    ingest->stats.last_count = count;
    ingest->stats.last_valid = 1;
}

/* Write one slot, or drop it for overflow */
static void write_slot(struct lip_ingest *ingest, uint32_t count,
                       const uint32_t *cells, uint32_t flags,
                       const struct lip_memory *memory)
{
    const struct lip_channel *channel = &ingest->channel;
    uint64_t slot = count & ((1u << channel->log2_slots) - 1);
    unsigned length = 1u << channel->log2_nr;
    unsigned r;

    if (!slot_free(ingest, count)) {
        ingest->stats.overflows++;
        finish(ingest, count);
        return;
    }
    for (r = 0; r < length; r++)
        lip_memory_write_word(memory,
                              channel->ring_base + (slot * length + r) * 4,
                              cells[r]);
    lip_memory_write_word(memory, channel->status_base + slot * 8, count);
    lip_memory_write_word(memory, channel->status_base + slot * 8 + 4, flags);
    if (!(flags & LIP_SLOT_ZERO_FILLED))
        ingest->stats.pulses++;
    finish(ingest, count);
}

void lip_ingest_packet(struct lip_ingest *ingest, uint32_t count,
                       const uint32_t *samples, unsigned sample_count,
                       const struct lip_memory *memory)
{
    unsigned length = 1u << ingest->channel.log2_nr;
    uint32_t *cells = calloc(length, sizeof *cells);
    uint32_t distance = count - ingest->expected;
    uint32_t flags = 0;
    unsigned kept = sample_count < length ? sample_count : length;
    unsigned r;

    /* Header outcome */
    if (ingest->synchronized && distance != 0) {
        if (distance <= ingest->gap_limit) {
            uint32_t missing;

            ingest->stats.gap_events++;
            ingest->stats.gap_pulses += distance;
            ingest->stats.gap_first = ingest->expected;
            for (missing = ingest->expected; missing != count; missing++)
                write_slot(ingest, missing, cells, LIP_SLOT_ZERO_FILLED,
                           memory);
        } else if (distance < 0x80000000u) {
            ingest->stats.resyncs++;
        } else if ((uint32_t)(0u - distance) <= ingest->dup_window) {
            ingest->stats.duplicates++;
            free(cells);
            return;
        } else {
            ingest->stats.resyncs++;
        }
    }
    ingest->synchronized = 1;
    ingest->expected = count + 1;

    /* Length check */
    if (sample_count < length)
        flags |= LIP_SLOT_PADDED;
    else if (sample_count > length)
        flags |= LIP_SLOT_TRUNCATED;
    memcpy(cells, samples, kept * sizeof *cells);

    /* Statistics of pulses that reach the ring, received samples only */
    if (slot_free(ingest, count)) {
        if (flags & LIP_SLOT_PADDED)
            ingest->stats.short_pulses++;
        if (flags & LIP_SLOT_TRUNCATED)
            ingest->stats.long_pulses++;
        for (r = 0; r < kept; r++) {
            int64_t in_phase = (int16_t)(samples[r] & 0xFFFFu);
            int64_t quadrature = (int16_t)(samples[r] >> 16);

            ingest->stats.sum_i += in_phase;
            ingest->stats.sum_q += quadrature;
            ingest->stats.power +=
                (uint64_t)(in_phase * in_phase + quadrature * quadrature);
        }
        ingest->stats.samples += kept;
    }
    write_slot(ingest, count, cells, flags, memory);
    free(cells);
}
