/* Self-test of the reference model */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lip_fft.h"
#include "lip_fp.h"
#include "lip_ingest.h"
#include "lip_interp_table.h"
#include "lip_measure.h"
#include "lip_model.h"
#include "lip_phase.h"
#include "lip_rcmc.h"
#include "lip_scene.h"

#define M_PI_VALUE 3.14159265358979323846264338328

static int passed;
static int failed;

static void check_word(const char *name, uint32_t got, uint32_t expected)
{
    if (got == expected) {
        passed++;
        return;
    }
    failed++;
    printf("FAIL %s: got 0x%08X, expected 0x%08X\n", name, got, expected);
}

static void check_true(const char *name, int condition, double value)
{
    if (condition) {
        passed++;
        return;
    }
    failed++;
    printf("FAIL %s (%g)\n", name, value);
}

/* Small deterministic generator, independent of the host libc */
static uint64_t random_state = 0x9E3779B97F4A7C15ull;

static uint32_t random_word(void)
{
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return (uint32_t)(random_state >> 16);
}

static double random_unit(void)
{
    return (random_word() + 0.5) / 4294967296.0 * 2.0 - 1.0;
}

/* Hand-derived operator results */
static void test_fp_corners(void)
{
    static const struct {
        const char *name;
        char op;
        uint32_t a, b, expected;
    } cases[] = {
        {"1+1", '+', 0x3F800000, 0x3F800000, 0x40000000},
        {"1+2^-24 tie to even", '+', 0x3F800000, 0x33800000, 0x3F800000},
        {"odd+half ulp rounds up", '+', 0x3F800001, 0x33800000, 0x3F800002},
        {"above half ulp", '+', 0x3F800000, 0x33800001, 0x3F800001},
        {"1-2^-24 exact", '-', 0x3F800000, 0x33800000, 0x3F7FFFFF},
        {"1-2^-25 tie to even", '-', 0x3F800000, 0x33000000, 0x3F800000},
        {"1-2^-25-2^-48", '-', 0x3F800000, 0x33000001, 0x3F7FFFFF},
        {"far operand sticky", '+', 0x3F800001, 0xA0000000, 0x3F800001},
        {"far operand below one", '+', 0x3F800000, 0xA0000000, 0x3F800000},
        {"x-x is +0", '+', 0x3F800000, 0xBF800000, 0x00000000},
        {"-x+x is +0", '+', 0xC1200000, 0x41200000, 0x00000000},
        {"-0+-0", '+', 0x80000000, 0x80000000, 0x80000000},
        {"-0++0", '+', 0x80000000, 0x00000000, 0x00000000},
        {"+0-+0", '-', 0x00000000, 0x00000000, 0x00000000},
        {"-0-+0", '-', 0x80000000, 0x00000000, 0x80000000},
        {"subnormal in is zero", '+', 0x00000001, 0x80000000, 0x00000000},
        {"-subnormal plus -0", '+', 0x80000001, 0x80000000, 0x80000000},
        {"subnormal plus one", '+', 0x007FFFFF, 0x3F800000, 0x3F800000},
        {"sum below 2^-126 flushed", '-', 0x00800001, 0x00800000, 0x00000000},
        {"negative sum flushed", '-', 0x00800000, 0x00800001, 0x80000000},
        {"sum reaching 2^-126", '+', 0x00800000, 0x00000000, 0x00800000},
        {"add overflow", '+', 0x7F7FFFFF, 0x7F7FFFFF, 0x7F800000},
        {"add half ulp to max is a tie", '+', 0x7F7FFFFF, 0x73000000, 0x7F800000},
        {"add below half ulp to max", '+', 0x7F7FFFFF, 0x72FFFFFF, 0x7F7FFFFF},
        {"add rounds to overflow", '+', 0x7F7FFFFF, 0x73800000, 0x7F800000},
        {"inf-inf", '-', 0x7F800000, 0x7F800000, 0x7FC00000},
        {"-inf+inf", '+', 0xFF800000, 0x7F800000, 0x7FC00000},
        {"inf+inf", '+', 0x7F800000, 0x7F800000, 0x7F800000},
        {"inf+1", '+', 0x7F800000, 0x3F800000, 0x7F800000},
        {"1-inf", '-', 0x3F800000, 0x7F800000, 0xFF800000},
        {"nan payload", '+', 0x7F800001, 0x3F800000, 0x7FC00000},
        {"negative nan", '+', 0x3F800000, 0xFFFFFFFF, 0x7FC00000},
        {"1.5*(1+2^-23) tie", '*', 0x3F800001, 0x3FC00000, 0x3FC00002},
        {"(1+2^-23)^2", '*', 0x3F800001, 0x3F800001, 0x3F800002},
        {"2*3", '*', 0x40000000, 0x40400000, 0x40C00000},
        {"-2*3", '*', 0xC0000000, 0x40400000, 0xC0C00000},
        {"product flushed", '*', 0x00800000, 0x3F000000, 0x00000000},
        {"negative product flushed", '*', 0x80800000, 0x3F000000, 0x80000000},
        {"exact below 2^-126 flushed", '*', 0x3F7FFFFF, 0x00800000,
         0x00000000},
        {"rounds up to 2^-126", '*', 0x3F7FFFFE, 0x00800001, 0x00800000},
        {"negative rounds up to 2^-126", '*', 0xBF7FFFFE, 0x00800001,
         0x80800000},
        {"subnormal times big", '*', 0x00400000, 0x7F000000, 0x00000000},
        {"-subnormal times 1", '*', 0x80400000, 0x3F800000, 0x80000000},
        {"mul overflow", '*', 0x7F000000, 0x40000000, 0x7F800000},
        {"mul rounds to overflow", '*', 0x7F7FFFFF, 0x3F800001, 0x7F800000},
        {"0*inf", '*', 0x00000000, 0x7F800000, 0x7FC00000},
        {"subnormal*inf", '*', 0x00000010, 0xFF800000, 0x7FC00000},
        {"-2*inf", '*', 0xC0000000, 0x7F800000, 0xFF800000},
        {"-0*5", '*', 0x80000000, 0x40A00000, 0x80000000},
        {"-0*-5", '*', 0x80000000, 0xC0A00000, 0x00000000},
        {"nan*0", '*', 0x7FC00000, 0x00000000, 0x7FC00000},
    };
    size_t c;

    for (c = 0; c < sizeof cases / sizeof cases[0]; c++) {
        uint32_t got;

        if (cases[c].op == '+')
            got = lip_fp_add(cases[c].a, cases[c].b);
        else if (cases[c].op == '-')
            got = lip_fp_sub(cases[c].a, cases[c].b);
        else
            got = lip_fp_mul(cases[c].a, cases[c].b);
        check_word(cases[c].name, got, cases[c].expected);
    }

    /* Exact word operations */
    check_word("scale 1 by 2^-14", lip_fp_scale_pow2(0x3F800000, 14),
               0x38800000);
    check_word("scale 2^-126 by 2^-1", lip_fp_scale_pow2(0x00800000, 1), 0);
    check_word("scale -2^-126 by 2^-1", lip_fp_scale_pow2(0x80800000, 1),
               0x80000000);
    check_word("scale nan", lip_fp_scale_pow2(0x7FC00001, 3), 0x7FC00001);
    check_word("scale -inf", lip_fp_scale_pow2(0xFF800000, 3), 0xFF800000);
    check_word("scale -0", lip_fp_scale_pow2(0x80000000, 3), 0x80000000);
    check_word("scale subnormal", lip_fp_scale_pow2(0x00000003, 1), 0);
    {
        uint32_t x[2] = {0x3F800000, 0x40000000};
        uint32_t w[2] = {0x40400000, 0x40800000};
        uint32_t y[2];
        uint32_t zero_one[2] = {0x3F800000, 0x80000000};

        lip_cmul(x, w, y);
        check_word("(1+2j)(3+4j) re", y[0], 0xC0A00000);
        check_word("(1+2j)(3+4j) im", y[1], 0x41200000);
        lip_cmul_real(x, 0xBF000000, y);
        check_word("-0.5(1+2j) re", y[0], 0xBF000000);
        check_word("-0.5(1+2j) im", y[1], 0xBF800000);
        lip_mul_minus_j(zero_one, y);
        check_word("-j(1-0j) re", y[0], 0x80000000);
        check_word("-j(1-0j) im", y[1], 0xBF800000);
        lip_mul_plus_j(zero_one, y);
        check_word("+j(1-0j) re", y[0], 0x00000000);
        check_word("+j(1-0j) im", y[1], 0x3F800000);
        lip_conj(zero_one, y);
        check_word("conj(1-0j) im", y[1], 0x00000000);
        lip_raw_to_complex(0x80007FFFu, y);
        check_word("raw I 32767", y[0], 0x46FFFE00);
        check_word("raw Q -32768", y[1], 0xC7000000);
        lip_raw_to_complex(0x0000FFFFu, y);
        check_word("raw I -1", y[0], 0xBF800000);
        check_word("raw Q 0", y[1], 0x00000000);
    }
}

