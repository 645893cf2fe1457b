/* Symbol sync model */
#include <stdlib.h>
#include <string.h>
#include "gb_model_back.h"

static int slot_start(const gbm_sym_t *sym, int k)
{
    return k * sym->q + (k < sym->r ? k : sym->r);
}

static void level_begin(gbm_sym_t *sym, int base, int span, int level)
{
    sym->level = level;
    sym->base = base;
    sym->span = span;
    if (span < 16) {
        sym->slots = span;
        sym->q = 1;
        sym->r = 0;
    } else {
        sym->slots = 16;
        sym->q = span >> 4;
        sym->r = span & 15;
    }
    sym->level_passes = span <= 16 ? sym->final_passes : sym->hist_passes;
    memset(sym->hist, 0, sizeof(sym->hist));
    sym->passes = 0;
    sym->slot = 0;
    sym->slot_sum = 0;
    sym->have_prev = 0;
    sym->in_window = level == 0;
    sym->offset = 0;
}

/* The final level, span 16 or less, counts 2^min(sym_passes, 4) times the
 * passes of an earlier level (CH_SF.SYM_PASSES, values 5 to 7 count as 4).
 * The field is read live, so an upset of the active word without a restart
 * changes the limit of a final level in progress. */
void gbm_sym_passes(gbm_sym_t *sym, int sym_passes)
{
    int extra = sym_passes < 0 ? 0 : sym_passes > 4 ? 4 : sym_passes;

    sym->final_passes = sym->hist_passes << extra;
    if (sym->span <= 16)
        sym->level_passes = sym->final_passes;
}

void gbm_sym_restart(gbm_sym_t *sym, int sf, int hist_log2, int sym_passes)
{
    int decide_cycles = sym->decide_cycles;

    memset(sym, 0, sizeof(*sym));
    sym->decide_cycles = decide_cycles;
    sym->sf = sf;
    sym->hist_passes = 1 << hist_log2;
    gbm_sym_passes(sym, sym_passes);
    level_begin(sym, 0, sf, 0);
}

static int soft_symbol(long long d, long long m)
{
    long long u = -d;
    int k, n = 0;
    if (m == 0)
        return d <= 0 ? 7 : 0;
    for (k = -3; k <= 3; k++)
        if (4 * u >= k * m)
            n++;
    return n;
}

/* The outcome of a level: the same level again, lock, or the next level. */
static void decision_apply(gbm_sym_t *sym)
{
    sym->decide_pending = 0;
    if (sym->decide_kind == GBM_SYM_REPEAT) {
        level_begin(sym, sym->base, sym->span, sym->level);
        /* in the timed model the chips of the decision were skipped, so
           even level 0 waits for its base */
        if (sym->decide_cycles > 0)
            sym->in_window = 0;
        return;
    }
    sym->edge = sym->decide_edge;
    if (sym->decide_kind == GBM_SYM_LOCK) {
        sym->lock = 1;
        sym->searching_done = 1;
    } else {
        level_begin(sym, sym->decide_base, sym->decide_span, sym->level + 1);
    }
}

static void level_end(gbm_sym_t *sym)
{
    int k, best = 0;
    for (k = 1; k < sym->slots; k++)
        if (sym->hist[k] > sym->hist[best])
            best = k;
    if (sym->hist[best] < sym->level_passes / 8) {
        sym->decide_kind = GBM_SYM_REPEAT;
    } else {
        sym->decide_edge = (sym->base + slot_start(sym, best)) % sym->sf;
        if (sym->span <= 16) {
            sym->decide_kind = GBM_SYM_LOCK;
        } else {
            int w = sym->q + (sym->r != 0);
            sym->decide_kind = GBM_SYM_NEXT;
            sym->decide_base = ((sym->decide_edge - w) % sym->sf + sym->sf) % sym->sf;
            sym->decide_span = 2 * w;
        }
    }
    if (sym->decide_cycles > 0) {
        sym->decide_pending = 1;
        sym->decide_due = sym->now + sym->decide_cycles + 1;
    } else {
        decision_apply(sym);
    }
}

static void edge_search(gbm_sym_t *sym, int value)
{
    int neg;
    if (sym->searching_done)
        return;
    if (!sym->in_window) {
        if (sym->pos != sym->base)
            return;
        sym->in_window = 1;
        sym->offset = 0;
        sym->slot = 0;
        sym->slot_sum = 0;
    }
    sym->slot_sum += value;
    if (sym->offset + 1 == slot_start(sym, sym->slot + 1) || sym->offset + 1 == sym->span) {
        neg = sym->slot_sum < 0;
        if (sym->slot > 0)
            sym->hist[sym->slot] += neg != sym->prev_neg;
        else if (sym->level == 0 && sym->have_prev)
            sym->hist[0] += neg != sym->prev_neg;
        sym->prev_neg = neg;
        sym->have_prev = 1;
        sym->slot_sum = 0;
        sym->slot++;
    }
    sym->offset++;
    if (sym->offset == sym->span) {
        sym->passes++;
        sym->offset = 0;
        sym->slot = 0;
        if (sym->level > 0)
            sym->in_window = 0;
        if (sym->passes >= sym->level_passes)
            level_end(sym);
    }
}

