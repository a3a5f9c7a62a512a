/* Transaction-level reference model of Lippe-IFP */
#include "lip_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lip_cs.h"
#include "lip_fft.h"
#include "lip_format.h"
#include "lip_fp.h"
#include "lip_phase.h"
#include "lip_rcmc.h"

/* Memory access */

uint32_t lip_memory_read_word(const struct lip_memory *memory,
                              uint64_t address)
{
    uint8_t bytes[4];

    memory->read(memory->context, address, bytes, 4);
    return (uint32_t)bytes[0] | ((uint32_t)bytes[1] << 8) |
           ((uint32_t)bytes[2] << 16) | ((uint32_t)bytes[3] << 24);
}

void lip_memory_write_word(const struct lip_memory *memory, uint64_t address,
                           uint32_t value)
{
    uint8_t bytes[4];

    bytes[0] = (uint8_t)value;
    bytes[1] = (uint8_t)(value >> 8);
    bytes[2] = (uint8_t)(value >> 16);
    bytes[3] = (uint8_t)(value >> 24);
    memory->write(memory->context, address, bytes, 4);
}

void lip_memory_read_words(const struct lip_memory *memory, uint64_t address,
                           uint32_t *words, size_t count)
{
    uint8_t *bytes = malloc(count * 4);
    size_t i;

    memory->read(memory->context, address, bytes, count * 4);
    for (i = 0; i < count; i++)
        words[i] = (uint32_t)bytes[4 * i] |
                   ((uint32_t)bytes[4 * i + 1] << 8) |
                   ((uint32_t)bytes[4 * i + 2] << 16) |
                   ((uint32_t)bytes[4 * i + 3] << 24);
    free(bytes);
}

void lip_memory_write_words(const struct lip_memory *memory, uint64_t address,
                            const uint32_t *words, size_t count)
{
    uint8_t *bytes = malloc(count * 4);
    size_t i;

    for (i = 0; i < count; i++) {
        bytes[4 * i] = (uint8_t)words[i];
        bytes[4 * i + 1] = (uint8_t)(words[i] >> 8);
        bytes[4 * i + 2] = (uint8_t)(words[i] >> 16);
        bytes[4 * i + 3] = (uint8_t)(words[i] >> 24);
    }
    memory->write(memory->context, address, bytes, count * 4);
    free(bytes);
}

void lip_memory_copy(const struct lip_memory *target,
                     const struct lip_memory *source, uint64_t address,
                     uint64_t bytes)
{
    enum { CHUNK = 65536 };
    uint8_t *buffer = malloc(CHUNK);

    while (bytes > 0) {
        size_t count = bytes < CHUNK ? (size_t)bytes : CHUNK;

        source->read(source->context, address, buffer, count);
        target->write(target->context, address, buffer, count);
        address += count;
        bytes -= count;
    }
    free(buffer);
}

/* Sparse memory in 64 KB pages under a two-level directory */

#define PAGE_BITS 16
#define LEVEL_BITS 12
#define PAGE_BYTES (1u << PAGE_BITS)
#define LEVEL_SIZE (1u << LEVEL_BITS)
#define ADDRESS_MASK ((1ull << 40) - 1)

struct lip_sparse_memory {
    uint8_t **directory[LEVEL_SIZE];
};

static uint8_t *sparse_page(struct lip_sparse_memory *sparse,
                            uint64_t address, int create)
{
    uint64_t page = (address & ADDRESS_MASK) >> PAGE_BITS;
    unsigned upper = (unsigned)(page >> LEVEL_BITS);
    unsigned lower = (unsigned)(page & (LEVEL_SIZE - 1));

    if (!sparse->directory[upper]) {
        if (!create)
            return NULL;
        sparse->directory[upper] = calloc(LEVEL_SIZE, sizeof(uint8_t *));
    }
    if (!sparse->directory[upper][lower] && create)
        sparse->directory[upper][lower] = calloc(PAGE_BYTES, 1);
    return sparse->directory[upper][lower];
}

static void sparse_read(void *context, uint64_t address, void *data,
                        size_t bytes)
{
    uint8_t *out = data;

    while (bytes > 0) {
        size_t offset = (size_t)(address & (PAGE_BYTES - 1));
        size_t chunk = PAGE_BYTES - offset;
        uint8_t *page = sparse_page(context, address, 0);

        if (chunk > bytes)
            chunk = bytes;
        if (page)
            memcpy(out, page + offset, chunk);
        else
            memset(out, 0, chunk);
        out += chunk;
        address += chunk;
        bytes -= chunk;
    }
}

static void sparse_write(void *context, uint64_t address, const void *data,
                         size_t bytes)
{
    const uint8_t *in = data;

    while (bytes > 0) {
        size_t offset = (size_t)(address & (PAGE_BYTES - 1));
        size_t chunk = PAGE_BYTES - offset;
        uint8_t *page = sparse_page(context, address, 1);

        if (chunk > bytes)
            chunk = bytes;
        memcpy(page + offset, in, chunk);
        in += chunk;
        address += chunk;
        bytes -= chunk;
    }
}

