/* Weak-signal search model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "gb_model_weak.h"

#define WEAK_PART_MAX 16383
#define WEAK_N_MAX 65535
#define WEAK_SCHED 0x7F

/* bits from a dwell's last stored bit to the first bit of the next dwell */
#define WEAK_DECISION_GAP 2

static int level(int code4)
{
    int v = code4 & 0xF;
    if (v & 0x8)
        v -= 16;
    return 2 * v + 1;
}

static int32_t clamp_part(int32_t x)
{
    if (x > WEAK_PART_MAX)
        return WEAK_PART_MAX;
    if (x < -WEAK_PART_MAX)
        return -WEAK_PART_MAX;
    return x;
}

static int msb(int x)
{
    int k = -1;
    while (x > 0) {
        k++;
        x >>= 1;
    }
    return k;
}

/* floor(x / 2^k), whatever the sign */
static int64_t shift_floor(int64_t x, int k)
{
    int64_t d = (int64_t)1 << k;
    int64_t q = x / d;
    if (x % d != 0 && x < 0)
        q--;
    return q;
}

int gb_weak_signed_bin(int b)
{
    return b < 64 ? b : b - 128;
}

int64_t gb_weak_drift(int n, int k, int parts, int aid)
{
    if (n > WEAK_N_MAX)
        n = WEAK_N_MAX;
    return shift_floor((int64_t)n * k * parts * aid + ((int64_t)1 << 29), 30);
}

void gb_weak_search_start(gb_weak_model_t *w, int blocks, int block_start, int subbands, uint32_t centre,
                          int taps, int init)
{
    memset(w, 0, sizeof(*w));
    w->blocks = (blocks & 63) == 0 ? 64 : (blocks & 63);
    w->block_start = block_start & 63;
    w->subbands = subbands & 63;
    w->centre = centre;
    gb_code_gen(taps & 0x3FF, (taps >> 16) & 0x3FF, init & 0x3FF, (init >> 16) & 0x3FF, w->code);
    w->visits = w->blocks * (2 * w->subbands + 1);
    w->visit = -1;
    w->state = GB_WEAK_IDLE;
    w->requested_bit = -1;
    w->last_decision_bit = -1;
}

static void ring_reset(gb_weak_model_t *w, int bit)
{
    int slot = bit % GB_WEAK_RING;
    memset(w->pmf_re[slot], 0, sizeof(w->pmf_re[slot]));
    memset(w->pmf_im[slot], 0, sizeof(w->pmf_im[slot]));
    w->pmf_parts_done[slot] = 0;
    w->bins_ready[slot] = 0;
    w->ring_bit[slot] = bit;
}

static void dwell_begin(gb_weak_model_t *w, int kind, int first_bit)
{
    w->state = GB_WEAK_DWELL;
    w->dwell_kind = kind;
    w->dwell_first = first_bit;
    w->dwell_stored = 0;
    w->cells_fresh = 1;
}

/* Returns 1 when the visit runs, 0 when its SF ends the search. */
int gb_weak_visit_start(gb_weak_model_t *w, const gb_weak_visit_cfg_t *cfg)
{
    int i, r, k;
    w->visit++;
    i = w->visit / w->blocks;
    r = w->visit % w->blocks;
    w->block = (w->block_start + r) % 64;
    w->sigma = (i & 1) ? (i + 1) / 2 : -(i / 2);
    w->cfg = *cfg;
    if (w->cfg.parts <= 0 || w->cfg.parts > 128)
        w->cfg.parts = 128;
    if (w->cfg.bits <= 0)
        w->cfg.bits = 256;
    w->word = w->centre + (uint32_t)((int64_t)w->sigma * (int64_t)w->cfg.step);
    k = msb(w->cfg.sf) - 10;
    w->psh = k > 0 ? k : 0;

    w->pair = 0;
    w->bit = 0;
    w->frac = 0;
    w->part = 0;
    memset(w->run_re, 0, sizeof(w->run_re));
    memset(w->run_im, 0, sizeof(w->run_im));
    for (k = 0; k < GB_WEAK_RING; k++)
        w->ring_bit[k] = -1;
    w->half_bit[0] = -1;
    w->half_bit[1] = -1;
    for (k = 0; k < GB_WEAK_BIT_RING; k++)
        w->stored[k] = -1;
    w->requested_bit = -1;
    w->last_decision_bit = -1;
    w->found = 0;
    memset(w->cell, 0, sizeof(w->cell));
    w->cells_bit = -1;
    if (w->cfg.sf < 2046) {
        w->state = GB_WEAK_DONE;
        return 0;
    }
    dwell_begin(w, 0, 0);
    return 1;
}

