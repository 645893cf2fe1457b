/* DPI entry points of the measurement latch model */
#include <stdlib.h>
#include "gb_meas_model.h"

#ifdef __cplusplus
extern "C" {
#endif

int gb_meas_ref_new(int nch);
void gb_meas_ref_restart(int model);
void gb_meas_ref_chan(int model, int chan, int epoch, int chip, int frac, int dop_hi, int dop_lo, int dop_word,
                      int state, int srst, int code_lock, int carr_lock, int frame_lock);
void gb_meas_ref_tx(int model, int chip, int frac, int epoch, int slaved);
void gb_meas_ref_car(int model, int phase, int src_word, int residue, int follow, int pending, int coh_en,
                     int coh_ch);
void gb_meas_ref_step(int model, int ctrl, int period, int reg_trig, int ext_level, int dma_ready);
int gb_meas_ref_valid(int model);
int gb_meas_ref_queue_word(int model, int index);
int gb_meas_ref_snap_word(int model, int index);
int gb_meas_ref_seq(int model);
int gb_meas_ref_drops(int model);
int gb_meas_ref_evt_record(int model);
int gb_meas_ref_evt_drop(int model);
int gb_meas_ref_queue_count(int model);
int gb_meas_ref_pending(int model);
int gb_meas_ref_time_lo(int model);
void gb_meas_ref_set_time(int model, int hi, int lo);

#ifdef __cplusplus
}
#endif

#define MODELS 8

static gb_meas_ref_t models[MODELS];
static int models_used;

static gb_meas_ref_t *slot(int model)
{
    return (model >= 0 && model < models_used) ? &models[model] : &models[0];
}

int gb_meas_ref_new(int nch)
{
    if (models_used >= MODELS)
        return -1;
    gb_meas_ref_reset(&models[models_used], nch);
    return models_used++;
}

void gb_meas_ref_restart(int model)
{
    gb_meas_ref_t *m = slot(model);
    gb_meas_ref_reset(m, m->nch);
}

void gb_meas_ref_chan(int model, int chan, int epoch, int chip, int frac, int dop_hi, int dop_lo, int dop_word,
                      int state, int srst, int code_lock, int carr_lock, int frame_lock)
{
    gb_meas_ref_chan_t *ch;
    if (chan < 0 || chan >= GB_MEAS_REF_MAX_CHAN)
        return;
    ch = &slot(model)->chan[chan];
    ch->epoch = (uint32_t)epoch;
    ch->chip = (uint32_t)chip;
    ch->frac = (uint32_t)frac;
    ch->dop_phase = ((uint64_t)(uint32_t)dop_hi << 32) | (uint32_t)dop_lo;
    ch->dop_word = (uint32_t)dop_word;
    ch->state = (uint32_t)state;
    ch->srst = srst;
    ch->code_lock = code_lock;
    ch->carr_lock = carr_lock;
    ch->frame_lock = frame_lock;
}

void gb_meas_ref_tx(int model, int chip, int frac, int epoch, int slaved)
{
    gb_meas_ref_tx_t *tx = &slot(model)->tx;
    tx->chip = (uint32_t)chip;
    tx->frac = (uint32_t)frac;
    tx->epoch = (uint32_t)epoch;
    tx->slaved = slaved;
}

void gb_meas_ref_car(int model, int phase, int src_word, int residue, int follow, int pending, int coh_en,
                     int coh_ch)
{
    gb_meas_ref_car_t *car = &slot(model)->car;
    car->phase = (uint32_t)phase;
    car->src_word = (uint32_t)src_word;
    car->residue = (uint32_t)residue;
    car->follow = follow;
    car->pending = pending;
    car->coh_en = coh_en;
    car->coh_ch = coh_ch;
}

void gb_meas_ref_step(int model, int ctrl, int period, int reg_trig, int ext_level, int dma_ready)
{
    gb_meas_ref_step_cycle(slot(model), (uint32_t)ctrl, (uint32_t)period, reg_trig, ext_level, dma_ready);
}

int gb_meas_ref_valid(int model)
{
    return slot(model)->queue_count > 0;
}

int gb_meas_ref_queue_word(int model, int index)
{
    gb_meas_ref_t *m = slot(model);
    if (m->queue_count == 0 || index < 0 || index >= GB_MEAS_REF_WORDS)
        return 0;
    return (int)m->queue[0][index];
}

int gb_meas_ref_snap_word(int model, int index)
{
    if (index < 0 || index >= GB_MEAS_REF_WORDS)
        return 0;
    return (int)slot(model)->snapshot[index];
}

int gb_meas_ref_seq(int model)
{
    return (int)slot(model)->seq;
}

int gb_meas_ref_drops(int model)
{
    return (int)slot(model)->drops;
}

int gb_meas_ref_evt_record(int model)
{
    return slot(model)->evt_record;
}

int gb_meas_ref_evt_drop(int model)
{
    return slot(model)->evt_drop;
}

int gb_meas_ref_queue_count(int model)
{
    return slot(model)->queue_count;
}

int gb_meas_ref_pending(int model)
{
    return slot(model)->pending;
}

int gb_meas_ref_time_lo(int model)
{
    return (int)(uint32_t)slot(model)->time;
}

/* the sample counter as the testbench deposits it into every copy, 48 bits */
void gb_meas_ref_set_time(int model, int hi, int lo)
{
    slot(model)->time = (((uint64_t)(uint32_t)hi & 0xFFFF) << 32) | (uint32_t)lo;
}