struct lip_sparse_memory *lip_sparse_memory_new(void)
{
    return calloc(1, sizeof(struct lip_sparse_memory));
}

void lip_sparse_memory_free(struct lip_sparse_memory *sparse)
{
    unsigned upper, lower;

    if (!sparse)
        return;
    for (upper = 0; upper < LEVEL_SIZE; upper++) {
        if (!sparse->directory[upper])
            continue;
        for (lower = 0; lower < LEVEL_SIZE; lower++)
            free(sparse->directory[upper][lower]);
        free(sparse->directory[upper]);
    }
    free(sparse);
}

struct lip_memory lip_sparse_memory_port(struct lip_sparse_memory *sparse)
{
    struct lip_memory port;

    port.context = sparse;
    port.read = sparse_read;
    port.write = sparse_write;
    return port;
}

uint64_t lip_model_compare_region(const struct lip_memory *expected,
                                  const struct lip_memory *actual,
                                  uint64_t address, uint64_t bytes,
                                  struct lip_mismatch *first)
{
    enum { CHUNK_WORDS = 4096 };
    uint32_t want[CHUNK_WORDS];
    uint32_t got[CHUNK_WORDS];
    uint64_t words = bytes / 4;
    uint64_t mismatches = 0;
    uint64_t done = 0;

    while (done < words) {
        size_t count = words - done < CHUNK_WORDS ? (size_t)(words - done)
                                                  : CHUNK_WORDS;
        size_t i;

        lip_memory_read_words(expected, address + done * 4, want, count);
        lip_memory_read_words(actual, address + done * 4, got, count);
        for (i = 0; i < count; i++) {
            if (want[i] == got[i])
                continue;
            if (mismatches == 0 && first) {
                first->address = address + (done + i) * 4;
                first->expected = want[i];
                first->actual = got[i];
            }
            mismatches++;
        }
        done += count;
    }
    return mismatches;
}

/* Job fields and sizes */

unsigned lip_job_range_cells(const struct lip_job *job)
{
    return 1u << job->log2_nr;
}

unsigned lip_job_valid_cells(const struct lip_job *job)
{
    return lip_job_range_cells(job) - job->chirp_length;
}

unsigned lip_job_pulses(const struct lip_job *job)
{
    return 1u << job->log2_np;
}

unsigned lip_job_output_samples(const struct lip_job *job)
{
    return lip_job_pulses(job) - job->aperture;
}

uint64_t lip_job_work_address(const struct lip_job *job, unsigned cell,
                              unsigned pulse)
{
    uint64_t block = (uint64_t)(cell >> 1) * (lip_job_pulses(job) / 4) +
                     (pulse >> 2);

    return job->work_base + block * 64 + (2 * (pulse & 3) + (cell & 1)) * 8;
}

uint64_t lip_job_output_address(const struct lip_job *job, unsigned cell,
                                unsigned sample)
{
    return job->out_base + (uint64_t)cell * job->out_stride +
           (uint64_t)sample * 8;
}

int lip_job_staging_words(const struct lip_job *job, uint32_t address[],
                          uint32_t value[], int capacity)
{
    uint32_t words[2][64];
    int count = 0;
    int g;

#define STAGE(reg, val)             \
    do {                            \
        words[0][count] = (reg);    \
        words[1][count] = (val);    \
        count++;                    \
    } while (0)

    STAGE(0x100, (uint32_t)job->tag | ((uint32_t)(job->channel & 1) << 16) |
                     ((uint32_t)(job->mode & 1) << 17) |
                     ((uint32_t)(job->replica & 1) << 18) |
                     ((uint32_t)(job->hold & 1) << 19) |
                     ((uint32_t)(job->format & 3) << 20) |
                     ((uint32_t)((job->looks_range - 1) & 7) << 24) |
                     ((uint32_t)((job->looks_azimuth - 1) & 7) << 28));
    STAGE(0x104, (uint32_t)(job->log2_nr & 15) |
                     ((uint32_t)(job->log2_np & 15) << 4));
    STAGE(0x108, job->chirp_length & 0x7FFFu);
    STAGE(0x10C, job->aperture & 0x7FFFu);
    STAGE(0x110, job->azimuth_start & 0x3FFFu);
    STAGE(0x114, job->p0);
    STAGE(0x118, (uint32_t)job->work_base);
    STAGE(0x11C, (uint32_t)(job->work_base >> 32));
    STAGE(0x120, (uint32_t)job->out_base);
    STAGE(0x124, (uint32_t)(job->out_base >> 32));
    STAGE(0x128, job->out_stride);
    STAGE(0x12C, (uint32_t)job->rtable_base);
    STAGE(0x130, (uint32_t)(job->rtable_base >> 32));
    STAGE(0x134, (uint32_t)job->atable_base);
    STAGE(0x138, (uint32_t)(job->atable_base >> 32));
    STAGE(0x13C, (uint32_t)job->dce_base);
    STAGE(0x140, (uint32_t)(job->dce_base >> 32));
    STAGE(0x144, job->out_scale);
    STAGE(0x148, (uint32_t)job->aux_base);
    STAGE(0x14C, (uint32_t)(job->aux_base >> 32));
    for (g = 0; g < LIP_GEO_WORDS; g++)
        STAGE(0x180 + 4 * (uint32_t)g, job->geo[g]);
#undef STAGE

    if (count > capacity)
        return -1;
    memcpy(address, words[0], count * sizeof(uint32_t));
    memcpy(value, words[1], count * sizeof(uint32_t));
    return count;
}

