/* DPI entry points of the receive-side model */
#include <math.h>
#include <stdlib.h>
#include "gb_model_rx.h"

#ifdef __cplusplus
extern "C" {
#endif

void *gb_stim_new(int seed, double chip_snr_db, double doppler_hz, double doppler_rate,
                  double carrier_phase, double code_phase, int sf, int m0, int taps, int init);
void gb_stim_signal_off(void *handle, int off);
void gb_stim_push_symbol(void *handle, int value);
void gb_stim_random_symbols(void *handle, int count, int seed);
int gb_stim_next_sample(void *handle);
double gb_stim_true_code_phase(void *handle);
double gb_stim_true_doppler(void *handle);
double gb_stim_true_symbol_phase(void *handle);
int gb_stim_clip_count(void *handle);
void gb_stim_delete(void *handle);
int gb_code_chip(int taps, int init, int index);
void gb_fft_vec_gen(int kind, int log2n, int seed);
int gb_fft_vec_in(int index);
int gb_fft_vec_run(int log2n, int scale_fixed, int sched);
int gb_fft_vec_out(int index);
void gb_srchm_start(int nlog2, int klog2, int dwells, int accept, int passes, int theta,
                    int code_start, int taps, int init);
int gb_srchm_chip(int code_i, int code_q, int index);
int gb_srchm_obs_pop(int *index, long long *rn, int *amag, int *hit);
int gb_srchm_found(void);
int gb_srchm_target(void);
long long gb_srchm_peak(void);
int gb_srchm_pass(void);
void gb_dpi_seed(int seed);
double gb_dpi_gauss(void);

#ifdef __cplusplus
}
#endif

typedef struct {
    gb_stim_t *st;
    gb_stim_cfg_t cfg;
    int *symbols;
    int count;
    int cap;
    gb_stim_bit_fn bit_at;
    void *bit_context;
} dpi_stim_t;

/* Generator is built on first use so symbols can be pushed after creation. */
static gb_stim_t *dpi_stim(dpi_stim_t *d)
{
    if (!d->st) {
        d->st = gb_stim_create(&d->cfg);
        gb_stim_set_symbols(d->st, d->symbols, d->count);
        if (d->bit_at)
            gb_stim_set_bits(d->st, d->bit_at, d->bit_context);
    }
    return d->st;
}

/* data bits from a source in C, such as a telecommand stream */
void gb_stim_dpi_bits(void *handle, gb_stim_bit_fn bit_at, void *context)
{
    dpi_stim_t *d = (dpi_stim_t *)handle;
    d->bit_at = bit_at;
    d->bit_context = context;
    if (d->st)
        gb_stim_set_bits(d->st, bit_at, context);
}

void *gb_stim_new(int seed, double chip_snr_db, double doppler_hz, double doppler_rate,
                  double carrier_phase, double code_phase, int sf, int m0, int taps, int init)
{
    dpi_stim_t *d = (dpi_stim_t *)calloc(1, sizeof(dpi_stim_t));
    gb_stim_default(&d->cfg);
    d->cfg.seed = (uint64_t)(unsigned)seed;
    d->cfg.chip_snr_db = chip_snr_db;
    d->cfg.doppler_hz = doppler_hz;
    d->cfg.doppler_rate_hz_s = doppler_rate;
    d->cfg.carrier_phase_cyc = carrier_phase;
    d->cfg.code_phase_chips = code_phase;
    d->cfg.sf = sf;
    d->cfg.m0 = m0;
    d->cfg.g1_taps = taps & 0x3FF;
    d->cfg.g2_taps = (taps >> 16) & 0x3FF;
    d->cfg.g1_init = init & 0x3FF;
    d->cfg.g2_init = (init >> 16) & 0x3FF;
    return d;
}

void gb_stim_signal_off(void *handle, int off)
{
    ((dpi_stim_t *)handle)->cfg.signal_off = off;
}

void gb_stim_push_symbol(void *handle, int value)
{
    dpi_stim_t *d = (dpi_stim_t *)handle;
    if (d->count == d->cap) {
        d->cap = d->cap ? 2 * d->cap : 64;
        d->symbols = (int *)realloc(d->symbols, sizeof(int) * (size_t)d->cap);
    }
    d->symbols[d->count++] = value;
}

void gb_stim_random_symbols(void *handle, int count, int seed)
{
    gb_rng_t rng;
    int k;
    gb_rng_seed(&rng, (uint64_t)(unsigned)seed ^ 0x5EED5EEDULL);
    for (k = 0; k < count; k++)
        gb_stim_push_symbol(handle, (gb_rng_next(&rng) >> 63) ? -1 : 1);
}

int gb_stim_next_sample(void *handle)
{
    return gb_stim_sample(dpi_stim((dpi_stim_t *)handle));
}

/* truth at the sample last returned */
double gb_stim_true_code_phase(void *handle)
{
    gb_stim_t *st = dpi_stim((dpi_stim_t *)handle);
    int64_t n = gb_stim_index(st);
    return gb_stim_code_phase_at(st, n > 0 ? n - 1 : 0);
}

double gb_stim_true_symbol_phase(void *handle)
{
    gb_stim_t *st = dpi_stim((dpi_stim_t *)handle);
    int64_t n = gb_stim_index(st);
    return gb_stim_symbol_phase_at(st, n > 0 ? n - 1 : 0);
}

