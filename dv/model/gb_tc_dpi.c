/* DPI entry points of the telecommand model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "gb_tc_model.h"

#ifdef __cplusplus
extern "C" {
#endif

int gbt_stream_new(void);
void gbt_stream_clear(int stream);
void gbt_invert(int stream, int invert);
void gbt_idle(int stream, int bits);
void gbt_bits(int stream, int value, int count);
int gbt_start(int stream);
void gbt_info(int stream, int head, int tail, int randomize);
int gbt_data(int stream, int octets, int seed, int randomize);
int gbt_cltu(int stream, int octets, int seed, int randomize);
void gbt_garbage(int stream, int seed);
void gbt_tail(int stream);
void gbt_flip(int stream, int index);
int gbt_length(int stream);
int gbt_bit(int stream, int index);
int gbt_sent_codeblocks(int stream);
int gbt_sent_octet(int stream, int codeblock, int index);
int gbt_sent_position(int stream, int codeblock);
int gbt_sent_kind(int stream, int codeblock);
int gbt_sent_first(int stream, int codeblock);
int gbt_sent_errors(int stream, int codeblock);
int gbt_tagged(int stream, int codeblocks, int chan, int seed, int randomize);

void gbt_dec_hard_reset(int chan);
void gbt_dec_set_link(int chan, int sec, int derand, int tol);
int gbt_dec_take_bit(int chan, int bit);
int gbt_dec_slot_needed(int chan);
int gbt_dec_pending(int chan);
void gbt_dec_finish_job(int chan, int slot_free, int slot_next);
void gbt_dec_end_cltu(int chan, int cause);
int gbt_dec_decoding(int chan);
int gbt_dec_inverted(int chan);
int gbt_dec_next_act(int chan, int *kind, int *slot, int *word, int *data, int *bytes, int *status,
                        int *crc, int *ref);
int gbt_dec_offer_octet(int chan, int ref, int index);
int gbt_dec_counter(int chan, int which);
int gbt_dec_faults(int chan);
void gbt_dec_feed(int chan, int stream, int from, int to);
int gbt_self_test(int verbose);

void gbt_unit_reset(int nch);
void gbt_unit_input(int chan, int word);
void gbt_unit_cycle(int ack);
void gbt_unit_step(int in0, int in1, int ack, int *out0, int *out1, int *req, int *addr, int *data);
int gbt_unit_output(int chan);
int gbt_unit_piece(int chan, int *bytes, int *status, int *crc, int *offer);
int gbt_unit_fb(int *addr, int *data);
int gbt_unit_counter(int chan, int which);
int gbt_unit_offer_octet(int chan, int offer, int index);
int gbt_unit_stat(int chan, int which);
int gbt_unit_cltu_number(int chan);
int gbt_unit_probe(int chan);

#ifdef __cplusplus
}
#endif

#define STREAMS 16
#define CHANNELS 2

/* kinds of the codeblocks a stream records */
enum { SENT_DATA, SENT_GARBAGE, SENT_TAIL };

/* a stream with a record of every codeblock it carries: information octets,
   first bit, kind, first of its CLTU, and the bits flipped in it */
typedef struct {
    gbm_tc_stream_t bits;
    uint8_t *info;
    int64_t *position;
    uint8_t *kind;
    uint8_t *first;
    int *errors;
    int codeblocks;
    int cap;
    int after_start;
} dpi_stream_t;

static dpi_stream_t streams[STREAMS];
static int stream_used;
static gbm_tc_dec_t decoders[CHANNELS];
static int decoder_ready[CHANNELS];
static int feed_slot[CHANNELS];

static dpi_stream_t *stream_at(int stream)
{
    if (stream < 0 || stream >= stream_used) {
        fprintf(stderr, "tc model: no stream %d\n", stream);
        exit(1);
    }
    return &streams[stream];
}

static gbm_tc_dec_t *decoder_at(int chan)
{
    if (chan < 0 || chan >= CHANNELS) {
        fprintf(stderr, "tc model: no channel %d\n", chan);
        exit(1);
    }
    if (!decoder_ready[chan]) {
        gbm_tc_dec_reset(&decoders[chan], chan);
        decoder_ready[chan] = 1;
    }
    return &decoders[chan];
}