static int host_normal(float value)
{
    return isfinite(value) && (value == 0.0f || fabsf(value) >= 1.17549435e-38f);
}

static float word_to_float(uint32_t word)
{
    float value;

    memcpy(&value, &word, sizeof value);
    return value;
}

static uint32_t float_to_word(float value)
{
    uint32_t word;

    memcpy(&word, &value, sizeof word);
    return word;
}

/* Random operands against host binary32 where the host result is normal */
static void test_fp_random(void)
{
    int mismatches = 0;
    int compared = 0;
    int t;

    for (t = 0; t < 2000000; t++) {
        uint32_t a = random_word();
        uint32_t b = random_word();
        volatile float fa, fb, sum, product;

        /* Bias exponents together so that cancellation is exercised */
        if (t & 1)
            b = (b & 0x80FFFFFFu) | ((a & 0x7F000000u) ^ ((t >> 1) & 0x01000000u));
        fa = word_to_float(a);
        fb = word_to_float(b);
        if (!host_normal(fa) || !host_normal(fb) || fa == 0.0f || fb == 0.0f)
            continue;
        sum = fa + fb;
        product = fa * fb;
        if (host_normal(sum) && sum != 0.0f) {
            compared++;
            mismatches += lip_fp_add(a, b) != float_to_word(sum);
        }
        if (host_normal(product) && product != 0.0f) {
            compared++;
            mismatches += lip_fp_mul(a, b) != float_to_word(product);
        }
    }
    check_true("random add and mul against host binary32",
               mismatches == 0 && compared > 1000000, mismatches);
}

/* Plain DFT in long double as the independent reference */
static void dft(int log2n, int inverse, const double *in, double *out)
{
    unsigned n = 1u << log2n;
    unsigned k, t;

    for (k = 0; k < n; k++) {
        long double re = 0.0L, im = 0.0L;

        for (t = 0; t < n; t++) {
            long double angle = 6.283185307179586476925286766559L *
                                (long double)((k * t) % n) / n;
            long double c = cosl(angle);
            long double s = inverse ? sinl(angle) : -sinl(angle);

            re += in[2 * t] * c - in[2 * t + 1] * s;
            im += in[2 * t] * s + in[2 * t + 1] * c;
        }
        if (inverse) {
            re /= n;
            im /= n;
        }
        out[2 * k] = (double)re;
        out[2 * k + 1] = (double)im;
    }
}

static double relative_error(const double *x, const double *ref, unsigned n)
{
    double error = 0.0, power = 0.0;
    unsigned i;

    for (i = 0; i < 2 * n; i++) {
        error += (x[i] - ref[i]) * (x[i] - ref[i]);
        power += ref[i] * ref[i];
    }
    return sqrt(error / power);
}

static double sqnr_words(const uint32_t *x, const double *ref, unsigned n)
{
    double error = 0.0, power = 0.0;
    unsigned i;

    for (i = 0; i < 2 * n; i++) {
        double d = lip_fp_to_double(x[i]) - ref[i];

        error += d * d;
        power += ref[i] * ref[i];
    }
    return 10.0 * log10(power / error);
}

