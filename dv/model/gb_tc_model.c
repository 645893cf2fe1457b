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
    int64_t first = s->count;
    s->prn = 0xFF;
    gbm_tc_put_bits(s, GBM_TC_START, 16);
    return first;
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
    push(d, &a);
}

static void count(gbm_tc_dec_t *d, int counter, int kind)
{
    d->counter[counter]++;
    push_kind(d, kind);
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
    d->prn = 0xFF;
    d->have_slot = 0;
    d->job.active = 0;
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
    d->piece_index = 0;
    d->cltu_index = (int)d->cltu_seq;
    d->cltu_seq++;
    count(d, GBM_TC_CNT_CLTU, GBM_TC_ACT_CLTU);
}

int gbm_tc_dec_bit(gbm_tc_dec_t *d, int bit)
{
    gbm_tc_job_t *job = &d->job;
    int tol = d->link.tol ? 1 : 0;
    int distance;

    bit &= 1;
    if (!d->decode) {
        d->window = ((d->window << 1) | (unsigned)bit) & 0xFFFFu;
        if (d->window_bits < 16)
            d->window_bits++;
        if (d->window_bits < 16)
            return GBM_TC_BIT_NONE;
        distance = popcount16(d->window ^ GBM_TC_START);
        if (distance <= tol)
            start(d, 0);
        else if (16 - distance <= tol)
            start(d, 1);
        return d->decode ? GBM_TC_BIT_START : GBM_TC_BIT_NONE;
    }

    if (job->active) {
        fprintf(stderr, "tc model: channel %d takes a bit during its own job\n", d->chan);
        d->misuse++;
    }
    d->held = (d->held << 1) | (uint64_t)(bit ^ d->invert);
    if (++d->bits < GBM_TC_CB_BITS)
        return GBM_TC_BIT_NONE;

    d->bits = 0;
    memset(job, 0, sizeof(*job));
    job->active = 1;
    job->block = d->held;
    job->syndrome = gbm_tc_syndrome(d->held);
    return GBM_TC_BIT_CODEBLOCK;
}

static void end_cltu(gbm_tc_dec_t *d, int cause)
{
    if (d->have_slot)
        offer(d, 1, cause);
    else
        count(d, GBM_TC_CNT_EMPTY, GBM_TC_ACT_EMPTY);
    search_again(d);
}

/* Decision: a rejection ends the CLTU here. Otherwise the octets, the CRC,
   the derandomizer and the word images are formed for the writes. */
int gbm_tc_dec_decide(gbm_tc_dec_t *d)
{
    gbm_tc_job_t *job = &d->job;
    gbm_tc_piece_t *p = &d->piece;
    int position = gbm_tc_error_position(job->syndrome);
    int first, k, b, w;

    if (!job->active)
        return 0;
    if (job->syndrome == 0) {
        job->outcome = GBM_TC_CB_ACCEPT;
    } else if (d->link.sec && position >= 0) {
        job->outcome = GBM_TC_CB_CORRECT;
        job->block ^= 1ull << (63 - position);
    } else {
        job->outcome = job->block == GBM_TC_TAIL ? GBM_TC_CB_TAIL : GBM_TC_CB_REJECT;
        if (job->outcome == GBM_TC_CB_REJECT)
            count(d, GBM_TC_CNT_CB_REJ, GBM_TC_ACT_CB_REJ);
        end_cltu(d, job->outcome == GBM_TC_CB_TAIL ? GBM_TC_END_TAIL : GBM_TC_END_REJECT);
        return 0;
    }

    job->new_piece = !d->have_slot || p->codeblocks == GBM_TC_PIECE_CB;
    job->slot = job->new_piece ? 0 : p->slot;
    first = job->new_piece ? 0 : p->codeblocks * GBM_TC_CB_OCTETS;
    job->first_octet = first;
    job->prn = d->prn;
    job->crc = job->new_piece ? 0xFFFF : p->crc;
    for (k = 0; k < GBM_TC_CB_OCTETS; k++) {
        uint8_t octet = (uint8_t)(job->block >> (56 - 8 * k));
        for (b = 7; b >= 0; b--) {
            uint8_t out = gbm_tc_prn_step(&job->prn);
            if (d->link.derand)
                octet ^= (uint8_t)(out << b);
        }
        job->octets[k] = octet;
        job->crc = gbm_tc_crc_octet(job->crc, octet);
    }

    /* words in the order written: the middle one if any, the last, the first */
    job->words = 0;
    for (w = first / 4 + 1; w <= (first + GBM_TC_CB_OCTETS - 1) / 4; w++) {
        if (w == (first + GBM_TC_CB_OCTETS - 1) / 4)
            continue;
        job->word[job->words++] = w;
    }
    job->word[job->words++] = (first + GBM_TC_CB_OCTETS - 1) / 4;
    job->word[job->words++] = first / 4;
    for (w = 0; w < job->words; w++) {
        uint32_t data = 0;
        for (k = 0; k < 4; k++) {
            int octet = 4 * job->word[w] + k;
            if (octet < first)
                data |= (uint32_t)p->data[octet] << (8 * k);
            else if (octet < first + GBM_TC_CB_OCTETS)
                data |= (uint32_t)job->octets[octet - first] << (8 * k);
        }
        job->data[w] = data;
    }
    return 1;
}

