/* Chirp-scaling build: ring layout, CS passes and their phases */
#include "lip_cs.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lip_fft.h"
#include "lip_fp.h"
#include "lip_phase.h"

#define TWO_PI 6.28318530717958647692528676656

/* Ring layout: 32-byte blocks of 2 cells by 4 slots, slot groups inner */

uint64_t lip_cs_ring_address(const struct lip_channel *channel, uint32_t slot,
                             unsigned cell)
{
    uint64_t groups = (1ull << channel->log2_slots) / 4;
    uint64_t block = (uint64_t)(cell >> 1) * groups + (slot >> 2);

    return channel->ring_base + block * 32 +
           (2 * (slot & 3u) + (cell & 1u)) * 4;
}

void lip_cs_write_ring(const struct lip_channel *channel, uint32_t p0,
                       unsigned pulses, const uint32_t *raw,
                       const struct lip_memory *memory)
{
    unsigned cells = 1u << channel->log2_nr;
    uint32_t slot_mask = (uint32_t)((1ull << channel->log2_slots) - 1);
    unsigned p, r;

    for (p = 0; p < pulses; p++) {
        uint32_t count = p0 + p;
        uint32_t slot = count & slot_mask;

        for (r = 0; r < cells; r++)
            lip_memory_write_word(memory,
                                  lip_cs_ring_address(channel, slot, r),
                                  raw[(size_t)p * cells + r]);
        lip_memory_write_word(memory, channel->status_base + slot * 8ull,
                              count);
        lip_memory_write_word(memory, channel->status_base + slot * 8ull + 4,
                              0);
    }
}

/* CS ingest with the four-slot gather */

void lip_cs_ingest_init(struct lip_cs_ingest *ingest,
                        const struct lip_channel *channel)
{
    unsigned cells = 1u << channel->log2_nr;
    int b;

    memset(ingest, 0, sizeof *ingest);
    lip_ingest_init(&ingest->base, channel);
    for (b = 0; b < 4; b++)
        ingest->cells[b] = calloc(cells, sizeof(uint32_t));
}

void lip_cs_ingest_free(struct lip_cs_ingest *ingest)
{
    int b;

    for (b = 0; b < 4; b++) {
        free(ingest->cells[b]);
        ingest->cells[b] = NULL;
    }
}

void lip_cs_ingest_reset(struct lip_cs_ingest *ingest)
{
    struct lip_channel channel = ingest->base.channel;

    lip_ingest_init(&ingest->base, &channel);
    ingest->pending = 0;
    ingest->accepted_mask = 0;
}

int lip_cs_ingest_add_error(struct lip_cs_ingest *ingest, uint64_t low,
                            uint64_t high)
{
    if (ingest->error_ranges == LIP_CS_ERROR_RANGES)
        return 0;
    ingest->error_low[ingest->error_ranges] = low;
    ingest->error_high[ingest->error_ranges] = high;
    ingest->error_ranges++;
    return 1;
}

void lip_cs_ingest_clear_errors(struct lip_cs_ingest *ingest)
{
    ingest->error_ranges = 0;
}

/* A single-beat write at this address gets an error response */
static int beat_error(const struct lip_cs_ingest *ingest, uint64_t address)
{
    int i;

    for (i = 0; i < ingest->error_ranges; i++)
        if (address <= ingest->error_high[i] &&
            address + 31 >= ingest->error_low[i])
            return 1;
    return 0;
}

/*
 * One group write: a beat per cell pair with the written lanes, then one
 * status beat. A beat with an error response leaves memory as it was.
 */