static int aligned(uint64_t address)
{
    return (address & 63) == 0;
}

enum lip_reason lip_job_check(const struct lip_job *job,
                              const struct lip_channel *channel, int build,
                              uint32_t release_point)
{
    unsigned nr, np;

    if (job->mode != build)
        return LIP_RSN_MODE_ABSENT;
    if (job->log2_nr < LIP_LOG2_N_MIN || job->log2_nr > LIP_LOG2_N_MAX ||
        job->log2_np < LIP_LOG2_N_MIN || job->log2_np > LIP_LOG2_N_MAX)
        return LIP_RSN_BAD_SIZE;
    if (job->log2_nr != channel->log2_nr)
        return LIP_RSN_NR_MISMATCH;
    nr = lip_job_range_cells(job);
    np = lip_job_pulses(job);
    if (job->chirp_length % 4 || job->chirp_length < 4 ||
        job->chirp_length > nr / 2)
        return LIP_RSN_BAD_CHIRP;
    if (job->aperture % 8 || job->aperture >= np / 2)
        return LIP_RSN_BAD_APERTURE;
    if (job->azimuth_start >= np)
        return LIP_RSN_BAD_TRIM;
    if (job->format < LIP_FORMAT_SLC || job->format > LIP_FORMAT_POWER_U16)
        return LIP_RSN_BAD_FORMAT;
    if (!aligned(job->work_base) || !aligned(job->out_base) ||
        !aligned(job->rtable_base) || !aligned(job->atable_base) ||
        !aligned(job->dce_base) || !aligned(job->aux_base) ||
        job->out_stride % 64 ||
        job->out_stride < (np - job->aperture) * 8)
        return LIP_RSN_BAD_ALIGN;
    if ((uint32_t)(job->p0 - release_point) >= 0x80000000u)
        return LIP_RSN_RELEASED;
    return LIP_RSN_OK;
}

/* Model state */

int lip_model_init(struct lip_model *model, const struct lip_job *job,
                   const struct lip_channel *channel,
                   const struct lip_memory *memory)
{
    unsigned cells, pulses, samples;

    memset(model, 0, sizeof *model);
    model->job = *job;
    model->channel = *channel;
    model->memory = memory;
    if (job->log2_nr < LIP_LOG2_N_MIN || job->log2_nr > LIP_LOG2_N_MAX ||
        job->log2_np < LIP_LOG2_N_MIN || job->log2_np > LIP_LOG2_N_MAX)
        return -1;

    cells = lip_job_valid_cells(job);
    pulses = lip_job_pulses(job);
    samples = lip_job_output_samples(job);
    model->spectrum = calloc(2u << LIP_LOG2_N_MAX, sizeof(uint32_t));
    model->azimuth_window = calloc(1u << LIP_LOG2_N_MAX, sizeof(uint32_t));
    model->spectrum_f64 = calloc(2u << LIP_LOG2_N_MAX, sizeof(double));
    model->azimuth_window_f64 = calloc(1u << LIP_LOG2_N_MAX, sizeof(double));
    model->work_f64 = calloc((size_t)2 * cells * pulses, sizeof(double));
    model->image_f64 = calloc((size_t)2 * cells * samples, sizeof(double));
    model->dce = calloc(2 * (lip_job_range_cells(job) / LIP_DCE_BLOCK),
                        sizeof(int64_t));
    if (job->mode == LIP_MODE_CS) {
        model->range_window = calloc(1u << LIP_LOG2_N_MAX, sizeof(uint32_t));
        model->range_window_f64 =
            calloc(1u << LIP_LOG2_N_MAX, sizeof(double));
        model->aux_f64 = calloc((size_t)2 * lip_job_range_cells(job) * pulses,
                                sizeof(double));
        if (!model->range_window || !model->range_window_f64 ||
            !model->aux_f64) {
            lip_model_free(model);
            return -1;
        }
    }
    if (!model->spectrum || !model->azimuth_window || !model->spectrum_f64 ||
        !model->azimuth_window_f64 || !model->work_f64 || !model->image_f64 ||
        !model->dce) {
        lip_model_free(model);
        return -1;
    }
    return 0;
}

