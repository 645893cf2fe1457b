/* Goatsbeard-TTC back-end reference model */
#ifndef GB_MODEL_BACK_H
#define GB_MODEL_BACK_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GBM_ASM 0x1ACFFC1Du
#define GBM_AOS_HDR_BYTES 6
#define GBM_FECF_BYTES 2
#define GBM_MAX_CHAN 2
#define GBM_MAX_FRAME 1024
#define GBM_MAX_FRAMES 2048

/* CRC-16-CCITT, 0x1021, preset 0xFFFF, no reflection, no final inversion */
uint16_t gbm_crc16(const uint8_t *data, int len);

/* AOS transfer frame with header, seeded payload and FECF */
typedef struct {
    int tfvn;
    int scid;
    int vcid;
    int len;
    uint32_t seed;
} gbm_aos_cfg_t;

void gbm_aos_frame(const gbm_aos_cfg_t *cfg, uint32_t count, uint8_t *frame);
int gbm_aos_crc_ok(const uint8_t *frame, int len);

/* K = 7 rate 1/2 encoder, 171 and 133 octal, second output inverted */
typedef struct {
    unsigned shift;
} gbm_conv_t;

void gbm_conv_reset(gbm_conv_t *conv);
void gbm_conv_bit(gbm_conv_t *conv, int bit, int *sym_g1, int *sym_g2);

/* soft-decision Viterbi with full-block traceback, not bit-exact to the decoder */
int gbm_viterbi_block(const int *soft, int symbol_pairs, uint8_t *bits);

/* transmit link: frames, ASM and encoder per channel, symbols as +1 or -1 */
typedef struct {
    gbm_aos_cfg_t aos;
    gbm_conv_t conv;
    uint32_t first_count;
    int frames;
    uint8_t frame[GBM_MAX_FRAMES][GBM_MAX_FRAME];
    int *symbols;
    int symbol_count;
    int symbol_cap;
} gbm_link_t;

void gbm_link_init(gbm_link_t *link, const gbm_aos_cfg_t *aos, uint32_t first_count);
void gbm_link_add_frames(gbm_link_t *link, int count);

/* frame scoreboard: records checked against the link's frames */
typedef struct {
    int matched;
    int last_index;
    int gaps;
    int missing;
    int mismatches;
    int duplicates;
} gbm_sb_t;

void gbm_sb_reset(gbm_sb_t *sb);
int gbm_sb_check(gbm_sb_t *sb, const gbm_link_t *link, const uint8_t *payload, int len);

/* Viterbi decoder */
#define GBM_VIT_BLOCK 64
#define GBM_VIT_RING 256
#define GBM_VIT_WINDOW 256
#define GBM_VIT_GROWTH_LIMIT 224

typedef struct {
    long long metric[64];
    uint64_t decision[GBM_VIT_RING];
    long long step;
    long long best_prev;
    long long growth;
    int have_first;
    int first;
    int slip;
    int node_lock;
    int slips;
    int node_window;
    uint8_t *bits;
    int bit_count;
    int bit_cap;
} gbm_vit_t;

void gbm_vit_restart(gbm_vit_t *vit);
void gbm_vit_symbol(gbm_vit_t *vit, int soft);
void gbm_vit_free(gbm_vit_t *vit);
int gbm_vit_branch(unsigned u, int soft_g1, int soft_g2);

/* frame sync and frame status word */
enum { GBM_FSY_SEARCH, GBM_FSY_VERIFY, GBM_FSY_LOCK };
enum { GBM_FRAME_OK, GBM_FRAME_CRC_FAIL, GBM_FRAME_HDR_FAIL };

typedef struct {
    int len;
    int search_tol;
    int check_tol;
    int flywheel;
    int tfvn;
    int scid;
    int check_en;
    int chan;
} gbm_fsy_cfg_t;

typedef struct {
    uint8_t data[GBM_MAX_FRAME];
    int len;
    uint32_t status;
    int outcome;
} gbm_fsy_frame_t;