static void test_fft(void)
{
    int log2n;
    char name[96];

    /* float64 path against the DFT at every radix layout */
    for (log2n = 8; log2n <= 9; log2n++) {
        unsigned n = 1u << log2n;
        double *in = malloc(2 * n * sizeof *in);
        double *fast = malloc(2 * n * sizeof *fast);
        double *slow = malloc(2 * n * sizeof *slow);
        int inverse;
        unsigned i;

        for (i = 0; i < 2 * n; i++)
            in[i] = random_unit();
        for (inverse = 0; inverse <= 1; inverse++) {
            double error;

            lip_fft_f64(log2n, inverse, in, fast);
            dft(log2n, inverse, in, slow);
            error = relative_error(fast, slow, n);
            snprintf(name, sizeof name, "fft_f64 %u %s against DFT", n,
                     inverse ? "inverse" : "forward");
            check_true(name, error < 1e-13, error);
        }
        free(in);
        free(fast);
        free(slow);
    }

    /* Bit-true path against float64 and round trip */
    for (log2n = 8; log2n <= 14; log2n++) {
        unsigned n = 1u << log2n;
        uint32_t *words = malloc(2 * n * sizeof *words);
        uint32_t *spectrum = malloc(2 * n * sizeof *spectrum);
        uint32_t *back = malloc(2 * n * sizeof *back);
        double *in = malloc(2 * n * sizeof *in);
        double *ref = malloc(2 * n * sizeof *ref);
        double sqnr;
        unsigned i;

        for (i = 0; i < 2 * n; i++) {
            words[i] = lip_fp_from_double(random_unit());
            in[i] = lip_fp_to_double(words[i]);
        }
        lip_fft_bt(log2n, 0, words, spectrum);
        lip_fft_f64(log2n, 0, in, ref);
        sqnr = sqnr_words(spectrum, ref, n);
        snprintf(name, sizeof name, "fft_bt %u forward SQNR", n);
        check_true(name, sqnr >= 120.0, sqnr);

        lip_fft_bt(log2n, 1, spectrum, back);
        sqnr = sqnr_words(back, in, n);
        snprintf(name, sizeof name, "fft_bt %u round trip SQNR", n);
        check_true(name, sqnr >= 120.0, sqnr);

        free(words);
        free(spectrum);
        free(back);
        free(in);
        free(ref);
    }
}

/* Response of a flat band of 80 percent, its centre given in cycles per sample */
static void band_response(double offset, unsigned length, double centre,
                          double out[2])
{
    unsigned bins = (unsigned)(0.8 * length);
    double magnitude = fabs(offset) < 1e-12
                           ? 1.0
                           : sin(M_PI_VALUE * bins * offset / length) /
                                 (bins * sin(M_PI_VALUE * offset / length));
    double phase = 2.0 * M_PI_VALUE * centre * offset;

    out[0] = magnitude * cos(phase);
    out[1] = magnitude * sin(phase);
}

/*
 * A point response off the grid, with an azimuth spectrum centred close to
 * the fold. The ideal response has PSLR -13.26 dB.
 */
static void test_measures(void)
{
    enum { CELLS = 128, SAMPLES = 256 };
    const double centre_cell = 60.3, centre_sample = 141.7;
    double *image = malloc((size_t)2 * CELLS * SAMPLES * sizeof *image);
    struct lip_point_measure measure;
    unsigned r, j;
    int result;

    for (r = 0; r < CELLS; r++) {
        double range[2];

        band_response(r - centre_cell, CELLS, 0.0, range);
        for (j = 0; j < SAMPLES; j++) {
            double azimuth[2];

            band_response(j - centre_sample, SAMPLES, 0.47, azimuth);
            image[2 * ((size_t)r * SAMPLES + j)] =
                range[0] * azimuth[0] - range[1] * azimuth[1];
            image[2 * ((size_t)r * SAMPLES + j) + 1] =
                range[0] * azimuth[1] + range[1] * azimuth[0];
        }
    }

    result = lip_measure_point(image, CELLS, SAMPLES, 58, 139, 5, &measure);
    check_true("point measure runs", result == 0, result);
    check_true("peak cell", measure.cell == 60, measure.cell);
    check_true("peak sample", measure.sample == 142, measure.sample);
    check_true("range position", fabs(measure.range.position - centre_cell) < 0.01,
               measure.range.position);
    check_true("azimuth position",
               fabs(measure.azimuth.position - centre_sample) < 0.01,
               measure.azimuth.position);
    check_true("range PSLR of a sinc", fabs(measure.range.pslr_db + 13.26) < 0.1,
               measure.range.pslr_db);
    check_true("azimuth PSLR of a sinc",
               fabs(measure.azimuth.pslr_db + 13.26) < 0.1,
               measure.azimuth.pslr_db);
    check_true("range ISLR of a sinc", measure.range.islr_db > -11.0 &&
                                           measure.range.islr_db < -9.0,
               measure.range.islr_db);
    check_true("SQNR of an image against itself",
               isinf(lip_sqnr(image, image, (size_t)CELLS * SAMPLES)), 0.0);
    free(image);
}

/*
 * A random scene through the passes that need no phase path. The memory image
 * is compared against a copy with one word changed, and the bit-true work
 * buffer against the float64 path.
 */