void lip_model_free(struct lip_model *model)
{
    free(model->spectrum);
    free(model->azimuth_window);
    free(model->spectrum_f64);
    free(model->azimuth_window_f64);
    free(model->work_f64);
    free(model->image_f64);
    free(model->dce);
    free(model->range_window);
    free(model->range_window_f64);
    free(model->aux_f64);
    model->range_window = NULL;
    model->range_window_f64 = NULL;
    model->aux_f64 = NULL;
    model->spectrum = NULL;
    model->azimuth_window = NULL;
    model->spectrum_f64 = NULL;
    model->azimuth_window_f64 = NULL;
    model->work_f64 = NULL;
    model->image_f64 = NULL;
    model->dce = NULL;
}

const enum lip_pass *lip_model_program(const struct lip_job *job)
{
    static const enum lip_pass rd_program[] = {
        LIP_PASS_R, LIP_PASS_A, LIP_PASS_W, LIP_PASS_B,
        LIP_PASS_C, LIP_PASS_D, LIP_PASS_NONE};
    static const enum lip_pass cs_program[] = {
        LIP_PASS_T, LIP_PASS_S1, LIP_PASS_S2, LIP_PASS_S3, LIP_PASS_NONE};

    return job->mode == LIP_MODE_CS ? cs_program : rd_program;
}

/* Work buffer strips: both cells of a cell pair, all pulses, contiguous */

static void read_cell_pair(const struct lip_model *model,
                           const struct lip_memory *memory, unsigned pair,
                           uint32_t *even, uint32_t *odd)
{
    unsigned pulses = lip_job_pulses(&model->job);
    uint32_t *strip = malloc((size_t)4 * pulses * sizeof *strip);
    unsigned p;

    lip_memory_read_words(memory,
                          lip_job_work_address(&model->job, 2 * pair, 0),
                          strip, (size_t)4 * pulses);
    for (p = 0; p < pulses; p++) {
        even[2 * p] = strip[4 * p];
        even[2 * p + 1] = strip[4 * p + 1];
        odd[2 * p] = strip[4 * p + 2];
        odd[2 * p + 1] = strip[4 * p + 3];
    }
    free(strip);
}

void lip_model_write_cell_pair(const struct lip_model *model, unsigned pair,
                               const uint32_t *even, const uint32_t *odd)
{
    unsigned pulses = lip_job_pulses(&model->job);
    uint32_t *strip = malloc((size_t)4 * pulses * sizeof *strip);
    unsigned p;

    for (p = 0; p < pulses; p++) {
        strip[4 * p] = even[2 * p];
        strip[4 * p + 1] = even[2 * p + 1];
        strip[4 * p + 2] = odd[2 * p];
        strip[4 * p + 3] = odd[2 * p + 1];
    }
    lip_memory_write_words(model->memory,
                           lip_job_work_address(&model->job, 2 * pair, 0),
                           strip, (size_t)4 * pulses);
    free(strip);
}

static double *work_line_f64(struct lip_model *model, unsigned cell)
{
    return model->work_f64 + (size_t)2 * cell * lip_job_pulses(&model->job);
}

/* Pass R: reference spectrum */

static int pass_reference(struct lip_model *model)
{
    const struct lip_job *job = &model->job;
    unsigned n = lip_job_range_cells(job);
    unsigned chirp = job->chirp_length;
    uint32_t *line = calloc(2 * n, sizeof *line);
    double *line_f64 = calloc(2 * n, sizeof *line_f64);
    unsigned i;

    if (job->replica) {
        lip_memory_read_words(model->memory, job->rtable_base, line, 2 * chirp);
        for (i = 0; i < 2 * chirp; i++)
            line_f64[i] = lip_fp_to_double(line[i]);
    } else {
        uint32_t *window = malloc(chirp * sizeof *window);
        uint32_t *phasors = malloc(2 * chirp * sizeof *phasors);
        double *phasors_f64 = malloc(2 * chirp * sizeof *phasors_f64);

        lip_memory_read_words(model->memory, job->rtable_base, window, chirp);
        lip_phase_chirp_line(job, phasors, phasors_f64);
        for (i = 0; i < chirp; i++) {
            double weight = lip_fp_to_double(window[i]);

            lip_cmul_real(&phasors[2 * i], window[i], &line[2 * i]);
            line_f64[2 * i] = weight * phasors_f64[2 * i];
            line_f64[2 * i + 1] = weight * phasors_f64[2 * i + 1];
        }
        free(window);
        free(phasors);
        free(phasors_f64);
    }

    lip_fft_bt(job->log2_nr, 0, line, line);
    lip_fft_f64(job->log2_nr, 0, line_f64, line_f64);
    for (i = 0; i < n; i++) {
        lip_conj(&line[2 * i], &model->spectrum[2 * i]);
        model->spectrum_f64[2 * i] = line_f64[2 * i];
        model->spectrum_f64[2 * i + 1] = -line_f64[2 * i + 1];
    }
    free(line);
    free(line_f64);
    return 0;
}

