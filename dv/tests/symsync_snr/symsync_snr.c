/* Despread prompt chips at a chip SNR, and the symbol sync model on them */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include "../../model/gb_model_back.h"

#ifdef __cplusplus
extern "C" {
#endif

void sss_open(int seed, double chip_snr_db, int sf, int true_edge);
void sss_move_edge(int chips);
int sss_edge(void);
int sss_chip(void);
double sss_step(void);
void sss_model_restart(int sf, int hist_log2, int sym_passes);
int sss_model_chip(int value);
int sss_model_lock(void);
void sss_model_hold(void);
int sss_model_edge(void);
int sss_model_boundaries(void);
void sss_model_trials(int seed, double chip_snr_db, int sf, int hist_log2, int sym_passes, int trials,
                      int recovery_symbols);

#ifdef __cplusplus
}
#endif

typedef struct {
    uint64_t rng;
    double amplitude;
    double step;
    int sf;
    int edge;
    long chip;
    int data;
} chip_source_t;

static chip_source_t source;
static gbm_sym_t model;

/* counts of the last sss_model_trials, for the pass count scan */
static int last_trials;
static int last_locked;
static int last_wrong;
static double last_mean_symbols;
static long last_max_symbols;

int sss_last_trials(void) { return last_trials; }
int sss_last_locked(void) { return last_locked; }
int sss_last_wrong(void) { return last_wrong; }
double sss_last_mean_symbols(void) { return last_mean_symbols; }
long sss_last_max_symbols(void) { return last_max_symbols; }

static uint64_t next64(uint64_t *state)
{
    uint64_t x = *state ? *state : 0x9E3779B97F4A7C15ull;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    *state = x;
    return x;
}

