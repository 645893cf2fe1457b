/* Decoder test stimulus and an independent step-by-step decoder */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif
int tb_vit_make(int chan, int bits, int ebn0_centi_db, int seed, int invert, int lead);
int tb_vit_sym(int chan, int index);
int tb_vit_src(int chan, int index);
int tb_vit_decode(int chan);
int tb_vit_exp(int chan, int index);
int tb_vit_lock(int chan);
int tb_vit_slips(int chan);
#ifdef __cplusplus
}
#endif

#define MAX_BITS 20000
#define MAX_SYMS (2 * MAX_BITS + 8)

typedef struct {
    int bits;
    int syms;
    uint8_t src[MAX_BITS];
    uint8_t sym[MAX_SYMS];
    uint8_t dec[MAX_BITS + 64];
    int decoded;
    int lock;
    int slips;
    uint64_t rng;
} stream_t;

static stream_t streams[2];

static uint32_t next_random(stream_t *s)
{
    s->rng ^= s->rng << 13;
    s->rng ^= s->rng >> 7;
    s->rng ^= s->rng << 17;
    return (uint32_t)(s->rng >> 16);
}

static double uniform(stream_t *s)
{
    return ((double)next_random(s) + 1.0) / 4294967297.0;
}

static double gauss(stream_t *s)
{
    double u = uniform(s);
    double v = uniform(s);
    return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

static int parity(unsigned v)
{
    v ^= v >> 4;
    v ^= v >> 2;
    v ^= v >> 1;
    return (int)(v & 1u);
}

static int quantize(double y)
{
    int q = (int)floor(3.5 * (y + 1.0) + 0.5);
    if (q < 0) q = 0;
    if (q > 7) q = 7;
    return q;
}

int tb_vit_make(int chan, int bits, int ebn0_centi_db, int seed, int invert, int lead)
{
    stream_t *s = &streams[chan & 1];
    unsigned u = 0;
    double ebn0 = ebn0_centi_db / 100.0;
    double sigma = sqrt(1.0 / (2.0 * pow(10.0, (ebn0 - 3.0103) / 10.0)));
    int noisy = ebn0_centi_db < 9900;
    int k, j;

    if (bits > MAX_BITS) bits = MAX_BITS;
    memset(s, 0, sizeof(*s));
    s->rng = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(unsigned)seed * 0x100000001B3ull) ^ (uint64_t)chan;
    if (s->rng == 0) s->rng = 1;
    s->bits = bits;
    for (j = 0; j < lead; j++) {
        s->sym[s->syms++] = (uint8_t)(next_random(s) & 7u);
    }
    for (k = 0; k < bits; k++) {
        int b = (int)(next_random(s) & 1u);
        int code[2];
        s->src[k] = (uint8_t)b;
        u = ((unsigned)b << 6) | (u >> 1);
        code[0] = parity(u & 0x79u);
        code[1] = !parity(u & 0x5Bu);
        for (j = 0; j < 2; j++) {
            int c = code[j] ^ (invert ? 1 : 0);
            double y = (c ? 1.0 : -1.0) + (noisy ? sigma * gauss(s) : 0.0);
            s->sym[s->syms++] = (uint8_t)quantize(y);
        }
    }
    return s->syms;
}

int tb_vit_sym(int chan, int index) { return streams[chan & 1].sym[index]; }
int tb_vit_src(int chan, int index) { return streams[chan & 1].src[index]; }
int tb_vit_exp(int chan, int index) { return streams[chan & 1].dec[index]; }
int tb_vit_lock(int chan) { return streams[chan & 1].lock; }
int tb_vit_slips(int chan) { return streams[chan & 1].slips; }

static int cost(int code, int soft)
{
    int hard = soft >= 4;
    int rel = abs(2 * soft - 7);
    return code == hard ? 0 : rel;
}

/* decisions of every step kept whole; the ring of 256 rows is not modelled */
static uint64_t decisions[MAX_BITS + 8];

int tb_vit_decode(int chan)
{
    stream_t *s = &streams[chan & 1];
    long metric[64], next[64];
    long best_prev = 0, growth = 0;
    int have_half = 0, half = 0, drop = 0;
    int step = 0;
    int i;

    for (i = 0; i < 64; i++) metric[i] = 0;
    s->decoded = 0;
    s->lock = 0;
    s->slips = 0;
    for (i = 0; i < s->syms; i++) {
        int first, second, x, st;
        long best;
        uint64_t word = 0;
        if (drop) {
            drop = 0;
            continue;
        }
        if (!have_half) {
            have_half = 1;
            half = s->sym[i];
            continue;
        }
        have_half = 0;
        first = half;
        second = s->sym[i];
        for (x = 0; x < 32; x++) {
            int b;
            for (b = 0; b < 2; b++) {
                long a[2];
                int d;
                for (d = 0; d < 2; d++) {
                    unsigned u = ((unsigned)b << 6) | ((unsigned)x << 1) | (unsigned)d;
                    int c1 = parity(u & 0x79u);
                    int c2 = !parity(u & 0x5Bu);
                    a[d] = metric[2 * x + d] + cost(c1, first) + cost(c2, second);
                }
                next[x + 32 * b] = a[1] < a[0] ? a[1] : a[0];
                if (a[1] < a[0]) word |= 1ull << (x + 32 * b);
            }
        }
        best = next[0];
        for (st = 0; st < 64; st++) {
            metric[st] = next[st];
            if (next[st] < best) best = next[st];
        }
        decisions[step] = word;
        growth += best - best_prev;
        best_prev = best;
        if ((step & 255) == 255) {
            if (growth >= 224) {
                s->lock = 0;
                s->slips++;
                /* the next symbol not yet in a step */
                if (have_half) {
                    have_half = 0;
                } else {
                    drop = 1;
                }
            } else {
                s->lock = 1;
            }
            growth = 0;
        }
        if ((step & 63) == 63 && step >= 127) {
            int t, state = 0;
            for (t = step; t >= step - 127; t--) {
                int bit = (state >> 5) & 1;
                if (t <= step - 64) s->dec[t] = (uint8_t)bit;
                state = ((state << 1) & 63) | (int)((decisions[t] >> state) & 1u);
            }
            s->decoded = step - 63;
        }
        step++;
    }
    return s->decoded;
}