/* Raw pass steps, shared with the CS build */

void lip_model_correlate(struct lip_model *model, const uint32_t *previous,
                         const uint32_t *current)
{
    unsigned n = lip_job_range_cells(&model->job);
    unsigned r;

    /* Sum of x[p] * conj(x[p-1]) per 64-cell block over every range cell */
    for (r = 0; r < n; r++) {
        int64_t i0 = (int16_t)(previous[r] & 0xFFFFu);
        int64_t q0 = (int16_t)(previous[r] >> 16);
        int64_t i1 = (int16_t)(current[r] & 0xFFFFu);
        int64_t q1 = (int16_t)(current[r] >> 16);
        uint64_t *sum = (uint64_t *)&model->dce[2 * (r / LIP_DCE_BLOCK)];

        sum[0] += (uint64_t)(i1 * i0 + q1 * q0);
        sum[1] += (uint64_t)(q1 * i0 - i1 * q0);
    }
}

uint32_t lip_model_check_slot(struct lip_model *model, unsigned pulse)
{
    const struct lip_channel *channel = &model->channel;
    uint32_t count = model->job.p0 + pulse;
    uint32_t slot = count & (uint32_t)((1ull << channel->log2_slots) - 1);
    uint64_t status = channel->status_base + (uint64_t)slot * 8;
    uint32_t held = lip_memory_read_word(model->memory, status);
    uint32_t flags = lip_memory_read_word(model->memory, status + 4);

    /* Reserved flag bits included, as the word must be clean */
    if (held != count || flags != 0)
        model->status.slot_bad_count++;
    return slot;
}

void lip_model_write_dce(const struct lip_model *model)
{
    unsigned blocks = lip_job_range_cells(&model->job) / LIP_DCE_BLOCK;
    uint64_t base = model->job.dce_base;
    unsigned k;

    /* Real word first, little-endian 64-bit */
    for (k = 0; k < 2 * blocks; k++) {
        uint64_t value = (uint64_t)model->dce[k];

        lip_memory_write_word(model->memory, base + 8 * k, (uint32_t)value);
        lip_memory_write_word(model->memory, base + 8 * k + 4,
                              (uint32_t)(value >> 32));
    }
}

/* Pass A: range compression of the ring segment, with the raw correlation */

static int pass_range(struct lip_model *model)
{
    const struct lip_job *job = &model->job;
    const struct lip_channel *channel = &model->channel;
    unsigned n = lip_job_range_cells(job);
    unsigned cells = lip_job_valid_cells(job);
    unsigned pulses = lip_job_pulses(job);
    unsigned blocks = n / LIP_DCE_BLOCK;
    uint32_t *raw = malloc(n * sizeof *raw);
    uint32_t *previous = malloc(n * sizeof *previous);
    uint32_t *line = malloc(2 * n * sizeof *line);
    double *line_f64 = malloc(2 * n * sizeof *line_f64);
    uint32_t *work = malloc((size_t)2 * cells * pulses * sizeof *work);
    unsigned p, r, k;

    memset(model->dce, 0, 2 * blocks * sizeof(int64_t));
    model->status.slot_bad_count = 0;

    for (p = 0; p < pulses; p++) {
        uint32_t slot = lip_model_check_slot(model, p);

        lip_memory_read_words(model->memory,
                              channel->ring_base + (uint64_t)slot * n * 4, raw,
                              n);
        if (p > 0)
            lip_model_correlate(model, previous, raw);
        memcpy(previous, raw, n * sizeof *raw);

        /* Bit-true */
        for (r = 0; r < n; r++)
            lip_raw_to_complex(raw[r], &line[2 * r]);
        lip_fft_bt(job->log2_nr, 0, line, line);
        for (k = 0; k < n; k++)
            lip_cmul(&line[2 * k], &model->spectrum[2 * k], &line[2 * k]);
        lip_fft_bt(job->log2_nr, 1, line, line);
        for (r = 0; r < cells; r++) {
            work[2 * ((size_t)r * pulses + p)] = line[2 * r];
            work[2 * ((size_t)r * pulses + p) + 1] = line[2 * r + 1];
        }

        /* float64 */
        for (r = 0; r < n; r++) {
            line_f64[2 * r] = (int16_t)(raw[r] & 0xFFFFu);
            line_f64[2 * r + 1] = (int16_t)(raw[r] >> 16);
        }
        lip_fft_f64(job->log2_nr, 0, line_f64, line_f64);
        for (k = 0; k < n; k++) {
            double a = line_f64[2 * k], b = line_f64[2 * k + 1];
            double c = model->spectrum_f64[2 * k];
            double d = model->spectrum_f64[2 * k + 1];

            line_f64[2 * k] = a * c - b * d;
            line_f64[2 * k + 1] = a * d + b * c;
        }
        lip_fft_f64(job->log2_nr, 1, line_f64, line_f64);
        for (r = 0; r < cells; r++) {
            work_line_f64(model, r)[2 * p] = line_f64[2 * r];
            work_line_f64(model, r)[2 * p + 1] = line_f64[2 * r + 1];
        }
    }

    for (r = 0; r + 1 < cells; r += 2)
        lip_model_write_cell_pair(model, r / 2,
                                  &work[(size_t)2 * r * pulses],
                                  &work[(size_t)2 * (r + 1) * pulses]);

    lip_model_write_dce(model);

    free(raw);
    free(previous);
    free(line);
    free(line_f64);
    free(work);
    return 0;
}