static void test_chain(void)
{
    struct lip_sparse_memory *sparse = lip_sparse_memory_new();
    struct lip_sparse_memory *copy_sparse = lip_sparse_memory_new();
    struct lip_memory memory = lip_sparse_memory_port(sparse);
    struct lip_memory copy = lip_sparse_memory_port(copy_sparse);
    struct lip_channel channel;
    struct lip_job job;
    struct lip_model model;
    struct lip_mismatch mismatch;
    struct lip_region regions[2];
    uint32_t *raw, *replica;
    double *work;
    unsigned cells = 1024, pulses = 256, valid, i;
    uint64_t found;
    uint64_t changed;
    int result = 0;

    memset(&job, 0, sizeof job);
    memset(&channel, 0, sizeof channel);
    job.replica = 1;
    job.looks_range = 1;
    job.looks_azimuth = 1;
    job.log2_nr = 10;
    job.log2_np = 8;
    job.chirp_length = 128;
    job.aperture = 64;
    job.azimuth_start = 200;
    job.p0 = 5000;
    job.work_base = 0x10000000ull;
    job.out_base = 0x20000000ull;
    job.out_stride = 2048;
    job.rtable_base = 0x30000000ull;
    job.atable_base = 0x30010000ull;
    job.dce_base = 0x30020000ull;
    channel.log2_nr = 10;
    channel.log2_slots = 9;
    channel.ring_base = 0x40000000ull;
    channel.status_base = 0x50000000ull;
    check_true("job accepted", lip_job_check(&job, &channel, 0, 4000) == 0, 0);
    check_true("released P0 rejected",
               lip_job_check(&job, &channel, 0, 5001) == LIP_RSN_RELEASED, 0);
    job.aperture = 128;
    check_true("aperture of N_p/2 rejected",
               lip_job_check(&job, &channel, 0, 4000) == LIP_RSN_BAD_APERTURE, 0);
    job.aperture = 64;

    raw = malloc((size_t)cells * pulses * sizeof *raw);
    replica = malloc(2 * job.chirp_length * sizeof *replica);
    lip_scene_random(7, 3000.0, (size_t)cells * pulses, raw);
    lip_scene_random(8, 0.5, job.chirp_length, replica);
    for (i = 0; i < job.chirp_length; i++) {
        uint32_t word = replica[i];

        replica[i] = 0;
        lip_memory_write_word(&memory, job.rtable_base + 8 * i,
                              lip_fp_from_int((int16_t)(word & 0xFFFF)));
        lip_memory_write_word(&memory, job.rtable_base + 8 * i + 4,
                              lip_fp_from_int((int16_t)(word >> 16)));
    }
    lip_scene_write_ring(&channel, job.p0, pulses, raw, &memory);

    /* One slot left with a stale count, as after an overflow drop */
    lip_memory_write_word(&memory, channel.status_base + ((5000 + 17) & 511) * 8,
                          5000 + 17 - 512);
    for (i = 0; i < pulses; i++)
        lip_memory_write_word(&memory, job.atable_base + 4 * i, LIP_FP_ONE);

    result |= lip_model_init(&model, &job, &channel, &memory);
    result |= lip_model_run_pass(&model, LIP_PASS_R);
    result |= lip_model_run_pass(&model, LIP_PASS_A);
    result |= lip_model_run_pass(&model, LIP_PASS_W);
    result |= lip_model_run_pass(&model, LIP_PASS_B);
    check_true("passes R, A, W and B run", result == 0, result);
    check_true("stale slot counted", model.status.slot_bad_count == 1,
               model.status.slot_bad_count);

    valid = lip_job_valid_cells(&job);
    work = malloc((size_t)2 * valid * pulses * sizeof *work);
    lip_model_read_work(&model, &memory, work);
    check_true("pass B bit-true against float64",
               lip_sqnr(work, lip_model_work_f64(&model),
                        (size_t)valid * pulses) > 110.0,
               lip_sqnr(work, lip_model_work_f64(&model),
                        (size_t)valid * pulses));

    /* Copy the pass B image, change one word, and find it again */
    check_true("pass B regions",
               lip_model_pass_regions(&model, LIP_PASS_B, regions, 2) == 1, 0);
    lip_memory_copy(&copy, &memory, regions[0].address, regions[0].bytes);
    found = lip_model_compare_pass(&model, LIP_PASS_B, &copy, &mismatch);
    check_true("identical pass B image", found == 0, (double)found);
    changed = lip_job_work_address(&job, 301, 77) + 4;
    lip_memory_write_word(&copy, changed,
                          lip_memory_read_word(&memory, changed) ^ 1u);
    found = lip_model_compare_pass(&model, LIP_PASS_B, &copy, &mismatch);
    check_true("one changed word found", found == 1, (double)found);
    check_true("changed word address", mismatch.address == changed,
               (double)mismatch.address);
    check_true("work address of cell 301 pulse 77",
               lip_job_work_address(&job, 301, 77) ==
                   job.work_base + (150 * 64 + 19) * 64 + (2 * 1 + 1) * 8,
               0);

    lip_model_free(&model);
    lip_sparse_memory_free(sparse);
    lip_sparse_memory_free(copy_sparse);
    free(raw);
    free(replica);
    free(work);
}

/* Hand-derived sincos and geometry engine values */
static void test_phase(void)
{
    struct lip_job job;
    struct lip_bin_geometry bin;
    uint32_t pair[2];
    unsigned offset, phase;
    int saturated = 0;

    lip_sincos(0x00000000u, pair);
    check_word("sincos 0 cos", pair[0], 0x3F800000);
    check_word("sincos 0 sin", pair[1], 0x00000000);
    lip_sincos(0x40000000u, pair);
    check_word("sincos quarter cos", pair[0], 0x00000000);
    check_word("sincos quarter sin", pair[1], 0x3F800000);
    lip_sincos(0x80000000u, pair);
    check_word("sincos half cos", pair[0], 0xBF800000);
    check_word("sincos half sin", pair[1], 0x00000000);
    lip_sincos(0xC0000000u, pair);
    check_word("sincos three quarters cos", pair[0], 0x00000000);
    check_word("sincos three quarters sin", pair[1], 0xBF800000);
    lip_sincos(0x20000000u, pair);
    check_word("sincos eighth cos", pair[0], 0x3F3504F3);
    check_word("sincos eighth sin", pair[1], 0x3F3504F3);
    lip_sincos(0xE0000000u, pair);
    check_word("sincos seven eighths sin", pair[1], 0xBF3504F3);

    /* N_p = 1024, centroid 0.25 PRF, ambiguity 1 */
    memset(&job, 0, sizeof job);
    job.log2_np = 10;
    job.geo[LIP_GEO_DC_FRAC] = 0x40000000u;
    job.geo[LIP_GEO_DC_AMBIG] = 1;
    job.geo[LIP_GEO_BETA] = 0x01000000u;
    job.geo[LIP_GEO_PHASE0] = 0x89ABCDEFu;
    job.geo[LIP_GEO_PHASE0 + 1] = 0x01234567u;
    lip_phase_bin(&job, 800, &bin);
    check_word("bin 800 window index", bin.window_index, 32);
    check_word("bin 800 frequency", (uint32_t)bin.frequency, 800);
    lip_phase_bin(&job, 100, &bin);
    check_word("bin 100 window index", bin.window_index, 356);
    check_word("bin 100 frequency", (uint32_t)bin.frequency, 1124);

    /* Bin with n = 0 has x = 0, so D is exactly one */
    job.geo[LIP_GEO_DC_AMBIG] = 0;
    job.geo[LIP_GEO_DC_FRAC] = 0;
    lip_phase_bin(&job, 0, &bin);
    check_word("n = 0 D high bit", bin.d_high, 1);
    check_word("n = 0 D low word", (uint32_t)bin.d_low, 0);
    check_word("n = 0 S", (uint32_t)bin.s, 0);
    check_word("n = 0 F0 low", (uint32_t)bin.f0, 0);
    check_word("n = 0 F0 high", (uint32_t)(bin.f0 >> 32), 0x89ABCDEFu);

    /* beta = 1/4 and nu = -1/2 at bin 128: x = 1/64, D = sqrt(63)/8 */
    job.geo[LIP_GEO_BETA] = 0x40000000u;
    job.log2_np = 8;
    lip_phase_bin(&job, 128, &bin);
    check_word("bin 128 frequency", (uint32_t)bin.frequency, (uint32_t)-128);
    check_word("x of 1/64", (uint32_t)(bin.x >> 32), 0x04000000u);
    check_word("D of sqrt(63)/8", (uint32_t)(bin.d_low >> 32), 0xFDFDFBF5u);

    /* Shift saturation above 64 cells only */
    memset(&bin, 0, sizeof bin);
    bin.h0_high = 63;
    bin.h1 = 1ull << 63;
    lip_phase_shift(&bin, 2, &offset, &phase, &saturated);
    check_word("shift of exactly 64", offset, 64);
    check_word("no saturation at 64", (uint32_t)saturated, 0);
    lip_phase_shift(&bin, 3, &offset, &phase, &saturated);
    check_word("shift above 64 clipped", offset, 64);
    check_word("shift above 64 phase", phase, 0);
    check_word("saturation above 64", (uint32_t)saturated, 1);
    bin.h0_high = 5;
    bin.h0_low = 0xFC00000000000000ull;
    bin.h1 = 0;
    lip_phase_shift(&bin, 0, &offset, &phase, &saturated);
    check_word("shift offset", offset, 5);
    check_word("shift phase", phase, 63);
}

