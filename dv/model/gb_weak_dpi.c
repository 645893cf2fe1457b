/* DPI entry points of the weak-search model, one model per channel */
#include <stdlib.h>
#include <string.h>
#include "gb_model_weak.h"

#ifdef __cplusplus
extern "C" {
#endif

void *gb_wchip_new(int seed, double snr_db, double code_offset, double doppler_hz, double code_rate, int sf,
                   int m0, int taps, int init, double step);
void gb_wchip_next(void *handle, int *prompt_i, int *prompt_q, int *early_i, int *early_q);
void gb_wchip_data(void *handle, int on);
void gb_wchip_rephase(void *handle, double code_offset);
void gb_wchip_delete(void *handle);
void gb_wk_search_start(int ch, int blocks, int block_start, int subbands, int centre, int taps, int init);
int gb_wk_visit_start(int ch, int sf, int weak0, int weak1, int weak2, int aid, int *word, int *code_start);
int gb_wk_pair(int ch, int yp_i, int yp_q, int ye_i, int ye_q);
int gb_wk_request(int ch, int bit, int granted);
int gb_wk_pmf(int ch, int addr, int *data);
int gb_wk_bin(int ch, int addr, int *data);
int gb_wk_half_bit(int ch, int half);
int gb_wk_cell(int ch, int addr);
int gb_wk_cells_bit(int ch);
int gb_wk_decisions(int ch);
int gb_wk_decision(int ch, int index, int word);
int gb_wk_decision_info(int ch, int index, int what);
int gb_wk_state(int ch);
int gb_wk_visit(int ch);
int gb_wk_visits(int ch);
int gb_wk_bit(int ch);
int gb_wk_sf(int ch);
int gb_wk_found(int ch);
int gb_wk_handoff(int ch, long long pair_done, int *chip, int *frac, int *word);
const char *gb_wk_note(int ch);
int gb_wk_drift(int n, int k, int parts, int aid);

#ifdef __cplusplus
}
#endif

#define DPI_CH 2
#define DPI_LOG 256

static gb_weak_model_t models[DPI_CH];
static gb_weak_decision_t logs[DPI_CH][DPI_LOG];
static int log_count[DPI_CH];

void *gb_wchip_new(int seed, double snr_db, double code_offset, double doppler_hz, double code_rate, int sf,
                   int m0, int taps, int init, double step)
{
    gb_weak_chipgen_t *g = (gb_weak_chipgen_t *)calloc(1, sizeof(gb_weak_chipgen_t));
    gb_weak_chipgen_init(g, (uint64_t)(unsigned)seed, snr_db, code_offset, doppler_hz, code_rate, sf, m0, taps,
                         init, step);
    return g;
}

void gb_wchip_next(void *handle, int *prompt_i, int *prompt_q, int *early_i, int *early_q)
{
    gb_weak_chipgen_next((gb_weak_chipgen_t *)handle, prompt_i, prompt_q, early_i, early_q);
}

void gb_wchip_data(void *handle, int on)
{
    ((gb_weak_chipgen_t *)handle)->data_on = on;
}

/* received code phase at local chip time 0, from the next chip on */
void gb_wchip_rephase(void *handle, double code_offset)
{
    ((gb_weak_chipgen_t *)handle)->code_offset = code_offset;
}

void gb_wchip_delete(void *handle)
{
    free(handle);
}

static gb_weak_model_t *model(int ch)
{
    return &models[ch < 0 || ch >= DPI_CH ? 0 : ch];
}

void gb_wk_search_start(int ch, int blocks, int block_start, int subbands, int centre, int taps, int init)
{
    gb_weak_search_start(model(ch), blocks, block_start, subbands, (uint32_t)centre, taps, init);
    log_count[ch & 1] = 0;
}

int gb_wk_visit_start(int ch, int sf, int weak0, int weak1, int weak2, int aid, int *word, int *code_start)
{
    gb_weak_model_t *w = model(ch);
    gb_weak_visit_cfg_t cfg;
    int runs;
    cfg.sf = sf & 0x7FFF;
    cfg.parts = weak0 & 0xFF;
    cfg.bits = (weak0 >> 8) & 0xFF;
    cfg.alpha = (weak0 >> 16) & 0xFFFF;
    cfg.verify = (weak1 >> 24) & 0xF;
    cfg.step = (uint32_t)weak2;
    cfg.aid = aid & 0xFFFF;
    runs = gb_weak_visit_start(w, &cfg);
    *word = (int)w->word;
    *code_start = (16 * w->block) % 1023;
    return runs;
}