typedef struct {
    gbm_fsy_cfg_t cfg;
    int state;
    uint32_t shift;
    int search_bits;
    int polarity;
    int in_frame;
    int frame_bits;
    int check_bits;
    int misses;
    int marker_errors;
    int marker_missed;
    int frame_len;
    uint8_t cur[GBM_MAX_FRAME];
    gbm_fsy_frame_t *frames;
    int frame_count;
    int frame_cap;
} gbm_fsy_t;

void gbm_fsy_restart(gbm_fsy_t *fsy, const gbm_fsy_cfg_t *cfg);
void gbm_fsy_bit(gbm_fsy_t *fsy, int bit);
void gbm_fsy_free(gbm_fsy_t *fsy);
uint32_t gbm_frame_status(const gbm_fsy_cfg_t *cfg, const uint8_t *frame, int len, int polarity, int missed,
                          int marker_errors, int *outcome);

/* DMA records and bursts */
#define GBM_REC_HDR_BYTES 8

typedef struct {
    uint32_t addr;
    int beats;
} gbm_burst_t;

int gbm_rec_bytes(int payload_len);
uint32_t gbm_rec_word0(int payload_len, int ring, int seq);
int gbm_dma_free(uint32_t size, uint32_t rptr, uint32_t iptr);
int gbm_dma_bursts(uint32_t base, uint32_t size, uint32_t offset, int record_bytes, gbm_burst_t *bursts, int max);

/* symbol sync: edge search and soft symbols from despread prompt chips */
typedef struct {
    int sf;
    int hist_passes;
    int final_passes;
    int level_passes;
    int pos;
    int edge;
    int level;
    int base;
    int span;
    int slots;
    int q;
    int r;
    int hist[16];
    int passes;
    int slot;
    long long slot_sum;
    int prev_neg;
    int have_prev;
    int in_window;
    int offset;
    int searching_done;
    int lock;
    int send;
    long long sum;
    long long mean;
    long boundaries;
    /* recovery without frame lock: symbols of the period, whole periods,
       and the pulse due in the next cycle */
    int resync_symbols;
    int resync_periods;
    int resync_pending;
    /* timed edge decision: latency, cycle of the chip in hand, and the
       outcome waiting to be written */
    int decide_cycles;
    long long now;
    int decide_pending;
    long long decide_due;
    int decide_kind;
    int decide_edge;
    int decide_base;
    int decide_span;
} gbm_sym_t;

enum { GBM_SYM_REPEAT = 1, GBM_SYM_LOCK, GBM_SYM_NEXT };

void gbm_sym_restart(gbm_sym_t *sym, int sf, int hist_log2, int sym_passes);
void gbm_sym_passes(gbm_sym_t *sym, int sym_passes);
void gbm_sym_timing(gbm_sym_t *sym, int cycles);
void gbm_sym_advance(gbm_sym_t *sym, long long cycle);
int gbm_sym_chip_at(gbm_sym_t *sym, int value, int hold, long long cycle);
int gbm_sym_chip(gbm_sym_t *sym, int value);
int gbm_sym_chip_held(gbm_sym_t *sym, int value, int hold);
void gbm_sym_hold(gbm_sym_t *sym);
int gbm_sym_resync_step(gbm_sym_t *sym, int hold, int valid, int limit, int frame_len);

/* loop processor: one channel's context from activation on */
typedef struct {
    uint32_t loop0;
    uint32_t loop1;
    uint32_t loop2;
    int sf;
    int dump_len;
    long long freq;
    long long se, sl, sp, sn, sc, sx;
    long long pi0, pq0;
    int stale_dropped;
    int half_marked;
    int have_prev;
    int dumps;
    long long power;
    int have_power;
    int32_t word;
    int32_t offset;
    int code_lock, code_count;
    int carr_lock, carr_count;
} gbm_loop_t;

void gbm_loop_start(gbm_loop_t *loop, uint32_t loop0, uint32_t loop1, uint32_t loop2, int sf, int dump_len,
                    int32_t doppler_word);
int gbm_loop_dump(gbm_loop_t *loop, int tracking, int half, const long long sums[6]);
int32_t gbm_loop_aid(uint32_t loop2, int32_t doppler_word);

#ifdef __cplusplus
}
#endif

#endif
