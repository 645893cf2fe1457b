/* Goatsbeard-TTC telecommand model: CLTU encoder and decoder */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "gb_tc_model.h"

/* randomizer, h(x) = x^8 + x^6 + x^4 + x^3 + x^2 + x + 1, all ones at the start */
uint8_t gbm_tc_prn_step(uint8_t *state)
{
    uint8_t s = *state;
    uint8_t out = s & 1u;
    uint8_t feedback = (uint8_t)((s ^ (s >> 1) ^ (s >> 2) ^ (s >> 3) ^ (s >> 4) ^ (s >> 6)) & 1u);
    *state = (uint8_t)((s >> 1) | (feedback << 7));
    return out;
}

void gbm_tc_prn(uint8_t *out, int octets)
{
    uint8_t state = 0xFF;
    int k, b;
    for (k = 0; k < octets; k++) {
        out[k] = 0;
        for (b = 0; b < 8; b++)
            out[k] = (uint8_t)((out[k] << 1) | gbm_tc_prn_step(&state));
    }
}

/* BCH (63,56) parity by the shift-register encoder, x^6 in bit 6 */
uint8_t gbm_tc_parity(const uint8_t info[GBM_TC_CB_OCTETS])
{
    unsigned reg = 0;
    int k, b;
    for (k = 0; k < GBM_TC_CB_OCTETS; k++) {
        for (b = 7; b >= 0; b--) {
            unsigned feedback = ((info[k] >> b) & 1u) ^ ((reg >> 6) & 1u);
            reg = (reg << 1) & 0x7Fu;
            if (feedback)
                reg ^= GBM_TC_GEN & 0x7Fu;
        }
    }
    return (uint8_t)reg;
}

uint64_t gbm_tc_encode(const uint8_t info[GBM_TC_CB_OCTETS])
{
    uint64_t block = 0;
    int k;
    for (k = 0; k < GBM_TC_CB_OCTETS; k++)
        block = (block << 8) | info[k];
    return (block << 8) | ((uint64_t)(~gbm_tc_parity(info) & 0x7Fu) << 1);
}

/* remainder of c(x) by long division, parity bits taken back to true form */
uint8_t gbm_tc_syndrome(uint64_t codeblock)
{
    uint64_t word = codeblock ^ 0xFEull;
    unsigned rem = 0;
    int i;
    for (i = 0; i < 63; i++) {
        rem = (rem << 1) | (unsigned)((word >> (63 - i)) & 1u);
        if (rem & 0x80u)
            rem ^= GBM_TC_GEN;
    }
    return (uint8_t)rem;
}

/* position i of the single error whose syndrome is x^(62-i) mod g(x), or -1 */
int gbm_tc_error_position(uint8_t syndrome)
{
    static int table[128];
    static int ready;
    int i;
    if (!ready) {
        unsigned power = 1;
        for (i = 0; i < 128; i++)
            table[i] = -1;
        for (i = 62; i >= 0; i--) {
            table[power] = i;
            power <<= 1;
            if (power & 0x80u)
                power ^= GBM_TC_GEN;
        }
        ready = 1;
    }
    return table[syndrome & 0x7F];
}

/* CRC-16-CCITT, 0x1021, MSB first */
uint16_t gbm_tc_crc_octet(uint16_t crc, uint8_t octet)
{
    int b;
    crc ^= (uint16_t)(octet << 8);
    for (b = 0; b < 8; b++)
        crc = (crc & 0x8000u) ? (uint16_t)((crc << 1) ^ 0x1021u) : (uint16_t)(crc << 1);
    return crc;
}

/* stream */
void gbm_tc_stream_init(gbm_tc_stream_t *s)
{
    memset(s, 0, sizeof(*s));
    s->prn = 0xFF;
    s->cltu_start = -1;
}

void gbm_tc_stream_free(gbm_tc_stream_t *s)
{
    free(s->bits);
    gbm_tc_stream_init(s);
}

static void put_bit(gbm_tc_stream_t *s, int bit)
{
    if (s->count == s->cap) {
        s->cap = s->cap ? 2 * s->cap : 4096;
        s->bits = (uint8_t *)realloc(s->bits, (size_t)s->cap);
        if (!s->bits) {
            fprintf(stderr, "tc model: out of memory for %lld stream bits\n", (long long)s->cap);
            exit(1);
        }
    }
    s->bits[s->count++] = (uint8_t)((bit ^ s->invert) & 1);
}

