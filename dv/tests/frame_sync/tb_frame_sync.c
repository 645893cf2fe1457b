/* Frame sync test streams and an independent outcome predictor */
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif
void tb_fs_reset(int chan, int seed);
int tb_fs_add_noise(int chan, int bits);
int tb_fs_add_frame(int chan, int len, int scid, int vcid, int asm_errors, int crc_bad, int scid_bad);
void tb_fs_invert(int chan, int from);
int tb_fs_bit(int chan, int index);
int tb_fs_length(int chan);
void tb_fs_config(int chan, int len, int search_tol, int check_tol, int flywheel, int tfvn, int scid,
                  int check_en, int deliver_failed, int slots_stalled);
void tb_fs_predict(int chan, int from, int to);
void tb_fs_restart(int chan);
void tb_fs_release_slots(int chan);
int tb_fs_kept(int chan);
int tb_fs_kept_status(int chan, int index);
int tb_fs_kept_bytes(int chan, int index);
int tb_fs_kept_byte(int chan, int index, int byte);
int tb_fs_events(int chan, int kind);
int tb_fs_lock(int chan);
int tb_fs_polarity(int chan);
#ifdef __cplusplus
}
#endif

#define MAX_STREAM 400000
#define MAX_KEPT 256
#define ASM 0x1ACFFC1Du

enum { EV_OK, EV_CRC, EV_HDR, EV_SLOT, EV_LOCK, EV_FAIL, EV_KINDS };
enum { S_SEARCH, S_VERIFY, S_LOCK };

typedef struct {
    uint8_t bits[MAX_STREAM];
    int length;
    uint64_t rng;
    uint32_t count;
    /* configuration */
    int len, search_tol, check_tol, flywheel, tfvn, scid, check_en, deliver_failed, stalled;
    /* predictor state */
    int state, in_frame, fill, bit, frame_len, polarity, miss, asm_err, missed, has_slot, held;
    uint32_t shift;
    uint16_t crc;
    uint8_t frame[1024];
    int events[EV_KINDS];
    int kept;
    int kept_status[MAX_KEPT];
    int kept_bytes[MAX_KEPT];
    uint8_t kept_data[MAX_KEPT][1024];
} chan_t;

static chan_t chans[2];

static uint32_t next_random(chan_t *c)
{
    c->rng ^= c->rng << 13;
    c->rng ^= c->rng >> 7;
    c->rng ^= c->rng << 17;
    return (uint32_t)(c->rng >> 20);
}

static uint16_t crc_bytes(const uint8_t *data, int len)
{
    uint16_t crc = 0xFFFF;
    int i, j;
    for (i = 0; i < len; i++) {
        crc ^= (uint16_t)(data[i] << 8);
        for (j = 0; j < 8; j++) crc = (uint16_t)((crc & 0x8000u) ? (crc << 1) ^ 0x1021u : crc << 1);
    }
    return crc;
}

static void push_bit(chan_t *c, int b)
{
    if (c->length < MAX_STREAM) c->bits[c->length++] = (uint8_t)(b & 1);
}

void tb_fs_reset(int chan, int seed)
{
    chan_t *c = &chans[chan & 1];
    memset(c, 0, sizeof(*c));
    c->rng = 0x2545F4914F6CDD1Dull ^ ((uint64_t)(unsigned)seed << 17) ^ (uint64_t)(chan + 1);
    c->held = 0;
    tb_fs_restart(chan);
}

int tb_fs_add_noise(int chan, int bits)
{
    chan_t *c = &chans[chan & 1];
    int i;
    for (i = 0; i < bits; i++) push_bit(c, (int)(next_random(c) & 1u));
    return c->length;
}

int tb_fs_add_frame(int chan, int len, int scid, int vcid, int asm_errors, int crc_bad, int scid_bad)
{
    chan_t *c = &chans[chan & 1];
    uint8_t f[1024];
    uint32_t marker = ASM;
    uint16_t fecf;
    int i, flips = 0;
    int header_scid = scid_bad ? (scid ^ 0x5A) : scid;

    while (flips < asm_errors) {
        int pos = (int)(next_random(c) % 32u);
        if (((marker ^ ASM) >> pos) & 1u) continue;
        marker ^= 1u << pos;
        flips++;
    }
    f[0] = (uint8_t)((1 << 6) | ((header_scid >> 2) & 0x3F));
    f[1] = (uint8_t)(((header_scid & 3) << 6) | (vcid & 0x3F));
    f[2] = (uint8_t)(c->count >> 16);
    f[3] = (uint8_t)(c->count >> 8);
    f[4] = (uint8_t)c->count;
    f[5] = 0;
    c->count++;
    for (i = 6; i < len - 2; i++) f[i] = (uint8_t)next_random(c);
    fecf = crc_bytes(f, len - 2);
    f[len - 2] = (uint8_t)(fecf >> 8);
    f[len - 1] = (uint8_t)fecf;
    if (crc_bad) f[6 + (int)(next_random(c) % (uint32_t)(len - 8))] ^= 0x10;
    for (i = 31; i >= 0; i--) push_bit(c, (int)((marker >> i) & 1u));
    for (i = 0; i < len; i++) {
        int j;
        for (j = 7; j >= 0; j--) push_bit(c, (f[i] >> j) & 1);
    }
    return c->length;
}

void tb_fs_invert(int chan, int from)
{
    chan_t *c = &chans[chan & 1];
    int i;
    for (i = from; i < c->length; i++) c->bits[i] ^= 1;
}

int tb_fs_bit(int chan, int index) { return chans[chan & 1].bits[index]; }
int tb_fs_length(int chan) { return chans[chan & 1].length; }

