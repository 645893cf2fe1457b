/* DPI entry points of the return-link model */
#include <stdlib.h>
#include "gb_tx_model.h"

#ifdef __cplusplus
extern "C" {
#endif
int gb_tx_ref_new(void);
void gb_tx_ref_restart(int model, int hard);
void gb_tx_ref_regs(int model, int ctrl, int sf, int frame_len, int taps, int init, int code_fcw);
void gb_tx_ref_cycle(int model, int wr_valid, int wr_data, int trk_chip, int trk_frac, int seq_track,
                     int code_lock);
void gb_tx_ref_step(int model);
int gb_tx_ref_out(int model, int what);
int gb_tx_ref_error_hi(int model);
#ifdef __cplusplus
}
#endif

#define MODELS 4
static gb_tx_ref_t *models[MODELS];
static gb_tx_ref_in_t inputs[MODELS];
static int models_used;

static int valid(int model)
{
    return model >= 0 && model < models_used;
}

int gb_tx_ref_new(void)
{
    if (models_used >= MODELS)
        return -1;
    models[models_used] = (gb_tx_ref_t *)calloc(1, sizeof(gb_tx_ref_t));
    gb_tx_ref_reset(models[models_used], 1);
    return models_used++;
}

void gb_tx_ref_restart(int model, int hard)
{
    if (valid(model))
        gb_tx_ref_reset(models[model], hard);
}

void gb_tx_ref_regs(int model, int ctrl, int sf, int frame_len, int taps, int init, int code_fcw)
{
    gb_tx_ref_in_t *in;
    if (!valid(model))
        return;
    in = &inputs[model];
    in->ctrl = (uint32_t)ctrl;
    in->sf = (uint32_t)sf;
    in->frame_len = (uint32_t)frame_len;
    in->taps = (uint32_t)taps;
    in->init = (uint32_t)init;
    in->code_fcw = (uint32_t)code_fcw;
}

void gb_tx_ref_cycle(int model, int wr_valid, int wr_data, int trk_chip, int trk_frac, int seq_track,
                     int code_lock)
{
    gb_tx_ref_in_t *in;
    if (!valid(model))
        return;
    in = &inputs[model];
    in->wr_valid = wr_valid;
    in->wr_data = (uint32_t)wr_data;
    in->trk_chip = (uint32_t)trk_chip;
    in->trk_frac = (uint32_t)trk_frac;
    in->seq_track = seq_track;
    in->code_lock = code_lock;
}

void gb_tx_ref_step(int model)
{
    if (valid(model))
        gb_tx_ref_step_cycle(models[model], &inputs[model]);
}

/* outputs of the current cycle; ready and status take this cycle's inputs */
int gb_tx_ref_out(int model, int what)
{
    gb_tx_ref_t *m;
    gb_tx_ref_in_t *in;
    if (!valid(model))
        return 0;
    m = models[model];
    in = &inputs[model];
    switch (what) {
    case 0: return gb_tx_ref_ready(m, in);
    case 1: return gb_tx_ref_boundary(m);
    case 2: return (int)gb_tx_ref_status(m, in);
    case 3: return m->evt_frame;
    case 4: return m->evt_idle;
    case 5: return m->evt_slot_free;
    case 6: return m->dac_neg;
    case 7: return (int)m->n;
    case 8: return (int)m->f;
    case 9: return (int)m->e_count;
    case 10: return m->slaved;
    case 11: return m->dac_chip_first;
    case 12: return m->dac_code_bit;
    case 13: return m->dac_symbol_first;
    case 14: return m->dac_frame_first;
    case 15: return m->dac_sending;
    case 16: return (int)m->last_step;
    case 17: return m->last_mode_slaved;
    case 18: return m->steering;
    case 19: return m->sending;
    case 20: return m->kind;
    case 21: return m->dac_chip_n;
    default: return 0;
    }
}

int gb_tx_ref_error_hi(int model)
{
    return valid(model) ? (int)(models[model]->last_error >> 32) : 0;
}
