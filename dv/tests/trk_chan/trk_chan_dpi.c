/* DPI glue for the tracking channel test */
#include <stdint.h>
#include "../../model/gb_model_rx.h"

#ifdef __cplusplus
extern "C" {
#endif

void trk_model_init(int fcw, int spacing);
void trk_model_set_offset(int offset);
void trk_model_set_spacing(int spacing);
void trk_model_step(int slew_valid, int slew_chips, int slew_frac);
int trk_model_cycle(int cycle, int slew_valid, int slew_chips, int slew_frac, int load_req, int abort);
void trk_model_load_end(int cycle);
int trk_model_pending(void);
int trk_model_ready(void);
int trk_model_last_chips(void);
int trk_model_last_frac(void);
int trk_model_wraps_in(int cycles);
int trk_model_strobe(int grid);
int trk_model_owed(int grid);
int trk_model_chip(void);
int trk_model_frac(void);
int trk_model_epoch(void);
void trk_model_code(int g1_taps, int g2_taps, int g1_init, int g2_init);
int trk_model_code_bit(int index);

#ifdef __cplusplus
}
#endif

#define SLEW_ALIGN 352

static gb_code_nco_t nco;
static int strobes[3];
static uint8_t chips[1023];

/* The pending slew takes effect in cycle due; due is -1 while a code load
   holds the replay generator. */
static struct {
    int pending;
    int chips;
    int frac;
    int due;
    int holding;
    int ready;
    int abort_last;
    int last_chips;
    int last_frac;
} slew;

/* a reset leaves a slew of 0 pending from the last cycle of the reset */
void trk_model_init(int fcw, int spacing)
{
    gb_code_nco_init(&nco, (uint32_t)fcw, spacing);
    strobes[0] = strobes[1] = strobes[2] = 0;
    slew.pending = 1;
    slew.chips = 0;
    slew.frac = 0;
    slew.due = SLEW_ALIGN - 1;
    slew.holding = 0;
    slew.ready = 0;
    slew.abort_last = 0;
    slew.last_chips = 0;
    slew.last_frac = 0;
}

void trk_model_set_offset(int offset) { nco.offset = (uint32_t)offset; }
void trk_model_set_spacing(int spacing) { nco.delta = (uint64_t)spacing * nco.fcw; }

/* one NCO step with a slew that takes effect in this cycle */
void trk_model_step(int slew_valid, int slew_chips, int slew_frac)
{
    gb_code_nco_step(&nco, slew_valid, slew_chips, slew_frac, strobes);
}

/* One cycle of requests, giving 1 when a slew moves the NCO in this cycle */
int trk_model_cycle(int cycle, int slew_valid, int slew_chips, int slew_frac, int load_req, int abort)
{
    int abort_first = abort && !slew.abort_last;
    int apply = 0, chips_now = 0, frac_now = 0;

    if (load_req) {
        slew.holding = 1;
        if (slew.pending && slew.due != cycle)
            slew.due = -1;
    }
    if (slew.pending && slew.due == cycle) {
        apply = 1;
        chips_now = slew.chips;
        frac_now = slew.frac;
        slew.pending = 0;
        slew.ready = 1;
    }

    /* the first cycle of an abort restarts a pending slew as one of 0 chips */
    slew.abort_last = abort;
    if (abort_first && slew.pending && !slew_valid) {
        slew.chips = 0;
        slew.frac = 0;
        slew.due = slew.holding ? -1 : cycle + SLEW_ALIGN;
    }

    if (slew_valid) {
        if (!apply && !slew.pending && slew_chips == 0) {
            apply = 1;
            frac_now = slew_frac;
        } else {
            slew.pending = 1;
            slew.chips = slew_chips;
            slew.frac = slew_frac;
            slew.due = slew.holding ? -1 : cycle + SLEW_ALIGN;
        }
    }
    if (apply) {
        slew.last_chips = chips_now;
        slew.last_frac = frac_now;
    }
    gb_code_nco_step(&nco, apply, chips_now, frac_now, strobes);
    return apply;
}

/* the hold of a load ends in the cycle before its last code bit */
void trk_model_load_end(int cycle)
{
    slew.holding = 0;
    if (slew.pending && slew.due < 0)
        slew.due = cycle - 1 + SLEW_ALIGN;
}

int trk_model_pending(void) { return slew.pending; }
int trk_model_ready(void) { return slew.ready; }
int trk_model_last_chips(void) { return slew.last_chips; }
int trk_model_last_frac(void) { return slew.last_frac; }

/* whether the step out of the cycle that many cycles ahead carries out of
   chip 1,022, with no slew on the way */
int trk_model_wraps_in(int cycles)
{
    gb_code_nco_t ahead = nco;
    int ignored[3];
    int k;
    for (k = 0; k < cycles; k++)
        gb_code_nco_step(&ahead, 0, 0, 0, ignored);
    return ahead.chip == 1022 && (uint64_t)ahead.frac + (uint32_t)(ahead.fcw + ahead.offset) >= ((uint64_t)1 << 32);
}

int trk_model_strobe(int grid) { return strobes[grid]; }
int trk_model_owed(int grid) { return nco.strobe_owed[grid]; }
int trk_model_chip(void) { return nco.chip; }
int trk_model_frac(void) { return (int)nco.frac; }
int trk_model_epoch(void) { return (int)nco.epoch; }
void trk_model_code(int g1_taps, int g2_taps, int g1_init, int g2_init)
{
    gb_code_gen(g1_taps, g2_taps, g1_init, g2_init, chips);
}
int trk_model_code_bit(int index) { return chips[index % 1023]; }