double gb_stim_true_doppler(void *handle)
{
    gb_stim_t *st = dpi_stim((dpi_stim_t *)handle);
    int64_t n = gb_stim_index(st);
    return gb_stim_doppler_at(st, n > 0 ? n - 1 : 0);
}

int gb_stim_clip_count(void *handle)
{
    return gb_stim_clips(dpi_stim((dpi_stim_t *)handle));
}

void gb_stim_delete(void *handle)
{
    dpi_stim_t *d = (dpi_stim_t *)handle;
    gb_stim_free(d->st);
    free(d->symbols);
    free(d);
}

int gb_code_chip(int taps, int init, int index)
{
    uint8_t chips[1023];
    gb_code_gen(taps & 0x3FF, (taps >> 16) & 0x3FF, init & 0x3FF, (init >> 16) & 0x3FF, chips);
    return chips[((index % 1023) + 1023) % 1023];
}

/* FFT vectors: 0 tone, 1 noise, 2 full scale, 3 impulse, 4 small noise, 5 small impulse */
static int32_t fft_in_re[16384], fft_in_im[16384];
static int32_t fft_out_re[16384], fft_out_im[16384];

static int32_t clip_part(double x, int lo, int hi)
{
    x = floor(x + 0.5);
    if (x < lo)
        return lo;
    if (x > hi)
        return hi;
    return (int32_t)x;
}

void gb_fft_vec_gen(int kind, int log2n, int seed)
{
    const double pi = 3.14159265358979323846;
    int n = 1 << log2n;
    int k;
    double f = n / 8 + 0.37;
    gb_rng_t rng;
    gb_rng_seed(&rng, (uint64_t)(unsigned)seed * 7919 + (uint64_t)kind * 131 + (uint64_t)log2n);
    for (k = 0; k < n; k++) {
        fft_in_re[k] = 0;
        fft_in_im[k] = 0;
        switch (kind) {
        case 0:
            fft_in_re[k] = clip_part(12000.0 * cos(2.0 * pi * f * k / n), -16384, 16383);
            fft_in_im[k] = clip_part(12000.0 * sin(2.0 * pi * f * k / n), -16384, 16383);
            break;
        case 1:
            fft_in_re[k] = clip_part(3000.0 * gb_rng_gauss(&rng), -16384, 16383);
            fft_in_im[k] = clip_part(3000.0 * gb_rng_gauss(&rng), -16384, 16383);
            break;
        case 2:
            fft_in_re[k] = (gb_rng_next(&rng) >> 63) ? -16384 : 16383;
            fft_in_im[k] = (gb_rng_next(&rng) >> 63) ? -16384 : 16383;
            break;
        case 3:
            if (k == 5) {
                fft_in_re[k] = 16383;
                fft_in_im[k] = -16384;
            }
            break;
        case 4:
            fft_in_re[k] = clip_part(200.0 * gb_rng_gauss(&rng), -16384, 16383);
            fft_in_im[k] = clip_part(200.0 * gb_rng_gauss(&rng), -16384, 16383);
            break;
        default:
            if (k == 5) {
                fft_in_re[k] = 1024;
                fft_in_im[k] = -1024;
            }
            break;
        }
    }
}

int gb_fft_vec_in(int index)
{
    return (int)(((uint32_t)(fft_in_re[index] & 0xFFFF) << 16) | (uint32_t)(fft_in_im[index] & 0xFFFF));
}

int gb_fft_vec_run(int log2n, int scale_fixed, int sched)
{
    return gb_fft_model(fft_in_re, fft_in_im, fft_out_re, fft_out_im, log2n, scale_fixed, sched, 0, 0);
}

int gb_fft_vec_out(int index)
{
    return (int)(((uint32_t)(fft_out_re[index] & 0xFFFF) << 16) | (uint32_t)(fft_out_im[index] & 0xFFFF));
}

/* search job model for the search testbench */
static gb_srch_job_t srch_job;
static gb_rng_t dpi_rng;

void gb_srchm_start(int nlog2, int klog2, int dwells, int accept, int passes, int theta,
                    int code_start, int taps, int init)
{
    uint8_t chips[1023];
    gb_code_gen(taps & 0x3FF, (taps >> 16) & 0x3FF, init & 0x3FF, (init >> 16) & 0x3FF, chips);
    gb_srch_job_start(&srch_job, nlog2, klog2, dwells, accept, passes, theta, code_start, chips);
}

int gb_srchm_chip(int code_i, int code_q, int index)
{
    return gb_srch_job_chip(&srch_job, code_i, code_q, index);
}

int gb_srchm_obs_pop(int *index, long long *rn, int *amag, int *hit)
{
    gb_srch_obs_t o;
    if (!gb_srch_obs_pop(&srch_job, &o))
        return 0;
    *index = o.index;
    *rn = (long long)o.rn;
    *amag = (int)o.amag;
    *hit = o.hit;
    return 1;
}

int gb_srchm_found(void)
{
    return srch_job.found;
}

int gb_srchm_target(void)
{
    return srch_job.target;
}

long long gb_srchm_peak(void)
{
    return (long long)srch_job.peak_metric;
}

int gb_srchm_pass(void)
{
    return srch_job.pass;
}

void gb_dpi_seed(int seed)
{
    gb_rng_seed(&dpi_rng, (uint64_t)(unsigned)seed);
}

double gb_dpi_gauss(void)
{
    return gb_rng_gauss(&dpi_rng);
}