/* Pass W: azimuth window into the spectrum store */

static int pass_window(struct lip_model *model)
{
    unsigned pulses = lip_job_pulses(&model->job);
    unsigned i;

    lip_memory_read_words(model->memory, model->job.atable_base,
                          model->azimuth_window, pulses);
    for (i = 0; i < pulses; i++)
        model->azimuth_window_f64[i] =
            lip_fp_to_double(model->azimuth_window[i]);
    return 0;
}

/* Passes B and D: azimuth FFT of every valid cell */

static void azimuth_transform(struct lip_model *model, int inverse,
                              uint32_t *even, uint32_t *odd, unsigned pair)
{
    const struct lip_job *job = &model->job;

    read_cell_pair(model, model->memory, pair, even, odd);
    lip_fft_bt(job->log2_np, inverse, even, even);
    lip_fft_bt(job->log2_np, inverse, odd, odd);
    lip_fft_f64(job->log2_np, inverse, work_line_f64(model, 2 * pair),
                work_line_f64(model, 2 * pair));
    lip_fft_f64(job->log2_np, inverse, work_line_f64(model, 2 * pair + 1),
                work_line_f64(model, 2 * pair + 1));
}

static int pass_azimuth_fft(struct lip_model *model)
{
    unsigned pulses = lip_job_pulses(&model->job);
    unsigned pairs = lip_job_valid_cells(&model->job) / 2;
    uint32_t *even = malloc(2 * pulses * sizeof *even);
    uint32_t *odd = malloc(2 * pulses * sizeof *odd);
    unsigned pair;

    for (pair = 0; pair < pairs; pair++) {
        azimuth_transform(model, 0, even, odd, pair);
        lip_model_write_cell_pair(model, pair, even, odd);
    }
    free(even);
    free(odd);
    return 0;
}

static int pass_output(struct lip_model *model)
{
    const struct lip_job *job = &model->job;
    unsigned pulses = lip_job_pulses(job);
    unsigned pairs = lip_job_valid_cells(job) / 2;
    unsigned samples = lip_job_output_samples(job);
    uint32_t *even = malloc(2 * pulses * sizeof *even);
    uint32_t *odd = malloc(2 * pulses * sizeof *odd);
    uint32_t *row = malloc(2 * samples * sizeof *row);
    uint32_t *trimmed = NULL;
    unsigned pair, side, j;

    /* Power formats take the whole trimmed image */
    if (job->format != LIP_FORMAT_SLC)
        trimmed = malloc((size_t)2 * pairs * 2 * samples * sizeof *trimmed);

    model->status.nonfinite_count = 0;
    for (pair = 0; pair < pairs; pair++) {
        azimuth_transform(model, 1, even, odd, pair);
        for (side = 0; side < 2; side++) {
            unsigned cell = 2 * pair + side;
            const uint32_t *line = side ? odd : even;
            const double *line_f64 = work_line_f64(model, cell);
            double *image = model->image_f64 + (size_t)2 * cell * samples;

            for (j = 0; j < samples; j++) {
                unsigned source = (job->azimuth_start + j) & (pulses - 1);

                row[2 * j] = line[2 * source];
                row[2 * j + 1] = line[2 * source + 1];
                if ((row[2 * j] & 0x7F800000u) == 0x7F800000u ||
                    (row[2 * j + 1] & 0x7F800000u) == 0x7F800000u)
                    model->status.nonfinite_count++;
                image[2 * j] = line_f64[2 * source];
                image[2 * j + 1] = line_f64[2 * source + 1];
            }
            if (trimmed)
                memcpy(trimmed + (size_t)2 * cell * samples, row,
                       2 * samples * sizeof *row);
            else
                lip_memory_write_words(model->memory,
                                       lip_job_output_address(job, cell, 0),
                                       row, 2 * samples);
        }
    }
    if (trimmed) {
        model->status.out_saturated_pixels =
            lip_format_power(job, trimmed, model->memory);
        model->status.out_saturated = model->status.out_saturated_pixels != 0;
        free(trimmed);
    }
    free(even);
    free(odd);
    free(row);
    return 0;
}

