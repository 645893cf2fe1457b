/* Trial settings and ADC stimulus for the acquisition target runs */
#include <math.h>
#include <stdlib.h>
#include "gb_model_rx.h"

#ifdef __cplusplus
extern "C" {
#endif

void tgt_trial_seed(int seed, int trial);
double tgt_uniform(void);
void tgt_stim_open(int seed, double chip_snr_db, double doppler_hz, double carrier_phase,
                   double code_phase, int sf, int symbol_count);
int tgt_stim_next(void);
long long tgt_stim_count(void);
double tgt_stim_phase(long long n);
int tgt_stim_clips(void);
void tgt_stim_close(void);

#ifdef __cplusplus
}
#endif

static gb_rng_t trial_rng;
static gb_stim_t *stim;

/* one stream per trial, so a trial can be rerun on its own */
void tgt_trial_seed(int seed, int trial)
{
    uint64_t mix = ((uint64_t)(unsigned)seed << 32) ^ (uint64_t)(unsigned)trial ^ 0x7A26E7D1C0FFEEULL;
    gb_rng_seed(&trial_rng, mix);
}

double tgt_uniform(void)
{
    return gb_rng_uniform(&trial_rng);
}

void tgt_stim_open(int seed, double chip_snr_db, double doppler_hz, double carrier_phase,
                   double code_phase, int sf, int symbol_count)
{
    gb_stim_cfg_t cfg;
    int *symbols = 0;
    int k;

    gb_stim_free(stim);
    gb_stim_default(&cfg);
    cfg.seed = (uint64_t)(unsigned)seed;
    cfg.chip_snr_db = chip_snr_db;
    cfg.doppler_hz = doppler_hz;
    cfg.carrier_phase_cyc = carrier_phase;
    cfg.code_phase_chips = code_phase;
    cfg.sf = sf;
    cfg.m0 = 0;
    stim = gb_stim_create(&cfg);

    /* data symbols from the trial stream */
    if (symbol_count > 0) {
        symbols = (int *)malloc(sizeof(int) * (size_t)symbol_count);
        for (k = 0; k < symbol_count; k++)
            symbols[k] = (gb_rng_next(&trial_rng) >> 63) ? -1 : 1;
        gb_stim_set_symbols(stim, symbols, symbol_count);
        free(symbols);
    }
}

int tgt_stim_next(void)
{
    if (!stim)
        return 0;
    return gb_stim_sample(stim);
}

/* samples taken so far, which is the index of the next one */
long long tgt_stim_count(void)
{
    return (long long)gb_stim_index(stim);
}

double tgt_stim_phase(long long n)
{
    return gb_stim_code_phase_at(stim, (int64_t)n);
}

int tgt_stim_clips(void)
{
    return gb_stim_clips(stim);
}

void tgt_stim_close(void)
{
    gb_stim_free(stim);
    stim = 0;
}
