/* Transaction-level reference model of Lippe-IFP */
#ifndef LIP_MODEL_H
#define LIP_MODEL_H

#include <stddef.h>
#include <stdint.h>

#define LIP_LOG2_N_MIN 8
#define LIP_LOG2_N_MAX 14
#define LIP_GEO_WORDS 32
#define LIP_DCE_BLOCK 64

/* Values as in the registers and lip_pkg */
enum lip_mode { LIP_MODE_RD = 0, LIP_MODE_CS = 1 };

enum lip_format {
    LIP_FORMAT_SLC = 0,
    LIP_FORMAT_POWER_FP32 = 1,
    LIP_FORMAT_POWER_U16 = 2
};

enum lip_pass {
    LIP_PASS_NONE = 0,
    LIP_PASS_R = 1,
    LIP_PASS_A = 2,
    LIP_PASS_W = 3,
    LIP_PASS_B = 4,
    LIP_PASS_C = 5,
    LIP_PASS_D = 6,
    LIP_PASS_T = 7,
    LIP_PASS_S1 = 8,
    LIP_PASS_S2 = 9,
    LIP_PASS_S3 = 10
};

enum lip_reason {
    LIP_RSN_OK = 0,
    LIP_RSN_QUEUE_FULL = 1,
    LIP_RSN_BAD_SIZE = 2,
    LIP_RSN_BAD_CHIRP = 3,
    LIP_RSN_BAD_APERTURE = 4,
    LIP_RSN_BAD_ALIGN = 5,
    LIP_RSN_BAD_LOOKS = 6,
    LIP_RSN_MODE_ABSENT = 7,
    LIP_RSN_RELEASED = 8,
    LIP_RSN_NR_MISMATCH = 9,
    LIP_RSN_BAD_TRIM = 10,
    LIP_RSN_BAD_FORMAT = 11,
    LIP_RSN_NO_JOB = 12,
    LIP_RSN_RECORD_FULL = 13
};

/* Slot status flags, second word of a slot's status */
#define LIP_SLOT_ZERO_FILLED 0x1u
#define LIP_SLOT_PADDED 0x2u
#define LIP_SLOT_TRUNCATED 0x4u
#define LIP_SLOT_WRITE_ERROR 0x8u

/* The job staging bank, one field per register field */
struct lip_job {
    uint16_t tag;
    int channel;
    int mode;
    int replica;
    int hold;
    int format;
    int looks_range;
    int looks_azimuth;
    int log2_nr;
    int log2_np;
    uint32_t chirp_length;
    uint32_t aperture;
    uint32_t azimuth_start;
    uint32_t p0;
    uint64_t work_base;
    uint64_t out_base;
    uint32_t out_stride;
    uint64_t rtable_base;
    uint64_t atable_base;
    uint64_t dce_base;
    uint64_t aux_base;
    uint32_t out_scale;
    uint32_t geo[LIP_GEO_WORDS];
};

/* Ring configuration of one channel (CHn_CFG and the bases) */
struct lip_channel {
    int log2_nr;
    int log2_slots;
    uint64_t ring_base;
    uint64_t status_base;
};

/* Byte-addressed 40-bit memory, little-endian, supplied by the caller */
struct lip_memory {
    void *context;
    void (*read)(void *context, uint64_t address, void *data, size_t bytes);
    void (*write)(void *context, uint64_t address, const void *data,
                  size_t bytes);
};

uint32_t lip_memory_read_word(const struct lip_memory *memory,
                              uint64_t address);
void lip_memory_write_word(const struct lip_memory *memory, uint64_t address,
                           uint32_t value);
void lip_memory_read_words(const struct lip_memory *memory, uint64_t address,
                           uint32_t *words, size_t count);
void lip_memory_write_words(const struct lip_memory *memory, uint64_t address,
                            const uint32_t *words, size_t count);

/* Copy a byte range between memories, to seed a model memory */
void lip_memory_copy(const struct lip_memory *target,
                     const struct lip_memory *source, uint64_t address,
                     uint64_t bytes);

/* A sparse memory that reads zero where never written */
struct lip_sparse_memory;
struct lip_sparse_memory *lip_sparse_memory_new(void);
void lip_sparse_memory_free(struct lip_sparse_memory *sparse);
struct lip_memory lip_sparse_memory_port(struct lip_sparse_memory *sparse);

/* Memory comparison, counted in 32-bit words */
struct lip_mismatch {
    uint64_t address;
    uint32_t expected;
    uint32_t actual;
};

uint64_t lip_model_compare_region(const struct lip_memory *expected,
                                  const struct lip_memory *actual,
                                  uint64_t address, uint64_t bytes,
                                  struct lip_mismatch *first);