/* PULL_IN hold. The search starts over, and the chip position and the sum go
 * on. Level 0 then waits for position 0 like a later level, and the symbol
 * in progress is not sent because its end moves with the edge. */
void gbm_sym_hold(gbm_sym_t *sym)
{
    level_begin(sym, 0, sym->sf, 0);
    sym->in_window = 0;
    sym->edge = 0;
    sym->lock = 0;
    sym->send = 0;
    sym->searching_done = 0;
    sym->decide_pending = 0;
}

/* Timed model of the edge decision. With cycles above 0 a level's outcome
 * is written cycles after its last chip, so a chip or a lock check from that
 * chip's cycle + cycles + 1 on sees it. Chips before then count for the
 * position, the sum and the boundaries with the old edge and lock, and the
 * search skips them. 0 (after gbm_sym_restart of a zeroed state) applies the
 * outcome with the last chip. The setting survives a restart. */
void gbm_sym_timing(gbm_sym_t *sym, int cycles)
{
    sym->decide_cycles = cycles;
}

void gbm_sym_advance(gbm_sym_t *sym, long long cycle)
{
    if (sym->decide_pending && cycle >= sym->decide_due)
        decision_apply(sym);
}

int gbm_sym_chip_at(gbm_sym_t *sym, int value, int hold, long long cycle)
{
    gbm_sym_advance(sym, cycle);
    sym->now = cycle;
    return gbm_sym_chip_held(sym, value, hold);
}

/* returns a soft symbol 0..7, or -1 when the chip ends no sent symbol */
int gbm_sym_chip(gbm_sym_t *sym, int value)
{
    return gbm_sym_chip_held(sym, value, 0);
}

/* A chip in a hold cycle still sees the edge and lock of the cycle before,
 * because the hold clears them at the end of the cycle. */
int gbm_sym_chip_held(gbm_sym_t *sym, int value, int hold)
{
    int out = -1;
    long long d;

    sym->sum += value;
    if (sym->pos == (sym->edge + sym->sf - 1) % sym->sf) {
        d = sym->sum;
        if (sym->send)
            out = soft_symbol(d, sym->mean >> 4);
        sym->mean = (sym->mean + (d < 0 ? -d : d) - (sym->mean >> 4)) & 0xFFFFFFll;
        sym->sum = 0;
        sym->send = sym->lock;
        sym->boundaries++;
    }
    if (hold)
        gbm_sym_hold(sym);
    else if (!sym->decide_pending)
        edge_search(sym, value);
    sym->pos = (sym->pos + 1) % sym->sf;
    return out;
}

/* frame period of the recovery in coded symbols, 2 (8L + 32), with L clamped
 * as frame sync clamps it */
static int resync_period(int frame_len)
{
    int len = frame_len < 8 ? 8 : frame_len > 1024 ? 1024 : frame_len;
    return 16 * len + 64;
}

/* One cycle of the recovery count. hold is any reason of the cycle to hold
 * the count other than the lock and the pulse (limit 0, not in TRACK, frame
 * lock, a restart), valid is sym_valid of the cycle. The pulse of the cycle is
 * returned, and in that cycle the edge is dropped as the PULL_IN hold drops
 * it. The count tests are "at or past the limit", as for an upset of the
 * active frame word. */
int gbm_sym_resync_step(gbm_sym_t *sym, int hold, int valid, int limit, int frame_len)
{
    int pulse = sym->resync_pending;
    int locked = sym->lock;
    int period = resync_period(frame_len);

    sym->resync_pending = 0;
    if (pulse)
        gbm_sym_hold(sym);
    if (hold || pulse || limit == 0 || !locked) {
        sym->resync_symbols = 0;
        sym->resync_periods = 0;
    } else if (valid) {
        if (sym->resync_symbols >= period - 1) {
            sym->resync_symbols = 0;
            if (sym->resync_periods >= limit - 1) {
                sym->resync_periods = 0;
                sym->resync_pending = 1;
            } else {
                sym->resync_periods++;
            }
        } else {
            sym->resync_symbols++;
        }
    }
    return pulse;
}
