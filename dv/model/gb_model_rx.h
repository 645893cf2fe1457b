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

/* channel bit of a symbol, 1 sent as -1, by symbol index from m0 on */
typedef int (*gb_stim_bit_fn)(void *context, int64_t index);

void gb_stim_default(gb_stim_cfg_t *cfg);
gb_stim_t *gb_stim_create(const gb_stim_cfg_t *cfg);
void gb_stim_free(gb_stim_t *st);
void gb_stim_set_symbols(gb_stim_t *st, const int *symbols, int count);
void gb_stim_set_bits(gb_stim_t *st, gb_stim_bit_fn bit_at, void *context);
void gb_stim_dpi_bits(void *handle, gb_stim_bit_fn bit_at, void *context);
int gb_stim_sample(gb_stim_t *st);
int64_t gb_stim_index(const gb_stim_t *st);
double gb_stim_symbol_phase_at(const gb_stim_t *st, int64_t n);
double gb_stim_code_phase_at(const gb_stim_t *st, int64_t n);
double gb_stim_doppler_at(const gb_stim_t *st, int64_t n);
double gb_stim_amplitude(const gb_stim_t *st);
double gb_stim_noise_sigma(const gb_stim_t *st);
int gb_stim_clips(const gb_stim_t *st);

/* receive front end */
typedef struct {
    uint32_t if_fcw;
    uint32_t theta;
    uint32_t dop;
    uint64_t dop_phase;
    int64_t sample;
    int32_t acc_i[3], acc_q[3];
    int32_t hist_i[22], hist_q[22];
    int64_t cic_i[11], cic_q[11];
} gb_ddc_t;

typedef struct {
    int32_t mi, mq;
    int dump_valid[3];
    int32_t dump_i[3], dump_q[3];
    int fq_valid;
    int32_t fq_i, fq_q;
} gb_ddc_out_t;

typedef struct {
    uint32_t fcw;
    uint32_t offset;
    uint64_t delta;
    int chip;
    uint32_t frac;
    uint32_t epoch;
    int64_t last_grid[3];
    int since_strobe[3];
    int strobe_owed[3];
} gb_code_nco_t;

void gb_ddc_sincos(uint32_t theta, int *s, int *c);
void gb_ddc_init(gb_ddc_t *d, uint32_t if_fcw);
void gb_ddc_step(gb_ddc_t *d, int x, const int strobe[3], gb_ddc_out_t *out);
int gb_agc_code(int32_t dump, int gain);
int gb_agc_next_gain(int gain, int64_t m, int window, int target);
void gb_code_nco_init(gb_code_nco_t *nco, uint32_t fcw, int spacing);
void gb_code_nco_step(gb_code_nco_t *nco, int slew_valid, int slew_chips, int slew_frac, int strobe[3]);

/* FFT engine */
void gb_fft_twiddle(int t, int32_t *wr, int32_t *wi);
int gb_fft_model(const int32_t *in_re, const int32_t *in_im, int32_t *out_re, int32_t *out_im,
                 int log2n, int scale_fixed, int sched, int *scaled_mask, int *sat_count);
double gb_fft_bound(int log2n, int scaled_mask);

/* frequency acquisition */
typedef struct {
    int peak;
    int side;
    int j;
    int32_t offset;   /* 1/64 bin */
    int32_t delta;    /* Doppler step, FCW LSBs */
    int32_t estimate; /* unweighted, FCW LSBs */
    int in_bound;
    int accepted;     /* peak at least 2^L times the mean bin power */
    uint32_t p0;
    uint64_t sum;     /* every bin power, 46 bits */
} gb_fqa_result_t;

void gb_fqa_square(int32_t i, int32_t q, int32_t *re, int32_t *im);
void gb_fqa_update(const int32_t *bin_re, const int32_t *bin_im, int weight, int bound,
                   int peak_log2, gb_fqa_result_t *res);

/* N-segment search */
typedef struct {
    int32_t t_i[64];
    int32_t t_q[64];
    int64_t z[64];
    int64_t rn;
    int64_t amag;
    int hit;
} gb_srch_result_t;

typedef struct {
    int index;
    int64_t rn;
    int64_t amag;
    int hit;
} gb_srch_obs_t;

#define GB_SRCH_OBS_MAX 64

enum { GB_SRCH_SCAN, GB_SRCH_SETTLE, GB_SRCH_VERIFY, GB_SRCH_ENDING, GB_SRCH_DONE };
enum { GB_SRCH_ACT_NONE, GB_SRCH_ACT_SLEW, GB_SRCH_ACT_DONE };

typedef struct {
    int nlog2, klog2, dwells, accept, passes, theta, code_start;
    uint8_t code[256];
    int win_i[256], win_q[256];
    int state, chip, pass;
    int t0, cand, have_cand;
    int64_t cand_rn, cand_a, prev_rn, prev_a;
    int crossings, dwell;
    int end_chip, success;
    int found, target;
    int64_t peak_metric;
    int64_t obs_total;
    gb_srch_obs_t obs[GB_SRCH_OBS_MAX];
    int obs_head, obs_count;
} gb_srch_job_t;

int gb_srch_level(int code4);
int gb_srch_mag(int level_i, int level_q);
void gb_srch_direct(const int *win_i, const int *win_q, const uint8_t *code, int nlog2,
                    int theta, gb_srch_result_t *res);
void gb_srch_job_start(gb_srch_job_t *job, int nlog2, int klog2, int dwells, int accept,
                       int passes, int theta, int code_start, const uint8_t *local_code);
int gb_srch_job_chip(gb_srch_job_t *job, int code_i, int code_q, int index);
int gb_srch_obs_pop(gb_srch_job_t *job, gb_srch_obs_t *o);

#define GB_FS_HZ 81.92e6
#define GB_IF_HZ 140.0e6
#define GB_CHIP_HZ 3.069e6

#ifdef __cplusplus
}
#endif

#endif