/* Pass C: RCMC and azimuth matched filter */

static int pass_filter(struct lip_model *model)
{
    const struct lip_job *job = &model->job;
    unsigned pulses = lip_job_pulses(job);
    unsigned cells = lip_job_valid_cells(job);
    uint32_t *work = malloc((size_t)2 * cells * pulses * sizeof *work);
    uint32_t *column = malloc((size_t)2 * cells * sizeof *column);
    uint32_t *shifted = malloc((size_t)2 * cells * sizeof *shifted);
    double *column_f64 = malloc((size_t)2 * cells * sizeof *column_f64);
    double *shifted_f64 = malloc((size_t)2 * cells * sizeof *shifted_f64);
    unsigned pair, bin, r;
    int result = 0;

    for (pair = 0; pair < cells / 2; pair++)
        read_cell_pair(model, model->memory, pair,
                       &work[(size_t)4 * pair * pulses],
                       &work[(size_t)2 * (2 * pair + 1) * pulses]);

    model->status.shift_saturated = 0;
    model->status.shift_saturated_lines = 0;
    for (bin = 0; bin < pulses && result == 0; bin++) {
        struct lip_bin_geometry geometry;
        int filter_saturated = 0;

        for (r = 0; r < cells; r++) {
            column[2 * r] = work[2 * ((size_t)r * pulses + bin)];
            column[2 * r + 1] = work[2 * ((size_t)r * pulses + bin) + 1];
            column_f64[2 * r] = work_line_f64(model, r)[2 * bin];
            column_f64[2 * r + 1] = work_line_f64(model, r)[2 * bin + 1];
        }

        /* RCMC */
        lip_phase_bin(job, bin, &geometry);
        if (lip_rcmc_line(&geometry, cells, column, shifted, column_f64,
                          shifted_f64)) {
            model->status.shift_saturated = 1;
            model->status.shift_saturated_lines++;
        }

        /*
         * Window times phasor. Its own shift check is dropped, because only
         * lip_rcmc raises shift_sat.
         */
        result = lip_phase_filter_bin(job, model->azimuth_window,
                                      model->azimuth_window_f64, bin, cells,
                                      shifted, shifted_f64, &filter_saturated);
        for (r = 0; r < cells; r++) {
            work[2 * ((size_t)r * pulses + bin)] = shifted[2 * r];
            work[2 * ((size_t)r * pulses + bin) + 1] = shifted[2 * r + 1];
            work_line_f64(model, r)[2 * bin] = shifted_f64[2 * r];
            work_line_f64(model, r)[2 * bin + 1] = shifted_f64[2 * r + 1];
        }
    }

    if (result == 0)
        for (pair = 0; pair < cells / 2; pair++)
            lip_model_write_cell_pair(
                model, pair, &work[(size_t)4 * pair * pulses],
                &work[(size_t)2 * (2 * pair + 1) * pulses]);
    free(work);
    free(column);
    free(shifted);
    free(column_f64);
    free(shifted_f64);
    return result;
}

void lip_model_update(struct lip_model *model, const struct lip_job *staging)
{
    memcpy(model->job.geo, staging->geo, sizeof model->job.geo);
    model->job.azimuth_start = staging->azimuth_start;
}

/* Sums wrap modulo 2^64 like the block's own */
void lip_model_dce_total(const struct lip_model *model, int64_t total[2])
{
    unsigned blocks = lip_job_range_cells(&model->job) / LIP_DCE_BLOCK;
    uint64_t re = 0, im = 0;
    unsigned b;

    for (b = 0; b < blocks; b++) {
        re += (uint64_t)model->dce[2 * b];
        im += (uint64_t)model->dce[2 * b + 1];
    }
    total[0] = (int64_t)re;
    total[1] = (int64_t)im;
}

int lip_model_run_pass(struct lip_model *model, enum lip_pass pass)
{
    int result;

    switch (pass) {
    case LIP_PASS_T:
    case LIP_PASS_S1:
    case LIP_PASS_S2:
        result = lip_cs_run_pass(model, pass);
        break;
    case LIP_PASS_S3:
        result = pass_output(model);
        break;
    case LIP_PASS_R:
        result = pass_reference(model);
        break;
    case LIP_PASS_A:
        result = pass_range(model);
        break;
    case LIP_PASS_W:
        result = pass_window(model);
        break;
    case LIP_PASS_B:
        result = pass_azimuth_fft(model);
        break;
    case LIP_PASS_C:
        result = pass_filter(model);
        break;
    case LIP_PASS_D:
        result = pass_output(model);
        break;
    default:
        return -1;
    }
    model->last_pass = pass;
    return result;
}

