/* Level-1 detection reference */

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

static int scr[11];

static void scr_load(void)
{
    for (int i = 0; i < 11; i++)
        scr[i] = (0x5A5 >> (10 - i)) & 1;
}

/* Fibonacci generator 1 + x^9 + x^11: r[0] is the output, r[0] takes r[8] ^ r[10] */
static int scr_next(void)
{
    int out = scr[0];
    int feedback = scr[8] ^ scr[10];
    for (int i = 10; i > 0; i--)
        scr[i] = scr[i - 1];
    scr[0] = feedback;
    return out;
}

static int64_t floor_div(int64_t num, int64_t den)
{
    int64_t q = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0)))
        q--;
    return q;
}

/* Two's-complement wrap of v to the given number of bits */
static int wrap(int64_t v, int bits)
{
    int64_t span = (int64_t)1 << bits;
    int64_t r = ((v % span) + span) % span;
    if (r >= span / 2)
        r -= span;
    return (int)r;
}

void msd1_ref_reset(void)
{
    scr_load();
}

/* Level-2 coordinate of one data symbol; restart marks the first data symbol of a block */
int msd1_ref_symbol(int z, int restart)
{
    if (restart)
        scr_load();
    int bit = scr_next();
    int zd = bit ? wrap(-(int64_t)z, 14) : z;
    return wrap(floor_div((int64_t)zd + 2, 4), 10);
}

/* Gray pair (g1, g0) of one coordinate, g1 in bit 1 */
static int gray_pair(int q)
{
    /* r = q - 4 symbols reduced into [-4, 4), in units of 1/32 symbol */
    int64_t r = (int64_t)q - 4 * 32;
    r = ((r + 4 * 32) % (8 * 32) + 8 * 32) % (8 * 32) - 4 * 32;
    int i = (int)floor_div(r + 4 * 32, 2 * 32);
    int i1 = (i >> 1) & 1;
    int i0 = i & 1;
    return (i1 << 1) | (i1 ^ i0);
}

/* Hard bits c0 to c3 of a point in bits 0 to 3 */
int msd1_ref_bits(int q_first, int q_second)
{
    int p0 = gray_pair(q_first);
    int p1 = gray_pair(q_second);
    int c0 = (p0 >> 1) & 1;
    int c1 = p0 & 1;
    int c2 = (p1 >> 1) & 1;
    int c3 = p1 & 1;
    return c0 | (c1 << 1) | (c2 << 2) | (c3 << 3);
}

#ifdef __cplusplus
}
#endif
