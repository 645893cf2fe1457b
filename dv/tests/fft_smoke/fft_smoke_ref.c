/* Double-precision DFT check of the FFT engine's outputs against the stated bound */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include "../../model/gb_model_rx.h"

#ifdef __cplusplus
extern "C" {
#endif
void smoke_gen(int log2n, int seed);
int smoke_in(int n);
void smoke_out(int k, int point);
int smoke_model_out(int k, int scale_fixed, int sched);
int smoke_check(int log2n, int scale_fixed, int sched, int exponent);
#ifdef __cplusplus
}
#endif

#define SMOKE_MAX 16384

static int32_t in_re[SMOKE_MAX], in_im[SMOKE_MAX];
static int32_t hw_re[SMOKE_MAX], hw_im[SMOKE_MAX];
static int32_t model_re[SMOKE_MAX], model_im[SMOKE_MAX];
static int model_mask;
static int model_ready;
static int cur_log2n;

void smoke_gen(int log2n, int seed)
{
    gb_rng_t rng;
    int n, size = 1 << log2n;
    double f = 5.25 + seed;
    gb_rng_seed(&rng, (uint64_t)seed);
    cur_log2n = log2n;
    model_ready = 0;
    for (n = 0; n < size; n++) {
        double ph = 2.0 * 3.14159265358979323846 * f * n / size;
        in_re[n] = (int32_t)lround(9000.0 * cos(ph) + 2000.0 * gb_rng_gauss(&rng));
        in_im[n] = (int32_t)lround(9000.0 * sin(ph) + 2000.0 * gb_rng_gauss(&rng));
    }
}

int smoke_in(int n)
{
    return (int)(((uint32_t)(in_re[n] & 0xFFFF) << 16) | (uint32_t)(in_im[n] & 0xFFFF));
}

void smoke_out(int k, int point)
{
    hw_re[k] = (int16_t)((uint32_t)point >> 16);
    hw_im[k] = (int16_t)(point & 0xFFFF);
}

int smoke_model_out(int k, int scale_fixed, int sched)
{
    if (!model_ready) {
        int sat = 0;
        gb_fft_model(in_re, in_im, model_re, model_im, cur_log2n, scale_fixed, sched, &model_mask, &sat);
        model_ready = 1;
    }
    return (int)(((uint32_t)(model_re[k] & 0xFFFF) << 16) | (uint32_t)(model_im[k] & 0xFFFF));
}

/* Plain O(N^2) DFT in double precision, then the bound with the model's per-stage scaling. */
int smoke_check(int log2n, int scale_fixed, int sched, int exponent)
{
    const double pi = 3.14159265358979323846;
    int size = 1 << log2n, k, n, s, bad = 0;
    double bound = 0.0, worst = 0.0, scale = ldexp(1.0, -exponent);
    for (s = 0; s < log2n; s++) {
        int unscaled = 0, later;
        for (later = s + 1; later < log2n; later++)
            unscaled += ((model_mask >> later) & 1) ? 0 : 1;
        bound += 1.5 * ldexp(1.0, unscaled);
    }
    for (k = 0; k < size; k++) {
        double re = 0.0, im = 0.0, err;
        for (n = 0; n < size; n++) {
            double ph = -2.0 * pi * (double)(((int64_t)k * n) % size) / size;
            re += in_re[n] * cos(ph) - in_im[n] * sin(ph);
            im += in_re[n] * sin(ph) + in_im[n] * cos(ph);
        }
        err = hypot(hw_re[k] - re * scale, hw_im[k] - im * scale);
        if (err > worst)
            worst = err;
        if (err > bound)
            bad++;
    }
    printf("size %d fixed %d sched %04x exponent %d: largest error %.2f LSB, bound %.1f\n", size, scale_fixed,
           sched, exponent, worst, bound);
    return bad;
}
