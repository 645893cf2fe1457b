/* FFT engine and frequency acquisition arithmetic */
#include <math.h>
#include <stdlib.h>
#include "gb_model_rx.h"

static int64_t round_k(int64_t x, int k)
{
    return (x + ((int64_t)1 << (k - 1))) >> k;
}

static int32_t sat16(int64_t x)
{
    if (x > 32767)
        return 32767;
    if (x < -32768)
        return -32768;
    return (int32_t)x;
}

static int tables_ready;
static int64_t tab_cc[33], tab_cs[33], tab_fs[64], tab_fd[64];

static void fft_tables(void)
{
    const double pi = 3.14159265358979323846;
    int a, b;
    if (tables_ready)
        return;
    for (a = 0; a <= 32; a++) {
        tab_cc[a] = (int64_t)floor(65536.0 * cos(pi * a / 128.0) + 0.5);
        tab_cs[a] = (int64_t)floor(65536.0 * sin(pi * a / 128.0) + 0.5);
    }
    for (b = 0; b < 64; b++) {
        tab_fs[b] = (int64_t)floor(65536.0 * sin(pi * b / 8192.0) + 0.5);
        tab_fd[b] = (int64_t)floor(65536.0 * (1.0 - cos(pi * b / 8192.0)) + 0.5);
    }
    tables_ready = 1;
}

void gb_fft_twiddle(int t, int32_t *wr, int32_t *wi)
{
    int q = (t >> 12) & 1;
    int u = t & 4095;
    int v, swap, a, b;
    int64_t c, s, cu, su;

    fft_tables();
    if (u < 2048) {
        v = u;
        swap = 0;
    } else {
        v = 4096 - u;
        swap = 1;
    }
    a = v >> 6;
    b = v & 63;
    c = round_k(tab_cc[a] * (65536 - tab_fd[b]) - tab_cs[a] * tab_fs[b], 16);
    s = round_k(tab_cs[a] * (65536 - tab_fd[b]) + tab_cc[a] * tab_fs[b], 16);
    if (swap) {
        cu = s;
        su = c;
    } else {
        cu = c;
        su = s;
    }
    if (q == 0) {
        *wr = (int32_t)cu;
        *wi = (int32_t)-su;
    } else {
        *wr = (int32_t)-su;
        *wi = (int32_t)-cu;
    }
}

static int bitrev(int x, int bits)
{
    int r = 0, k;
    for (k = 0; k < bits; k++)
        r |= ((x >> k) & 1) << (bits - 1 - k);
    return r;
}

static int needs_scale(const int32_t *re, const int32_t *im, int n)
{
    int k;
    for (k = 0; k < n; k++)
        if (re[k] < -8192 || re[k] > 8191 || im[k] < -8192 || im[k] > 8191)
            return 1;
    return 0;
}

/* Natural order in and out. Returns the exponent, and the stages' scaling
   bits and saturation count through the pointers when given. */
int gb_fft_model(const int32_t *in_re, const int32_t *in_im, int32_t *out_re, int32_t *out_im,
                 int log2n, int scale_fixed, int sched, int *scaled_mask, int *sat_count)
{
    int n, s, h, i, k, sc, e = 0, mask = 0, sats = 0;
    int32_t *re, *im;

    if (log2n < 7)
        log2n = 7;
    if (log2n > 14)
        log2n = 14;
    n = 1 << log2n;
    re = (int32_t *)malloc(sizeof(int32_t) * (size_t)n);
    im = (int32_t *)malloc(sizeof(int32_t) * (size_t)n);
    for (k = 0; k < n; k++) {
        re[bitrev(k, log2n)] = in_re[k];
        im[bitrev(k, log2n)] = in_im[k];
    }

    for (s = 0; s < log2n; s++) {
        h = 1 << s;
        if (scale_fixed)
            sc = (sched >> s) & 1;
        else
            sc = needs_scale(re, im, n);
        if (sc) {
            e++;
            mask |= 1 << s;
        }
        for (i = 0; i < n; i++) {
            int32_t wr, wi;
            int64_t ar, ai, br, bi, pr, pim, x0, x1, y0, y1;
            if (i & h)
                continue;
            gb_fft_twiddle((i & (h - 1)) << (13 - s), &wr, &wi);
            ar = re[i];
            ai = im[i];
            br = re[i + h];
            bi = im[i + h];
            pr = br * wr - bi * wi;
            pim = br * wi + bi * wr;
            x0 = round_k(ar * 65536 + pr, 16 + sc);
            y0 = round_k(ai * 65536 + pim, 16 + sc);
            x1 = round_k(ar * 65536 - pr, 16 + sc);
            y1 = round_k(ai * 65536 - pim, 16 + sc);
            sats += (x0 != sat16(x0)) + (y0 != sat16(y0)) + (x1 != sat16(x1)) + (y1 != sat16(y1));
            re[i] = sat16(x0);
            im[i] = sat16(y0);
            re[i + h] = sat16(x1);
            im[i + h] = sat16(y1);
        }
    }

    for (k = 0; k < n; k++) {
        out_re[k] = re[k];
        out_im[k] = im[k];
    }
    free(re);
    free(im);
    if (scaled_mask)
        *scaled_mask = mask;
    if (sat_count)
        *sat_count = sats;
    return e;
}