int lip_model_run(struct lip_model *model)
{
    const enum lip_pass *pass;

    for (pass = lip_model_program(&model->job); *pass != LIP_PASS_NONE;
         pass++) {
        int result = lip_model_run_pass(model, *pass);

        if (result)
            return result;
    }
    return 0;
}

/* Regions and comparison */

int lip_model_pass_regions(const struct lip_model *model, enum lip_pass pass,
                           struct lip_region *regions, int capacity)
{
    const struct lip_job *job = &model->job;
    uint64_t work_bytes =
        (uint64_t)lip_job_valid_cells(job) * lip_job_pulses(job) * 8;
    unsigned cells = lip_job_valid_cells(job);
    int count = 0;
    unsigned r;

    switch (pass) {
    case LIP_PASS_A:
        if (capacity < 2)
            return -1;
        regions[0].address = job->work_base;
        regions[0].bytes = work_bytes;
        regions[1].address = job->dce_base;
        regions[1].bytes = (uint64_t)lip_job_range_cells(job) /
                           LIP_DCE_BLOCK * 16;
        return 2;
    case LIP_PASS_S1:
        if (capacity < 2)
            return -1;
        regions[0].address = job->aux_base;
        regions[0].bytes =
            (uint64_t)lip_job_range_cells(job) * lip_job_pulses(job) * 8;
        regions[1].address = job->dce_base;
        regions[1].bytes = (uint64_t)lip_job_range_cells(job) /
                           LIP_DCE_BLOCK * 16;
        return 2;
    case LIP_PASS_B:
    case LIP_PASS_C:
    case LIP_PASS_S2:
        if (capacity < 1)
            return -1;
        regions[0].address = job->work_base;
        regions[0].bytes = work_bytes;
        return 1;
    case LIP_PASS_D:
    case LIP_PASS_S3:
        if ((int)cells > capacity)
            return -1;
        for (r = 0; r < lip_format_rows(job); r++) {
            regions[count].address =
                job->out_base + (uint64_t)r * job->out_stride;
            regions[count].bytes = (uint64_t)lip_format_pixels(job) *
                                   lip_format_element_bytes(job);
            count++;
        }
        return count;
    default:
        return 0;
    }
}

uint64_t lip_model_compare_pass(const struct lip_model *model,
                                enum lip_pass pass,
                                const struct lip_memory *actual,
                                struct lip_mismatch *first)
{
    int capacity = (int)lip_job_valid_cells(&model->job) + 2;
    struct lip_region *regions = malloc(capacity * sizeof *regions);
    int count = lip_model_pass_regions(model, pass, regions, capacity);
    uint64_t mismatches = 0;
    int i;

    for (i = 0; i < count; i++) {
        struct lip_mismatch here;
        uint64_t found = lip_model_compare_region(
            model->memory, actual, regions[i].address, regions[i].bytes,
            &here);

        if (found && mismatches == 0 && first)
            *first = here;
        mismatches += found;
    }
    free(regions);
    return mismatches;
}

/* Images */

void lip_model_read_image(const struct lip_model *model,
                          const struct lip_memory *memory, double *image)
{
    const struct lip_job *job = &model->job;
    unsigned samples = lip_job_output_samples(job);
    uint32_t *row = malloc(2 * samples * sizeof *row);
    unsigned r, j;

    for (r = 0; r < lip_job_valid_cells(job); r++) {
        lip_memory_read_words(memory, lip_job_output_address(job, r, 0), row,
                              2 * samples);
        for (j = 0; j < 2 * samples; j++)
            image[(size_t)2 * r * samples + j] = lip_fp_to_double(row[j]);
    }
    free(row);
}

const double *lip_model_image_f64(const struct lip_model *model)
{
    return model->image_f64;
}

void lip_model_read_work(const struct lip_model *model,
                         const struct lip_memory *memory, double *work)
{
    unsigned pulses = lip_job_pulses(&model->job);
    unsigned pairs = lip_job_valid_cells(&model->job) / 2;
    uint32_t *even = malloc(2 * pulses * sizeof *even);
    uint32_t *odd = malloc(2 * pulses * sizeof *odd);
    unsigned pair, i;

    for (pair = 0; pair < pairs; pair++) {
        read_cell_pair(model, memory, pair, even, odd);
        for (i = 0; i < 2 * pulses; i++) {
            work[(size_t)2 * (2 * pair) * pulses + i] =
                lip_fp_to_double(even[i]);
            work[(size_t)2 * (2 * pair + 1) * pulses + i] =
                lip_fp_to_double(odd[i]);
        }
    }
    free(even);
    free(odd);
}

const double *lip_model_work_f64(const struct lip_model *model)
{
    return model->work_f64;
}