void lip_cs_ingest_flush(struct lip_cs_ingest *ingest,
                         const struct lip_memory *memory)
{
    struct lip_ingest *base = &ingest->base;
    const struct lip_channel *channel = &base->channel;
    uint64_t groups = (1ull << channel->log2_slots) / 4;
    uint32_t slot_mask = (uint32_t)((1ull << channel->log2_slots) - 1);
    uint32_t group_slot = ingest->group & (uint32_t)(groups - 1);
    unsigned pairs = (1u << channel->log2_nr) / 2;
    uint64_t status = channel->status_base + (uint64_t)group_slot * 32;
    int group_error = 0;
    unsigned b, cp;

    if (!ingest->pending)
        return;
    ingest->pending = 0;
    base->stats.last_count = ingest->highest;
    base->stats.last_valid = 1;
    if (!ingest->accepted_mask)
        return;

    for (cp = 0; cp < pairs; cp++) {
        uint64_t block = channel->ring_base + (cp * groups + group_slot) * 32;

        if (beat_error(ingest, block)) {
            base->stats.write_errors++;
            group_error = 1;
            continue;
        }
        for (b = 0; b < 4; b++) {
            if (!(ingest->accepted_mask & (1u << b)))
                continue;
            lip_memory_write_word(memory, block + 8 * b,
                                  ingest->cells[b][2 * cp]);
            lip_memory_write_word(memory, block + 8 * b + 4,
                                  ingest->cells[b][2 * cp + 1]);
        }
    }

    /* Status records of the written lanes, after every block beat */
    if (beat_error(ingest, status)) {
        base->stats.write_errors++;
    } else {
        for (b = 0; b < 4; b++) {
            uint64_t slot;

            if (!(ingest->accepted_mask & (1u << b)))
                continue;
            slot = ingest->counts[b] & slot_mask;
            lip_memory_write_word(memory, channel->status_base + slot * 8ull,
                                  ingest->counts[b]);
            lip_memory_write_word(
                memory, channel->status_base + slot * 8ull + 4,
                ingest->flags[b] | (group_error ? LIP_SLOT_WRITE_ERROR : 0));
        }
    }
    ingest->accepted_mask = 0;
}

void lip_cs_ingest_disable(struct lip_cs_ingest *ingest,
                           const struct lip_memory *memory)
{
    lip_cs_ingest_flush(ingest, memory);
    ingest->base.synchronized = 0;
}

void lip_cs_ingest_set_channel(struct lip_cs_ingest *ingest,
                               const struct lip_channel *channel,
                               const struct lip_memory *memory)
{
    unsigned cells = 1u << channel->log2_nr;
    int b;

    lip_cs_ingest_flush(ingest, memory);
    lip_ingest_set_channel(&ingest->base, channel);
    for (b = 0; b < 4; b++) {
        free(ingest->cells[b]);
        ingest->cells[b] = calloc(cells, sizeof(uint32_t));
    }
}

static int cs_slot_free(const struct lip_ingest *ingest, uint32_t count)
{
    uint32_t ahead = count - ingest->release_point;

    return ahead < (1u << ingest->channel.log2_slots) || ahead >= 0x80000000u;
}

static int is_flush_count(uint32_t count, const uint32_t *flush_counts,
                          int flush_count_number)
{
    int i;

    for (i = 0; i < flush_count_number; i++)
        if (flush_counts[i] == count)
            return 1;
    return 0;
}

/* One lane decided: gathered when it fits, then the group may close */
static void gather_slot(struct lip_cs_ingest *ingest, uint32_t count,
                        const uint32_t *cells, uint32_t flags,
                        const uint32_t *flush_counts, int flush_count_number,
                        const struct lip_memory *memory)
{
    struct lip_ingest *base = &ingest->base;
    unsigned length = 1u << base->channel.log2_nr;
    unsigned b = count & 3u;

    if (ingest->pending && (ingest->group != (count >> 2) ||
                            ((ingest->highest & 3u) >= b)))
        lip_cs_ingest_flush(ingest, memory);
    ingest->pending = 1;
    ingest->group = count >> 2;
    ingest->highest = count;

    if (cs_slot_free(base, count)) {
        memcpy(ingest->cells[b], cells, length * sizeof *cells);
        ingest->counts[b] = count;
        ingest->flags[b] = flags;
        ingest->accepted_mask |= 1u << b;
        if (!(flags & LIP_SLOT_ZERO_FILLED))
            base->stats.pulses++;
    } else {
        base->stats.overflows++;
    }

    if (b == 3 || is_flush_count(count, flush_counts, flush_count_number))
        lip_cs_ingest_flush(ingest, memory);
}