int gb_wk_pair(int ch, int yp_i, int yp_q, int ye_i, int ye_q)
{
    gb_weak_model_t *w = model(ch);
    int before = w->decisions;
    int due = gb_weak_pair(w, yp_i, yp_q, ye_i, ye_q);
    if (w->decisions != before) {
        logs[ch & 1][log_count[ch & 1] % DPI_LOG] = w->last;
        log_count[ch & 1]++;
    }
    return due;
}

int gb_wk_request(int ch, int bit, int granted)
{
    return gb_weak_request(model(ch), bit, granted);
}

/* Expected point of a write: 1 with the data, 0 when its partial sum is not
   complete yet, -1 when no stored bit holds the half. */
int gb_wk_pmf(int ch, int addr, int *data)
{
    gb_weak_model_t *w = model(ch);
    int half = (addr >> 13) & 1;
    int h = (addr >> 7) & 31;
    int p = addr & 127;
    int bit = w->half_bit[half];
    int slot;
    if (bit < 0 || ((addr >> 12) & 1))
        return -1;
    slot = bit % GB_WEAK_RING;
    if (w->ring_bit[slot] != bit)
        return -1;
    if (p >= w->cfg.parts) {
        *data = 0;
        return 1;
    }
    if (p >= w->pmf_parts_done[slot])
        return 0;
    *data = (int)(((uint32_t)(w->pmf_re[slot][h][p] & 0xFFFF) << 16) | (uint32_t)(w->pmf_im[slot][h][p] & 0xFFFF));
    return 1;
}

int gb_wk_bin(int ch, int addr, int *data)
{
    gb_weak_model_t *w = model(ch);
    int half = (addr >> 13) & 1;
    int h = (addr >> 7) & 31;
    int b = addr & 127;
    int bit = w->half_bit[half];
    int slot;
    if (bit < 0)
        return -1;
    slot = bit % GB_WEAK_RING;
    if (w->ring_bit[slot] != bit || !w->bins_ready[slot])
        return 0;
    *data = (int)(((uint32_t)(w->bin_re[slot][h][b] & 0xFFFF) << 16) | (uint32_t)(w->bin_im[slot][h][b] & 0xFFFF));
    return 1;
}

int gb_wk_half_bit(int ch, int half)
{
    return model(ch)->half_bit[half & 1];
}

int gb_wk_cell(int ch, int addr)
{
    return model(ch)->cell[addr & 4095];
}

int gb_wk_cells_bit(int ch)
{
    return model(ch)->cells_bit;
}

int gb_wk_decisions(int ch)
{
    return log_count[ch & 1];
}

int gb_wk_decision(int ch, int index, int word)
{
    return (int)logs[ch & 1][index % DPI_LOG].stat[word & 3];
}

/* 0 kind, 1 first bit, 2 last bit, 3 pass, 4 found, 5 peak address, 6 T, 7 U */
int gb_wk_decision_info(int ch, int index, int what)
{
    const gb_weak_decision_t *d = &logs[ch & 1][index % DPI_LOG];
    switch (what) {
    case 0:
        return d->kind;
    case 1:
        return d->first_bit;
    case 2:
        return d->last_bit;
    case 3:
        return d->pass;
    case 4:
        return d->found;
    case 5:
        return d->peak_addr;
    case 6:
        return (int)d->total;
    default:
        return (int)d->absdev;
    }
}

int gb_wk_state(int ch)
{
    return model(ch)->state;
}

int gb_wk_visit(int ch)
{
    return model(ch)->visit;
}

int gb_wk_visits(int ch)
{
    return model(ch)->visits;
}

int gb_wk_bit(int ch)
{
    return model(ch)->bit;
}

int gb_wk_sf(int ch)
{
    return model(ch)->cfg.sf;
}

int gb_wk_found(int ch)
{
    return model(ch)->found;
}

int gb_wk_handoff(int ch, long long pair_done, int *chip, int *frac, int *word)
{
    gb_weak_model_t *w = model(ch);
    uint32_t u;
    if (!w->found) {
        *chip = 0;
        *frac = 0;
        *word = 0;
        return 0;
    }
    gb_weak_handoff(w, (int64_t)pair_done, chip, frac, &u);
    *word = (int)u;
    return 1;
}

const char *gb_wk_note(int ch)
{
    return model(ch)->note;
}

int gb_wk_drift(int n, int k, int parts, int aid)
{
    return (int)gb_weak_drift(n, k, parts, aid);
}