int gb_weak_request_due(const gb_weak_model_t *w, int bit)
{
    return w->state == GB_WEAK_DWELL && bit >= w->dwell_first && w->dwell_stored < w->cfg.bits;
}

/* A request seen for a bit, granted or refused. Returns 0 when it was due. */
int gb_weak_request(gb_weak_model_t *w, int bit, int granted)
{
    if (!gb_weak_request_due(w, bit)) {
        snprintf(w->note, sizeof(w->note), "request for bit %d not due (state %d, dwell from bit %d, %d of %d stored)",
                 bit, w->state, w->dwell_first, w->dwell_stored, w->cfg.bits);
        w->errors++;
        return 1;
    }
    w->stored[bit % GB_WEAK_BIT_RING] = granted ? 1 : 0;
    if (granted) {
        w->dwell_stored++;
        w->half_bit[bit & 1] = bit;
    }
    return 0;
}

static void make_decision(gb_weak_model_t *w, int last_bit)
{
    gb_weak_decision_t *d = &w->last;
    uint32_t total = 0, absdev = 0;
    int a, peak = -1, peak_addr = 0, h, b, dh, db;
    int64_t lhs, rhs;

    for (a = 0; a < GB_WEAK_CELLS; a++) {
        total += w->cell[a];
        if ((int)w->cell[a] > peak) {
            peak = w->cell[a];
            peak_addr = a;
        }
    }
    d->mean = (int)(total >> 12);
    for (a = 0; a < GB_WEAK_CELLS; a++)
        absdev += (uint32_t)abs((int)w->cell[a] - d->mean);
    d->spread = (int)(absdev >> 12);
    d->total = total;
    d->absdev = absdev;
    d->peak = peak;
    d->peak_addr = peak_addr;
    d->kind = w->dwell_kind;
    d->first_bit = w->dwell_first;
    d->last_bit = last_bit;
    lhs = 256 * (int64_t)peak;
    rhs = 256 * (int64_t)d->mean + (int64_t)w->cfg.alpha * d->spread;
    d->pass = lhs > rhs;
    h = peak_addr >> 7;
    b = peak_addr & 127;
    if (w->dwell_kind == 0) {
        d->found = d->pass;
    } else {
        dh = h - w->det_h;
        db = (b - w->det_b + 128) & 127;
        d->found = d->pass && dh >= -2 && dh <= 2 && (db <= 1 || db >= 127);
    }
    d->stat[0] = (uint32_t)((16 * w->block + h / 2) % 1023) | ((uint32_t)(128 * (h & 1)) << 16) |
                 ((uint32_t)b << 24) | ((uint32_t)d->found << 31);
    d->stat[1] = (uint32_t)peak;
    d->stat[2] = (uint32_t)d->mean & 0xFFFF;
    d->stat[3] = (uint32_t)d->spread & 0xFFFF;
    d->valid = 1;
    w->decisions++;
    w->last_decision_bit = last_bit;

    if (w->dwell_kind == 0) {
        if (!d->pass) {
            w->state = GB_WEAK_VISIT_END;
            return;
        }
        w->det_h = h;
        w->det_b = b;
        w->verify_left = w->cfg.verify;
        if (w->verify_left == 0) {
            w->found = 1;
            w->win_h = h;
            w->win_b = b;
            w->state = GB_WEAK_DONE;
            return;
        }
        dwell_begin(w, 1, last_bit + WEAK_DECISION_GAP);
        return;
    }
    if (!d->found) {
        w->state = GB_WEAK_VISIT_END;
        return;
    }
    w->verify_left--;
    if (w->verify_left == 0) {
        w->found = 1;
        w->win_h = h;
        w->win_b = b;
        w->state = GB_WEAK_DONE;
        return;
    }
    dwell_begin(w, w->dwell_kind + 1, last_bit + WEAK_DECISION_GAP);
}