void lip_cs_ingest_packet(struct lip_cs_ingest *ingest, uint32_t count,
                          const uint32_t *samples, unsigned sample_count,
                          const uint32_t *flush_counts, int flush_count_number,
                          const struct lip_memory *memory)
{
    struct lip_ingest *base = &ingest->base;
    unsigned length = 1u << base->channel.log2_nr;
    uint32_t *cells = calloc(length, sizeof *cells);
    uint32_t *zeros = calloc(length, sizeof *zeros);
    uint32_t distance = count - base->expected;
    uint32_t flags = 0;
    unsigned kept = sample_count < length ? sample_count : length;
    unsigned r;

    /* Header outcome, as in the RD build */
    if (base->synchronized && distance != 0) {
        if (distance <= base->gap_limit) {
            uint32_t missing;

            base->stats.gap_events++;
            base->stats.gap_pulses += distance;
            base->stats.gap_first = base->expected;
            for (missing = base->expected; missing != count; missing++)
                gather_slot(ingest, missing, zeros, LIP_SLOT_ZERO_FILLED,
                            flush_counts, flush_count_number, memory);
        } else if (distance < 0x80000000u) {
            base->stats.resyncs++;
            lip_cs_ingest_flush(ingest, memory);
        } else if ((uint32_t)(0u - distance) <= base->dup_window) {
            base->stats.duplicates++;
            free(cells);
            free(zeros);
            return;
        } else {
            base->stats.resyncs++;
            lip_cs_ingest_flush(ingest, memory);
        }
    }
    base->synchronized = 1;
    base->expected = count + 1;

    if (sample_count < length)
        flags |= LIP_SLOT_PADDED;
    else if (sample_count > length)
        flags |= LIP_SLOT_TRUNCATED;
    memcpy(cells, samples, kept * sizeof *cells);

    /* Counters of pulses that reach the ring, received samples only */
    if (cs_slot_free(base, count)) {
        if (flags & LIP_SLOT_PADDED)
            base->stats.short_pulses++;
        if (flags & LIP_SLOT_TRUNCATED)
            base->stats.long_pulses++;
        for (r = 0; r < kept; r++) {
            int64_t in_phase = (int16_t)(samples[r] & 0xFFFFu);
            int64_t quadrature = (int16_t)(samples[r] >> 16);

            base->stats.sum_i += in_phase;
            base->stats.sum_q += quadrature;
            base->stats.power +=
                (uint64_t)(in_phase * in_phase + quadrature * quadrature);
        }
        base->stats.samples += kept;
    }
    gather_slot(ingest, count, cells, flags, flush_counts, flush_count_number,
                memory);
    free(cells);
    free(zeros);
}

/* Phase seeds, the integer form of the arithmetic specification */

typedef __int128 wide_t;
typedef unsigned __int128 uwide_t;

static uint64_t geo_pair(const struct lip_job *job, int word)
{
    return (uint64_t)job->geo[word] | ((uint64_t)job->geo[word + 1] << 32);
}

