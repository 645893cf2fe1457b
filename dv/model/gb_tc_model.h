/* Goatsbeard-TTC telecommand model: CLTU encoder and decoder */
#ifndef GB_TC_MODEL_H
#define GB_TC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GBM_TC_START 0xEB90u
#define GBM_TC_START_INV 0x146Fu
#define GBM_TC_TAIL 0xC5C5C5C5C5C5C579ull
#define GBM_TC_GEN 0xC5u
#define GBM_TC_FILL 0x55u
#define GBM_TC_CB_BITS 64
#define GBM_TC_CB_OCTETS 7
#define GBM_TC_PIECE_CB 146
#define GBM_TC_PIECE_OCTETS (GBM_TC_CB_OCTETS * GBM_TC_PIECE_CB)
#define GBM_TC_SLOT_WORDS 256

enum {
    GBM_TC_END_NONE,
    GBM_TC_END_TAIL,
    GBM_TC_END_REJECT,
    GBM_TC_END_SYM_LOSS,
    GBM_TC_END_TRACK_LOSS,
    GBM_TC_END_ABORT,
    GBM_TC_END_COMMIT,
    GBM_TC_END_UPSET
};

/* channel coding: a codeblock is 64 bits with b0 in bit 63 */
uint8_t gbm_tc_prn_step(uint8_t *state);
void gbm_tc_prn(uint8_t *out, int octets);
uint8_t gbm_tc_parity(const uint8_t info[GBM_TC_CB_OCTETS]);
uint64_t gbm_tc_encode(const uint8_t info[GBM_TC_CB_OCTETS]);
uint8_t gbm_tc_syndrome(uint64_t codeblock);
int gbm_tc_error_position(uint8_t syndrome);
uint16_t gbm_tc_crc_octet(uint16_t crc, uint8_t octet);

/* uplink bit stream: idle, start, codeblocks and tail, with polarity and errors */
typedef struct {
    uint8_t *bits;
    int64_t count;
    int64_t cap;
    int invert;
    uint8_t prn;
} gbm_tc_stream_t;

void gbm_tc_stream_init(gbm_tc_stream_t *s);
void gbm_tc_stream_free(gbm_tc_stream_t *s);
void gbm_tc_put_bits(gbm_tc_stream_t *s, uint64_t value, int count);
void gbm_tc_put_idle(gbm_tc_stream_t *s, int count);
int64_t gbm_tc_put_start(gbm_tc_stream_t *s);
void gbm_tc_put_codeblock(gbm_tc_stream_t *s, const uint8_t info[GBM_TC_CB_OCTETS], int randomize);
int gbm_tc_put_data(gbm_tc_stream_t *s, const uint8_t *data, int len, int randomize);
void gbm_tc_put_tail(gbm_tc_stream_t *s);
int64_t gbm_tc_put_cltu(gbm_tc_stream_t *s, const uint8_t *data, int len, int randomize);
void gbm_tc_flip(gbm_tc_stream_t *s, int64_t index);
int gbm_tc_bit_at(const gbm_tc_stream_t *s, int64_t index);

/* decoder: one channel's context */
typedef struct {
    int sec;
    int derand;
    int tol;
} gbm_tc_link_t;

typedef struct {
    uint8_t data[GBM_TC_PIECE_OCTETS];
    int codeblocks;
    int corrected;
    int slot;
    int index;
    int cltu;
    int invert;
    int last;
    int cause;
    uint16_t crc;
} gbm_tc_piece_t;

/* what the decoder did, in order */
enum {
    GBM_TC_ACT_CLTU,
    GBM_TC_ACT_CB_OK,
    GBM_TC_ACT_CB_CORR,
    GBM_TC_ACT_CB_REJ,
    GBM_TC_ACT_ABANDON,
    GBM_TC_ACT_EMPTY,
    GBM_TC_ACT_TAKE,
    GBM_TC_ACT_WRITE,
    GBM_TC_ACT_OFFER
};

typedef struct {
    int kind;
    int slot;
    int word;
    uint32_t data;
    int bytes;
    uint32_t status;
    uint16_t crc;
    int ref;
} gbm_tc_act_t;

#define GBM_TC_ACT_QUEUE 4096
#define GBM_TC_OFFERS 16

enum {
    GBM_TC_CNT_CLTU,
    GBM_TC_CNT_CB_OK,
    GBM_TC_CNT_CB_CORR,
    GBM_TC_CNT_CB_REJ,
    GBM_TC_CNT_ABANDON,
    GBM_TC_CNT_EMPTY,
    GBM_TC_COUNTERS
};