static void note_codeblock(dpi_stream_t *d, const uint8_t info[GBM_TC_CB_OCTETS], int kind)
{
    int n = d->codeblocks;
    if (n == d->cap) {
        d->cap = d->cap ? 2 * d->cap : 1024;
        d->info = (uint8_t *)realloc(d->info, (size_t)d->cap * GBM_TC_CB_OCTETS);
        d->position = (int64_t *)realloc(d->position, (size_t)d->cap * sizeof(int64_t));
        d->kind = (uint8_t *)realloc(d->kind, (size_t)d->cap);
        d->first = (uint8_t *)realloc(d->first, (size_t)d->cap);
        d->errors = (int *)realloc(d->errors, (size_t)d->cap * sizeof(int));
        if (!d->info || !d->position || !d->kind || !d->first || !d->errors) {
            fprintf(stderr, "tc model: out of memory for %d codeblocks\n", d->cap);
            exit(1);
        }
    }
    memcpy(d->info + (size_t)n * GBM_TC_CB_OCTETS, info, GBM_TC_CB_OCTETS);
    d->position[n] = d->bits.count;
    d->kind[n] = (uint8_t)kind;
    d->first[n] = (uint8_t)d->after_start;
    d->errors[n] = 0;
    d->after_start = 0;
    d->codeblocks++;
}

static void note_block(dpi_stream_t *d, uint64_t block, int kind)
{
    uint8_t info[GBM_TC_CB_OCTETS];
    int k;
    for (k = 0; k < GBM_TC_CB_OCTETS; k++)
        info[k] = (uint8_t)(block >> (56 - 8 * k));
    note_codeblock(d, info, kind);
}

static void put_info(dpi_stream_t *d, const uint8_t info[GBM_TC_CB_OCTETS], int randomize)
{
    note_codeblock(d, info, SENT_DATA);
    gbm_tc_put_codeblock(&d->bits, info, randomize);
}

int gbt_stream_new(void)
{
    if (stream_used >= STREAMS)
        return -1;
    memset(&streams[stream_used], 0, sizeof(dpi_stream_t));
    gbm_tc_stream_init(&streams[stream_used].bits);
    return stream_used++;
}

void gbt_stream_clear(int stream)
{
    dpi_stream_t *d = stream_at(stream);
    gbm_tc_stream_free(&d->bits);
    d->codeblocks = 0;
    d->after_start = 0;
}

void gbt_invert(int stream, int invert)
{
    stream_at(stream)->bits.invert = invert & 1;
}

void gbt_idle(int stream, int bits)
{
    gbm_tc_put_idle(&stream_at(stream)->bits, bits);
}

void gbt_bits(int stream, int value, int count)
{
    gbm_tc_put_bits(&stream_at(stream)->bits, (uint32_t)value, count > 32 ? 32 : count);
}

int gbt_start(int stream)
{
    dpi_stream_t *d = stream_at(stream);
    d->after_start = 1;
    return (int)gbm_tc_put_start(&d->bits);
}

/* one codeblock of octets head[31:24] to head[7:0], then tail[23:16] to tail[7:0] */
void gbt_info(int stream, int head, int tail, int randomize)
{
    uint8_t info[GBM_TC_CB_OCTETS];
    int k;
    for (k = 0; k < 4; k++)
        info[k] = (uint8_t)((uint32_t)head >> (24 - 8 * k));
    for (k = 0; k < 3; k++)
        info[4 + k] = (uint8_t)((uint32_t)tail >> (16 - 8 * k));
    put_info(stream_at(stream), info, randomize);
}

/* seeded octets, the last codeblock filled with 0x55 */
int gbt_data(int stream, int octets, int seed, int randomize)
{
    dpi_stream_t *d = stream_at(stream);
    uint8_t info[GBM_TC_CB_OCTETS];
    uint32_t rng = (uint32_t)seed * 2654435761u + 12345u;
    int done = 0, k, blocks = 0;
    while (done < octets) {
        for (k = 0; k < GBM_TC_CB_OCTETS; k++) {
            rng ^= rng << 13;
            rng ^= rng >> 17;
            rng ^= rng << 5;
            info[k] = done + k < octets ? (uint8_t)(rng >> 24) : GBM_TC_FILL;
        }
        put_info(d, info, randomize);
        done += GBM_TC_CB_OCTETS;
        blocks++;
    }
    return blocks;
}

int gbt_cltu(int stream, int octets, int seed, int randomize)
{
    int start = gbt_start(stream);
    gbt_data(stream, octets, seed, randomize);
    gbt_tail(stream);
    return start;
}

/* a codeblock that both modes reject and that is not the tail */
void gbt_garbage(int stream, int seed)
{
    uint64_t x = (uint64_t)(uint32_t)seed * 0x9E3779B97F4A7C15ull + 1u;
    uint64_t block;
    do {
        x ^= x << 13;
        x ^= x >> 7;
        x ^= x << 17;
        block = x;
    } while (gbm_tc_error_position(gbm_tc_syndrome(block)) >= 0 || gbm_tc_syndrome(block) == 0 ||
             block == GBM_TC_TAIL);
    note_block(stream_at(stream), block, SENT_GARBAGE);
    gbm_tc_put_bits(&stream_at(stream)->bits, block, GBM_TC_CB_BITS);
}

