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

#ifdef __cplusplus
}
#endif

#define STREAMS 8
#define CHANNELS 2

/* a stream with the information octets of every codeblock it carries */
typedef struct {
    gbm_tc_stream_t bits;
    uint8_t *info;
    int64_t *position;
    int codeblocks;
    int cap;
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

static void note_codeblock(dpi_stream_t *d, const uint8_t info[GBM_TC_CB_OCTETS])
{
    if (d->codeblocks == d->cap) {
        d->cap = d->cap ? 2 * d->cap : 1024;
        d->info = (uint8_t *)realloc(d->info, (size_t)d->cap * GBM_TC_CB_OCTETS);
        d->position = (int64_t *)realloc(d->position, (size_t)d->cap * sizeof(int64_t));
        if (!d->info || !d->position) {
            fprintf(stderr, "tc model: out of memory for %d codeblocks\n", d->cap);
            exit(1);
        }
    }
    memcpy(d->info + (size_t)d->codeblocks * GBM_TC_CB_OCTETS, info, GBM_TC_CB_OCTETS);
    d->position[d->codeblocks] = d->bits.count;
    d->codeblocks++;
}

static void put_info(dpi_stream_t *d, const uint8_t info[GBM_TC_CB_OCTETS], int randomize)
{
    note_codeblock(d, info);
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
    return (int)gbm_tc_put_start(&stream_at(stream)->bits);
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
    gbm_tc_put_bits(&stream_at(stream)->bits, block, GBM_TC_CB_BITS);
}

void gbt_tail(int stream)
{
    gbm_tc_put_tail(&stream_at(stream)->bits);
}

void gbt_flip(int stream, int index)
{
    gbm_tc_flip(&stream_at(stream)->bits, index);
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
    return decoder_at(chan)->pending;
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
