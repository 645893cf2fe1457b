/* Goatsbeard-TTC measurement latch reference model */
#ifndef GB_MEAS_MODEL_H
#define GB_MEAS_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GB_MEAS_REF_WORDS 19
#define GB_MEAS_REF_MAX_CHAN 2
#define GB_MEAS_REF_QUEUE 2

/* trigger sources, as the bits of record word 1 above bit 16 */
#define GB_MEAS_REF_SRC_PERIODIC 1
#define GB_MEAS_REF_SRC_EXTERNAL 2
#define GB_MEAS_REF_SRC_REGISTER 4

typedef struct {
    uint32_t epoch;
    uint32_t chip;
    uint32_t frac;
    uint64_t dop_phase;
    uint32_t dop_word;
    uint32_t state;
    int srst;
    int code_lock;
    int carr_lock;
    int frame_lock;
} gb_meas_ref_chan_t;

typedef struct {
    uint32_t chip;
    uint32_t frac;
    uint32_t epoch;
    int slaved;
} gb_meas_ref_tx_t;

/* return-link carrier outputs and its active control bits */
typedef struct {
    uint32_t phase;
    uint32_t src_word;
    uint32_t residue;
    int follow;
    int pending;
    int coh_en;
    int coh_ch;
} gb_meas_ref_car_t;

typedef struct {
    int nch;

    /* inputs of the cycle being stepped */
    gb_meas_ref_chan_t chan[GB_MEAS_REF_MAX_CHAN];
    gb_meas_ref_tx_t tx;
    gb_meas_ref_car_t car;

    /* state */
    uint64_t time;
    uint32_t period_count;
    int ext_prev;
    int pending;
    uint32_t queue[GB_MEAS_REF_QUEUE][GB_MEAS_REF_WORDS];
    int queue_count;
    uint32_t snapshot[GB_MEAS_REF_WORDS];
    uint32_t seq;
    uint32_t drops;
    int evt_record;
    int evt_drop;
} gb_meas_ref_t;

void gb_meas_ref_reset(gb_meas_ref_t *m, int nch);
void gb_meas_ref_pack_words(const gb_meas_ref_t *m, uint64_t time, int sources, uint32_t drops, uint32_t seq,
                   uint32_t words[GB_MEAS_REF_WORDS]);
/* one clock edge: the inputs set in m are those of the cycle that ends */
void gb_meas_ref_step_cycle(gb_meas_ref_t *m, uint32_t ctrl, uint32_t period, int reg_trig, int ext_level, int dma_ready);

#ifdef __cplusplus
}
#endif

#endif
