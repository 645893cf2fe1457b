/* Self-test of the telecommand model against known values and its own claims */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "gb_tc_model.h"

static int failures;
static int verbose_level;

static void expect(int ok, const char *what)
{
    if (!ok) {
        failures++;
        if (failures < 40)
            printf("tc model self-test: %s\n", what);
    }
}

static uint32_t next_random(uint32_t *state)
{
    uint32_t x = *state ? *state : 0x2545F491u;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    *state = x;
    return x;
}

static int distance16(unsigned a, unsigned b)
{
    unsigned x = (a ^ b) & 0xFFFFu;
    int n = 0;
    for (; x; x &= x - 1)
        n++;
    return n;
}

/* parity by dividing m(x)·x^7 bit by bit, apart from the encoder's register */
static uint8_t parity_by_division(const uint8_t info[GBM_TC_CB_OCTETS])
{
    unsigned rem = 0;
    int i;
    for (i = 0; i < 63; i++) {
        int bit = i < 56 ? (info[i / 8] >> (7 - i % 8)) & 1 : 0;
        rem = (rem << 1) | (unsigned)bit;
        if (rem & 0x80u)
            rem ^= GBM_TC_GEN;
    }
    return (uint8_t)rem;
}

static void check_randomizer(void)
{
    static const uint8_t known[17] = {0xFF, 0x39, 0x9E, 0x5A, 0x68, 0xE9, 0x06, 0xF5, 0x6C,
                                      0x89, 0x2F, 0xA1, 0x31, 0x5E, 0x08, 0xC0, 0x52};
    uint8_t seq[255 + 17];
    int k;
    gbm_tc_prn(seq, (int)sizeof(seq));
    for (k = 0; k < 17; k++)
        expect(seq[k] == known[k], "randomizer octet differs from the CCSDS sequence");

    /* the sequence repeats after 255 bits, so octet 255 + k starts 255 bits later */
    for (k = 0; k < 17; k++)
        expect(seq[255 + k] == seq[k], "randomizer period is not 255 octets of 8 bits");
}