/* result of a bit */
enum { GBM_TC_BIT_NONE, GBM_TC_BIT_START, GBM_TC_BIT_CODEBLOCK };

/* outcome of a codeblock */
enum { GBM_TC_CB_ACCEPT, GBM_TC_CB_CORRECT, GBM_TC_CB_REJECT, GBM_TC_CB_TAIL };

/* end work of a codeblock; the words are in the order written */
typedef struct {
    int active;
    uint64_t block;
    uint8_t syndrome;
    int outcome;
    int new_piece;
    int slot;
    int first_octet;
    uint8_t octets[GBM_TC_CB_OCTETS];
    uint16_t crc;
    uint8_t prn;
    int words;
    int word[3];
    uint32_t data[3];
} gbm_tc_job_t;

typedef struct {
    int chan;
    gbm_tc_link_t link;
    int decode;
    int invert;
    uint32_t window;
    int window_bits;
    int bits;
    uint64_t held;
    gbm_tc_job_t job;
    uint8_t prn;
    int have_slot;
    gbm_tc_piece_t piece;
    int piece_index;
    uint32_t cltu_seq;
    int cltu_index;
    uint32_t counter[GBM_TC_COUNTERS];
    gbm_tc_piece_t offered[GBM_TC_OFFERS];
    int offers;
    gbm_tc_act_t act[GBM_TC_ACT_QUEUE];
    int act_head;
    int act_count;
    int act_lost;
    int misuse;
} gbm_tc_dec_t;

void gbm_tc_dec_reset(gbm_tc_dec_t *d, int chan);
void gbm_tc_dec_link(gbm_tc_dec_t *d, const gbm_tc_link_t *link);
int gbm_tc_dec_bit(gbm_tc_dec_t *d, int bit);
int gbm_tc_dec_needs_slot(const gbm_tc_dec_t *d);
int gbm_tc_dec_decide(gbm_tc_dec_t *d);
int gbm_tc_dec_check(gbm_tc_dec_t *d, int slot_free, int slot_next);
void gbm_tc_dec_commit(gbm_tc_dec_t *d);
void gbm_tc_dec_finish(gbm_tc_dec_t *d, int slot_free, int slot_next);
void gbm_tc_dec_end(gbm_tc_dec_t *d, int cause);
int gbm_tc_dec_pop(gbm_tc_dec_t *d, gbm_tc_act_t *a);
uint32_t gbm_tc_status(const gbm_tc_piece_t *p, int chan);
const gbm_tc_piece_t *gbm_tc_dec_offered(const gbm_tc_dec_t *d, int ref);

/* the unit cycle by cycle: both contexts, their input registers and the shared job */
typedef struct {
    int mode;
    int sec;
    int derand;
    int tol;
    int commit;
    int srst;
    int abort;
    int track;
    int lock;
    int valid;
    int bit;
    int slot_free;
    int slot_next;
} gbm_tc_port_in_t;

typedef struct {
    int slot_take;
    int piece_valid;
    int piece_slot;
    int piece_bytes;
    uint32_t piece_status;
    uint16_t piece_crc;
    int piece_ref;
    int decode;
    int invert;
    int evt[GBM_TC_COUNTERS];
    int abort_ack;
} gbm_tc_port_out_t;

enum {
    GBM_TC_JOB_IDLE,
    GBM_TC_JOB_FIRST_PASS,
    GBM_TC_JOB_SECOND_PASS,
    GBM_TC_JOB_MIDDLE_WORD,
    GBM_TC_JOB_CHECK,
    GBM_TC_JOB_LAST_WORD,
    GBM_TC_JOB_FIRST_WORD
};

typedef struct {
    int nch;
    gbm_tc_dec_t ctx[2];
    int full[2];
    int held_bit[2];
    int64_t loaded_at[2];
    int abort_seen[2];
    int phase;
    int job_chan;
    int step;
    int64_t job_bit;
    int64_t cycle;
    int64_t taken[2];
    int64_t overflows[2];
    int64_t longest_wait[2];
    int64_t longest_job;
    int64_t waits;
    int faults;
} gbm_tc_unit_t;

void gbm_tc_unit_reset(gbm_tc_unit_t *u, int nch);
void gbm_tc_unit_cycle(gbm_tc_unit_t *u, const gbm_tc_port_in_t *in, int ack, gbm_tc_port_out_t *out, int *req,
                       int *addr, uint32_t *wdata);

int gbm_tc_selftest(int verbose);

/* a stream of the DPI layer, by its handle */
const gbm_tc_stream_t *gbt_stream_at(int stream);

#ifdef __cplusplus
}
#endif

#endif