static double uniform(uint64_t *state)
{
    return ((double)(next64(state) >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(uint64_t *state)
{
    double u = uniform(state);
    double v = uniform(state);
    return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

/* AGC quantizer, mid-rise with odd levels up to 15, step in units of sigma */
static int quantize(double x, double step)
{
    int u = (int)floor(fabs(x) / step);
    if (u > 7)
        u = 7;
    return x >= 0.0 ? 2 * u + 1 : -(2 * u + 1);
}

static double level_mean(double mean, double step)
{
    double sum = 0.0;
    int u;
    for (u = 0; u < 8; u++) {
        double lo = u * step, hi = u < 7 ? (u + 1) * step : 1e9;
        double p = 0.5 * (erfc((lo - mean) / sqrt(2.0)) - erfc((hi - mean) / sqrt(2.0))) +
                   0.5 * (erfc((lo + mean) / sqrt(2.0)) - erfc((hi + mean) / sqrt(2.0)));
        sum += (2 * u + 1) * p;
    }
    return sum;
}

/* The AGC settles where |L_I| + |L_Q| averages 10 over the prompt chips,
   with the data on I after the Costas loop. */
static double agc_step(double amplitude)
{
    double lo = 0.01, hi = 40.0;
    int i;
    for (i = 0; i < 80; i++) {
        double mid = 0.5 * (lo + hi);
        if (level_mean(amplitude, mid) + level_mean(0.0, mid) > 10.0)
            lo = mid;
        else
            hi = mid;
    }
    return 0.5 * (lo + hi);
}

/* Ec/N0 is the chip SNR plus 14.26 dB, and the I arm sees twice that. */
void sss_open(int seed, double chip_snr_db, int sf, int true_edge)
{
    double ecn0 = pow(10.0, (chip_snr_db + 14.26) / 10.0);
    source.rng = 0x5851F42D4C957F2Dull * (uint64_t)(seed + 1) + (uint64_t)sf;
    source.amplitude = sqrt(2.0 * ecn0);
    source.step = agc_step(source.amplitude);
    source.sf = sf;
    source.edge = true_edge % sf;
    source.chip = 0;
    source.data = 1;
}

/* Moves the sent symbol timing, so that a locked edge is wrong from here on. */
void sss_move_edge(int chips)
{
    source.edge = ((source.edge + chips) % source.sf + source.sf) % source.sf;
}

int sss_edge(void)
{
    return source.edge;
}

double sss_step(void)
{
    return source.step;
}

int sss_chip(void)
{
    int pos = (int)((source.chip + source.sf - source.edge) % source.sf);
    if (pos == 0)
        source.data = (next64(&source.rng) >> 40) & 1 ? 1 : -1;
    source.chip++;
    return quantize(source.data * source.amplitude + gauss(&source.rng), source.step);
}

void sss_model_restart(int sf, int hist_log2, int sym_passes)
{
    gbm_sym_restart(&model, sf, hist_log2, sym_passes);
}

int sss_model_chip(int value)
{
    return gbm_sym_chip(&model, value);
}

int sss_model_lock(void)
{
    return model.lock;
}

void sss_model_hold(void)
{
    gbm_sym_hold(&model);
}

int sss_model_edge(void)
{
    return model.edge;
}

int sss_model_boundaries(void)
{
    return (int)model.boundaries;
}

static int edge_error(int edge, int true_edge, int sf)
{
    int error = ((edge - true_edge) % sf + sf) % sf;
    if (error > sf / 2)
        error -= sf;
    return error < 0 ? -error : error;
}

/* The model alone over many trials, for the expected figures. With
   recovery_symbols above 0, a lock more than one chip off is taken as one
   that frame sync cannot use: the model runs on until that many symbols have
   been sent, as the recovery counts them in TRACK without frame lock, then
   drops the edge as the recovery does and searches again, up to four
   times. */
void sss_model_trials(int seed, double chip_snr_db, int sf, int hist_log2, int sym_passes, int trials,
                      int recovery_symbols)
{
    int histogram[5] = {0, 0, 0, 0, 0};
    long long symbols_sum = 0;
    long symbols_max = 0;
    int locked = 0, t, worst = 0;
    int wrong = 0, recoveries = 0, recovered = 0, second = 0;
    long long relock_sum = 0;
    long relock_max = 0;
    uint64_t rng = 0xD1B54A32D192ED03ull + (uint64_t)seed;

    for (t = 0; t < trials; t++) {
        gbm_sym_t sym = {0};
        int edge = (int)(next64(&rng) % (uint64_t)sf);
        long chip, limit = 2000L * sf;
        gbm_sym_restart(&sym, sf, hist_log2, sym_passes);
        sss_open(seed * 1000 + t, chip_snr_db, sf, edge);
        for (chip = 0; chip < limit && !sym.lock; chip++)
            gbm_sym_chip(&sym, sss_chip());
        if (sym.lock) {
            int error = edge_error(sym.edge, edge, sf);
            int attempt;
            locked++;
            symbols_sum += chip / sf;
            if (chip / sf > symbols_max)
                symbols_max = chip / sf;
            histogram[error > 3 ? 4 : error]++;
            if (error > worst)
                worst = error;
            if (recovery_symbols > 0 && error > 1)
                wrong++;
            for (attempt = 0; recovery_symbols > 0 && error > 1 && attempt < 4; attempt++) {
                int sent = 0;
                long relock = 0;
                while (sent < recovery_symbols)
                    sent += gbm_sym_chip(&sym, sss_chip()) >= 0;
                gbm_sym_hold(&sym);
                while (!sym.lock && relock < limit) {
                    gbm_sym_chip(&sym, sss_chip());
                    relock++;
                }
                recoveries++;
                if (attempt == 1)
                    second++;
                relock_sum += relock / sf;
                if (relock / sf > relock_max)
                    relock_max = relock / sf;
                error = sym.lock ? edge_error(sym.edge, edge, sf) : sf;
                if (error <= 1)
                    recovered++;
            }
        }
    }
    last_trials = trials;
    last_locked = locked;
    last_wrong = histogram[2] + histogram[3] + histogram[4];
    last_mean_symbols = locked ? (double)symbols_sum / locked : 0.0;
    last_max_symbols = symbols_max;
    printf("MODEL symsync sf %d snr %.1f passes %d trials %d locked %d mean_symbols %.1f max_symbols %ld "
           "edge_exact %d edge_1 %d edge_2 %d edge_3 %d edge_over3 %d worst %d\n",
           sf, chip_snr_db, sym_passes, trials, locked, locked ? (double)symbols_sum / locked : 0.0, symbols_max, histogram[0],
           histogram[1], histogram[2], histogram[3], histogram[4], worst);
    if (recovery_symbols > 0)
        printf("MODELREC symsync sf %d snr %.1f passes %d wrong %d recoveries %d recovered %d second %d "
               "relock_mean %.1f relock_max %ld\n",
               sf, chip_snr_db, sym_passes, wrong, recoveries, recovered, second,
               recoveries ? (double)relock_sum / recoveries : 0.0, relock_max);
}