/* RCMC shifts as one 128-bit cell position with 64 fraction bits */
typedef unsigned __int128 shift_value;

static void set_shift(struct lip_bin_geometry *bin, double start, double slope)
{
    shift_value start_fixed = (shift_value)ldexp(start, 40) << 24;

    memset(bin, 0, sizeof *bin);
    bin->h0_high = (uint64_t)(start_fixed >> 64);
    bin->h0_low = (uint64_t)start_fixed;
    bin->h1 = (uint64_t)ldexp(slope, 64);
}

static shift_value cell_shift(const struct lip_bin_geometry *bin, unsigned r)
{
    return (((shift_value)bin->h0_high << 64) | bin->h0_low) +
           (shift_value)r * bin->h1;
}

static void random_line(unsigned cells, double scale, uint32_t *words,
                        double *values)
{
    unsigned i;

    for (i = 0; i < 2 * cells; i++) {
        double value = scale * random_unit();

        /* Keep every sample a normal number, so no product is subnormal */
        if (fabs(value) < 1e-3 * scale)
            value = value < 0 ? -scale : scale;
        words[i] = lip_fp_from_double(value);
        values[i] = lip_fp_to_double(words[i]);
    }
}

/* Table values given in the specification */
static void test_interp_table(void)
{
    static const double phase32[4] = {-0.0396198146, 0.0872614905,
                                      -0.189146519, 0.641504824};
    int t;

    for (t = 0; t < LIP_INTERP_TAPS; t++)
        check_word("phase 0 is a copy", lip_interp_coef[0][t],
                   t == 3 ? LIP_FP_ONE : 0);
    for (t = 0; t < LIP_INTERP_TAPS / 2; t++) {
        double value = lip_fp_to_double(lip_interp_coef[32][t]);

        check_word("phase 32 symmetric", lip_interp_coef[32][t],
                   lip_interp_coef[32][7 - t]);
        check_true("phase 32 tap value", fabs(value - phase32[t]) < 1e-9,
                   value);
    }
}

/*
 * A whole-cell shift at phase 0 copies the line, and cells whose source lies
 * past the end read +0.
 */
static void test_rcmc_delay(void)
{
    enum { CELLS = 250 };
    static const unsigned delays[] = {0, 1, 5, 63, 64};
    uint32_t input[2 * CELLS], output[2 * CELLS];
    double input_f64[2 * CELLS], output_f64[2 * CELLS];
    struct lip_bin_geometry bin;
    char name[96];
    size_t d;

    random_line(CELLS, 500.0, input, input_f64);
    for (d = 0; d < sizeof delays / sizeof delays[0]; d++) {
        unsigned delay = delays[d], r;
        int mismatches = 0, saturated;

        set_shift(&bin, delay, 0.0);
        saturated = lip_rcmc_line(&bin, CELLS, input, output, input_f64,
                                  output_f64);
        for (r = 0; r < CELLS; r++) {
            int inside = r + delay < CELLS;
            unsigned part;

            for (part = 0; part < 2; part++) {
                uint32_t want = inside ? input[2 * (r + delay) + part] : 0;
                double want_f64 = inside ? input_f64[2 * (r + delay) + part]
                                         : 0.0;

                mismatches += output[2 * r + part] != want;
                mismatches += output_f64[2 * r + part] != want_f64;
            }
        }
        snprintf(name, sizeof name, "RCMC delay of %u cells copies the line",
                 delay);
        check_true(name, mismatches == 0, mismatches);
        snprintf(name, sizeof name, "RCMC delay of %u cells not saturated",
                 delay);
        check_true(name, saturated == 0, saturated);
    }
}

/*
 * A constant line keeps its value wherever all eight taps fall on the line.
 * Near either end the taps off the line drop out, which we predict from the
 * table alone.
 */
static void test_rcmc_constant(void)
{
    enum { CELLS = 250 };
    static const double starts[] = {2.75, 0.5};
    static const double level[2] = {0.75, -1.25};
    uint32_t input[2 * CELLS], output[2 * CELLS];
    double input_f64[2 * CELLS], output_f64[2 * CELLS];
    struct lip_bin_geometry bin;
    char name[96];
    size_t s;
    unsigned r, t, part;

    for (r = 0; r < CELLS; r++)
        for (part = 0; part < 2; part++) {
            input[2 * r + part] = lip_fp_from_double(level[part]);
            input_f64[2 * r + part] = level[part];
        }

    for (s = 0; s < sizeof starts / sizeof starts[0]; s++) {
        unsigned offset = (unsigned)starts[s];
        unsigned phase = (unsigned)((starts[s] - offset) * 64);
        double worst_inside = 0.0, worst_edge = 0.0, smallest_loss = 1.0;
        unsigned got_offset, got_phase;
        int saturated = 0;

        set_shift(&bin, starts[s], 0.0);
        lip_phase_shift(&bin, 0, &got_offset, &got_phase, &saturated);
        snprintf(name, sizeof name, "shift %.2f offset and phase", starts[s]);
        check_true(name, got_offset == offset && got_phase == phase,
                   got_offset * 100.0 + got_phase);
        lip_rcmc_line(&bin, CELLS, input, output, input_f64, output_f64);

        for (r = 0; r < CELLS; r++) {
            long first = (long)r + (long)offset - 3;
            long double gain = 0.0L;
            int edge = first < 0 || first + 7 >= CELLS;

            for (t = 0; t < LIP_INTERP_TAPS; t++)
                if (first + (long)t >= 0 && first + (long)t < CELLS)
                    gain += lip_fp_to_double(lip_interp_coef[phase][t]);
            if (edge && fabsl(1.0L - gain) < smallest_loss)
                smallest_loss = (double)fabsl(1.0L - gain);
            for (part = 0; part < 2; part++) {
                double want = (double)(gain * level[part]);
                double error =
                    fabs(lip_fp_to_double(output[2 * r + part]) - want) /
                    fabs(level[part]);
                double error_f64 =
                    fabs(output_f64[2 * r + part] - want) / fabs(level[part]);

                if (edge) {
                    worst_edge = fmax(worst_edge, fmax(error, error_f64));
                } else {
                    double flat = fabs(output_f64[2 * r + part] - level[part]) /
                                  fabs(level[part]);

                    worst_inside = fmax(worst_inside, fmax(error, flat));
                }
            }
        }
        snprintf(name, sizeof name, "shift %.2f constant inside the line",
                 starts[s]);
        check_true(name, worst_inside < 1e-6, worst_inside);
        snprintf(name, sizeof name, "shift %.2f partial windows at the ends",
                 starts[s]);
        check_true(name, worst_edge < 1e-6, worst_edge);
        snprintf(name, sizeof name, "shift %.2f ends lose taps", starts[s]);
        check_true(name, smallest_loss > 1e-3, smallest_loss);
    }
}