/* floor(a * b / 2^shift) through a 256-bit product, result within 127 bits */
static wide_t mul_shift(wide_t a, wide_t b, int shift)
{
    int negative = (a < 0) != (b < 0);
    uwide_t x = a < 0 ? (uwide_t)0 - (uwide_t)a : (uwide_t)a;
    uwide_t y = b < 0 ? (uwide_t)0 - (uwide_t)b : (uwide_t)b;
    uint64_t xs[2] = {(uint64_t)x, (uint64_t)(x >> 64)};
    uint64_t ys[2] = {(uint64_t)y, (uint64_t)(y >> 64)};
    uint64_t product[4] = {0, 0, 0, 0};
    uwide_t quotient = 0;
    int inexact = 0;
    int i, j, bit;

    for (i = 0; i < 2; i++) {
        uint64_t carry = 0;

        for (j = 0; j < 2; j++) {
            uwide_t partial = (uwide_t)xs[i] * ys[j] + product[i + j] + carry;

            product[i + j] = (uint64_t)partial;
            carry = (uint64_t)(partial >> 64);
        }
        product[i + 2] += carry;
    }

    /* Shift right, remembering whether any one bit fell off */
    for (bit = 0; bit < shift; bit++)
        if ((product[bit / 64] >> (bit % 64)) & 1u)
            inexact = 1;
    for (bit = 255; bit >= shift; bit--)
        quotient = (quotient << 1) |
                   ((product[bit / 64] >> (bit % 64)) & 1u);
    if (!negative)
        return (wide_t)quotient;
    return -(wide_t)quotient - inexact;
}

static uint64_t wrap64(wide_t value)
{
    return (uint64_t)value;
}

void lip_cs_bin_values(const struct lip_job *job, unsigned bin,
                       struct lip_cs_values *values)
{
    struct lip_bin_geometry geometry;
    const wide_t one = (wide_t)1 << 64;
    wide_t a = (int64_t)geo_pair(job, 0);
    wide_t eref = geo_pair(job, LIP_GEO_CS_EREF);
    wide_t sref = geo_pair(job, LIP_GEO_CS_SREF);
    wide_t cellref = geo_pair(job, LIP_GEO_CS_CELLREF);
    wide_t g = (int64_t)geo_pair(job, LIP_GEO_CS_G);
    wide_t w = (int64_t)geo_pair(job, LIP_GEO_CS_W);
    wide_t phase0 = geo_pair(job, 5);
    wide_t phase1 = geo_pair(job, 7);
    wide_t cell0 = geo_pair(job, 9);
    wide_t chirp = job->chirp_length;
    int log2_nr = job->log2_nr;
    wide_t x, d, s, t, t2, t3, z, m_value, nr, r0, v1, v2, v3, dd;
    uwide_t magnitude;

    lip_phase_bin(job, bin, &geometry);
    values->window_index = geometry.window_index;
    values->frequency = geometry.frequency;
    x = geometry.x;
    d = ((wide_t)geometry.d_high << 64) | geometry.d_low;
    s = geometry.s;

    t = one + s;
    t2 = mul_shift(t, t, 64);
    t3 = mul_shift(t2, t, 64);
    z = mul_shift(x, t3, 64);
    values->y = mul_shift(g, z, 48);
    values->u = one - values->y;
    values->al = s - mul_shift(eref, t, 64);

    /* The one division, on magnitudes, truncating toward zero */
    m_value = mul_shift(a < 0 ? -a : a, values->al < 0 ? -values->al : values->al,
                        64);
    if (values->u <= 0 || m_value >= values->u)
        magnitude = UINT64_MAX;
    else
        magnitude = ((uwide_t)m_value << 64) / (uwide_t)values->u;
    values->p1 = (a < 0) != (values->al < 0) ? -(wide_t)magnitude
                                              : (wide_t)magnitude;
    if (a == 0 || values->al == 0)
        values->p1 = (wide_t)magnitude;
    values->p3 = values->p1 + mul_shift(values->p1, values->al, 64);

    nr = mul_shift(cellref, t, 64) - cell0 + chirp * ((wide_t)1 << 31);
    r0 = mul_shift(cellref, one + sref, 64) - cell0;
    values->nr = nr;
    values->r0 = r0;