/* Check: a codeblock that needs a new slot takes the one offered, or
   abandons the CLTU. Returns 1 when the writes follow. */
int gbm_tc_dec_check(gbm_tc_dec_t *d, int slot_free, int slot_next)
{
    gbm_tc_job_t *job = &d->job;
    if (!job->active)
        return 0;
    if (!job->new_piece) {
        job->slot = d->piece.slot;
        return 1;
    }
    if (slot_free) {
        job->slot = slot_next & 1;
        return 1;
    }
    count(d, GBM_TC_CNT_CB_OK, GBM_TC_ACT_CB_OK);
    if (job->outcome == GBM_TC_CB_CORRECT)
        count(d, GBM_TC_CNT_CB_CORR, GBM_TC_ACT_CB_CORR);
    count(d, GBM_TC_CNT_ABANDON, GBM_TC_ACT_ABANDON);
    if (d->have_slot)
        offer(d, 0, GBM_TC_END_NONE);
    search_again(d);
    return 0;
}

/* Commit: the codeblock joins the piece, a new slot is taken and a full
   piece offered. */
void gbm_tc_dec_commit(gbm_tc_dec_t *d)
{
    gbm_tc_job_t *job = &d->job;
    gbm_tc_piece_t *p = &d->piece;
    gbm_tc_act_t a;
    int k;

    if (!job->active)
        return;
    if (job->new_piece) {
        if (d->have_slot) {
            offer(d, 0, GBM_TC_END_NONE);
            d->piece_index++;
        }
        memset(p, 0, sizeof(*p));
        p->slot = job->slot;
        p->index = d->piece_index;
        p->cltu = d->cltu_index;
        p->invert = d->invert;
        d->have_slot = 1;
        memset(&a, 0, sizeof(a));
        a.kind = GBM_TC_ACT_TAKE;
        a.slot = job->slot;
        push(d, &a);
    }
    for (k = 0; k < job->words; k++) {
        memset(&a, 0, sizeof(a));
        a.kind = GBM_TC_ACT_WRITE;
        a.slot = job->slot;
        a.word = job->word[k];
        a.data = job->data[k];
        push(d, &a);
    }
    memcpy(p->data + job->first_octet, job->octets, GBM_TC_CB_OCTETS);
    p->crc = job->crc;
    p->codeblocks++;
    d->prn = job->prn;
    count(d, GBM_TC_CNT_CB_OK, GBM_TC_ACT_CB_OK);
    if (job->outcome == GBM_TC_CB_CORRECT) {
        p->corrected++;
        count(d, GBM_TC_CNT_CB_CORR, GBM_TC_ACT_CB_CORR);
    }
    job->active = 0;
}

/* every step of a codeblock's end work at once */
void gbm_tc_dec_finish(gbm_tc_dec_t *d, int slot_free, int slot_next)
{
    if (gbm_tc_dec_decide(d) && gbm_tc_dec_check(d, slot_free, slot_next))
        gbm_tc_dec_commit(d);
}

int gbm_tc_dec_needs_slot(const gbm_tc_dec_t *d)
{
    uint8_t s = d->job.syndrome;
    if (!d->job.active || (s != 0 && !(d->link.sec && gbm_tc_error_position(s) >= 0)))
        return 0;
    return !d->have_slot || d->piece.codeblocks == GBM_TC_PIECE_CB;
}

/* An end from outside drops a codeblock in its end work. In SEARCH it
   restarts the count of bits searched. */
void gbm_tc_dec_end(gbm_tc_dec_t *d, int cause)
{
    if (d->decode)
        end_cltu(d, cause);
    else
        search_again(d);
}
