/* Chirp scaling seeds and phases written from the arithmetic specification,
   for the phgen testbench. Values are exact signed integers of 256 bits. */
#include <stdint.h>
#include <string.h>
#include <math.h>

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;

typedef struct {
    uint64_t w[4];
} big_t;

static big_t big_u(u128 v)
{
    big_t r = {{(uint64_t)v, (uint64_t)(v >> 64), 0, 0}};
    return r;
}

static big_t big_s(int64_t v)
{
    uint64_t fill = v < 0 ? ~0ull : 0;
    big_t r = {{(uint64_t)v, fill, fill, fill}};
    return r;
}

static big_t big_add(big_t a, big_t b)
{
    big_t r;
    unsigned carry = 0;
    for (int i = 0; i < 4; i++) {
        u128 s = (u128)a.w[i] + b.w[i] + carry;
        r.w[i] = (uint64_t)s;
        carry = (unsigned)(s >> 64);
    }
    return r;
}

static big_t big_neg(big_t a)
{
    for (int i = 0; i < 4; i++)
        a.w[i] = ~a.w[i];
    return big_add(a, big_u(1));
}

static big_t big_sub(big_t a, big_t b) { return big_add(a, big_neg(b)); }

static int big_negative(big_t a) { return (int)(a.w[3] >> 63); }

static big_t big_mul(big_t a, big_t b)
{
    uint64_t r[4] = {0, 0, 0, 0};
    for (int i = 0; i < 4; i++) {
        uint64_t carry = 0;
        for (int j = 0; i + j < 4; j++) {
            u128 p = (u128)a.w[i] * b.w[j] + r[i + j] + carry;
            r[i + j] = (uint64_t)p;
            carry = (uint64_t)(p >> 64);
        }
    }
    big_t out;
    memcpy(out.w, r, sizeof r);
    return out;
}

/* Arithmetic shift right, which is floor division by 2^s */
static big_t big_sar(big_t a, int s)
{
    uint64_t fill = big_negative(a) ? ~0ull : 0;
    while (s >= 64) {
        a.w[0] = a.w[1];
        a.w[1] = a.w[2];
        a.w[2] = a.w[3];
        a.w[3] = fill;
        s -= 64;
    }
    if (s > 0) {
        for (int i = 0; i < 3; i++)
            a.w[i] = (a.w[i] >> s) | (a.w[i + 1] << (64 - s));
        a.w[3] = (uint64_t)((int64_t)a.w[3] >> s);
    }
    return a;
}

static big_t big_shl(big_t a, int s)
{
    while (s >= 64) {
        a.w[3] = a.w[2];
        a.w[2] = a.w[1];
        a.w[1] = a.w[0];
        a.w[0] = 0;
        s -= 64;
    }
    if (s > 0) {
        for (int i = 3; i > 0; i--)
            a.w[i] = (a.w[i] << s) | (a.w[i - 1] >> (64 - s));
        a.w[0] <<= s;
    }
    return a;
}

static u128 big_low128(big_t a) { return ((u128)a.w[1] << 64) | a.w[0]; }

/* Values of one bin per slot, held for the phase queries */
typedef struct {
    uint32_t idx;
    uint64_t c0, c1, p1;
    uint64_t q, l;
    uint64_t f0c, f1c, h3;
    int log2_nr;
    int saturated;
} bin_state_t;

static bin_state_t bin_states[4];

static uint64_t root_floor(u128 radicand)
{
    uint64_t root = (uint64_t)sqrtl((long double)radicand);
    while ((u128)root * root > radicand)
        root--;
    while ((u128)(root + 1) * (root + 1) <= radicand)
        root++;
    return root;
}

static uint64_t word64(const uint32_t *geo, int low) { return ((uint64_t)geo[low + 1] << 32) | geo[low]; }