    v1 = mul_shift(w, values->u, 48);
    v2 = mul_shift(v1, d, 64);
    v3 = mul_shift(v2, one + sref, 64);
    values->q = v3 >> (2 * log2_nr);
    values->l = mul_shift(cellref, s - sref, 32 + log2_nr) +
                chirp * ((wide_t)1 << (63 - log2_nr));

    dd = d - mul_shift(d, eref, 64);
    values->dd = dd;
    values->f0 = wrap64(mul_shift(phase0, dd, 32));
    values->f1 = wrap64(mul_shift(phase1, dd, 32));
}

uint64_t lip_cs_phase_at(const struct lip_cs_recurrence *run, uint64_t n)
{
    uint64_t triangle = n % 2 ? n * ((n - 1) / 2) : (n / 2) * (n - 1);

    return run->phase + n * run->step + triangle * run->accel;
}

void lip_cs_bin_seeds(const struct lip_job *job, unsigned bin,
                      struct lip_cs_bin *seeds)
{
    struct lip_cs_values values;
    int log2_nr = job->log2_nr;
    uint64_t q, l;
    wide_t c1, c0, h3, c31, c30;

    lip_cs_bin_values(job, bin, &values);
    seeds->window_index = values.window_index;
    seeds->frequency = values.frequency;

    /* Phi1 */
    c1 = mul_shift(values.p1, -2 * values.nr, 32);
    c0 = mul_shift(values.p1, mul_shift(values.nr, values.nr, 32), 32);
    seeds->phi1.phase = wrap64(c0);
    seeds->phi1.step = wrap64(c1 + values.p1);
    seeds->phi1.accel = wrap64(2 * values.p1);

    /* Phi2, restarted at bin N_r/2 */
    q = wrap64(values.q);
    l = wrap64(values.l);
    seeds->phi2[0].phase = 0;
    seeds->phi2[0].step = q + l;
    seeds->phi2[0].accel = 2 * q;
    seeds->phi2[1].phase = (q << (2 * log2_nr - 2)) - (l << (log2_nr - 1));
    seeds->phi2[1].step = q - (q << log2_nr) + l;
    seeds->phi2[1].accel = 2 * q;

    /* Phi3 */
    h3 = -values.p3;
    c31 = mul_shift(h3, -2 * values.r0, 32);
    c30 = mul_shift(h3, mul_shift(values.r0, values.r0, 32), 32);
    seeds->phi3.phase = values.f0 + wrap64(c30);
    seeds->phi3.step = values.f1 + wrap64(c31 + h3);
    seeds->phi3.accel = wrap64(2 * h3);
}

/* Model state of the CS passes */

static void phasor_f64(uint64_t phase, double result[2])
{
    double angle = TWO_PI * ldexp((double)(phase >> 11), -53);

    result[0] = cos(angle);
    result[1] = sin(angle);
}

static void multiply_f64(double *x, const double w[2])
{
    double a = x[0], b = x[1];

    x[0] = a * w[0] - b * w[1];
    x[1] = a * w[1] + b * w[0];
}

uint64_t lip_cs_aux_address(const struct lip_job *job, unsigned bin,
                            unsigned cell)
{
    return job->aux_base +
           ((uint64_t)bin * lip_job_range_cells(job) + cell) * 8;
}

/* Pass T: both window tables into the spectrum store */
static int pass_tables(struct lip_model *model)
{
    const struct lip_job *job = &model->job;
    unsigned cells = lip_job_range_cells(job);
    unsigned pulses = lip_job_pulses(job);
    unsigned i;

    lip_memory_read_words(model->memory, job->rtable_base,
                          model->range_window, cells);
    lip_memory_read_words(model->memory, job->atable_base,
                          model->azimuth_window, pulses);
    for (i = 0; i < cells; i++)
        model->range_window_f64[i] = lip_fp_to_double(model->range_window[i]);
    for (i = 0; i < pulses; i++)
        model->azimuth_window_f64[i] =
            lip_fp_to_double(model->azimuth_window[i]);
    return 0;
}