/*
 * Random lines and shifts against host binary32 arithmetic, which agrees
 * with the bit-true operators while no value is subnormal. Half the lines
 * start below 12 cells, and the other half climb past 64 cells.
 */
static void test_rcmc_random(void)
{
    enum { CELLS = 300, LINES = 200 };
    uint32_t input[2 * CELLS], output[2 * CELLS];
    double input_f64[2 * CELLS], output_f64[2 * CELLS];
    struct lip_bin_geometry bin;
    shift_value limit = (shift_value)64 << 64;
    int mismatches = 0, mismatches_f64 = 0, flag_errors = 0;
    int saturated_lines = 0, clipped_cells = 0;
    unsigned line, r, t;

    for (line = 0; line < LINES; line++) {
        double start = (line & 1 ? 56.0 : 0.0) + 6.0 * (random_unit() + 1.0);
        double slope = ldexp((random_unit() + 1.0) / 2.0, -6);
        int expected = 0, saturated;

        random_line(CELLS, 100.0, input, input_f64);
        set_shift(&bin, start, slope);
        bin.h0_low ^= (uint64_t)random_word() << 8;
        saturated = lip_rcmc_line(&bin, CELLS, input, output, input_f64,
                                  output_f64);

        for (r = 0; r < CELLS; r++) {
            shift_value shift = cell_shift(&bin, r);
            unsigned offset = shift >= limit ? 64 : (unsigned)(shift >> 64);
            unsigned phase = shift >= limit ? 0 : (unsigned)(shift >> 58) & 63;
            long first = (long)r + (long)offset - 3;
            unsigned part;

            expected |= shift > limit;
            clipped_cells += shift > limit;
            for (part = 0; part < 2; part++) {
                volatile float product[LIP_INTERP_TAPS];
                volatile float left, right;
                double terms[LIP_INTERP_TAPS];

                for (t = 0; t < LIP_INTERP_TAPS; t++) {
                    long index = first + (long)t;
                    uint32_t sample = index >= 0 && index < CELLS
                                          ? input[2 * index + part]
                                          : 0;
                    float weight = word_to_float(lip_interp_coef[phase][t]);

                    product[t] = weight * word_to_float(sample);
                    terms[t] = (double)weight * lip_fp_to_double(sample);
                }
                left = (product[0] + product[1]) + (product[2] + product[3]);
                right = (product[4] + product[5]) + (product[6] + product[7]);
                mismatches +=
                    output[2 * r + part] != float_to_word(left + right);
                mismatches_f64 +=
                    output_f64[2 * r + part] !=
                    ((terms[0] + terms[1]) + (terms[2] + terms[3])) +
                        ((terms[4] + terms[5]) + (terms[6] + terms[7]));
            }
        }
        flag_errors += saturated != expected;
        saturated_lines += expected;
    }
    check_true("RCMC bit-true against host binary32", mismatches == 0,
               mismatches);
    check_true("RCMC float64 against the same sum", mismatches_f64 == 0,
               mismatches_f64);
    check_true("RCMC saturation flag per line", flag_errors == 0, flag_errors);
    check_true("random lines cover saturation",
               saturated_lines > 10 && saturated_lines < LINES - 10,
               saturated_lines);
    check_true("random lines cover clipped cells", clipped_cells > 100,
               clipped_cells);
}

/* Small random job through passes R to B, then pass C */
struct rcmc_run {
    struct lip_sparse_memory *sparse;
    struct lip_memory memory;
    struct lip_channel channel;
    struct lip_job job;
    struct lip_model model;

    /* Pass C with the azimuth filter alone, from the pass B work buffer */
    double *filter_only;
};

/*
 * The azimuth filter alone on the pass B result, so a test can tell what
 * RCMC did to pass C. Work doubles hold binary32 values, so the words come
 * back exactly.
 */
static void rcmc_run_filter_only(struct rcmc_run *run)
{
    unsigned cells = lip_job_valid_cells(&run->job);
    unsigned pulses = lip_job_pulses(&run->job);
    size_t samples = (size_t)cells * pulses;
    double *work = malloc(2 * samples * sizeof *work);
    uint32_t *column = malloc((size_t)2 * cells * sizeof *column);
    double *column_f64 = malloc((size_t)2 * cells * sizeof *column_f64);
    unsigned bin, r, part;
    int saturated = 0;

    run->filter_only = malloc(2 * samples * sizeof *run->filter_only);
    lip_model_read_work(&run->model, &run->memory, work);
    for (bin = 0; bin < pulses; bin++) {
        for (r = 0; r < cells; r++)
            for (part = 0; part < 2; part++) {
                double value = work[2 * ((size_t)r * pulses + bin) + part];

                column[2 * r + part] = lip_fp_from_double(value);
                column_f64[2 * r + part] = value;
            }
        lip_phase_filter_bin(&run->job, run->model.azimuth_window,
                             run->model.azimuth_window_f64, bin, cells, column,
                             column_f64, &saturated);
        for (r = 0; r < cells; r++)
            for (part = 0; part < 2; part++)
                run->filter_only[2 * ((size_t)r * pulses + bin) + part] =
                    lip_fp_to_double(column[2 * r + part]);
    }
    free(work);
    free(column);
    free(column_f64);
}