void gbt_tail(int stream)
{
    note_block(stream_at(stream), GBM_TC_TAIL, SENT_TAIL);
    gbm_tc_put_tail(&stream_at(stream)->bits);
}

/* A flip inside a recorded codeblock counts as its error unless it hits the
   filler bit of a data codeblock, which the decoder ignores. The tail is
   compared whole, filler included. */
void gbt_flip(int stream, int index)
{
    dpi_stream_t *d = stream_at(stream);
    int lo = 0, hi = d->codeblocks - 1;
    gbm_tc_flip(&d->bits, index);
    while (lo <= hi) {
        int mid = (lo + hi) / 2;
        if (d->position[mid] > index) {
            hi = mid - 1;
        } else if (d->position[mid] + GBM_TC_CB_BITS <= index) {
            lo = mid + 1;
        } else {
            if (index - d->position[mid] < GBM_TC_CB_BITS - 1 || d->kind[mid] == SENT_TAIL)
                d->errors[mid]++;
            break;
        }
    }
}

int gbt_length(int stream)
{
    return (int)stream_at(stream)->bits.count;
}

int gbt_bit(int stream, int index)
{
    return gbm_tc_bit_at(&stream_at(stream)->bits, index);
}

int gbt_sent_codeblocks(int stream)
{
    return stream_at(stream)->codeblocks;
}

/* information octet of a codeblock as sent, before the randomizer */
int gbt_sent_octet(int stream, int codeblock, int index)
{
    dpi_stream_t *d = stream_at(stream);
    if (codeblock < 0 || codeblock >= d->codeblocks || index < 0 || index >= GBM_TC_CB_OCTETS)
        return -1;
    return d->info[(size_t)codeblock * GBM_TC_CB_OCTETS + (size_t)index];
}

int gbt_sent_kind(int stream, int codeblock)
{
    dpi_stream_t *d = stream_at(stream);
    return codeblock >= 0 && codeblock < d->codeblocks ? d->kind[codeblock] : -1;
}

int gbt_sent_first(int stream, int codeblock)
{
    dpi_stream_t *d = stream_at(stream);
    return codeblock >= 0 && codeblock < d->codeblocks ? d->first[codeblock] : 0;
}

int gbt_sent_errors(int stream, int codeblock)
{
    dpi_stream_t *d = stream_at(stream);
    return codeblock >= 0 && codeblock < d->codeblocks ? d->errors[codeblock] : 0;
}

/* Codeblocks that name their channel and their own index in the stream's
   record in octets 0 to 2, with a CRC-16 of those in octets 3 and 4 and two
   seeded octets, so a checker can tell which codeblock reached memory. */
int gbt_tagged(int stream, int codeblocks, int chan, int seed, int randomize)
{
    dpi_stream_t *d = stream_at(stream);
    uint32_t rng = (uint32_t)seed * 2654435761u + 777u;
    int first = d->codeblocks, k;
    for (k = 0; k < codeblocks; k++) {
        uint8_t info[GBM_TC_CB_OCTETS];
        uint32_t serial = (uint32_t)d->codeblocks;
        uint16_t crc = 0xFFFF;
        int j;
        info[0] = (uint8_t)(((chan & 1) << 7) | ((serial >> 16) & 0x7Fu));
        info[1] = (uint8_t)(serial >> 8);
        info[2] = (uint8_t)serial;
        for (j = 0; j < 3; j++)
            crc = gbm_tc_crc_octet(crc, info[j]);
        info[3] = (uint8_t)(crc >> 8);
        info[4] = (uint8_t)crc;
        rng ^= rng << 13;
        rng ^= rng >> 17;
        rng ^= rng << 5;
        info[5] = (uint8_t)(rng >> 24);
        info[6] = (uint8_t)(rng >> 16);
        put_info(d, info, randomize);
    }
    return first;
}

/* stream index of a codeblock's first bit */
int gbt_sent_position(int stream, int codeblock)
{
    dpi_stream_t *d = stream_at(stream);
    if (codeblock < 0 || codeblock >= d->codeblocks)
        return -1;
    return (int)d->position[codeblock];
}

/* stream bits for the ADC stimulus */
const gbm_tc_stream_t *gbt_stream_at(int stream)
{
    return &stream_at(stream)->bits;
}

