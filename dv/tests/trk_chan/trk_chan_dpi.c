/* DPI glue for the tracking channel test: code NCO and Gold code of the model */
#include <stdint.h>
#include "../../model/gb_model_rx.h"

#ifdef __cplusplus
extern "C" {
#endif

void trk_model_init(int fcw, int spacing);
void trk_model_set_offset(int offset);
void trk_model_set_spacing(int spacing);
void trk_model_step(int slew_valid, int slew_chips, int slew_frac);
int trk_model_strobe(int grid);
int trk_model_chip(void);
int trk_model_frac(void);
int trk_model_epoch(void);
void trk_model_code(int g1_taps, int g2_taps, int g1_init, int g2_init);
int trk_model_code_bit(int index);

#ifdef __cplusplus
}
#endif

static gb_code_nco_t nco;
static int strobes[3];
static uint8_t chips[1023];

void trk_model_init(int fcw, int spacing)
{
    gb_code_nco_init(&nco, (uint32_t)fcw, spacing);
    strobes[0] = strobes[1] = strobes[2] = 0;
}

void trk_model_set_offset(int offset) { nco.offset = (uint32_t)offset; }
void trk_model_set_spacing(int spacing) { nco.delta = (uint64_t)spacing * nco.fcw; }
void trk_model_step(int slew_valid, int slew_chips, int slew_frac)
{
    gb_code_nco_step(&nco, slew_valid, slew_chips, slew_frac, strobes);
}
int trk_model_strobe(int grid) { return strobes[grid]; }
int trk_model_chip(void) { return nco.chip; }
int trk_model_frac(void) { return (int)nco.frac; }
int trk_model_epoch(void) { return (int)nco.epoch; }
void trk_model_code(int g1_taps, int g2_taps, int g1_init, int g2_init)
{
    gb_code_gen(g1_taps, g2_taps, g1_init, g2_init, chips);
}
int trk_model_code_bit(int index) { return chips[index % 1023]; }
