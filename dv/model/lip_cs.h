/* Chirp-scaling build: ring layout, CS passes and their phases */
#ifndef LIP_CS_H
#define LIP_CS_H

#include <stdint.h>

#include "lip_ingest.h"
#include "lip_model.h"

/* Geometry words of the CS build */
enum lip_cs_geo_word {
    LIP_GEO_CS_EREF = 11,
    LIP_GEO_CS_SREF = 13,
    LIP_GEO_CS_CELLREF = 15,
    LIP_GEO_CS_G = 17,
    LIP_GEO_CS_W = 19
};

/* Byte address of the raw sample of ring slot s, range cell r */
uint64_t lip_cs_ring_address(const struct lip_channel *channel, uint32_t slot,
                             unsigned cell);

/* Raw pulses into a CS ring with clean status words, as a preload */
void lip_cs_write_ring(const struct lip_channel *channel, uint32_t p0,
                       unsigned pulses, const uint32_t *raw,
                       const struct lip_memory *memory);

/*
 * CS ingest of one channel. The header outcome is the same as in the RD
 * build; accepted pulses wait in a gather of four slots and reach memory
 * when the group's last slot is finished, at a resynchronization, or at a
 * flush count (the last pulse of a queued job's segment). Only accepted
 * pulses are written, so a dropped pulse keeps the old samples of its slot.
 */
struct lip_cs_ingest {
    struct lip_ingest base;
    int pending;
    uint32_t group;
    unsigned accepted_mask;
    uint32_t counts[4];
    uint32_t flags[4];
    uint32_t *cells[4];
};

void lip_cs_ingest_init(struct lip_cs_ingest *ingest,
                        const struct lip_channel *channel);
void lip_cs_ingest_free(struct lip_cs_ingest *ingest);
void lip_cs_ingest_packet(struct lip_cs_ingest *ingest, uint32_t count,
                          const uint32_t *samples, unsigned sample_count,
                          const uint32_t *flush_counts, int flush_count_number,
                          const struct lip_memory *memory);

/* Write out a partly gathered group now */
void lip_cs_ingest_flush(struct lip_cs_ingest *ingest,
                         const struct lip_memory *memory);

/*
 * Per-bin seeds of the three CS phases. Each phase is a quadratic
 * recurrence in Q0.64 cycles: start value, first step and second
 * difference. Phi2 has two runs, from bin 0 and from bin N_r/2.
 */
struct lip_cs_recurrence {
    uint64_t phase;
    uint64_t step;
    uint64_t accel;
};

struct lip_cs_bin {
    unsigned window_index;
    int64_t frequency;
    struct lip_cs_recurrence phi1;
    struct lip_cs_recurrence phi2[2];
    struct lip_cs_recurrence phi3;
};

/* Per-bin integers of the engine, signed where the specification says so */
struct lip_cs_values {
    unsigned window_index;
    int64_t frequency;
    __int128 y;
    __int128 u;
    __int128 al;
    __int128 p1;
    __int128 p3;
    __int128 nr;
    __int128 r0;
    __int128 q;
    __int128 l;
    __int128 dd;
    uint64_t f0;
    uint64_t f1;
};

void lip_cs_bin_values(const struct lip_job *job, unsigned bin,
                       struct lip_cs_values *values);

void lip_cs_bin_seeds(const struct lip_job *job, unsigned bin,
                      struct lip_cs_bin *seeds);

/* Phase of a recurrence at index n, equal to running it n steps */
uint64_t lip_cs_phase_at(const struct lip_cs_recurrence *run, uint64_t n);

/* CS passes of the model, called from lip_model_run_pass */
int lip_cs_run_pass(struct lip_model *model, enum lip_pass pass);

/* Byte address of the aux sample of Doppler bin k, range cell r */
uint64_t lip_cs_aux_address(const struct lip_job *job, unsigned bin,
                            unsigned cell);

#endif