/* Pass S1: azimuth FFT of the raw lines into the aux buffer */
static int pass_raw_azimuth(struct lip_model *model)
{
    const struct lip_job *job = &model->job;
    const struct lip_channel *channel = &model->channel;
    unsigned cells = lip_job_range_cells(job);
    unsigned pulses = lip_job_pulses(job);
    unsigned blocks = cells / LIP_DCE_BLOCK;
    uint32_t *raw = malloc((size_t)cells * pulses * sizeof *raw);
    uint32_t *line = malloc((size_t)2 * pulses * sizeof *line);
    uint32_t *aux = malloc((size_t)2 * cells * pulses * sizeof *aux);
    double *line_f64 = malloc((size_t)2 * pulses * sizeof *line_f64);
    unsigned p, r, k;

    memset(model->dce, 0, 2 * blocks * sizeof(int64_t));
    model->status.slot_bad_count = 0;

    /* Slot checks and the raw samples, pulse-major */
    for (p = 0; p < pulses; p++) {
        uint32_t slot = lip_model_check_slot(model, p);

        for (r = 0; r < cells; r++)
            raw[(size_t)p * cells + r] = lip_memory_read_word(
                model->memory, lip_cs_ring_address(channel, slot, r));
    }

    /* Lag-one correlation, exact in 64 bits whatever the order */
    for (p = 1; p < pulses; p++)
        lip_model_correlate(model, &raw[(size_t)(p - 1) * cells],
                            &raw[(size_t)p * cells]);

    /* Azimuth line of every range cell */
    for (r = 0; r < cells; r++) {
        for (p = 0; p < pulses; p++) {
            uint32_t word = raw[(size_t)p * cells + r];

            lip_raw_to_complex(word, &line[2 * p]);
            line_f64[2 * p] = (int16_t)(word & 0xFFFFu);
            line_f64[2 * p + 1] = (int16_t)(word >> 16);
        }
        lip_fft_bt(job->log2_np, 0, line, line);
        lip_fft_f64(job->log2_np, 0, line_f64, line_f64);
        for (k = 0; k < pulses; k++) {
            size_t at = (size_t)k * cells + r;

            aux[2 * at] = line[2 * k];
            aux[2 * at + 1] = line[2 * k + 1];
            model->aux_f64[2 * at] = line_f64[2 * k];
            model->aux_f64[2 * at + 1] = line_f64[2 * k + 1];
        }
    }
    lip_memory_write_words(model->memory, job->aux_base, aux,
                           (size_t)2 * cells * pulses);
    lip_model_write_dce(model);

    free(raw);
    free(line);
    free(aux);
    free(line_f64);
    return 0;
}

