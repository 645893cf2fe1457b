/* Tone stimulus for the frequency acquisition test and its expected update */
#include <math.h>
#include <stdint.h>
#include "../../model/gb_model_rx.h"

#ifdef __cplusplus
extern "C" {
#endif
void fqa_set_tone(int chan, double carrier_hz, double amp, double noise, int seed);
int fqa_sample_i(int chan, int n);
int fqa_sample_q(int chan, int n);
void fqa_cap_reset(void);
void fqa_cap_push(int i, int q);
int fqa_cap_count(void);
void fqa_cap_expect(int weight, int bound, int peak_log2);
int fqa_exp_accepted(void);
int fqa_exp_delta(void);
int fqa_exp_estimate(void);
int fqa_exp_in_bound(void);
int fqa_exp_peak(void);
#ifdef __cplusplus
}
#endif

#define FQA_POINTS 16384
#define FQA_CHANS 2
#define FQA_RING 65536

static const double sample_rate = 5.12e6;
static double tone_hz[FQA_CHANS];
static double tone_amp[FQA_CHANS];
static double tone_noise[FQA_CHANS];
static gb_rng_t tone_rng[FQA_CHANS];

static int32_t cap_i[FQA_POINTS], cap_q[FQA_POINTS];
static int cap_count;
static gb_fqa_result_t expected;

static int clip16(double x)
{
    long v = lround(x);
    if (v > 32767)
        return 32767;
    if (v < -32768)
        return -32768;
    return (int)v;
}

/* The baseband carrier sits at carrier_hz, so squaring puts it at twice that. */
void fqa_set_tone(int chan, double carrier_hz, double amp, double noise, int seed)
{
    tone_hz[chan] = carrier_hz;
    tone_amp[chan] = amp;
    tone_noise[chan] = noise;
    gb_rng_seed(&tone_rng[chan], (uint64_t)seed);
}

static double tone_phase(int chan, int n)
{
    return 2.0 * 3.14159265358979323846 * tone_hz[chan] * (double)n / sample_rate;
}

int fqa_sample_i(int chan, int n)
{
    return clip16(tone_amp[chan] * cos(tone_phase(chan, n)) + tone_noise[chan] * gb_rng_gauss(&tone_rng[chan]));
}

int fqa_sample_q(int chan, int n)
{
    return clip16(tone_amp[chan] * sin(tone_phase(chan, n)) + tone_noise[chan] * gb_rng_gauss(&tone_rng[chan]));
}

void fqa_cap_reset(void)
{
    cap_count = 0;
}

void fqa_cap_push(int i, int q)
{
    if (cap_count < FQA_POINTS) {
        cap_i[cap_count] = i;
        cap_q[cap_count] = q;
        cap_count++;
    }
}

int fqa_cap_count(void)
{
    return cap_count;
}

void fqa_cap_expect(int weight, int bound, int peak_log2)
{
    static int32_t in_re[FQA_POINTS], in_im[FQA_POINTS], out_re[FQA_POINTS], out_im[FQA_POINTS];
    int n, mask = 0, sat = 0;
    for (n = 0; n < FQA_POINTS; n++)
        gb_fqa_square(cap_i[n], cap_q[n], &in_re[n], &in_im[n]);
    gb_fft_model(in_re, in_im, out_re, out_im, 14, 0, 0, &mask, &sat);
    gb_fqa_update(out_re, out_im, weight, bound, peak_log2, &expected);
}

int fqa_exp_delta(void)
{
    return expected.delta;
}

int fqa_exp_estimate(void)
{
    return expected.estimate;
}

int fqa_exp_in_bound(void)
{
    return expected.in_bound;
}

int fqa_exp_accepted(void)
{
    return expected.accepted;
}

int fqa_exp_peak(void)
{
    return expected.peak;
}