/* the bit's 32 transforms, and its powers into the cells when it was stored */
static void bit_end(gb_weak_model_t *w, int bit)
{
    int slot = bit % GB_WEAK_RING;
    int h, b, n;
    int32_t out_re[GB_WEAK_BINS], out_im[GB_WEAK_BINS];
    uint32_t pw[GB_WEAK_HYP][GB_WEAK_BINS];

    if (w->stored[bit % GB_WEAK_BIT_RING] != 1)
        return;
    for (h = 0; h < GB_WEAK_HYP; h++) {
        gb_fft_model(w->pmf_re[slot][h], w->pmf_im[slot][h], out_re, out_im, 7, 1, WEAK_SCHED, 0, 0);
        for (b = 0; b < GB_WEAK_BINS; b++) {
            uint64_t p = (uint64_t)((int64_t)out_re[b] * out_re[b] + (int64_t)out_im[b] * out_im[b]);
            w->bin_re[slot][h][b] = out_re[b];
            w->bin_im[slot][h][b] = out_im[b];
            p >>= w->psh;
            pw[h][b] = p > 65535 ? 65535 : (uint32_t)p;
        }
    }
    w->bins_ready[slot] = 1;
    if (w->state != GB_WEAK_DWELL)
        return;

    /* The cells of the last dwell stay readable until the next dwell adds its first bit. */
    if (w->cells_fresh) {
        memset(w->cell, 0, sizeof(w->cell));
        w->cells_fresh = 0;
    }
    n = bit > WEAK_N_MAX ? WEAK_N_MAX : bit;
    for (b = 0; b < GB_WEAK_BINS; b++) {
        int64_t s = gb_weak_drift(n, gb_weak_signed_bin(b), w->cfg.parts, w->cfg.aid);
        for (h = 0; h < GB_WEAK_HYP; h++) {
            int64_t target = h + s;
            uint32_t v;
            if (target < 0 || target > 31)
                continue;
            v = w->cell[128 * target + b] + pw[h][b];
            w->cell[128 * target + b] = (uint16_t)(v > 65535 ? 65535 : v);
        }
    }
    w->cells_bit = bit;
    if (w->dwell_stored == w->cfg.bits)
        make_decision(w, bit);
}

/* One pair. Returns the bit index when the pair is the first of a bit whose
   request is due, and -1 otherwise. */
int gb_weak_pair(gb_weak_model_t *w, int yp_i, int yp_q, int ye_i, int ye_q)
{
    int h, slot, index, first, due = -1;
    int y_re[2], y_im[2];
    int64_t u = w->pair;

    if (w->state == GB_WEAK_IDLE)
        return -1;
    index = (int)(u - (int64_t)w->bit * w->cfg.sf);
    first = index == 0;
    slot = w->bit % GB_WEAK_RING;
    if (first) {
        ring_reset(w, w->bit);
        w->stored[w->bit % GB_WEAK_BIT_RING] = -1;
        w->frac = 0;
        w->part = 0;
        if (gb_weak_request_due(w, w->bit))
            due = w->bit;
    }

    y_re[0] = level(yp_i);
    y_im[0] = level(yp_q);
    y_re[1] = level(ye_i);
    y_im[1] = level(ye_q);
    for (h = 0; h < GB_WEAK_HYP; h++) {
        int g = h & 1;
        int e = h >> 1;
        int c = w->code[(16 * (int64_t)w->block + u + e) % 1023] ? -1 : 1;
        w->run_re[h] = clamp_part(w->run_re[h] + c * y_re[g]);
        w->run_im[h] = clamp_part(w->run_im[h] + c * y_im[g]);
    }

    w->frac += w->cfg.parts;
    if (w->frac >= w->cfg.sf) {
        w->frac -= w->cfg.sf;
        for (h = 0; h < GB_WEAK_HYP; h++) {
            w->pmf_re[slot][h][w->part] = w->run_re[h];
            w->pmf_im[slot][h][w->part] = w->run_im[h];
            w->run_re[h] = 0;
            w->run_im[h] = 0;
        }
        w->part++;
        w->pmf_parts_done[slot] = w->part;
    }

    w->pair++;
    if (index == w->cfg.sf - 1) {
        bit_end(w, w->bit);
        w->bit++;
    }
    return due;
}

void gb_weak_handoff(const gb_weak_model_t *w, int64_t pair_done, int *chip, int *frac, uint32_t *word)
{
    int n = (int)(pair_done / w->cfg.sf);
    int k = gb_weak_signed_bin(w->win_b);
    int64_t t2 = 2 * (16 * (int64_t)w->block + pair_done + 1) + w->win_h - gb_weak_drift(n, k, w->cfg.parts, w->cfg.aid);
    t2 %= 2046;
    if (t2 < 0)
        t2 += 2046;
    *chip = (int)(t2 >> 1);
    *frac = 128 * (int)(t2 & 1);
    *word = w->word + (uint32_t)shift_floor((int64_t)k * (int64_t)w->cfg.step + 64, 7);
}
