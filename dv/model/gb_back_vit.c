/* Viterbi decoder model */
#include <stdlib.h>
#include <string.h>
#include "gb_model_back.h"

static int parity(unsigned x)
{
    x ^= x >> 4;
    x ^= x >> 2;
    x ^= x >> 1;
    return (int)(x & 1u);
}

static int cost(int soft, int code)
{
    int hard = soft >= 4;
    int reliability = 2 * soft - 7;
    if (reliability < 0)
        reliability = -reliability;
    return hard == code ? 0 : reliability;
}

int gbm_vit_branch(unsigned u, int soft_g1, int soft_g2)
{
    int c1 = parity(u & 0x79);
    int c2 = parity(u & 0x5B) ^ 1;
    return cost(soft_g1, c1) + cost(soft_g2, c2);
}

/* a restart keeps the configured node window */
void gbm_vit_restart(gbm_vit_t *vit)
{
    int node_window = vit->node_window & 3;
    free(vit->bits);
    memset(vit, 0, sizeof(*vit));
    vit->node_window = node_window;
}

void gbm_vit_free(gbm_vit_t *vit)
{
    free(vit->bits);
    vit->bits = 0;
}

static void put_bit(gbm_vit_t *vit, int bit)
{
    if (vit->bit_count == vit->bit_cap) {
        vit->bit_cap = vit->bit_cap ? 2 * vit->bit_cap : 1024;
        vit->bits = (uint8_t *)realloc(vit->bits, (size_t)vit->bit_cap);
    }
    vit->bits[vit->bit_count++] = (uint8_t)bit;
}

/* traceback from state 0 after step t = 64n + 63, block n - 1 is output */
static void traceback(gbm_vit_t *vit, long long t)
{
    uint8_t block[GBM_VIT_BLOCK];
    unsigned state = 0;
    long long tau;
    long long first = t - 2 * GBM_VIT_BLOCK + 1;
    int i;

    for (tau = t; tau >= first; tau--) {
        uint64_t word = vit->decision[tau % GBM_VIT_RING];
        if (tau < first + GBM_VIT_BLOCK)
            block[tau - first] = (uint8_t)((state >> 5) & 1u);
        state = ((state & 31u) << 1) | (unsigned)((word >> state) & 1u);
    }
    for (i = 0; i < GBM_VIT_BLOCK; i++)
        put_bit(vit, block[i]);
}

static void step(gbm_vit_t *vit, int s1, int s2)
{
    long long next[64];
    uint64_t word = 0;
    long long best;
    unsigned x, b;
    long long t = vit->step;
    long long window = GBM_VIT_WINDOW >> (vit->node_window & 3);
    long long limit = GBM_VIT_GROWTH_LIMIT >> (vit->node_window & 3);

    for (x = 0; x < 32; x++) {
        for (b = 0; b < 2; b++) {
            unsigned u0 = b * 64 + x * 2;
            long long a0 = vit->metric[2 * x] + gbm_vit_branch(u0, s1, s2);
            long long a1 = vit->metric[2 * x + 1] + gbm_vit_branch(u0 + 1, s1, s2);
            unsigned n = x + 32 * b;
            if (a1 < a0) {
                next[n] = a1;
                word |= 1ull << n;
            } else {
                next[n] = a0;
            }
        }
    }
    memcpy(vit->metric, next, sizeof(next));
    vit->decision[t % GBM_VIT_RING] = word;

    /* node sync on the growth of the best metric */
    best = next[0];
    for (x = 1; x < 64; x++)
        if (next[x] < best)
            best = next[x];
    vit->growth += best - vit->best_prev;
    vit->best_prev = best;
    if (t % window == window - 1) {
        if (vit->growth < limit) {
            vit->node_lock = 1;
        } else {
            vit->node_lock = 0;
            vit->slip = 1;
            vit->slips++;
        }
        vit->growth = 0;
    }

    if (t % GBM_VIT_BLOCK == GBM_VIT_BLOCK - 1 && t >= 2 * GBM_VIT_BLOCK - 1)
        traceback(vit, t);
    vit->step++;
}

void gbm_vit_symbol(gbm_vit_t *vit, int soft)
{
    if (vit->slip) {
        vit->slip = 0;
        return;
    }
    if (!vit->have_first) {
        vit->first = soft & 7;
        vit->have_first = 1;
        return;
    }
    vit->have_first = 0;
    step(vit, vit->first, soft & 7);
}