/* decoder */
void gbt_dec_hard_reset(int chan)
{
    decoder_at(chan);
    gbm_tc_dec_reset(&decoders[chan], chan);
    feed_slot[chan] = 0;
}

void gbt_dec_set_link(int chan, int sec, int derand, int tol)
{
    gbm_tc_link_t link;
    link.sec = sec & 1;
    link.derand = derand & 1;
    link.tol = tol & 1;
    gbm_tc_dec_link(decoder_at(chan), &link);
}

int gbt_dec_take_bit(int chan, int bit)
{
    return gbm_tc_dec_bit(decoder_at(chan), bit);
}

int gbt_dec_slot_needed(int chan)
{
    return gbm_tc_dec_needs_slot(decoder_at(chan));
}

int gbt_dec_pending(int chan)
{
    return decoder_at(chan)->job.active;
}

void gbt_dec_finish_job(int chan, int slot_free, int slot_next)
{
    gbm_tc_dec_finish(decoder_at(chan), slot_free, slot_next);
}

void gbt_dec_end_cltu(int chan, int cause)
{
    gbm_tc_dec_end(decoder_at(chan), cause);
}

int gbt_dec_decoding(int chan)
{
    return decoder_at(chan)->decode;
}

int gbt_dec_inverted(int chan)
{
    return decoder_at(chan)->decode && decoder_at(chan)->invert;
}

int gbt_dec_next_act(int chan, int *kind, int *slot, int *word, int *data, int *bytes, int *status,
                        int *crc, int *ref)
{
    gbm_tc_act_t a;
    if (!gbm_tc_dec_pop(decoder_at(chan), &a))
        return 0;
    *kind = a.kind;
    *slot = a.slot;
    *word = a.word;
    *data = (int)a.data;
    *bytes = a.bytes;
    *status = (int)a.status;
    *crc = a.crc;
    *ref = a.ref;
    return 1;
}

int gbt_dec_offer_octet(int chan, int ref, int index)
{
    const gbm_tc_piece_t *p = gbm_tc_dec_offered(decoder_at(chan), ref);
    if (!p || index < 0 || index >= p->codeblocks * GBM_TC_CB_OCTETS)
        return -1;
    return p->data[index];
}

int gbt_dec_counter(int chan, int which)
{
    if (which < 0 || which >= GBM_TC_COUNTERS)
        return 0;
    return (int)decoder_at(chan)->counter[which];
}

/* queue overflows and calls out of order, which make a test fail */
int gbt_dec_faults(int chan)
{
    return decoder_at(chan)->act_lost + decoder_at(chan)->misuse;
}

/* bits from..to-1 of a stream with every slot free, slots taken in turn */
void gbt_dec_feed(int chan, int stream, int from, int to)
{
    gbm_tc_dec_t *d = decoder_at(chan);
    dpi_stream_t *s = stream_at(stream);
    int k;
    for (k = from; k < to; k++)
        if (gbm_tc_dec_bit(d, gbm_tc_bit_at(&s->bits, k)) == GBM_TC_BIT_CODEBLOCK) {
            int needs = gbm_tc_dec_needs_slot(d);
            gbm_tc_dec_finish(d, 1, feed_slot[chan]);
            if (needs && d->have_slot)
                feed_slot[chan] ^= 1;
        }
}

int gbt_self_test(int verbose)
{
    return gbm_tc_selftest(verbose);
}

/* the unit cycle by cycle; inputs and outputs packed as the testbench names them */
typedef struct {
    gbm_tc_unit_t model;
    gbm_tc_port_in_t in[2];
    gbm_tc_port_out_t out[2];
    int req;
    int addr;
    uint32_t wdata;
} dpi_unit_t;

static dpi_unit_t unit_state;
static dpi_unit_t *const unit = &unit_state;

void gbt_unit_reset(int nch)
{
    gbm_tc_unit_reset(&unit->model, nch);
    memset(unit->in, 0, sizeof(unit->in));
    memset(unit->out, 0, sizeof(unit->out));
}

/* bits: 0 mode, 1 sec, 2 derand, 3 tol, 4 commit, 5 abort, 6 track, 7 lock,
   8 valid, 9 bit, 10 slot free, 11 slot next, 12 soft reset */