void tb_fs_config(int chan, int len, int search_tol, int check_tol, int flywheel, int tfvn, int scid,
                  int check_en, int deliver_failed, int slots_stalled)
{
    chan_t *c = &chans[chan & 1];
    c->len = len;
    c->search_tol = search_tol;
    c->check_tol = check_tol;
    c->flywheel = flywheel;
    c->tfvn = tfvn;
    c->scid = scid;
    c->check_en = check_en;
    c->deliver_failed = deliver_failed;
    c->stalled = slots_stalled;
}

void tb_fs_restart(int chan)
{
    chan_t *c = &chans[chan & 1];
    if (c->state != S_SEARCH && c->in_frame) {
        c->events[EV_LOCK]++;
        if (c->has_slot) c->held--;
    }
    c->state = S_SEARCH;
    c->in_frame = 0;
    c->fill = 0;
    c->shift = 0;
    c->bit = 0;
    c->miss = 0;
    c->has_slot = 0;
}

void tb_fs_release_slots(int chan) { chans[chan & 1].held = 0; }

static int popcount(uint32_t v)
{
    int n = 0;
    while (v) {
        n += (int)(v & 1u);
        v >>= 1;
    }
    return n;
}

static void start_frame(chan_t *c, int err, int missed)
{
    int len = c->len < 8 ? 8 : (c->len > 1024 ? 1024 : c->len);
    c->in_frame = 1;
    c->bit = 0;
    c->frame_len = len;
    c->asm_err = err > 15 ? 15 : err;
    c->missed = missed;
    c->crc = 0xFFFF;
    memset(c->frame, 0, sizeof(c->frame));
    if (!c->stalled) c->held = 0;
    c->has_slot = c->held < 2;
    if (c->has_slot) c->held++;
}

static void end_frame(chan_t *c, int chan)
{
    int len = c->frame_len;
    int crc_ok = crc_bytes(c->frame, len) == 0;
    int tfvn = c->frame[0] >> 6;
    int scid = ((c->frame[0] & 0x3F) << 2) | (c->frame[1] >> 6);
    int hdr_ok = !c->check_en || (tfvn == c->tfvn && scid == c->scid);
    int pass = crc_ok && hdr_ok;
    uint32_t status;

    if (pass) c->events[EV_OK]++;
    else if (!crc_ok) c->events[EV_CRC]++;
    else c->events[EV_HDR]++;
    status = ((uint32_t)c->frame[3] << 24) | ((uint32_t)c->frame[4] << 16) | ((uint32_t)(c->frame[1] & 0x3F) << 10) |
             ((uint32_t)chan << 8) | ((uint32_t)c->asm_err << 4) | ((uint32_t)c->missed << 3) |
             ((uint32_t)c->polarity << 2) | ((uint32_t)hdr_ok << 1) | (uint32_t)crc_ok;
    if (!c->has_slot) {
        c->events[EV_SLOT]++;
    } else if (!pass && !c->deliver_failed) {
        c->events[EV_FAIL]++;
        c->held--;
    } else if (c->kept < MAX_KEPT) {
        c->kept_status[c->kept] = (int)status;
        c->kept_bytes[c->kept] = len;
        memcpy(c->kept_data[c->kept], c->frame, (size_t)len);
        c->kept++;
    }
    c->in_frame = 0;
    c->has_slot = 0;
    c->bit = 0;
}

void tb_fs_predict(int chan, int from, int to)
{
    chan_t *c = &chans[chan & 1];
    int i;
    for (i = from; i < to; i++) {
        int b = c->bits[i];
        int e0, e1;
        c->shift = (c->shift << 1) | (uint32_t)b;
        e0 = popcount(c->shift ^ ASM);
        e1 = 32 - e0;
        if (c->state == S_SEARCH) {
            c->fill++;
            if (c->fill >= 32) {
                if (e0 <= c->search_tol) {
                    c->polarity = 0;
                    c->state = S_VERIFY;
                    start_frame(c, e0, 0);
                } else if (e1 <= c->search_tol) {
                    c->polarity = 1;
                    c->state = S_VERIFY;
                    start_frame(c, e1, 0);
                }
            }
        } else if (c->in_frame) {
            int fb = b ^ c->polarity;
            c->frame[c->bit >> 3] |= (uint8_t)(fb << (7 - (c->bit & 7)));
            c->bit++;
            if (c->bit == 8 * c->frame_len) end_frame(c, chan & 1);
        } else {
            c->bit++;
            if (c->bit == 32) {
                int e = c->polarity ? e1 : e0;
                if (e <= c->check_tol) {
                    c->state = S_LOCK;
                    c->miss = 0;
                    start_frame(c, e, 0);
                } else if (c->state == S_LOCK && c->miss < c->flywheel) {
                    c->miss++;
                    start_frame(c, e, 1);
                } else {
                    c->state = S_SEARCH;
                    c->fill = 0;
                }
            }
        }
    }
}

int tb_fs_kept(int chan) { return chans[chan & 1].kept; }
int tb_fs_kept_status(int chan, int index) { return chans[chan & 1].kept_status[index]; }
int tb_fs_kept_bytes(int chan, int index) { return chans[chan & 1].kept_bytes[index]; }
int tb_fs_kept_byte(int chan, int index, int byte) { return chans[chan & 1].kept_data[index][byte]; }
int tb_fs_events(int chan, int kind) { return chans[chan & 1].events[kind]; }
int tb_fs_lock(int chan) { return chans[chan & 1].state == S_LOCK; }
int tb_fs_polarity(int chan) { return chans[chan & 1].polarity; }