void gbm_tc_put_bits(gbm_tc_stream_t *s, uint64_t value, int count)
{
    int b;
    for (b = count - 1; b >= 0; b--)
        put_bit(s, (int)((value >> b) & 1u));
}

void gbm_tc_put_idle(gbm_tc_stream_t *s, int count)
{
    int k;
    for (k = 0; k < count; k++)
        put_bit(s, k & 1);
}

int64_t gbm_tc_put_start(gbm_tc_stream_t *s)
{
    s->cltu_start = s->count;
    s->cltu_codeblocks = 0;
    s->prn = 0xFF;
    gbm_tc_put_bits(s, GBM_TC_START, 16);
    return s->cltu_start;
}

void gbm_tc_put_codeblock(gbm_tc_stream_t *s, const uint8_t info[GBM_TC_CB_OCTETS], int randomize)
{
    uint8_t sent[GBM_TC_CB_OCTETS];
    int k, b;
    for (k = 0; k < GBM_TC_CB_OCTETS; k++) {
        sent[k] = info[k];
        if (randomize)
            for (b = 7; b >= 0; b--)
                sent[k] ^= (uint8_t)(gbm_tc_prn_step(&s->prn) << b);
    }
    gbm_tc_put_bits(s, gbm_tc_encode(sent), GBM_TC_CB_BITS);
    s->cltu_codeblocks++;
}

/* The last codeblock is filled with 0x55 octets before randomizing, so a
   derandomizing decoder gives the fill back as 0x55. */
int gbm_tc_put_data(gbm_tc_stream_t *s, const uint8_t *data, int len, int randomize)
{
    uint8_t info[GBM_TC_CB_OCTETS];
    int done = 0, k, blocks = 0;
    while (done < len) {
        for (k = 0; k < GBM_TC_CB_OCTETS; k++)
            info[k] = done + k < len ? data[done + k] : GBM_TC_FILL;
        gbm_tc_put_codeblock(s, info, randomize);
        done += GBM_TC_CB_OCTETS;
        blocks++;
    }
    return blocks;
}

void gbm_tc_put_tail(gbm_tc_stream_t *s)
{
    gbm_tc_put_bits(s, GBM_TC_TAIL, GBM_TC_CB_BITS);
}

int64_t gbm_tc_put_cltu(gbm_tc_stream_t *s, const uint8_t *data, int len, int randomize)
{
    int64_t start = gbm_tc_put_start(s);
    gbm_tc_put_data(s, data, len, randomize);
    gbm_tc_put_tail(s);
    return start;
}

void gbm_tc_flip(gbm_tc_stream_t *s, int64_t index)
{
    if (index >= 0 && index < s->count)
        s->bits[index] ^= 1u;
}

/* idle continues on either side of the stream */
int gbm_tc_bit_at(const gbm_tc_stream_t *s, int64_t index)
{
    if (index < 0)
        return (int)((-index) & 1);
    if (index >= s->count)
        return (int)((index - s->count) & 1);
    return s->bits[index];
}

/* decoder */
static int popcount16(unsigned x)
{
    int n = 0;
    x &= 0xFFFFu;
    while (x) {
        x &= x - 1;
        n++;
    }
    return n;
}

static void push(gbm_tc_dec_t *d, const gbm_tc_act_t *a)
{
    if (d->act_count == GBM_TC_ACT_QUEUE) {
        d->act_lost++;
        return;
    }
    d->act[(d->act_head + d->act_count) % GBM_TC_ACT_QUEUE] = *a;
    d->act_count++;
}

static void push_kind(gbm_tc_dec_t *d, int kind)
{
    gbm_tc_act_t a;
    memset(&a, 0, sizeof(a));
    a.kind = kind;
    a.cltu = d->cltu_index;
    a.piece = d->piece_index;
    a.codeblock = d->codeblock_index;
    push(d, &a);
}

int gbm_tc_dec_pop(gbm_tc_dec_t *d, gbm_tc_act_t *a)
{
    if (d->act_count == 0)
        return 0;
    *a = d->act[d->act_head];
    d->act_head = (d->act_head + 1) % GBM_TC_ACT_QUEUE;
    d->act_count--;
    return 1;
}

uint32_t gbm_tc_status(const gbm_tc_piece_t *p, int chan)
{
    return (uint32_t)(p->codeblocks & 0xFF) | ((uint32_t)(chan & 1) << 8) | ((uint32_t)(p->invert & 1) << 10) |
           ((uint32_t)(p->last & 1) << 11) | ((uint32_t)(p->cause & 7) << 12) | (1u << 15) |
           ((uint32_t)(p->corrected & 0xFF) << 16) | ((uint32_t)(p->index & 15) << 24) |
           ((uint32_t)(p->cltu & 15) << 28);
}

