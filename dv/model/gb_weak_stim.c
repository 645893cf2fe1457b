/* Chip codes of the prompt and early grids for the weak-search unit test */
#include <math.h>
#include <stdlib.h>
#include "gb_model_weak.h"

#define GB_PI 3.14159265358979323846

/* Data bits are drawn from their own generator so the noise seed leaves them alone. */
static int chipgen_data(gb_weak_chipgen_t *g, int64_t received_chip)
{
    int64_t rel = received_chip - g->m0;
    int64_t bit = rel >= 0 ? rel / g->sf : -((-rel + g->sf - 1) / g->sf);
    uint64_t x = (uint64_t)(bit + 0x100000) * 0x9E3779B97F4A7C15ULL ^ g->data_seed;
    x ^= x >> 31;
    x *= 0xBF58476D1CE4E5B9ULL;
    x ^= x >> 29;
    return g->data_on ? ((x >> 40) & 1 ? -1 : 1) : 1;
}

/* received value over local chip time [t0, t1), as a complex pair */
static void chipgen_span(gb_weak_chipgen_t *g, double t0, double t1, double *re, double *im)
{
    double sum = 0.0;
    double t = t0;
    double mid, phase;
    while (t < t1) {
        double p = g->code_offset + t * (1.0 + g->code_rate);
        double next_chip = floor(p) + 1.0;
        double t_next = (next_chip - g->code_offset) / (1.0 + g->code_rate);
        double end = t_next < t1 ? t_next : t1;
        int64_t k = (int64_t)floor(p);
        int code = g->chips[((k % 1023) + 1023) % 1023] ? -1 : 1;
        if (end <= t)
            end = t1;
        sum += (end - t) * code * chipgen_data(g, k);
        t = end;
    }
    mid = 0.5 * (t0 + t1);
    phase = 2.0 * GB_PI * (g->carrier_cyc_per_chip * mid + g->carrier_phase);
    *re = g->amp * sum * 2.0 * cos(phase);
    *im = g->amp * sum * 2.0 * sin(phase);
}

static void chipgen_half(gb_weak_chipgen_t *g, int64_t m, double *re, double *im)
{
    chipgen_span(g, 0.5 * (double)m, 0.5 * (double)(m + 1), re, im);
    if (g->sigma > 0.0) {
        *re += g->sigma * gb_rng_gauss(&g->rng);
        *im += g->sigma * gb_rng_gauss(&g->rng);
    }
}

static int chipgen_quant(const gb_weak_chipgen_t *g, double x)
{
    double v = floor(x / g->step);
    if (v > 7.0)
        v = 7.0;
    if (v < -8.0)
        v = -8.0;
    return (int)v;
}

void gb_weak_chipgen_init(gb_weak_chipgen_t *g, uint64_t seed, double snr_db, double code_offset,
                          double doppler_hz, double code_rate, int sf, int m0, int taps, int init,
                          double step)
{
    gb_rng_seed(&g->rng, seed);
    gb_code_gen(taps & 0x3FF, (taps >> 16) & 0x3FF, init & 0x3FF, (init >> 16) & 0x3FF, g->chips);
    g->sigma = 1.0;
    g->amp = snr_db > 90.0 ? 1.0 : sqrt(pow(10.0, snr_db / 10.0));
    if (snr_db > 90.0)
        g->sigma = 0.0;
    g->code_offset = code_offset;
    g->code_rate = code_rate;
    g->carrier_cyc_per_chip = doppler_hz / GB_CHIP_HZ;
    g->carrier_phase = 0.1;
    g->sf = sf < 1 ? 1 : sf;
    g->m0 = m0;
    g->data_on = 1;
    g->data_seed = seed * 0x2545F4914F6CDD1DULL + 7;
    g->step = step;
    g->half = 0;
    chipgen_half(g, -1, &g->prev_re, &g->prev_im);
}

/* Codes of local chip k on both grids: early chip k spans [k - 1/2, k + 1/2)
   and prompt chip k spans [k, k + 1), in units of local chips. */
void gb_weak_chipgen_next(gb_weak_chipgen_t *g, int *prompt_i, int *prompt_q, int *early_i,
                          int *early_q)
{
    double a_re, a_im, b_re, b_im;
    chipgen_half(g, g->half, &a_re, &a_im);
    chipgen_half(g, g->half + 1, &b_re, &b_im);
    *early_i = chipgen_quant(g, g->prev_re + a_re);
    *early_q = chipgen_quant(g, g->prev_im + a_im);
    *prompt_i = chipgen_quant(g, a_re + b_re);
    *prompt_q = chipgen_quant(g, a_im + b_im);
    g->prev_re = b_re;
    g->prev_im = b_im;
    g->half += 2;
}
