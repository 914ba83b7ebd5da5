/* Equalizer reference: FFE and small sub-block feedback filter */

#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NUM_TAPS 16
#define HISTORY 64
#define GUARD_LEN 16
#define PILOT_LEN 128
#define OUT_MAX 8191
#define OUT_MIN (-8192)

enum { KIND_S1 = 0, KIND_PHS = 1, KIND_S2 = 2, KIND_DATA = 3 };

static int samples[HISTORY];
static long pushed;
static int sent[NUM_TAPS]; /* sent[i] is S[n-1-i] */
static int s1_reg[25];
static int s2_reg[25];
static int errors;

/* Fibonacci generator: r[0] is the output, r[0] takes r[a-1] ^ r[L-1] */
static void gen_load(int *r, int len, uint32_t seed)
{
    for (int i = 0; i < len; i++)
        r[i] = (seed >> (len - 1 - i)) & 1;
}

static int gen_next(int *r, int len, int tap)
{
    int out = r[0];
    int feedback = r[tap - 1] ^ r[len - 1];
    for (int i = len - 1; i > 0; i--)
        r[i] = r[i - 1];
    r[0] = feedback;
    return out;
}

static int64_t floor_div(int64_t num, int64_t den)
{
    int64_t q = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0)))
        q--;
    return q;
}

static int saturate(int64_t v)
{
    if (v > OUT_MAX)
        return OUT_MAX;
    if (v < OUT_MIN)
        return OUT_MIN;
    return (int)v;
}

void eq_ref_reset(void)
{
    memset(samples, 0, sizeof samples);
    memset(sent, 0, sizeof sent);
    pushed = 0;
    errors = 0;
    gen_load(s1_reg, 25, 0x0AC2B4B);
    gen_load(s2_reg, 25, 0x1D3C2A5);
}

void eq_ref_push(int sample)
{
    samples[pushed % HISTORY] = sample;
    pushed++;
}

static int sample_at(long k)
{
    if (k < 0)
        return 0;
    if (k >= pushed || k < pushed - HISTORY) {
        errors++;
        return 0;
    }
    return samples[k % HISTORY];
}

int eq_ref_errors(void)
{
    return errors;
}

/* Output for the next slot in order; slot numbers count from the last reset */
int eq_ref_output(int slot, const int *ffe, int delay, const int *fb, int valid, int kind,
                  int sym, int small_index, int pilot_amp, int hdr_amp)
{
    int64_t acc = 0;
    for (int i = 0; i < NUM_TAPS; i++)
        acc += (int64_t)ffe[i] * sample_at((long)slot + delay - i);
    int z = saturate(floor_div(acc + 32, 64));

    if (!valid) {
        memmove(&sent[1], &sent[0], (NUM_TAPS - 1) * sizeof sent[0]);
        sent[0] = 0;
        return z;
    }
    if (kind == KIND_DATA)
        return z;

    if (sym == 0)
        memset(sent, 0, sizeof sent);

    int64_t isi = 0;
    for (int i = 0; i < NUM_TAPS; i++)
        isi += (int64_t)fb[i] * sent[i];
    int h = saturate((int64_t)z - floor_div(isi + 128, 256));

    int s = 0;
    if (sym >= GUARD_LEN && sym < GUARD_LEN + PILOT_LEN) {
        int bit = 0;
        if (kind == KIND_S1) {
            if (sym == GUARD_LEN)
                gen_load(s1_reg, 25, 0x0AC2B4B);
            bit = gen_next(s1_reg, 25, 22);
            s = bit ? -pilot_amp : pilot_amp;
        } else if (kind == KIND_S2) {
            if (sym == GUARD_LEN && small_index == 0)
                gen_load(s2_reg, 25, 0x1D3C2A5);
            bit = gen_next(s2_reg, 25, 3);
            s = bit ? -pilot_amp : pilot_amp;
        } else {
            s = (h >= 0) ? hdr_amp : -hdr_amp;
        }
    }
    memmove(&sent[1], &sent[0], (NUM_TAPS - 1) * sizeof sent[0]);
    sent[0] = s;
    return h;
}

/* Compare the S1 generator with the 128 bits the specification lists */
int eq_ref_selftest(void)
{
    static const uint32_t expected[4] = {0x223ACE19u, 0xF65F6B22u, 0x52191861u, 0x68EDB517u};
    int r[25];
    gen_load(r, 25, 0x0AC2B4B);
    for (int w = 0; w < 4; w++) {
        uint32_t word = 0;
        for (int b = 0; b < 32; b++)
            word = (word << 1) | (uint32_t)gen_next(r, 25, 22);
        if (word != expected[w])
            return 0;
    }
    return 1;
}

#ifdef __cplusplus
}
#endif