/* Pass S2: chirp scaling, range compression and residual phase per bin */
static int pass_scaling(struct lip_model *model)
{
    const struct lip_job *job = &model->job;
    unsigned cells = lip_job_range_cells(job);
    unsigned valid = lip_job_valid_cells(job);
    unsigned pulses = lip_job_pulses(job);
    uint32_t *line = malloc((size_t)2 * cells * sizeof *line);
    uint32_t *work = malloc((size_t)2 * valid * pulses * sizeof *work);
    double *line_f64 = malloc((size_t)2 * cells * sizeof *line_f64);
    unsigned bin, r, j, pair;

    for (bin = 0; bin < pulses; bin++) {
        struct lip_cs_bin seeds;
        uint64_t phase, step;
        uint32_t azimuth = 0;
        double azimuth_f64;

        lip_cs_bin_seeds(job, bin, &seeds);
        azimuth = model->azimuth_window[seeds.window_index];
        azimuth_f64 = model->azimuth_window_f64[seeds.window_index];
        lip_memory_read_words(model->memory, lip_cs_aux_address(job, bin, 0),
                              line, (size_t)2 * cells);
        memcpy(line_f64, &model->aux_f64[(size_t)2 * bin * cells],
               (size_t)2 * cells * sizeof *line_f64);

        /* Phi1 over range cells */
        phase = seeds.phi1.phase;
        step = seeds.phi1.step;
        for (r = 0; r < cells; r++) {
            uint32_t p[2];
            double ideal[2];

            lip_sincos((uint32_t)(phase >> 32), p);
            lip_cmul(&line[2 * r], p, &line[2 * r]);
            phasor_f64(phase, ideal);
            multiply_f64(&line_f64[2 * r], ideal);
            phase += step;
            step += seeds.phi1.accel;
        }

        lip_fft_bt(job->log2_nr, 0, line, line);
        lip_fft_f64(job->log2_nr, 0, line_f64, line_f64);

        /* Phi2 over FFT bins, restarted at N_r/2, times the range window */
        for (j = 0; j < cells; j++) {
            const struct lip_cs_recurrence *run =
                &seeds.phi2[j >= cells / 2];
            unsigned index = (j + cells / 2) & (cells - 1);
            uint32_t p[2], q[2];
            double ideal[2], weight = model->range_window_f64[index];

            if (j == 0 || j == cells / 2) {
                phase = run->phase;
                step = run->step;
            }
            lip_sincos((uint32_t)(phase >> 32), p);
            lip_cmul_real(p, model->range_window[index], q);
            lip_cmul(&line[2 * j], q, &line[2 * j]);
            phasor_f64(phase, ideal);
            ideal[0] *= weight;
            ideal[1] *= weight;
            multiply_f64(&line_f64[2 * j], ideal);
            phase += step;
            step += run->accel;
        }

        lip_fft_bt(job->log2_nr, 1, line, line);
        lip_fft_f64(job->log2_nr, 1, line_f64, line_f64);

        /* Phi3 over the valid cells, times the azimuth window */
        phase = seeds.phi3.phase;
        step = seeds.phi3.step;
        for (r = 0; r < valid; r++) {
            uint32_t p[2], q[2];
            double ideal[2];
            double *target = &model->work_f64[2 * ((size_t)r * pulses + bin)];

            lip_sincos((uint32_t)(phase >> 32), p);
            lip_cmul_real(p, azimuth, q);
            lip_cmul(&line[2 * r], q, &work[2 * ((size_t)r * pulses + bin)]);
            phasor_f64(phase, ideal);
            ideal[0] *= azimuth_f64;
            ideal[1] *= azimuth_f64;
            target[0] = line_f64[2 * r];
            target[1] = line_f64[2 * r + 1];
            multiply_f64(target, ideal);
            phase += step;
            step += seeds.phi3.accel;
        }
    }

    /* Work buffer in the corner-turn layout, one cell pair at a time */
    for (pair = 0; pair < valid / 2; pair++)
        lip_model_write_cell_pair(
            model, pair, &work[(size_t)4 * pair * pulses],
            &work[(size_t)2 * (2 * pair + 1) * pulses]);
    free(line);
    free(work);
    free(line_f64);
    return 0;
}

static lip_cs_pass_hook pass_hook;
static void *pass_hook_context;

void lip_cs_set_pass_hook(lip_cs_pass_hook hook, void *context)
{
    pass_hook = hook;
    pass_hook_context = context;
}

int lip_cs_run_pass(struct lip_model *model, enum lip_pass pass)
{
    if (pass_hook)
        pass_hook(model, pass, pass_hook_context);
    switch (pass) {
    case LIP_PASS_T:
        return pass_tables(model);
    case LIP_PASS_S1:
        return pass_raw_azimuth(model);
    case LIP_PASS_S2:
        return pass_scaling(model);
    default:
        fprintf(stderr, "lip_model: pass %d is not a CS pass\n", (int)pass);
        return -1;
    }
}
