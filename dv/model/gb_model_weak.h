/* Goatsbeard-TTC weak-signal search reference model */
#ifndef GB_MODEL_WEAK_H
#define GB_MODEL_WEAK_H

#include <stdint.h>
#include "gb_model_rx.h"

#ifdef __cplusplus
extern "C" {
#endif

#define GB_WEAK_HYP 32
#define GB_WEAK_BINS 128
#define GB_WEAK_CELLS 4096
#define GB_WEAK_RING 4
#define GB_WEAK_BIT_RING 64

/* chip codes of the prompt and early grids, early half a chip ahead */
typedef struct {
    gb_rng_t rng;
    uint8_t chips[1023];
    double amp, sigma;
    double code_offset;          /* received code phase at local chip time 0 */
    double code_rate;            /* relative code Doppler */
    double carrier_cyc_per_chip;
    double carrier_phase;
    int sf, m0, data_on;
    uint64_t data_seed;
    double step;
    int64_t half;
    double prev_re, prev_im;
} gb_weak_chipgen_t;

void gb_weak_chipgen_init(gb_weak_chipgen_t *g, uint64_t seed, double snr_db, double code_offset,
                          double doppler_hz, double code_rate, int sf, int m0, int taps, int init,
                          double step);
void gb_weak_chipgen_next(gb_weak_chipgen_t *g, int *prompt_i, int *prompt_q, int *early_i,
                          int *early_q);

/* settings latched at a visit start */
typedef struct {
    int sf;
    int parts;      /* P, 1 .. 128 */
    int bits;       /* Q, 1 .. 256 */
    int alpha;      /* 1/256 */
    int verify;     /* V */
    uint32_t step;  /* sub-band step, Doppler word */
    int aid;        /* AID_RATIO */
} gb_weak_visit_cfg_t;

/* one decision */
typedef struct {
    int valid;
    int kind;       /* 0 detection, 1.. verification dwell number */
    int first_bit;  /* bit of the visit that began the dwell */
    int last_bit;   /* the dwell's Q-th stored bit */
    uint32_t total; /* T */
    uint32_t absdev;/* U */
    int peak;
    int peak_addr;
    int mean;
    int spread;
    int pass;       /* threshold test */
    int found;      /* FOUND bit: the test, and for a verification dwell the cell checks */
    uint32_t stat[4];
} gb_weak_decision_t;

enum { GB_WEAK_IDLE, GB_WEAK_DWELL, GB_WEAK_DECIDE, GB_WEAK_VISIT_END, GB_WEAK_DONE };

typedef struct {
    /* latched at the request rise */
    int blocks;
    int block_start;
    int subbands;
    uint32_t centre;
    uint8_t code[1023];

    /* visit */
    int visit;
    int visits;
    int block;
    int sigma;
    uint32_t word;
    gb_weak_visit_cfg_t cfg;
    int psh;

    /* pairs and partial sums */
    int64_t pair;       /* pairs seen since pair 0 */
    int bit;            /* bit of the next pair */
    int frac;           /* fractional counter */
    int part;           /* partial sum of the next pair */
    int32_t run_re[GB_WEAK_HYP], run_im[GB_WEAK_HYP];
    int32_t pmf_re[GB_WEAK_RING][GB_WEAK_HYP][GB_WEAK_BINS];
    int32_t pmf_im[GB_WEAK_RING][GB_WEAK_HYP][GB_WEAK_BINS];
    int pmf_parts_done[GB_WEAK_RING];  /* completed partial sums of the bit */
    int ring_bit[GB_WEAK_RING];        /* bit held in each ring slot, -1 none */
    int32_t bin_re[GB_WEAK_RING][GB_WEAK_HYP][GB_WEAK_BINS];
    int32_t bin_im[GB_WEAK_RING][GB_WEAK_HYP][GB_WEAK_BINS];
    int bins_ready[GB_WEAK_RING];
    int half_bit[2];                   /* bit stored in each half, -1 none */

    /* dwells */
    int state;
    int dwell_kind;
    int dwell_first;
    int dwell_stored;
    int next_dwell_bit;
    int stored[GB_WEAK_BIT_RING];  /* per recent bit: 1 stored, 0 skipped, -1 not requested */
    int requested_bit;   /* last bit for which a request is expected, -1 none */
    uint16_t cell[GB_WEAK_CELLS];
    int cells_bit;       /* last bit accumulated into cell[] */
    int cells_fresh;     /* the next stored bit starts a dwell */
    int det_h, det_b;
    int verify_left;

    gb_weak_decision_t last;
    int decisions;
    int found;
    int win_h, win_b;
    int last_decision_bit;
    int errors;
    char note[256];
} gb_weak_model_t;

void gb_weak_search_start(gb_weak_model_t *w, int blocks, int block_start, int subbands, uint32_t centre,
                          int taps, int init);
int gb_weak_visit_start(gb_weak_model_t *w, const gb_weak_visit_cfg_t *cfg);
int gb_weak_request_due(const gb_weak_model_t *w, int bit);
int gb_weak_request(gb_weak_model_t *w, int bit, int granted);
int gb_weak_pair(gb_weak_model_t *w, int yp_i, int yp_q, int ye_i, int ye_q);
int64_t gb_weak_drift(int n, int k, int parts, int aid);
int gb_weak_signed_bin(int b);
void gb_weak_handoff(const gb_weak_model_t *w, int64_t pair_done, int *chip, int *frac, uint32_t *word);

#ifdef __cplusplus
}
#endif

#endif