static int rcmc_run_start(struct rcmc_run *run, uint32_t beta, uint64_t cell0)
{
    unsigned cells = 256, pulses = 256, i;
    uint32_t *raw = malloc((size_t)cells * pulses * sizeof *raw);
    uint32_t replica[64];
    int result = 0;

    memset(run, 0, sizeof *run);
    run->sparse = lip_sparse_memory_new();
    run->memory = lip_sparse_memory_port(run->sparse);
    run->job.replica = 1;
    run->job.looks_range = 1;
    run->job.looks_azimuth = 1;
    run->job.log2_nr = 8;
    run->job.log2_np = 8;
    run->job.chirp_length = 32;
    run->job.aperture = 32;
    run->job.work_base = 0x10000000ull;
    run->job.out_base = 0x20000000ull;
    run->job.out_stride = 2048;
    run->job.rtable_base = 0x30000000ull;
    run->job.atable_base = 0x30010000ull;
    run->job.dce_base = 0x30020000ull;
    run->job.geo[LIP_GEO_BETA] = beta;
    run->job.geo[LIP_GEO_CELL0] = (uint32_t)cell0;
    run->job.geo[LIP_GEO_CELL0 + 1] = (uint32_t)(cell0 >> 32);
    run->channel.log2_nr = 8;
    run->channel.log2_slots = 8;
    run->channel.ring_base = 0x40000000ull;
    run->channel.status_base = 0x50000000ull;

    lip_scene_random(21, 3000.0, (size_t)cells * pulses, raw);
    lip_scene_random(22, 0.5, 32, replica);
    for (i = 0; i < 32; i++) {
        lip_memory_write_word(&run->memory, run->job.rtable_base + 8 * i,
                              lip_fp_from_int((int16_t)(replica[i] & 0xFFFF)));
        lip_memory_write_word(&run->memory, run->job.rtable_base + 8 * i + 4,
                              lip_fp_from_int((int16_t)(replica[i] >> 16)));
    }
    for (i = 0; i < pulses; i++)
        lip_memory_write_word(&run->memory, run->job.atable_base + 4 * i,
                              LIP_FP_ONE);
    lip_scene_write_ring(&run->channel, 0, pulses, raw, &run->memory);
    free(raw);

    result |= lip_model_init(&run->model, &run->job, &run->channel,
                             &run->memory);
    result |= lip_model_run_pass(&run->model, LIP_PASS_R);
    result |= lip_model_run_pass(&run->model, LIP_PASS_A);
    result |= lip_model_run_pass(&run->model, LIP_PASS_W);
    result |= lip_model_run_pass(&run->model, LIP_PASS_B);
    rcmc_run_filter_only(run);
    result |= lip_model_run_pass(&run->model, LIP_PASS_C);
    return result;
}

static void rcmc_run_free(struct rcmc_run *run)
{
    lip_model_free(&run->model);
    lip_sparse_memory_free(run->sparse);
    free(run->filter_only);
}

/* Pass C words that differ from the azimuth filter alone */
static size_t rcmc_run_changed(const struct rcmc_run *run)
{
    size_t samples = (size_t)lip_job_valid_cells(&run->job) *
                     lip_job_pulses(&run->job);
    double *work = malloc(2 * samples * sizeof *work);
    size_t i, changed = 0;

    lip_model_read_work(&run->model, &run->memory, work);
    for (i = 0; i < 2 * samples; i++)
        changed += lip_fp_from_double(work[i]) !=
                   lip_fp_from_double(run->filter_only[i]);
    free(work);
    return changed;
}

static double rcmc_run_sqnr(const struct rcmc_run *run)
{
    size_t samples = (size_t)lip_job_valid_cells(&run->job) *
                     lip_job_pulses(&run->job);
    double *work = malloc(2 * samples * sizeof *work);
    double sqnr;

    lip_model_read_work(&run->model, &run->memory, work);
    sqnr = lip_sqnr(work, lip_model_work_f64(&run->model), samples);
    free(work);
    return sqnr;
}

/*
 * Lines of a beta = 1/4 job whose last valid cell is shifted past 64 cells,
 * from 1/D - 1 in long double. A bin too close to the limit to decide is
 * counted in close.
 */
static unsigned saturated_bins(const struct lip_job *job, unsigned *close)
{
    unsigned pulses = lip_job_pulses(job), bin, count = 0;
    long double cell0 = ldexpl((long double)lip_geo_pair(job, LIP_GEO_CELL0),
                               -32);
    long double last = cell0 + lip_job_valid_cells(job) - 1;

    *close = 0;
    for (bin = 0; bin < pulses; bin++) {
        long n = bin < pulses / 2 ? (long)bin : (long)bin - (long)pulses;
        long double beta_nu = 0.25L * n / pulses;
        long double shift =
            last * (1.0L / sqrtl(1.0L - beta_nu * beta_nu) - 1.0L);

        count += shift > 64.0L;
        *close += fabsl(shift - 64.0L) < 1e-3L;
    }
    return count;
}

static void test_rcmc_pass(void)
{
    struct rcmc_run run;
    unsigned expected, close;
    size_t changed;
    double sqnr;
    int result;

    /* No migration: RCMC is a plain copy ahead of the filter */
    result = rcmc_run_start(&run, 0, 0);
    check_true("zero-shift job runs", result == 0, result);
    changed = rcmc_run_changed(&run);
    check_true("zero-shift RCMC leaves pass C to the filter", changed == 0,
               (double)changed);
    check_true("zero-shift SHIFT_SAT clear",
               run.model.status.shift_saturated == 0 &&
                   run.model.status.shift_saturated_lines == 0,
               run.model.status.shift_saturated);
    rcmc_run_free(&run);

    /* beta = 1/4 and R_0 = 10,000 cells push the outer bins past 64 cells */
    result = rcmc_run_start(&run, 0x40000000u, 10000ull << 32);
    check_true("migrating job runs", result == 0, result);
    expected = saturated_bins(&run.job, &close);
    check_true("saturation bins clear of the limit", close == 0, close);
    printf("pass C: %u of %u lines saturated\n", expected,
           lip_job_pulses(&run.job));
    check_true("saturated lines counted",
               run.model.status.shift_saturated_lines == expected &&
                   expected > 0,
               run.model.status.shift_saturated_lines);
    check_true("SHIFT_SAT set", run.model.status.shift_saturated == 1,
               run.model.status.shift_saturated);
    changed = rcmc_run_changed(&run);
    check_true("RCMC changes a migrating pass C", changed > 0,
               (double)changed);
    sqnr = rcmc_run_sqnr(&run);
    check_true("pass C with RCMC bit-true against float64", sqnr > 110.0, sqnr);
    rcmc_run_free(&run);
}