static void search_again(gbm_tc_dec_t *d)
{
    d->decode = 0;
    d->invert = 0;
    d->window = 0;
    d->window_bits = 0;
    d->bits = 0;
    d->held = 0;
    d->pending = 0;
    d->prn = 0xFF;
    d->have_slot = 0;
}

void gbm_tc_dec_reset(gbm_tc_dec_t *d, int chan)
{
    memset(d, 0, sizeof(*d));
    d->chan = chan;
    search_again(d);
}

void gbm_tc_dec_link(gbm_tc_dec_t *d, const gbm_tc_link_t *link)
{
    d->link = *link;
}

static void offer(gbm_tc_dec_t *d, int last, int cause)
{
    gbm_tc_act_t a;
    d->piece.last = last;
    d->piece.cause = last ? cause : GBM_TC_END_NONE;
    memset(&a, 0, sizeof(a));
    a.kind = GBM_TC_ACT_OFFER;
    a.slot = d->piece.slot;
    a.bytes = d->piece.codeblocks * GBM_TC_CB_OCTETS;
    a.status = gbm_tc_status(&d->piece, d->chan);
    a.crc = d->piece.crc;
    a.cltu = d->cltu_index;
    a.piece = d->piece.index;
    a.codeblock = d->codeblock_index;
    a.ref = d->offers;
    push(d, &a);
    d->offered[d->offers % GBM_TC_OFFERS] = d->piece;
    d->offers++;
    d->have_slot = 0;
}

/* one of the last GBM_TC_OFFERS pieces offered, by the ref of its offer */
const gbm_tc_piece_t *gbm_tc_dec_offered(const gbm_tc_dec_t *d, int ref)
{
    if (ref < 0 || ref >= d->offers || ref < d->offers - GBM_TC_OFFERS)
        return 0;
    return &d->offered[ref % GBM_TC_OFFERS];
}

static void start(gbm_tc_dec_t *d, int invert)
{
    search_again(d);
    d->decode = 1;
    d->invert = invert;
    d->accepted = 0;
    d->piece_index = 0;
    d->codeblock_index = 0;
    d->cltu_index = (int)d->cltu_seq;
    d->cltu_seq++;
    d->counter[GBM_TC_CNT_CLTU]++;
    push_kind(d, GBM_TC_ACT_CLTU);
}

int gbm_tc_dec_bit(gbm_tc_dec_t *d, int bit)
{
    uint8_t syndrome;
    int position;

    bit &= 1;
    if (!d->decode) {
        d->window = ((d->window << 1) | (unsigned)bit) & 0xFFFFu;
        if (d->window_bits < 16)
            d->window_bits++;
        if (d->window_bits < 16)
            return GBM_TC_BIT_NONE;
        if (popcount16(d->window ^ GBM_TC_START) <= (d->link.tol ? 1 : 0))
            start(d, 0);
        else if (popcount16(d->window ^ GBM_TC_START_INV) <= (d->link.tol ? 1 : 0))
            start(d, 1);
        return d->decode ? GBM_TC_BIT_START : GBM_TC_BIT_NONE;
    }

    if (d->pending) {
        fprintf(stderr, "tc model: channel %d takes a bit before its codeblock is finished\n", d->chan);
        d->misuse++;
    }
    d->held = (d->held << 1) | (uint64_t)(bit ^ d->invert);
    if (++d->bits < GBM_TC_CB_BITS)
        return GBM_TC_BIT_NONE;

    /* codeblock complete: its outcome, applied by gbm_tc_dec_finish */
    d->bits = 0;
    d->pending = 1;
    d->corrected_block = d->held;
    syndrome = gbm_tc_syndrome(d->held);
    position = gbm_tc_error_position(syndrome);
    if (syndrome == 0) {
        d->outcome = GBM_TC_CB_ACCEPT;
    } else if (d->link.sec && position >= 0) {
        d->outcome = GBM_TC_CB_CORRECT;
        d->corrected_block ^= 1ull << (63 - position);
    } else {
        d->outcome = d->held == GBM_TC_TAIL ? GBM_TC_CB_TAIL : GBM_TC_CB_REJECT;
    }
    return GBM_TC_BIT_CODEBLOCK;
}

