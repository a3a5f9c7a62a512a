/* Ingest of one digitizer channel at pulse level */
#ifndef LIP_INGEST_H
#define LIP_INGEST_H

#include <stdint.h>

#include "lip_model.h"

/* Counters as the channel's statistics registers show them */
struct lip_ingest_stats {
    uint64_t pulses;
    uint64_t samples;
    uint32_t gap_events;
    uint32_t gap_pulses;
    uint32_t gap_first;
    uint32_t duplicates;
    uint32_t resyncs;
    uint32_t short_pulses;
    uint32_t long_pulses;
    uint32_t overflows;
    uint32_t write_errors;
    uint32_t last_count;
    int last_valid;
    int64_t sum_i;
    int64_t sum_q;
    uint64_t power;
};

struct lip_ingest {
    struct lip_channel channel;
    uint32_t gap_limit;
    uint32_t dup_window;
    uint32_t release_point;
    int synchronized;
    uint32_t expected;
    struct lip_ingest_stats stats;
};

/* Reset values: GAP_LIMIT 64 and DUP_WINDOW 16 */
void lip_ingest_init(struct lip_ingest *ingest,
                     const struct lip_channel *channel);

/*
 * One packet: its header count and the samples that followed. The ring and
 * status words of every pulse written go to memory. The caller keeps
 * release_point current, because it follows the job queue.
 */
void lip_ingest_packet(struct lip_ingest *ingest, uint32_t count,
                       const uint32_t *samples, unsigned sample_count,
                       const struct lip_memory *memory);

/*
 * A new ring geometry (CHn_CFG and the bases) for the packets that follow.
 * A packet already given keeps the geometry under which it was written, and
 * the counters and the expected count stay as they are.
 */
void lip_ingest_set_channel(struct lip_ingest *ingest,
                            const struct lip_channel *channel);

#endif