/* Staging bank as register writes, address and value pairs */
int lip_job_staging_words(const struct lip_job *job, uint32_t address[],
                          uint32_t value[], int capacity);

/* The SUBMIT checks that do not depend on the queue, first failing reason */
enum lip_reason lip_job_check(const struct lip_job *job,
                              const struct lip_channel *channel, int build,
                              uint32_t release_point);

/* Geometry and sizes derived from a job */
unsigned lip_job_range_cells(const struct lip_job *job);
unsigned lip_job_valid_cells(const struct lip_job *job);
unsigned lip_job_pulses(const struct lip_job *job);
unsigned lip_job_output_samples(const struct lip_job *job);
uint64_t lip_job_work_address(const struct lip_job *job, unsigned cell,
                              unsigned pulse);
uint64_t lip_job_output_address(const struct lip_job *job, unsigned cell,
                                unsigned sample);

/* Job-level status the block reports in the completion record */
struct lip_model_status {
    uint32_t slot_bad_count;
    int shift_saturated;
    uint32_t nonfinite_count;

    /* Pass C lines with a shift above 64 cells, one per shift_sat event */
    uint32_t shift_saturated_lines;

    /* uint16 power pixels replaced by a bound, and the sticky OUT_SAT */
    uint32_t out_saturated_pixels;
    int out_saturated;
};

/*
 * One job through the model. The bit-true path reads its inputs from memory
 * and writes every pass result back into that same memory, so after each
 * pass the memory holds what the block must hold at that pass boundary. The
 * float64 path runs alongside on host arrays.
 */
struct lip_model {
    struct lip_job job;
    struct lip_channel channel;
    const struct lip_memory *memory;
    struct lip_model_status status;
    int last_pass;

    /* On-chip state, bit-true */
    uint32_t *spectrum;
    uint32_t *azimuth_window;
    uint32_t *range_window;

    /* float64 path: valid cells by pulses, cell-major, interleaved complex */
    double *spectrum_f64;
    double *azimuth_window_f64;
    double *range_window_f64;
    double *aux_f64;
    double *work_f64;
    double *image_f64;

    /* Raw lag-one correlation, two 64-bit words per 64-cell block */
    int64_t *dce;
};

int lip_model_init(struct lip_model *model, const struct lip_job *job,
                   const struct lip_channel *channel,
                   const struct lip_memory *memory);
void lip_model_free(struct lip_model *model);

/* Pass program of the job's mode, terminated by LIP_PASS_NONE */
const enum lip_pass *lip_model_program(const struct lip_job *job);

/*
 * UPDATE of the job: the geometry words and AZ_START of the staging bank,
 * used from the next pass the model runs
 */
void lip_model_update(struct lip_model *model, const struct lip_job *staging);

/* Lag-one correlation of the raw pass summed over every range block */
void lip_model_dce_total(const struct lip_model *model, int64_t total[2]);

/*
 * Steps of the raw passes (A and S1). check_slot returns the ring slot of a
 * segment pulse and counts its status word if it does not hold exactly that
 * pulse. correlate adds one pulse pair, previous and current raw lines of
 * every range cell, into the DCE sums, and write_dce stores the sums at
 * DCE_BASE.
 */
uint32_t lip_model_check_slot(struct lip_model *model, unsigned pulse);
void lip_model_correlate(struct lip_model *model, const uint32_t *previous,
                         const uint32_t *current);
void lip_model_write_dce(const struct lip_model *model);

/* Pair of valid cells into the work buffer in the corner-turn layout */
void lip_model_write_cell_pair(const struct lip_model *model, unsigned pair,
                               const uint32_t *even, const uint32_t *odd);

/* Run one pass or the whole program, 0 on success */
int lip_model_run_pass(struct lip_model *model, enum lip_pass pass);
int lip_model_run(struct lip_model *model);

/* Memory written by a pass, as regions of contiguous bytes */
struct lip_region {
    uint64_t address;
    uint64_t bytes;
};

int lip_model_pass_regions(const struct lip_model *model, enum lip_pass pass,
                           struct lip_region *regions, int capacity);

/* Compare every region a pass wrote, model memory against actual memory */
uint64_t lip_model_compare_pass(const struct lip_model *model,
                                enum lip_pass pass,
                                const struct lip_memory *actual,
                                struct lip_mismatch *first);

/* Images as complex doubles, valid cells by output samples, cell-major */
void lip_model_read_image(const struct lip_model *model,
                          const struct lip_memory *memory, double *image);
const double *lip_model_image_f64(const struct lip_model *model);

/* Work buffer of the bit-true path after the last pass, as doubles */
void lip_model_read_work(const struct lip_model *model,
                         const struct lip_memory *memory, double *work);
const double *lip_model_work_f64(const struct lip_model *model);

#endif