int gbm_tc_dec_needs_slot(const gbm_tc_dec_t *d)
{
    if (!d->pending || d->outcome == GBM_TC_CB_REJECT || d->outcome == GBM_TC_CB_TAIL)
        return 0;
    return !d->have_slot || d->piece.codeblocks == GBM_TC_PIECE_CB;
}

static void end_cltu(gbm_tc_dec_t *d, int cause)
{
    if (d->have_slot && d->piece.codeblocks > 0)
        offer(d, 1, cause);
    else if (d->accepted == 0) {
        d->counter[GBM_TC_CNT_EMPTY]++;
        push_kind(d, GBM_TC_ACT_EMPTY);
    }
    search_again(d);
}

static void write_codeblock(gbm_tc_dec_t *d)
{
    gbm_tc_piece_t *p = &d->piece;
    int first = p->codeblocks * GBM_TC_CB_OCTETS;
    int k, b, w;

    for (k = 0; k < GBM_TC_CB_OCTETS; k++) {
        uint8_t octet = (uint8_t)(d->corrected_block >> (56 - 8 * k));
        if (d->link.derand)
            for (b = 7; b >= 0; b--)
                octet ^= (uint8_t)(gbm_tc_prn_step(&d->prn) << b);
        p->data[first + k] = octet;
        p->crc = gbm_tc_crc_octet(p->crc, octet);
    }
    p->codeblocks++;

    /* every word the codeblock touches, the partial one before it included */
    for (w = first / 4; w <= (first + GBM_TC_CB_OCTETS - 1) / 4; w++) {
        gbm_tc_act_t a;
        memset(&a, 0, sizeof(a));
        a.kind = GBM_TC_ACT_WRITE;
        a.slot = p->slot;
        a.word = w;
        for (k = 0; k < 4; k++)
            if (4 * w + k < first + GBM_TC_CB_OCTETS)
                a.data |= (uint32_t)p->data[4 * w + k] << (8 * k);
        a.cltu = d->cltu_index;
        a.piece = p->index;
        a.codeblock = d->codeblock_index;
        push(d, &a);
    }
}

void gbm_tc_dec_finish(gbm_tc_dec_t *d, int slot_free, int slot_next)
{
    int corrected;

    if (!d->pending)
        return;
    d->pending = 0;

    if (d->outcome == GBM_TC_CB_REJECT || d->outcome == GBM_TC_CB_TAIL) {
        if (d->outcome == GBM_TC_CB_REJECT) {
            d->counter[GBM_TC_CNT_CB_REJ]++;
            push_kind(d, GBM_TC_ACT_CB_REJ);
        }
        end_cltu(d, d->outcome == GBM_TC_CB_TAIL ? GBM_TC_END_TAIL : GBM_TC_END_REJECT);
        return;
    }

    /* a full piece is offered once the next codeblock is known to be accepted */
    if (d->have_slot && d->piece.codeblocks == GBM_TC_PIECE_CB) {
        offer(d, 0, GBM_TC_END_NONE);
        d->piece_index++;
    }
    if (!d->have_slot) {
        gbm_tc_act_t a;
        if (!slot_free) {
            d->counter[GBM_TC_CNT_ABANDON]++;
            push_kind(d, GBM_TC_ACT_ABANDON);
            search_again(d);
            return;
        }
        memset(&d->piece, 0, sizeof(d->piece));
        d->piece.slot = slot_next & 1;
        d->piece.index = d->piece_index;
        d->piece.cltu = d->cltu_index;
        d->piece.invert = d->invert;
        d->piece.crc = 0xFFFF;
        d->have_slot = 1;
        memset(&a, 0, sizeof(a));
        a.kind = GBM_TC_ACT_TAKE;
        a.slot = d->piece.slot;
        a.cltu = d->cltu_index;
        a.piece = d->piece_index;
        a.codeblock = d->codeblock_index;
        push(d, &a);
    }

    corrected = d->outcome == GBM_TC_CB_CORRECT;
    write_codeblock(d);
    d->piece.corrected += corrected;
    d->accepted++;
    d->counter[GBM_TC_CNT_CB_OK]++;
    push_kind(d, GBM_TC_ACT_CB_OK);
    if (corrected) {
        d->counter[GBM_TC_CNT_CB_CORR]++;
        push_kind(d, GBM_TC_ACT_CB_CORR);
    }
    d->codeblock_index++;
}

/* an end from outside: a codeblock still in its end work is discarded */
void gbm_tc_dec_end(gbm_tc_dec_t *d, int cause)
{
    if (!d->decode)
        return;
    d->pending = 0;
    end_cltu(d, cause);
}