/* Hand-worked packet sequence on a ring of 8 slots of 256 cells */
static void test_ingest(void)
{
    struct lip_sparse_memory *sparse = lip_sparse_memory_new();
    struct lip_memory memory = lip_sparse_memory_port(sparse);
    struct lip_channel channel;
    struct lip_ingest ingest;
    uint32_t samples[300];
    unsigned i;

    memset(&channel, 0, sizeof channel);
    channel.log2_nr = 8;
    channel.log2_slots = 3;
    channel.ring_base = 0x1000;
    channel.status_base = 0x100000;
    lip_ingest_init(&ingest, &channel);
    ingest.release_point = 8;
    for (i = 0; i < 300; i++)
        samples[i] = 0x00030000u | (i & 0xFFFFu);

#define STATUS_COUNT(slot) \
    lip_memory_read_word(&memory, channel.status_base + 8 * (slot))
#define STATUS_FLAGS(slot) \
    lip_memory_read_word(&memory, channel.status_base + 8 * (slot) + 4)
#define CELL(slot, cell) \
    lip_memory_read_word(&memory, channel.ring_base + ((slot) * 256 + (cell)) * 4)

    /* First count sets E, then one in order */
    lip_ingest_packet(&ingest, 10, samples, 256, &memory);
    lip_ingest_packet(&ingest, 11, samples, 256, &memory);
    check_word("slot 3 count", STATUS_COUNT(3), 11);
    check_word("slot 3 cell 255", CELL(3, 255), 0x000300FFu);

    /* Gap of two, then a duplicate two behind */
    lip_ingest_packet(&ingest, 14, samples, 256, &memory);
    check_word("gap fill count", STATUS_COUNT(4), 12);
    check_word("gap fill flags", STATUS_FLAGS(5), LIP_SLOT_ZERO_FILLED);
    check_word("gap fill cell", CELL(5, 7), 0);
    check_word("after gap count", STATUS_COUNT(6), 14);
    lip_ingest_packet(&ingest, 12, samples, 256, &memory);
    check_word("duplicate not written", STATUS_COUNT(4), 12);
    check_word("gap events", ingest.stats.gap_events, 1);
    check_word("gap pulses", ingest.stats.gap_pulses, 2);
    check_word("gap first", ingest.stats.gap_first, 12);
    check_word("duplicates", ingest.stats.duplicates, 1);

    /* Short pulse, then long */
    lip_ingest_packet(&ingest, 15, samples, 100, &memory);
    check_word("short flags", STATUS_FLAGS(7), LIP_SLOT_PADDED);
    check_word("short padding", CELL(7, 100), 0);
    check_word("short last sample", CELL(7, 99), 0x00030063u);
    ingest.release_point = 12;
    lip_ingest_packet(&ingest, 16, samples, 300, &memory);
    check_word("long flags", STATUS_FLAGS(0), LIP_SLOT_TRUNCATED);

    /* Count 20 is 8 past RP, so it would overwrite count 12 */
    lip_ingest_packet(&ingest, 17, samples, 256, &memory);
    lip_ingest_packet(&ingest, 18, samples, 256, &memory);
    lip_ingest_packet(&ingest, 19, samples, 256, &memory);
    lip_ingest_packet(&ingest, 20, samples, 256, &memory);
    check_word("overflow keeps old count", STATUS_COUNT(4), 12);
    check_word("overflows", ingest.stats.overflows, 1);

    /* Far ahead and far behind both resynchronize */
    ingest.release_point = 1000;
    lip_ingest_packet(&ingest, 1000, samples, 256, &memory);
    lip_ingest_packet(&ingest, 900, samples, 256, &memory);
    check_word("resyncs", ingest.stats.resyncs, 2);
    check_word("resync written", STATUS_COUNT(900 & 7), 900);
    check_word("last count", ingest.stats.last_count, 900);
    /* Ten received pulses reach the ring, the long one with 256 samples */
    check_word("pulses written", (uint32_t)ingest.stats.pulses, 10);
    check_word("samples received", (uint32_t)ingest.stats.samples,
               8 * 256 + 100 + 256);
    check_word("sum of Q", (uint32_t)ingest.stats.sum_q,
               3 * (8 * 256 + 100 + 256));
#undef STATUS_COUNT
#undef STATUS_FLAGS
#undef CELL
    lip_sparse_memory_free(sparse);
}

/* Inputs and float64 outputs for check_model.py to compare with NumPy */
static int dump_fft(const char *directory)
{
    int log2n, inverse;

    for (log2n = LIP_FFT_LOG2_MIN; log2n <= LIP_FFT_LOG2_MAX; log2n++)
        for (inverse = 0; inverse <= 1; inverse++) {
            unsigned n = 1u << log2n;
            double *data = malloc(4 * n * sizeof *data);
            char path[1024];
            FILE *file;
            unsigned i;

            for (i = 0; i < 2 * n; i++)
                data[i] = random_unit();
            lip_fft_f64(log2n, inverse, data, data + 2 * n);
            snprintf(path, sizeof path, "%s/fft_%d_%d.bin", directory, log2n,
                     inverse);
            file = fopen(path, "wb");
            if (!file || fwrite(data, sizeof *data, 4 * n, file) != 4 * n)
                return 1;
            fclose(file);
            free(data);
            printf("%d %d %s\n", log2n, inverse, path);
        }
    return 0;
}

/* Phases and sincos words for check_model.py, three words a line */
static int dump_sincos(const char *directory)
{
    char path[1024];
    FILE *file;
    uint32_t record[3];
    unsigned i;

    snprintf(path, sizeof path, "%s/sincos.bin", directory);
    file = fopen(path, "wb");
    if (!file)
        return 1;
    for (i = 0; i < 50000; i++) {
        record[0] = i < 8192 ? (i << 19) + (i & 7) - 4 : random_word();
        lip_sincos(record[0], &record[1]);
        if (fwrite(record, sizeof record, 1, file) != 1)
            return 1;
    }
    fclose(file);
    printf("%s\n", path);
    return 0;
}

int main(int argc, char **argv)
{
    if (argc > 2 && strcmp(argv[1], "--dump-fft") == 0)
        return dump_fft(argv[2]);
    if (argc > 2 && strcmp(argv[1], "--dump-sincos") == 0)
        return dump_sincos(argv[2]);
    test_fp_corners();
    test_fp_random();
    test_fft();
    test_measures();
    test_chain();
    test_ingest();
    test_phase();
    test_interp_table();
    test_rcmc_delay();
    test_rcmc_constant();
    test_rcmc_random();
    test_rcmc_pass();
    printf("model: %d passed, %d failed\n", passed, failed);
    return failed != 0;
}
