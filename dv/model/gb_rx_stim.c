/* Seeded ADC stimulus for the receive channels */
#include <math.h>
#include <stdlib.h>
#include <string.h>
#include "gb_model_rx.h"

#define GB_PI 3.14159265358979323846

/* xoshiro256** seeded through splitmix64 */
static uint64_t splitmix64(uint64_t *x)
{
    uint64_t z = (*x += 0x9E3779B97F4A7C15ULL);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k)
{
    return (x << k) | (x >> (64 - k));
}

void gb_rng_seed(gb_rng_t *rng, uint64_t seed)
{
    uint64_t x = seed;
    int i;
    for (i = 0; i < 4; i++)
        rng->s[i] = splitmix64(&x);
    rng->have_spare = 0;
    rng->spare = 0.0;
}

uint64_t gb_rng_next(gb_rng_t *rng)
{
    uint64_t *s = rng->s;
    uint64_t result = rotl(s[1] * 5, 7) * 9;
    uint64_t t = s[1] << 17;
    s[2] ^= s[0];
    s[3] ^= s[1];
    s[1] ^= s[2];
    s[0] ^= s[3];
    s[2] ^= t;
    s[3] = rotl(s[3], 45);
    return result;
}

double gb_rng_uniform(gb_rng_t *rng)
{
    return (double)(gb_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

/* Box-Muller, keeping the second value for the next call */
double gb_rng_gauss(gb_rng_t *rng)
{
    double u1, u2, r;
    if (rng->have_spare) {
        rng->have_spare = 0;
        return rng->spare;
    }
    do {
        u1 = gb_rng_uniform(rng);
    } while (u1 <= 0.0);
    u2 = gb_rng_uniform(rng);
    r = sqrt(-2.0 * log(u1));
    rng->spare = r * sin(2.0 * GB_PI * u2);
    rng->have_spare = 1;
    return r * cos(2.0 * GB_PI * u2);
}

struct gb_stim {
    gb_stim_cfg_t cfg;
    uint8_t chips[1023];
    int *symbols;
    int symbol_count;
    gb_stim_bit_fn bit_at;
    void *bit_context;
    double amp;
    double sigma;
    int64_t n;
    int clips;
    gb_rng_t rng;
};

void gb_stim_default(gb_stim_cfg_t *cfg)
{
    memset(cfg, 0, sizeof(*cfg));
    cfg->seed = 1;
    cfg->chip_snr_db = 100.0;
    cfg->rf_hz = 2.2e9;
    cfg->rms_fraction = 0.25;
    cfg->sf = 1023;
    cfg->g1_taps = 0x204;
    cfg->g2_taps = 0x3A6;
    cfg->g1_init = 0x3FF;
    cfg->g2_init = 0x3FF;
}

gb_stim_t *gb_stim_create(const gb_stim_cfg_t *cfg)
{
    gb_stim_t *st = (gb_stim_t *)calloc(1, sizeof(gb_stim_t));
    double snr_real, ratio, total;
    if (!st)
        return 0;
    st->cfg = *cfg;
    if (st->cfg.sf < 1)
        st->cfg.sf = 1;
    gb_code_gen(cfg->g1_taps, cfg->g2_taps, cfg->g1_init, cfg->g2_init, st->chips);
    gb_rng_seed(&st->rng, cfg->seed);

    /* Per-sample SNR on the real IF is the chip SNR plus 3.01 dB. */
    total = cfg->rms_fraction * 511.0;
    if (cfg->signal_off) {
        st->amp = 0.0;
        st->sigma = total;
    } else if (cfg->chip_snr_db > 90.0) {
        st->amp = total * sqrt(2.0);
        st->sigma = 0.0;
    } else {
        snr_real = cfg->chip_snr_db + 10.0 * log10(2.0);
        ratio = pow(10.0, snr_real / 10.0);
        st->sigma = total / sqrt(1.0 + ratio);
        st->amp = sqrt(2.0 * ratio) * st->sigma;
    }
    return st;
}

void gb_stim_free(gb_stim_t *st)
{
    if (!st)
        return;
    free(st->symbols);
    free(st);
}

void gb_stim_set_symbols(gb_stim_t *st, const int *symbols, int count)
{
    free(st->symbols);
    st->symbols = 0;
    st->symbol_count = 0;
    if (count <= 0)
        return;
    st->symbols = (int *)malloc(sizeof(int) * (size_t)count);
    memcpy(st->symbols, symbols, sizeof(int) * (size_t)count);
    st->symbol_count = count;
}

void gb_stim_set_bits(gb_stim_t *st, gb_stim_bit_fn bit_at, void *context)
{
    st->bit_at = bit_at;
    st->bit_context = context;
}

int64_t gb_stim_index(const gb_stim_t *st)
{
    return st->n;
}

double gb_stim_doppler_at(const gb_stim_t *st, int64_t n)
{
    return st->cfg.doppler_hz + st->cfg.doppler_rate_hz_s * ((double)n / GB_FS_HZ);
}

/* continuous code phase in chips, not reduced modulo the code length */
static double code_phase_abs(const gb_stim_t *st, int64_t n)
{
    double t = (double)n / GB_FS_HZ;
    double scale = GB_CHIP_HZ / st->cfg.rf_hz;
    return st->cfg.code_phase_chips + GB_CHIP_HZ * t + scale * (st->cfg.doppler_hz * t + 0.5 * st->cfg.doppler_rate_hz_s * t * t);
}

double gb_stim_code_phase_at(const gb_stim_t *st, int64_t n)
{
    double p = fmod(code_phase_abs(st, n), 1023.0);
    if (p < 0.0)
        p += 1023.0;
    return p;
}

/* position of sample n inside its data symbol, in chips from the symbol's
   first chip, 0 to SF */
double gb_stim_symbol_phase_at(const gb_stim_t *st, int64_t n)
{
    double p = fmod(code_phase_abs(st, n) - st->cfg.m0, (double)st->cfg.sf);
    if (p < 0.0)
        p += st->cfg.sf;
    return p;
}

double gb_stim_amplitude(const gb_stim_t *st)
{
    return st->amp;
}

double gb_stim_noise_sigma(const gb_stim_t *st)
{
    return st->sigma;
}

int gb_stim_clips(const gb_stim_t *st)
{
    return st->clips;
}

static int symbol_at(const gb_stim_t *st, int64_t chip)
{
    int64_t k, rel;
    if (st->symbol_count == 0 && !st->bit_at)
        return 1;
    rel = chip - st->cfg.m0;
    k = rel >= 0 ? rel / st->cfg.sf + 1 : -((-rel + st->cfg.sf - 1) / st->cfg.sf) + 1;

    /* a bit source gives channel bit k - 1 of symbol k, without wrapping */
    if (st->bit_at)
        return st->bit_at(st->bit_context, k - 1) ? -1 : 1;

    k %= st->symbol_count;
    if (k < 0)
        k += st->symbol_count;
    return st->symbols[k] < 0 ? -1 : 1;
}

int gb_stim_sample(gb_stim_t *st)
{
    int64_t n = st->n;
    double t = (double)n / GB_FS_HZ;
    double phase, x, p;
    int64_t chip;
    int code, data, q;

    /* 140 MHz over 81.92 MHz is 875/512 cycles per sample, kept exact */
    phase = (double)((875 * (n % 512)) % 512) / 512.0;
    phase += st->cfg.carrier_phase_cyc;
    phase += fmod(st->cfg.doppler_hz * t + 0.5 * st->cfg.doppler_rate_hz_s * t * t, 1.0);

    p = code_phase_abs(st, n);
    chip = (int64_t)floor(p);
    code = st->chips[((chip % 1023) + 1023) % 1023] ? -1 : 1;
    data = symbol_at(st, chip);

    x = st->amp * code * data * cos(2.0 * GB_PI * phase);
    if (st->sigma > 0.0)
        x += st->sigma * gb_rng_gauss(&st->rng);

    /* saturate, never wrap */
    x = floor(x + 0.5);
    if (x > 511.0) {
        x = 511.0;
        st->clips++;
    } else if (x < -512.0) {
        x = -512.0;
        st->clips++;
    }
    q = (int)x;
    st->n++;
    return q;
}