void ref_cs_bin(uint32_t slot, uint32_t bin, uint32_t log2_np, uint32_t log2_nr, uint32_t chirp_len,
                const uint32_t *geo)
{
    /* Bin frequency and window entry */
    int64_t np = 1ll << log2_np;
    int64_t dc = (int32_t)geo[3];
    int64_t k_low = ((dc + (1ll << (32 - log2_np)) - 1) >> (32 - log2_np)) - np / 2;
    int64_t idx = (((int64_t)bin - k_low) % np + np) % np;
    int64_t n = (int64_t)(int8_t)(geo[4] & 0xFF) * np + k_low + idx;
    uint64_t n_abs = (uint64_t)(n < 0 ? -n : n);

    /* x, D, E, S */
    uint64_t b = (uint64_t)(((u128)geo[2] * n_abs) << (32 - log2_np));
    uint64_t x = (uint64_t)(((u128)b * b) >> 64);
    u128 d = x == 0 ? (u128)1 << 64 : root_floor(((u128)(0 - x)) << 64);
    uint64_t e = (uint64_t)(((u128)x << 64) / (((u128)1 << 64) + d));
    u128 s_full = ((u128)e << 64) / d;
    uint64_t s = s_full >> 64 ? ~0ull : (uint64_t)s_full;

    /* Words */
    big_t A = big_s((int64_t)word64(geo, 0));
    big_t PH0 = big_u(word64(geo, 5));
    big_t PH1 = big_u(word64(geo, 7));
    big_t C0 = big_u(word64(geo, 9));
    big_t EREF = big_u(word64(geo, 11));
    big_t SREF = big_u(word64(geo, 13));
    big_t CR = big_u(word64(geo, 15));
    big_t G = big_s((int64_t)word64(geo, 17));
    big_t W = big_s((int64_t)word64(geo, 19));
    big_t ONE = big_shl(big_u(1), 64);
    big_t X = big_u(x), D = big_u(d), S = big_u(s);
    int lr = (int)log2_nr;

    big_t T = big_add(ONE, S);
    big_t T2 = big_sar(big_mul(T, T), 64);
    big_t T3 = big_sar(big_mul(T2, T), 64);
    big_t Z = big_sar(big_mul(X, T3), 64);
    big_t Y = big_sar(big_mul(G, Z), 48);
    big_t U = big_sub(ONE, Y);
    big_t AL = big_sub(S, big_sar(big_mul(EREF, T), 64));

    big_t A_abs = big_negative(A) ? big_neg(A) : A;
    big_t AL_abs = big_negative(AL) ? big_neg(AL) : AL;
    u128 m = big_low128(big_sar(big_mul(A_abs, AL_abs), 64));
    u128 u = big_low128(U);
    uint64_t quotient;
    int saturated = m >= u;
    if (saturated) {
        quotient = ~0ull;
    } else {
        u128 rem = m;
        quotient = 0;
        for (int i = 0; i < 64; i++) {
            rem <<= 1;
            quotient <<= 1;
            if (rem >= u) {
                rem -= u;
                quotient |= 1;
            }
        }
    }
    big_t P1 = big_u(quotient);
    if (big_negative(A) != big_negative(AL))
        P1 = big_neg(P1);
    big_t P3 = big_add(P1, big_sar(big_mul(P1, AL), 64));

    big_t NC_HALF = big_shl(big_u(chirp_len), 31);
    big_t NR = big_add(big_sub(big_sar(big_mul(CR, T), 64), C0), NC_HALF);
    big_t R0 = big_sub(big_sar(big_mul(CR, big_add(ONE, SREF)), 64), C0);

    big_t V1 = big_sar(big_mul(W, U), 48);
    big_t V2 = big_sar(big_mul(V1, D), 64);
    big_t V3 = big_sar(big_mul(V2, big_add(ONE, SREF)), 64);
    big_t q = big_sar(V3, 2 * lr);
    big_t l = big_add(big_sar(big_mul(CR, big_sub(S, SREF)), 32 + lr),
                      big_shl(big_u(chirp_len), 63 - lr));

    big_t MINUS2 = big_s(-2);
    big_t c1 = big_sar(big_mul(P1, big_mul(MINUS2, NR)), 32);
    big_t c0 = big_sar(big_mul(P1, big_sar(big_mul(NR, NR), 32)), 32);

    big_t DD = big_sub(D, big_sar(big_mul(D, EREF), 64));
    big_t F0 = big_sar(big_mul(PH0, DD), 32);
    big_t F1 = big_sar(big_mul(PH1, DD), 32);
    big_t h3 = big_neg(P3);
    big_t c31 = big_sar(big_mul(h3, big_mul(MINUS2, R0)), 32);
    big_t c30 = big_sar(big_mul(h3, big_sar(big_mul(R0, R0), 32)), 32);

    bin_state_t bin_state;
    bin_state.idx = (uint32_t)idx;
    bin_state.c0 = c0.w[0];
    bin_state.c1 = c1.w[0];
    bin_state.p1 = P1.w[0];
    bin_state.q = q.w[0];
    bin_state.l = l.w[0];
    bin_state.f0c = F0.w[0] + c30.w[0];
    bin_state.f1c = F1.w[0] + c31.w[0];
    bin_state.h3 = h3.w[0];
    bin_state.log2_nr = lr;
    bin_state.saturated = saturated;
    bin_states[slot & 3] = bin_state;
}

uint32_t ref_cs_win_idx(uint32_t slot) { return bin_states[slot & 3].idx; }

uint32_t ref_cs_saturated(uint32_t slot) { return bin_states[slot & 3].saturated; }

/* Closed forms of the three recurrences, modulo 2^64 */
uint64_t ref_cs_phase(uint32_t slot, uint32_t kind, uint32_t index)
{
    const bin_state_t bin_state = bin_states[slot & 3];
    uint64_t i = index;
    if (kind == 1)
        return bin_state.c0 + bin_state.c1 * i + bin_state.p1 * i * i;
    if (kind == 2) {
        int64_t nr = 1ll << bin_state.log2_nr;
        int64_t j = (int64_t)index < nr / 2 ? (int64_t)index : (int64_t)index - nr;
        uint64_t ju = (uint64_t)j;
        return bin_state.q * ju * ju + bin_state.l * ju;
    }
    return bin_state.f0c + bin_state.f1c * i + bin_state.h3 * i * i;
}

#ifdef __cplusplus
}
#endif
