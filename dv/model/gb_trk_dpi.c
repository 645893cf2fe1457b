/* DPI entry points for the top-level tracking and sequencer tests */
#include <stdlib.h>
#include "gb_model_back.h"

#ifdef __cplusplus
extern "C" {
#endif

void *gb_trk_sym_new(int hist_log2);
int gb_trk_sym_step(void *handle, int restart, int hold, int sf, int sym_passes, int chip_valid, int chip_value);
int gb_trk_symbol(int seed, int index);
int gb_trk_sym_cycle(void *handle, int restart, int hold, int sf, int sym_passes, int chip_valid, int chip_value,
                     int count_hold, int valid_now, int limit, int frame_len);

#ifdef __cplusplus
}
#endif

typedef struct {
    gbm_sym_t sym;
    int hist_log2;
    int started;
} trk_sym_t;

void *gb_trk_sym_new(int hist_log2)
{
    trk_sym_t *t = (trk_sym_t *)calloc(1, sizeof(trk_sym_t));
    t->hist_log2 = hist_log2;
    return t;
}

/* One cycle of symbol sync. Bit 8 of the result is a boundary after this
 * chip, bit 9 a sent symbol with its soft value in bits 2:0. Hold is the
 * PULL_IN wait for carrier lock. sf and sym_passes are the fields of the
 * active CH_SF word, sf taken at a restart and sym_passes in every cycle. */
int gb_trk_sym_step(void *handle, int restart, int hold, int sf, int sym_passes, int chip_valid, int chip_value)
{
    trk_sym_t *t = (trk_sym_t *)handle;
    long before;
    int out;
    int result = 0;

    if (restart || !t->started) {
        gbm_sym_restart(&t->sym, sf, t->hist_log2, sym_passes);
        t->started = 1;
        if (restart)
            return 0;
    }
    gbm_sym_passes(&t->sym, sym_passes);
    if (!chip_valid) {
        if (hold)
            gbm_sym_hold(&t->sym);
        return 0;
    }
    before = t->sym.boundaries;
    out = gbm_sym_chip_held(&t->sym, chip_value, hold);
    if (t->sym.boundaries != before)
        result |= 0x100;
    if (out >= 0)
        result |= 0x200 | out;
    return result;
}

/* One cycle of symbol sync with the recovery without frame lock, called in
 * every cycle. count_hold is any reason of the cycle to hold the recovery
 * count other than the lock (not in TRACK, frame lock, a restart), valid_now
 * the model's own sym_valid of this cycle. Bits 8 and 9 are as for
 * gb_trk_sym_step, and bit 10 is sym_resync in this cycle. The pulse is taken
 * before a restart of the same cycle, which does not withdraw it. */
int gb_trk_sym_cycle(void *handle, int restart, int hold, int sf, int sym_passes, int chip_valid, int chip_value,
                     int count_hold, int valid_now, int limit, int frame_len)
{
    trk_sym_t *t = (trk_sym_t *)handle;
    int pulse = 0;
    int result;

    if (t->started)
        pulse = gbm_sym_resync_step(&t->sym, count_hold, valid_now, limit, frame_len);
    result = gb_trk_sym_step(handle, restart, hold, sf, sym_passes, chip_valid, chip_value);
    return result | (pulse ? 0x400 : 0);
}

/* seeded data symbols, +1 or -1, from a splitmix64 hash of seed and index */
int gb_trk_symbol(int seed, int index)
{
    unsigned long long z = ((unsigned long long)(unsigned)seed << 32) + (unsigned)index;
    z += 0x9E3779B97F4A7C15ULL;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    z ^= z >> 31;
    return (z >> 63) ? -1 : 1;
}
