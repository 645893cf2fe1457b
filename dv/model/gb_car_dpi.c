/* DPI entry points of the carrier model */
#include <stdlib.h>
#include "gb_car_model.h"

#ifdef __cplusplus
extern "C" {
#endif
int gb_car_ref_new(int nch);
void gb_car_ref_regs(int model, int en, int sign, int ch, int m, int n, int cnum, int cword, int en_shadow,
                     int sign_shadow, int ch_shadow, int m_shadow, int n_shadow, int cnum_shadow, int pending);
void gb_car_ref_inputs(int model, int rst_n, int srst, int amp, int chip_on, int chip_neg, int track,
                       int carr_lock);
void gb_car_ref_doppler(int model, int ch, int word);
void gb_car_ref_eval_cycle(int model);
int gb_car_ref_check(int model, int phase, int residue, int sum_hi, int sum_lo, int src);
void gb_car_ref_step(int model);
int gb_car_ref_out(int model, int what);
int gb_car_ref_count(int model, int what);
int gb_car_ref_sine(int k);
void gb_car_ref_upset(int model, int kind);
#ifdef __cplusplus
}
#endif

#define MODELS 4
static gb_car_ref_t *models[MODELS];
static gb_car_ref_in_t inputs[MODELS];
static int models_used;

static int valid(int model)
{
    return model >= 0 && model < models_used;
}

int gb_car_ref_new(int nch)
{
    if (models_used >= MODELS)
        return -1;
    models[models_used] = (gb_car_ref_t *)calloc(1, sizeof(gb_car_ref_t));
    gb_car_ref_reset(models[models_used], nch);
    return models_used++;
}

void gb_car_ref_regs(int model, int en, int sign, int ch, int m, int n, int cnum, int cword, int en_shadow,
                     int sign_shadow, int ch_shadow, int m_shadow, int n_shadow, int cnum_shadow, int pending)
{
    gb_car_ref_in_t *in;
    if (!valid(model))
        return;
    in = &inputs[model];
    in->en = en & 1;
    in->sign = sign & 1;
    in->ch = ch & 1;
    in->m = (uint32_t)m & 0xFFF;
    in->n = (uint32_t)n & 0xFFF;
    in->cnum = (uint32_t)cnum & 0xFFF;
    in->cword = (uint32_t)cword;
    in->en_shadow = en_shadow & 1;
    in->sign_shadow = sign_shadow & 1;
    in->ch_shadow = ch_shadow & 1;
    in->m_shadow = (uint32_t)m_shadow & 0xFFF;
    in->n_shadow = (uint32_t)n_shadow & 0xFFF;
    in->cnum_shadow = (uint32_t)cnum_shadow & 0xFFF;
    in->pending = pending & 1;
}

/* track and carr_lock carry channel c in bit c */
void gb_car_ref_inputs(int model, int rst_n, int srst, int amp, int chip_on, int chip_neg, int track,
                       int carr_lock)
{
    gb_car_ref_in_t *in;
    int c;
    if (!valid(model))
        return;
    in = &inputs[model];
    in->rst_n = rst_n & 1;
    in->srst = srst & 1;
    in->amp = (uint32_t)amp & 0x7FF;
    in->chip_on = chip_on & 1;
    in->chip_neg = chip_neg & 1;
    for (c = 0; c < GB_CAR_REF_MAX_CHAN; c++) {
        in->track[c] = (track >> c) & 1;
        in->carr_lock[c] = (carr_lock >> c) & 1;
    }
}

void gb_car_ref_doppler(int model, int ch, int word)
{
    if (valid(model) && ch >= 0 && ch < GB_CAR_REF_MAX_CHAN)
        inputs[model].doppler[ch] = (uint32_t)word;
}

void gb_car_ref_eval_cycle(int model)
{
    if (valid(model))
        gb_car_ref_eval(models[model], &inputs[model]);
}

/* relation on the DUT's values of the cycle; S is sign-extended from 40 bits */
int gb_car_ref_check(int model, int phase, int residue, int sum_hi, int sum_lo, int src)
{
    int64_t sum;
    if (!valid(model))
        return 0;
    sum = (int64_t)(((uint64_t)((uint32_t)sum_hi & 0xFF) << 32) | (uint32_t)sum_lo);
    if (sum & (1LL << 39))
        sum -= 1LL << 40;
    return gb_car_ref_relation(models[model], &inputs[model], (uint32_t)phase, (uint32_t)residue & 0xFFF, sum,
                               (uint32_t)src);
}

void gb_car_ref_step(int model)
{
    if (valid(model))
        gb_car_ref_step_cycle(models[model], &inputs[model]);
}

/* outputs and registers of the current cycle */
int gb_car_ref_out(int model, int what)
{
    gb_car_ref_t *m;
    if (!valid(model))
        return 0;
    m = models[model];
    switch (what) {
    case 0: return (int)m->phase;
    case 1: return (int)m->residue;
    case 2: return (int)m->quot;
    case 3: return (int)m->rem;
    case 4: return (int)m->src;
    case 5: return (int)m->div;
    case 6: return (int)(uint32_t)(uint64_t)m->sum;
    case 7: return (int)(((uint64_t)m->sum >> 32) & 0xFF);
    case 8: return m->follow;
    case 9: return m->hold;
    case 10: return m->sum != 0;
    case 11: return m->n_zero;
    case 12: return m->apply;
    case 13: return m->illegal;
    case 14: return m->dac_i;
    case 15: return m->dac_q;
    case 16: return m->job.kind;
    case 17: return m->job.count;
    case 18: return m->start_kind;
    case 19: return m->in_reset;
    default: return 0;
    }
}

/* tallies of the run, saturated to 31 bits */
int gb_car_ref_count(int model, int what)
{
    gb_car_ref_t *m;
    uint64_t value;
    if (!valid(model))
        return 0;
    m = models[model];
    switch (what) {
    case 0: value = m->rel.checks; break;
    case 1: value = m->rel.model_errors; break;
    case 2: value = m->rel.dut_errors; break;
    case 3: value = m->rel.rebases; break;
    case 4: value = m->rel.ratio_jumps; break;
    case 5: value = m->jobs[0]; break;
    case 6: value = m->jobs[1]; break;
    case 7: value = m->jobs[2]; break;
    case 8: value = m->jobs[3]; break;
    case 9: value = m->commits_holding; break;
    case 10: value = m->commits_following; break;
    case 11: value = m->commits_sum_pending; break;
    case 12: value = m->commits_n_down; break;
    case 13: value = m->residue_above_n; break;
    case 14: value = (uint64_t)(m->sum_peak >> 8); break;
    case 15: value = m->refresh_collisions; break;
    default: value = 0; break;
    }
    return value > 0x7FFFFFFFu ? 0x7FFFFFFF : (int)value;
}

int gb_car_ref_sine(int k)
{
    return gb_car_ref_sine_entry(k);
}

/* job kind register of the current cycle, as an upset left it */
void gb_car_ref_upset(int model, int kind)
{
    if (valid(model))
        gb_car_ref_upset_kind(models[model], kind);
}
