/* Goatsbeard-TTC return-link modulator reference model */
#ifndef GB_TX_MODEL_H
#define GB_TX_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GB_TX_REF_SLOT_WORDS 256
#define GB_TX_REF_B 65536LL

enum { GB_TX_REF_KIND_NONE, GB_TX_REF_KIND_DATA, GB_TX_REF_KIND_IDLE };

/* inputs of one cycle */
typedef struct {
    uint32_t ctrl;
    uint32_t sf;
    uint32_t frame_len;
    uint32_t taps;
    uint32_t init;
    uint32_t code_fcw;
    int wr_valid;
    uint32_t wr_data;
    uint32_t trk_chip;
    uint32_t trk_frac;
    int seq_track;
    int code_lock;
} gb_tx_ref_in_t;

typedef struct {
    /* code NCO, slave pipeline, held rate */
    uint32_t n, f, e_count;
    int64_t corr;
    int q1, q2;
    int slave_ch_prev;
    uint32_t nr1, fr1, nr2, fr2;
    int hold_valid;
    uint32_t hold;
    int slaved, steering;
    int64_t last_error;
    uint32_t last_step;
    int last_mode_slaved;
    uint8_t code[1023];

    /* FIFO */
    uint32_t words[2][GB_TX_REF_SLOT_WORDS];
    int slot_full[2];
    int slot_len[2];
    int wr_slot, wr_count, rd_slot;

    /* frame in progress, for the chip of the current cycle */
    int sending;
    int kind;
    int len;
    int len_pending;
    int sym_idx;
    int chip_idx;
    int d;
    unsigned enc;
    int g2_next;
    uint8_t idle[1024];
    int first_cycle_of_frame;
    int chip_start_cur;

    /* outputs of the current cycle */
    int evt_frame, evt_idle, evt_slot_free;
    int first_after_hard;
    int in_soft;

    /* the chip level of the cycle before, which the DAC sample of the
       current cycle carries */
    int dac_neg;
    int dac_chip_first;
    int dac_code_bit;
    int dac_symbol_first;
    int dac_frame_first;
    int dac_sending;
    int dac_chip_n;
} gb_tx_ref_t;

void gb_tx_ref_reset(gb_tx_ref_t *m, int hard);
int gb_tx_ref_ready(const gb_tx_ref_t *m, const gb_tx_ref_in_t *in);
int gb_tx_ref_boundary(const gb_tx_ref_t *m);
uint32_t gb_tx_ref_status(const gb_tx_ref_t *m, const gb_tx_ref_in_t *in);
void gb_tx_ref_step_cycle(gb_tx_ref_t *m, const gb_tx_ref_in_t *in);
void gb_tx_ref_idle_frame(int len, uint8_t *frame);
uint16_t gb_tx_ref_crc(const uint8_t *data, int len);

#ifdef __cplusplus
}
#endif

#endif
