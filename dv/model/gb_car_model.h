/* Goatsbeard-TTC return-link carrier reference model */
#ifndef GB_CAR_MODEL_H
#define GB_CAR_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GB_CAR_REF_MAX_CHAN 2
#define GB_CAR_REF_LOAD_COUNT 53
#define GB_CAR_REF_REFRESH_CYCLES 65536u

/* job kinds, as the bits of car_kind_q */
#define GB_CAR_REF_JOB_COMMIT 1
#define GB_CAR_REF_JOB_COMPARE 2
#define GB_CAR_REF_JOB_REPAY 4
#define GB_CAR_REF_JOB_REFRESH 8

/* inputs of one cycle */
typedef struct {
    int rst_n;
    int srst;
    uint32_t amp;
    int chip_on;
    int chip_neg;

    /* active words */
    int en, sign, ch;
    uint32_t m, n, cnum, cword;

    /* shadow words a commit job reads */
    int en_shadow, sign_shadow, ch_shadow;
    uint32_t m_shadow, n_shadow, cnum_shadow;
    int pending;

    uint32_t doppler[GB_CAR_REF_MAX_CHAN];
    int track[GB_CAR_REF_MAX_CHAN];
    int carr_lock[GB_CAR_REF_MAX_CHAN];
} gb_car_ref_in_t;

/* one job's operands and results, fixed at its start */
typedef struct {
    int kind;
    int count;
    uint32_t word;
    uint32_t quot, rem, repay_quot, repay_rem;
    int64_t quot_exact, repay_exact;
    int64_t take;
} gb_car_ref_job_t;

/* N*P + r + sigma*M*S - sigma*M*sum(D_src) - (N*C + K)*t for one observer */
typedef struct {
    __int128 base;
    __int128 sum_src;
    int have_base;
} gb_car_ref_track_t;

typedef struct {
    int valid;
    int rebase;
    uint32_t n, m, cnum, cword;
    int sigma;
    uint64_t time;

    gb_car_ref_track_t model, dut;

    /* N = 0: step by C only */
    int last_valid;
    uint32_t last_n, last_cword, last_phase_model, last_phase_dut;
    uint32_t last_residue_model, last_residue_dut;

    uint64_t checks, model_errors, dut_errors, rebases, ratio_jumps;
} gb_car_ref_relation_t;

typedef struct {
    int nch;

    /* registers of the current cycle */
    uint32_t phase;
    uint32_t residue;
    uint32_t quot;
    uint32_t rem;
    uint32_t src;
    uint32_t div;
    int64_t sum;
    int refresh_flag;
    uint32_t refresh_count;
    gb_car_ref_job_t job;
    uint32_t table_phase;
    int dac_i, dac_q;

    /* exact copy of the phase, with the quotients before their wrap */
    __int128 phase_exact;
    int64_t quot_exact;
    int after_reset;

    /* outputs of the current cycle, from gb_car_ref_eval */
    int in_reset;
    int follow, hold, apply, n_zero, illegal;
    int start_kind;

    /* how the current cycle steps, for the relation */
    int loads;

    gb_car_ref_relation_t rel;

    /* counts of the run */
    uint64_t jobs[4];
    uint64_t commits_holding, commits_following, commits_sum_pending, commits_n_down;
    uint64_t residue_above_n;
    uint64_t refresh_collisions;
    int64_t sum_peak;
} gb_car_ref_t;

void gb_car_ref_reset(gb_car_ref_t *m, int nch);
void gb_car_ref_eval(gb_car_ref_t *m, const gb_car_ref_in_t *in);
void gb_car_ref_step_cycle(gb_car_ref_t *m, const gb_car_ref_in_t *in);
int gb_car_ref_relation(gb_car_ref_t *m, const gb_car_ref_in_t *in, uint32_t phase, uint32_t residue, int64_t sum,
                        uint32_t src);
void gb_car_ref_upset_kind(gb_car_ref_t *m, int kind);
int gb_car_ref_engine_legal(int kind, int count);
int gb_car_ref_sine_entry(int k);
void gb_car_ref_dac_pair(uint32_t phase, uint32_t amp, int chip_on, int chip_neg, int *dac_i, int *dac_q);
void gb_car_ref_divide(int sigma, uint32_t m, int64_t x, uint32_t k, uint32_t n, uint32_t *quot, uint32_t *rem,
                       int64_t *quot_exact);

#ifdef __cplusplus
}
#endif

#endif