void gbt_unit_input(int chan, int word)
{
    gbm_tc_port_in_t *in;
    if (chan < 0 || chan > 1)
        return;
    in = &unit->in[chan];
    in->mode = word & 1;
    in->sec = (word >> 1) & 1;
    in->derand = (word >> 2) & 1;
    in->tol = (word >> 3) & 1;
    in->commit = (word >> 4) & 1;
    in->abort = (word >> 5) & 1;
    in->track = (word >> 6) & 1;
    in->lock = (word >> 7) & 1;
    in->valid = (word >> 8) & 1;
    in->bit = (word >> 9) & 1;
    in->slot_free = (word >> 10) & 1;
    in->slot_next = (word >> 11) & 1;
    in->srst = (word >> 12) & 1;
}

void gbt_unit_cycle(int ack)
{
    gbm_tc_unit_cycle(&unit->model, unit->in, ack & 1, unit->out, &unit->req, &unit->addr, &unit->wdata);
}

/* bits: 0 slot take, 1 piece valid, 2 piece slot, 3 decode, 4 invert, 5 to 10
   the events CLTU, CB_OK, CB_CORR, CB_REJ, ABANDON, EMPTY, 11 abort ack */
int gbt_unit_output(int chan)
{
    const gbm_tc_port_out_t *o;
    int word, k;
    if (chan < 0 || chan > 1)
        return 0;
    o = &unit->out[chan];
    word = o->slot_take | (o->piece_valid << 1) | ((o->piece_slot & 1) << 2) | (o->decode << 3) |
           (o->invert << 4) | (o->abort_ack << 11);
    for (k = 0; k < GBM_TC_COUNTERS; k++)
        word |= (o->evt[k] ? 1 : 0) << (5 + k);
    return word;
}

/* one cycle in one call: inputs, outputs and the write request */
void gbt_unit_step(int in0, int in1, int ack, int *out0, int *out1, int *req, int *addr, int *data)
{
    gbt_unit_input(0, in0);
    gbt_unit_input(1, in1);
    gbt_unit_cycle(ack);
    *out0 = gbt_unit_output(0);
    *out1 = gbt_unit_output(1);
    *req = gbt_unit_fb(addr, data);
}

int gbt_unit_piece(int chan, int *bytes, int *status, int *crc, int *offer)
{
    const gbm_tc_port_out_t *o = &unit->out[chan & 1];
    *bytes = o->piece_bytes;
    *status = (int)o->piece_status;
    *crc = o->piece_crc;
    *offer = o->piece_ref;
    return o->piece_slot;
}

int gbt_unit_fb(int *addr, int *data)
{
    *addr = unit->addr;
    *data = (int)unit->wdata;
    return unit->req;
}

int gbt_unit_counter(int chan, int which)
{
    if (chan < 0 || chan > 1 || which < 0 || which >= GBM_TC_COUNTERS)
        return 0;
    return (int)unit->model.ctx[chan].counter[which];
}

int gbt_unit_offer_octet(int chan, int offer, int index)
{
    const gbm_tc_piece_t *p = gbm_tc_dec_offered(&unit->model.ctx[chan & 1], offer);
    if (!p || index < 0 || index >= p->codeblocks * GBM_TC_CB_OCTETS)
        return -1;
    return p->data[index];
}

/* 0 bits taken, 1 overflows, 2 longest wait of a bit, 3 longest job, 4 write
   waits, 5 model faults */
int gbt_unit_stat(int chan, int which)
{
    chan &= 1;
    switch (which) {
    case 0:
        return (int)unit->model.taken[chan];
    case 1:
        return (int)unit->model.overflows[chan];
    case 2:
        return (int)unit->model.longest_wait[chan];
    case 3:
        return (int)unit->model.longest_job;
    case 4:
        return (int)unit->model.waits;
    default:
        return unit->model.faults;
    }
}

int gbt_unit_cltu_number(int chan)
{
    return (int)unit->model.ctx[chan & 1].cltu_seq;
}

/* model state for aiming collisions: bit 0 decode, 1 input register full,
   2 to 7 bits of the codeblock in hand, or the job's step while the job is
   the channel's, 8 to 10 that job's phase, 11 the job needs a new slot, 12
   to 19 codeblocks in the piece, 20 a slot held */
int gbt_unit_probe(int chan)
{
    const gbm_tc_dec_t *d;
    int word, phase;
    chan &= 1;
    d = &unit->model.ctx[chan];
    phase = unit->model.phase != GBM_TC_JOB_IDLE && unit->model.job_chan == chan ? unit->model.phase : 0;
    word = d->decode | (unit->model.full[chan] << 1) | (phase << 8);
    if (phase)
        word |= ((unit->model.step & 63) << 2) | ((d->job.new_piece & 1) << 11);
    else
        word |= (d->bits & 63) << 2;
    word |= (d->piece.codeblocks & 0xFF) << 12;
    word |= (d->have_slot & 1) << 20;
    return word;
}
