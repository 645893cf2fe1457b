/* Goatsbeard-TTC receive-side reference model */
#ifndef GB_MODEL_RX_H
#define GB_MODEL_RX_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* seeded random numbers */
typedef struct {
    uint64_t s[4];
    int have_spare;
    double spare;
} gb_rng_t;

void gb_rng_seed(gb_rng_t *rng, uint64_t seed);
uint64_t gb_rng_next(gb_rng_t *rng);
double gb_rng_uniform(gb_rng_t *rng);
double gb_rng_gauss(gb_rng_t *rng);

/* Gold code */
void gb_code_gen(int g1_taps, int g2_taps, int g1_init, int g2_init, uint8_t chips[1023]);

/* ADC stimulus */
typedef struct {
    uint64_t seed;
    double chip_snr_db;        /* > 90 means no noise */
    double doppler_hz;         /* carrier Doppler at sample 0 */
    double doppler_rate_hz_s;
    double carrier_phase_cyc;  /* carrier phase at sample 0, cycles */
    double code_phase_chips;   /* code phase at sample 0, chips, 0 to 1023 */
    double rf_hz;              /* RF carrier for code Doppler */
    double rms_fraction;       /* total RMS over full scale (511) */
    int sf;
    int m0;
    int g1_taps, g2_taps, g1_init, g2_init;
    int signal_off;            /* noise only */
} gb_stim_cfg_t;

typedef struct gb_stim gb_stim_t;

void gb_stim_default(gb_stim_cfg_t *cfg);
gb_stim_t *gb_stim_create(const gb_stim_cfg_t *cfg);
void gb_stim_free(gb_stim_t *st);
void gb_stim_set_symbols(gb_stim_t *st, const int *symbols, int count);
int gb_stim_sample(gb_stim_t *st);
int64_t gb_stim_index(const gb_stim_t *st);
double gb_stim_code_phase_at(const gb_stim_t *st, int64_t n);
double gb_stim_doppler_at(const gb_stim_t *st, int64_t n);
double gb_stim_amplitude(const gb_stim_t *st);
double gb_stim_noise_sigma(const gb_stim_t *st);
int gb_stim_clips(const gb_stim_t *st);

#define GB_FS_HZ 81.92e6
#define GB_IF_HZ 140.0e6
#define GB_CHIP_HZ 3.069e6

#ifdef __cplusplus
}
#endif

#endif