static void check_crc(void)
{
    static const uint8_t text[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
    uint16_t crc = 0xFFFF;
    int k;
    for (k = 0; k < 9; k++)
        crc = gbm_tc_crc_octet(crc, text[k]);
    expect(crc == 0x29B1, "CRC-16 of \"123456789\" is not 0x29B1");
}

static void check_code(void)
{
    uint32_t rng = 77;
    uint8_t info[GBM_TC_CB_OCTETS];
    int trial, k, i, j;

    for (trial = 0; trial < 400; trial++) {
        uint64_t block;
        for (k = 0; k < GBM_TC_CB_OCTETS; k++)
            info[k] = trial == 0 ? 0x00 : trial == 1 ? 0xFF : (uint8_t)next_random(&rng);
        block = gbm_tc_encode(info);
        expect(gbm_tc_parity(info) == parity_by_division(info), "encoder parity differs from division");
        expect(gbm_tc_syndrome(block) == 0, "encoded codeblock has a nonzero syndrome");
        expect((block & 1u) == 0, "filler bit is not 0");
        expect(gbm_tc_syndrome(block ^ 1u) == 0, "filler bit enters the syndrome");

        /* every single error is located, every double error rejected */
        for (i = 0; i < 63; i++) {
            uint64_t one = block ^ (1ull << (63 - i));
            uint8_t s = gbm_tc_syndrome(one);
            expect(s != 0 && gbm_tc_error_position(s) == i, "single error not located");
            if (trial < 4)
                for (j = i + 1; j < 63; j++) {
                    uint8_t s2 = gbm_tc_syndrome(one ^ (1ull << (63 - j)));
                    expect(s2 != 0 && gbm_tc_error_position(s2) < 0, "double error taken as single");
                }
        }
    }
    expect(gbm_tc_encode(info) != 0, "encoder gives zero");
    expect(gbm_tc_parity((const uint8_t *)"\0\0\0\0\0\0\0") == 0, "parity of zero is not zero");
}

static void check_tail_code(void)
{
    uint8_t s = gbm_tc_syndrome(GBM_TC_TAIL);
    int i;
    expect(s != 0 && gbm_tc_error_position(s) < 0, "tail sequence is accepted or corrected");
    for (i = 0; i < 64; i++) {
        uint8_t e = gbm_tc_syndrome(GBM_TC_TAIL ^ (1ull << (63 - i)));
        expect(e != 0 && gbm_tc_error_position(e) < 0, "tail with one error is accepted or corrected");
    }
}

/* no window across idle and start comes within 3 bits of either start pattern */
static void check_idle_windows(void)
{
    gbm_tc_stream_t s;
    int length, invert, closest = 16;
    for (invert = 0; invert < 2; invert++) {
        for (length = 1; length <= 40; length++) {
            int64_t start, end;
            gbm_tc_stream_init(&s);
            s.invert = invert;
            gbm_tc_put_idle(&s, length);
            start = gbm_tc_put_start(&s);
            for (end = 15; end < start + 15; end++) {
                unsigned window = 0;
                int64_t k;
                int d0, d1;
                for (k = end - 15; k <= end; k++)
                    window = (window << 1) | (unsigned)gbm_tc_bit_at(&s, k);
                d0 = distance16(window, GBM_TC_START);
                d1 = distance16(window, GBM_TC_START_INV);
                if (d0 < closest)
                    closest = d0;
                if (d1 < closest)
                    closest = d1;
            }
            gbm_tc_stream_free(&s);
        }
    }
    if (verbose_level)
        printf("tc model self-test: closest idle and start window is %d bits from a start pattern\n", closest);
    expect(closest > 3, "a window across idle and start is within 3 bits of a start pattern");
}

/* decode a stream and gather the records and counters */
typedef struct {
    uint8_t payload[8 * GBM_TC_PIECE_OCTETS];
    int bytes;
    int pieces;
    int last_cause;
    int ends;
    uint32_t status[16];
    int starts_at[16];
    int offers;
    int bad_crc;
    int bad_words;
} run_t;

static void drain(gbm_tc_dec_t *d, run_t *r, uint32_t words[2][GBM_TC_SLOT_WORDS])
{
    gbm_tc_act_t a;
    while (gbm_tc_dec_pop(d, &a)) {
        if (a.kind == GBM_TC_ACT_TAKE) {
            memset(words[a.slot], 0, sizeof(words[a.slot]));
        } else if (a.kind == GBM_TC_ACT_WRITE) {
            words[a.slot][a.word] = a.data;
        } else if (a.kind == GBM_TC_ACT_OFFER) {
            const gbm_tc_piece_t *p = gbm_tc_dec_offered(d, a.ref);
            uint16_t crc = 0xFFFF;
            int k;
            for (k = 0; k < a.bytes; k++) {
                uint8_t lane = (uint8_t)(words[a.slot][k / 4] >> (8 * (k % 4)));
                crc = gbm_tc_crc_octet(crc, lane);
                if (!p || lane != p->data[k])
                    r->bad_words++;
                if (r->bytes < (int)sizeof(r->payload))
                    r->payload[r->bytes++] = lane;
            }
            for (k = a.bytes; k % 4; k++)
                if ((words[a.slot][k / 4] >> (8 * (k % 4))) & 0xFFu)
                    r->bad_words++;
            if (crc != a.crc)
                r->bad_crc++;
            if (r->pieces < 16)
                r->status[r->pieces] = a.status;
            r->pieces++;
            if ((a.status >> 11) & 1u) {
                r->ends++;
                r->last_cause = (int)((a.status >> 12) & 7u);
            }
        }
    }
}

static void decode(gbm_tc_dec_t *d, const gbm_tc_stream_t *s, run_t *r)
{
    static uint32_t words[2][GBM_TC_SLOT_WORDS];
    int next = 0;
    int64_t k;
    memset(r, 0, sizeof(*r));
    for (k = 0; k < s->count + 32; k++) {
        if (gbm_tc_dec_bit(d, gbm_tc_bit_at(s, k)) == GBM_TC_BIT_CODEBLOCK) {
            int needs = gbm_tc_dec_needs_slot(d);
            gbm_tc_dec_finish(d, 1, next);
            if (needs)
                next ^= 1;
        }
        drain(d, r, words);
    }
}

static void check_round_trip(void)
{
    static const int lengths[] = {1, 7, 8, 100, 1022, 1023, 1029, 2044, 2100};
    static uint8_t data[2200];
    gbm_tc_stream_t s;
    gbm_tc_dec_t *d = (gbm_tc_dec_t *)calloc(1, sizeof(gbm_tc_dec_t));
    gbm_tc_link_t link;
    uint32_t rng = 5;
    run_t *r = (run_t *)calloc(1, sizeof(run_t));
    int n, mode, k;

    for (mode = 0; mode < 8; mode++) {
        for (n = 0; n < (int)(sizeof(lengths) / sizeof(lengths[0])); n++) {
            int len = lengths[n];
            int blocks = (len + 6) / 7;
            int pieces = (blocks + GBM_TC_PIECE_CB - 1) / GBM_TC_PIECE_CB;
            link.sec = mode & 1;
            link.derand = (mode >> 1) & 1;
            link.tol = 0;
            gbm_tc_dec_reset(d, mode & 1);
            gbm_tc_dec_link(d, &link);
            gbm_tc_stream_init(&s);
            s.invert = (mode >> 2) & 1;
            for (k = 0; k < len; k++)
                data[k] = (uint8_t)next_random(&rng);
            gbm_tc_put_idle(&s, 33);
            gbm_tc_put_cltu(&s, data, len, link.derand);
            gbm_tc_put_idle(&s, 8);

            /* one correctable error in each codeblock in SEC mode */
            if (link.sec)
                for (k = 0; k < blocks; k++)
                    gbm_tc_flip(&s, 33 + 16 + 64 * k + (int)(next_random(&rng) % 63));

            decode(d, &s, r);
            expect(r->pieces == pieces, "round trip gives the wrong number of pieces");
            expect(r->ends == 1 && r->last_cause == GBM_TC_END_TAIL, "round trip does not end at the tail");
            expect(r->bytes == 7 * blocks, "round trip payload length");
            expect(r->bad_crc == 0 && r->bad_words == 0, "slot words or CRC differ from the piece");
            for (k = 0; k < r->bytes && k < 7 * blocks; k++)
                if (r->payload[k] != (k < len ? data[k] : GBM_TC_FILL)) {
                    expect(0, "round trip payload differs from the data sent");
                    break;
                }
            for (k = 0; k < r->pieces && k < 16; k++) {
                uint32_t st = r->status[k];
                int cb = k < pieces - 1 ? GBM_TC_PIECE_CB : blocks - GBM_TC_PIECE_CB * (pieces - 1);
                expect((int)(st & 0xFFu) == cb, "piece codeblock count");
                expect((int)((st >> 16) & 0xFFu) == (link.sec ? cb : 0), "piece corrected count");
                expect((int)((st >> 24) & 15u) == k, "piece index");
                expect(((st >> 10) & 1u) == (uint32_t)s.invert, "piece polarity");
                expect(((st >> 8) & 1u) == (uint32_t)(mode & 1), "piece channel");
                expect(((st >> 15) & 1u) == 1u, "piece mark bit");
            }
            expect(d->counter[GBM_TC_CNT_CLTU] == 1, "CLTU count");
            expect(d->counter[GBM_TC_CNT_CB_OK] == (uint32_t)blocks, "accepted count");
            expect(d->counter[GBM_TC_CNT_CB_CORR] == (uint32_t)(link.sec ? blocks : 0), "corrected count");
            expect(d->counter[GBM_TC_CNT_CB_REJ] == 0, "rejected count");
            gbm_tc_stream_free(&s);
        }
    }
    free(r);
    free(d);
}

/* the tail ends the CLTU as TAIL in both modes and polarities, and as REJECT with one error */
static void check_tail_decode(void)
{
    static const uint8_t data[14] = {1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14};
    gbm_tc_dec_t *d = (gbm_tc_dec_t *)calloc(1, sizeof(gbm_tc_dec_t));
    run_t *r = (run_t *)calloc(1, sizeof(run_t));
    gbm_tc_stream_t s;
    gbm_tc_link_t link = {0, 0, 0};
    int mode, error;

    for (mode = 0; mode < 4; mode++) {
        for (error = -1; error < 64; error++) {
            int64_t start;
            link.sec = mode & 1;
            gbm_tc_dec_reset(d, 0);
            gbm_tc_dec_link(d, &link);
            gbm_tc_stream_init(&s);
            s.invert = mode >> 1;
            gbm_tc_put_idle(&s, 20);
            start = gbm_tc_put_cltu(&s, data, 14, 0);
            gbm_tc_put_idle(&s, 20);
            if (error >= 0)
                gbm_tc_flip(&s, start + 16 + 2 * 64 + error);
            decode(d, &s, r);
            expect(r->pieces == 1 && r->ends == 1, "CLTU before a tail gives no single last piece");
            expect(r->last_cause == (error < 0 ? GBM_TC_END_TAIL : GBM_TC_END_REJECT),
                   "tail gives the wrong end cause");
            expect(d->counter[GBM_TC_CNT_CB_REJ] == (error < 0 ? 0u : 1u), "tail counted as rejected");
            expect(d->counter[GBM_TC_CNT_CB_OK] == 2, "tail accepted as a codeblock");
            gbm_tc_stream_free(&s);
        }
    }
    free(r);
    free(d);
}

/* a start with one error is found only with the tolerance */
static void check_start_tolerance(void)
{
    static const uint8_t data[7] = {0xA5, 0x5A, 0x00, 0xFF, 0x12, 0x34, 0x56};
    gbm_tc_dec_t *d = (gbm_tc_dec_t *)calloc(1, sizeof(gbm_tc_dec_t));
    run_t *r = (run_t *)calloc(1, sizeof(run_t));
    gbm_tc_stream_t s;
    gbm_tc_link_t link = {0, 0, 0};
    int tol, bit;

    for (tol = 0; tol < 2; tol++) {
        for (bit = 0; bit < 16; bit++) {
            int64_t start;
            link.tol = tol;
            gbm_tc_dec_reset(d, 1);
            gbm_tc_dec_link(d, &link);
            gbm_tc_stream_init(&s);
            gbm_tc_put_idle(&s, 24 + bit);
            start = gbm_tc_put_cltu(&s, data, 7, 0);
            gbm_tc_put_idle(&s, 16);
            gbm_tc_flip(&s, start + bit);
            decode(d, &s, r);
            expect(r->pieces == tol, "start sequence with one error found against the tolerance");
            expect(d->counter[GBM_TC_CNT_CLTU] == (uint32_t)tol, "CLTU count with one start error");
            gbm_tc_stream_free(&s);
        }
    }
    free(r);
    free(d);
}

/* a worked CLTU: encoded bits, syndromes, record and the words in the order written */
static void check_example(void)
{
    static const uint8_t data[14] = {0x18, 0x20, 0x00, 0x0D, 0x00, 0xC0, 0x00,
                                     0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77};
    static const uint64_t sent[2] = {0xE7199E57682906B2ull, 0xE44EBA6BF457293Aull};
    static const int words[5] = {1, 0, 2, 3, 1};
    static const uint32_t word_data[5] = {0x0000C000u, 0x0D002018u, 0x55443322u, 0x00007766u, 0x1100C000u};
    gbm_tc_dec_t *d = (gbm_tc_dec_t *)calloc(1, sizeof(gbm_tc_dec_t));
    gbm_tc_link_t link = {1, 1, 0};
    gbm_tc_stream_t s;
    gbm_tc_act_t a;
    int64_t k;
    int writes = 0, offers = 0, ok = 0, corr = 0;

    gbm_tc_stream_init(&s);
    gbm_tc_put_cltu(&s, data, 14, 1);
    for (k = 0; k < 128; k++)
        expect(s.bits[16 + k] == ((sent[k / 64] >> (63 - k % 64)) & 1u), "example codeblock bits");
    expect(gbm_tc_syndrome(sent[0] ^ (1ull << (63 - 20))) == 0x79, "syndrome of an error in b20");
    expect(gbm_tc_syndrome(sent[0] ^ (1ull << 1)) == 0x01, "syndrome of an error in b62");
    expect(gbm_tc_syndrome(GBM_TC_TAIL) == 0x43, "syndrome of the tail");

    gbm_tc_flip(&s, 16 + 20);
    gbm_tc_dec_reset(d, 0);
    gbm_tc_dec_link(d, &link);
    for (k = 0; k < s.count; k++)
        if (gbm_tc_dec_bit(d, s.bits[k]) == GBM_TC_BIT_CODEBLOCK)
            gbm_tc_dec_finish(d, 1, 0);
    while (gbm_tc_dec_pop(d, &a)) {
        if (a.kind == GBM_TC_ACT_WRITE) {
            expect(writes < 5 && a.word == words[writes] && a.data == word_data[writes], "example word write");
            writes++;
        } else if (a.kind == GBM_TC_ACT_OFFER) {
            expect(a.bytes == 14 && a.status == 0x00019802u && a.crc == 0x0FB4, "example record");
            offers++;
        } else if (a.kind == GBM_TC_ACT_CB_OK) {
            ok++;
        } else if (a.kind == GBM_TC_ACT_CB_CORR) {
            corr++;
        }
    }
    expect(writes == 5 && offers == 1 && ok == 2 && corr == 1, "example events");
    gbm_tc_stream_free(&s);
    free(d);
}

/* cycle timing of the worked CLTU: commit at T + 130 for two words and
   T + 131 for three, the tail's decision at T + 64, and each write wait one
   cycle more */
static void check_timing(int waits)
{
    static const uint8_t data[14] = {0x18, 0x20, 0x00, 0x0D, 0x00, 0xC0, 0x00,
                                     0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77};
    gbm_tc_unit_t *u = (gbm_tc_unit_t *)calloc(1, sizeof(gbm_tc_unit_t));
    gbm_tc_port_in_t in[2];
    gbm_tc_port_out_t out[2];
    gbm_tc_stream_t s;
    int64_t last_bit[3] = {-1, -1, -1}, commit[2] = {-1, -1}, offer = -1, middle = -1;
    int64_t cycle, sent = 0, job = -1;
    int refused = 0, req, addr, blocks = 0;
    uint32_t wdata;

    gbm_tc_stream_init(&s);
    gbm_tc_put_cltu(&s, data, 14, 1);
    gbm_tc_put_idle(&s, 4);
    gbm_tc_unit_reset(u, 2);
    memset(in, 0, sizeof(in));
    in[0].mode = in[0].sec = in[0].derand = in[0].track = in[0].lock = in[0].slot_free = 1;

    for (cycle = 0; cycle < 200 * (s.count + 2); cycle++) {
        int64_t before = u->taken[0];
        int ack = 1;
        in[0].valid = cycle % 200 == 0 && sent < s.count;
        in[0].bit = in[0].valid ? s.bits[sent] : 0;
        sent += in[0].valid;
        if (u->job_bit != job) {
            job = u->job_bit;
            refused = 0;
        }
        if (u->phase == GBM_TC_JOB_LAST_WORD && refused < waits) {
            ack = 0;
            refused++;
        }
        gbm_tc_unit_cycle(u, in, ack, out, &req, &addr, &wdata);
        if (u->taken[0] != before && (u->taken[0] - 16) % 64 == 0 && u->taken[0] > 16 && blocks < 3)
            last_bit[blocks++] = cycle;
        if (out[0].evt[GBM_TC_CNT_CB_OK] && commit[0] < 0)
            commit[0] = cycle;
        else if (out[0].evt[GBM_TC_CNT_CB_OK])
            commit[1] = cycle;
        if (out[0].piece_valid)
            offer = cycle;
        if (req && (addr & 0xFF) == 2 && middle < 0)
            middle = cycle;
    }
    expect(blocks == 3, "timing: codeblocks not all taken");
    expect(commit[0] == last_bit[0] + 130 + waits, "timing: commit of a two-word codeblock");
    expect(commit[1] == last_bit[1] + 131 + waits, "timing: commit of a three-word codeblock");
    expect(middle == last_bit[1] + 105, "timing: middle word of a codeblock starting in lane 3");
    expect(offer == last_bit[2] + 64, "timing: tail decision and offer");
    gbm_tc_stream_free(&s);
    free(u);
}

/* The cause that a CLTU ends with when the given inputs meet in one cycle,
   after one codeblock has joined the piece so that the end is offered. */
static int end_cause(int srst, int abort, int track, int lock, int commit, int mode)
{
    static const uint8_t info[GBM_TC_CB_OCTETS] = {0x10, 0x32, 0x54, 0x76, 0x98, 0xBA, 0xDC};
    gbm_tc_unit_t *u = (gbm_tc_unit_t *)calloc(1, sizeof(gbm_tc_unit_t));
    gbm_tc_port_in_t in[2];
    gbm_tc_port_out_t out[2];
    gbm_tc_stream_t s;
    int64_t sent = 0, cycle;
    int req, addr, cause = -1;
    uint32_t wdata;

    gbm_tc_stream_init(&s);
    gbm_tc_put_start(&s);
    gbm_tc_put_codeblock(&s, info, 0);
    gbm_tc_put_bits(&s, 0x5, 3);
    gbm_tc_unit_reset(u, 1);
    memset(in, 0, sizeof(in));
    in[0].mode = in[0].track = in[0].lock = in[0].slot_free = 1;
    for (cycle = 0; cycle < 200 * s.count; cycle++) {
        in[0].valid = cycle % 200 == 0;
        in[0].bit = s.bits[sent];
        sent += in[0].valid;
        gbm_tc_unit_cycle(u, in, 1, out, &req, &addr, &wdata);
    }
    expect(u->ctx[0].decode && u->ctx[0].have_slot, "cause order: no codeblock in the piece");

    in[0].valid = 0;
    in[0].srst = srst;
    in[0].abort = abort;
    in[0].track = track;
    in[0].lock = lock;
    in[0].commit = commit;
    in[0].mode = mode;
    gbm_tc_unit_cycle(u, in, 1, out, &req, &addr, &wdata);
    if (out[0].piece_valid)
        cause = (int)((out[0].piece_status >> 12) & 7u);
    gbm_tc_stream_free(&s);
    free(u);
    return cause;
}

static void check_cause_order(void)
{
    expect(end_cause(1, 1, 0, 0, 1, 0) == GBM_TC_END_ABORT, "cause order: soft reset with everything else");
    expect(end_cause(1, 0, 1, 1, 0, 1) == GBM_TC_END_ABORT, "cause order: soft reset alone");
    expect(end_cause(0, 1, 0, 0, 1, 1) == GBM_TC_END_TRACK_LOSS, "cause order: abort as TRACK falls");
    expect(end_cause(0, 1, 1, 0, 1, 1) == GBM_TC_END_ABORT, "cause order: abort in TRACK");
    expect(end_cause(0, 0, 1, 0, 1, 0) == GBM_TC_END_SYM_LOSS, "cause order: symbol lock lost");
    expect(end_cause(0, 0, 1, 1, 1, 1) == GBM_TC_END_COMMIT, "cause order: commit");
    expect(end_cause(0, 0, 1, 1, 0, 0) == GBM_TC_END_COMMIT, "cause order: mode off");
}

int gbm_tc_selftest(int verbose)
{
    failures = 0;
    verbose_level = verbose;
    check_randomizer();
    check_crc();
    check_code();
    check_tail_code();
    check_idle_windows();
    check_round_trip();
    check_tail_decode();
    check_start_tolerance();
    check_example();
    check_timing(0);
    check_timing(2);
    check_cause_order();
    if (verbose)
        printf("tc model self-test: %d failures\n", failures);
    return failures;
}
