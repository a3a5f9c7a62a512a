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
 * build. Decided pulses wait in a gather of four lanes and go to memory as
 * one group write when lane 3 is decided, before a resynchronization, when
 * ENABLE falls, or at a flush count (the last pulse of a pending job's
 * segment). Only written lanes reach memory, so a dropped pulse keeps the
 * old samples of its slot.
 */
#define LIP_CS_ERROR_RANGES 4

struct lip_cs_ingest {
    struct lip_ingest base;
    int pending;
    uint32_t group;
    uint32_t highest;
    unsigned accepted_mask;
    uint32_t counts[4];
    uint32_t flags[4];
    uint32_t *cells[4];

    /* Write addresses that get an error response, first and last byte */
    uint64_t error_low[LIP_CS_ERROR_RANGES];
    uint64_t error_high[LIP_CS_ERROR_RANGES];
    int error_ranges;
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
 * ENABLE falling: the cut pulse has already been given as a short packet,
 * the open group is written early and the next count is taken as is.
 */
void lip_cs_ingest_disable(struct lip_cs_ingest *ingest,
                           const struct lip_memory *memory);

/*
 * A new ring geometry for the packets that follow. A group that is still
 * open is written out first, under the geometry its lanes were taken with.
 */
void lip_cs_ingest_set_channel(struct lip_cs_ingest *ingest,
                               const struct lip_channel *channel,
                               const struct lip_memory *memory);

/* Reset: the open group is lost and every counter and register is cleared */
void lip_cs_ingest_reset(struct lip_cs_ingest *ingest);

/* Error responses on writes that touch [low, high], 0 when the list is full */
int lip_cs_ingest_add_error(struct lip_cs_ingest *ingest, uint64_t low,
                            uint64_t high);
void lip_cs_ingest_clear_errors(struct lip_cs_ingest *ingest);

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

/*
 * Firmware acting at a hold. A hook that is set is called with the model
 * just before each CS pass of lip_cs_run_pass, so it can change the job as
 * UPDATE does at a pass start.
 */
typedef void (*lip_cs_pass_hook)(struct lip_model *model, enum lip_pass pass,
                                 void *context);
void lip_cs_set_pass_hook(lip_cs_pass_hook hook, void *context);

/* Byte address of the aux sample of Doppler bin k, range cell r */
uint64_t lip_cs_aux_address(const struct lip_job *job, unsigned bin,
                            unsigned cell);

#endif