/* bound on the complex error of every bin, LSBs of X/2^e */
double gb_fft_bound(int log2n, int scaled_mask)
{
    double e = 0.0;
    int s, r, u;
    for (s = 0; s < log2n; s++) {
        u = 0;
        for (r = s + 1; r < log2n; r++)
            u += !((scaled_mask >> r) & 1);
        e += ldexp(1.0, u);
    }
    return 1.5 * e;
}

/* frequency acquisition: squaring of one 5.12 Msps sample */
static int32_t clamp14(int64_t x)
{
    if (x > 16383)
        return 16383;
    if (x < -16384)
        return -16384;
    return (int32_t)x;
}

void gb_fqa_square(int32_t i, int32_t q, int32_t *re, int32_t *im)
{
    *re = clamp14(round_k((int64_t)i * i - (int64_t)q * q, 16));
    *im = clamp14(round_k(2 * (int64_t)i * q, 16));
}

/* peak search, interpolation and update from the 16,384 bins */
void gb_fqa_update(const int32_t *bin_re, const int32_t *bin_im, int weight, int bound,
                   int peak_log2, gb_fqa_result_t *res)
{
    const int n = 16384;
    uint32_t p0, pl, pr, pn;
    int k, k0 = 0, side = 0, j = 0, m;
    int64_t f, mag;
    uint32_t best = 0;
    uint64_t sum = 0;

    for (k = 0; k < n; k++) {
        uint32_t p = (uint32_t)((int64_t)bin_re[k] * bin_re[k] + (int64_t)bin_im[k] * bin_im[k]);
        sum += p;
        if (k == 0 || p > best) {
            best = p;
            k0 = k;
        }
    }
#define GB_POW(x) ((uint32_t)((int64_t)bin_re[(x)] * bin_re[(x)] + (int64_t)bin_im[(x)] * bin_im[(x)]))
    p0 = GB_POW(k0);
    pl = GB_POW((k0 + n - 1) % n);
    pr = GB_POW((k0 + 1) % n);
#undef GB_POW
    if (pr > pl) {
        side = 1;
        pn = pr;
    } else if (pl > pr) {
        side = -1;
        pn = pl;
    } else {
        pn = 0;
    }
    if (side != 0) {
        for (m = 1; m <= 32; m++) {
            uint64_t lhs = (uint64_t)((2 * m - 1) * (2 * m - 1)) * p0;
            uint64_t rhs = (uint64_t)((129 - 2 * m) * (129 - 2 * m)) * pn;
            if (lhs <= rhs)
                j++;
        }
    }
    f = 64 * (int64_t)(k0 < 8192 ? k0 : k0 - n) + side * j;
    mag = f < 0 ? -f : f;
    res->peak = k0;
    res->side = side;
    res->j = j;
    res->offset = (int32_t)f;
    res->delta = (int32_t)(((int64_t)weight * f + 1) >> 1);
    res->estimate = (int32_t)(f * 128);
    res->p0 = p0;
    res->sum = sum;

    /* peak against the mean bin power, exact in 64 bits */
    res->accepted = ((uint64_t)p0 << 14) >= (sum << (peak_log2 & 7));
    res->in_bound = res->accepted && mag < 4 * (int64_t)bound;
}
