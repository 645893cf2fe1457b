/* DPI entry points for the decoder, frame sync and DMA unit tests */
#include <math.h>
#include <stdlib.h>
#include <string.h>
#include "gb_model_back.h"

#ifdef __cplusplus
extern "C" {
#endif

int gbv_vit_make(int chan, int frames, int len, int ebn0_centi_db, int seed, int invert, int lead);
int gbv_vit_sym(int chan, int index);
int gbv_vit_lock_after(int chan, int index);
int gbv_vit_bit_count(int chan);
int gbv_vit_bit(int chan, int index);
int gbv_vit_slips(int chan);
int gbv_vit_source_errors(int chan);
void gbv_vit_window(int chan, int node_window);

void gbv_fsy_config(int chan, int len, int search_tol, int check_tol, int flywheel, int tfvn, int scid,
                    int check_en, int seed);
void gbv_fsy_clear(int chan);
void gbv_fsy_noise(int chan, int bits);
void gbv_fsy_frames(int chan, int count, int len, int asm_errors, int fault);
void gbv_fsy_invert(int chan, int invert);
int gbv_fsy_stream_len(int chan);
void gbv_fsy_truncate(int chan, int bits);
int gbv_fsy_feed(int chan);
int gbv_fsy_restart(int chan, int len);
int gbv_fsy_frame_count(int chan);
int gbv_fsy_frame_len(int chan, int frame);
int gbv_fsy_frame_byte(int chan, int frame, int index);
int gbv_fsy_frame_status(int chan, int frame);
int gbv_fsy_frame_outcome(int chan, int frame);
int gbv_fsy_lock(int chan);
int gbv_fsy_polarity(int chan);

#ifdef __cplusplus
}
#endif

static uint64_t next64(uint64_t *state)
{
    uint64_t x = *state ? *state : 0x9E3779B97F4A7C15ull;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    *state = x;
    return x;
}

static double uniform(uint64_t *state)
{
    return ((double)(next64(state) >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(uint64_t *state)
{
    double u = uniform(state);
    double v = uniform(state);
    return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

/* test quantizer of the decoder description */
static int quantize(int chan_bit, double sigma, uint64_t *rng)
{
    double y = (2.0 * chan_bit - 1.0) + sigma * gauss(rng);
    double s = floor(3.5 * (y + 1.0) + 0.5);
    if (s < 0.0)
        s = 0.0;
    if (s > 7.0)
        s = 7.0;
    return (int)s;
}

/* decoder streams */
typedef struct {
    int *sym;
    uint8_t *lock;
    int count;
    gbm_vit_t vit;
    uint8_t *source;
    int source_bits;
    int lead;
    int invert;
} vit_stream_t;

static vit_stream_t vstreams[GBM_MAX_CHAN];

int gbv_vit_make(int chan, int frames, int len, int ebn0_centi_db, int seed, int invert, int lead)
{
    vit_stream_t *v;
    gbm_link_t *link;
    gbm_aos_cfg_t aos;
    uint64_t rng = 0x5DEECE66Dull * (uint64_t)(seed + 1) + (uint64_t)chan;
    double ebn0 = ebn0_centi_db / 100.0;
    double sigma = sqrt(1.0 / (2.0 * pow(10.0, (ebn0 - 3.01) / 10.0)));
    int i, k, b;

    if (chan < 0 || chan >= GBM_MAX_CHAN)
        return -1;
    v = &vstreams[chan];
    free(v->sym);
    free(v->lock);
    free(v->source);
    gbm_vit_restart(&v->vit);

    aos.tfvn = 0;
    aos.scid = 0x2B + chan;
    aos.vcid = 5 + chan;
    aos.len = len;
    aos.seed = (uint32_t)seed;
    link = (gbm_link_t *)calloc(1, sizeof(gbm_link_t));
    gbm_link_init(link, &aos, (uint32_t)(100 * seed));
    gbm_link_add_frames(link, frames);

    v->count = link->symbol_count + lead;
    v->sym = (int *)malloc(sizeof(int) * (size_t)v->count);
    v->lock = (uint8_t *)malloc((size_t)v->count);
    v->lead = lead;
    v->invert = invert;
    for (i = 0; i < lead; i++)
        v->sym[i] = (int)(next64(&rng) % 8u);
    for (i = 0; i < link->symbol_count; i++) {
        int chan_bit = link->symbols[i] < 0;
        v->sym[lead + i] = quantize(chan_bit ^ (invert & 1), sigma, &rng);
    }

    v->source_bits = link->frames * (32 + 8 * len);
    v->source = (uint8_t *)malloc((size_t)v->source_bits);
    k = 0;
    for (i = 0; i < link->frames; i++) {
        for (b = 31; b >= 0; b--)
            v->source[k++] = (uint8_t)((GBM_ASM >> b) & 1u);
        for (b = 0; b < 8 * len; b++)
            v->source[k++] = (uint8_t)((link->frame[i][b >> 3] >> (7 - (b & 7))) & 1);
    }

    for (i = 0; i < v->count; i++) {
        gbm_vit_symbol(&v->vit, v->sym[i]);
        v->lock[i] = (uint8_t)v->vit.node_lock;
    }
    free(link->symbols);
    free(link);
    return v->count;
}

int gbv_vit_sym(int chan, int index)
{
    vit_stream_t *v = &vstreams[chan & 1];
    return (index >= 0 && index < v->count) ? v->sym[index] : 0;
}

int gbv_vit_lock_after(int chan, int index)
{
    vit_stream_t *v = &vstreams[chan & 1];
    if (index < 0)
        return 0;
    return index < v->count ? v->lock[index] : v->vit.node_lock;
}

int gbv_vit_bit_count(int chan)
{
    return vstreams[chan & 1].vit.bit_count;
}

int gbv_vit_bit(int chan, int index)
{
    vit_stream_t *v = &vstreams[chan & 1];
    return (index >= 0 && index < v->vit.bit_count) ? v->vit.bits[index] : -1;
}

int gbv_vit_slips(int chan)
{
    return vstreams[chan & 1].vit.slips;
}

/* node window of the next stream, kept over restarts */
void gbv_vit_window(int chan, int node_window)
{
    vstreams[chan & 1].vit.node_window = node_window & 3;
}

/* decoded bits against the source, at the best of the offsets a slip can leave */
int gbv_vit_source_errors(int chan)
{
    vit_stream_t *v = &vstreams[chan & 1];
    int best = -1, shift, i;
    for (shift = 0; shift < 4; shift++) {
        int errors = 0;
        for (i = 0; i + shift < v->vit.bit_count && i < v->source_bits; i++)
            errors += (v->vit.bits[i + shift] ^ v->source[i] ^ (v->invert & 1)) & 1;
        if (best < 0 || errors < best)
            best = errors;
    }
    return best;
}

/* frame sync streams and the model fed bit by bit */
#define FSY_MAX_BITS (1 << 20)
#define FSY_MAX_KEPT 256

typedef struct {
    gbm_fsy_cfg_t cfg;
    gbm_fsy_t fsy;
    gbm_aos_cfg_t aos;
    uint32_t count;
    uint64_t rng;
    int invert;
    uint8_t *bits;
    int bit_count;
    int fed;
    gbm_fsy_frame_t kept[FSY_MAX_KEPT];
    int kept_count;
} fsy_stream_t;

static fsy_stream_t fstreams[GBM_MAX_CHAN];

static void fsy_push(fsy_stream_t *f, int bit)
{
    if (!f->bits)
        f->bits = (uint8_t *)malloc(FSY_MAX_BITS);
    if (f->bit_count < FSY_MAX_BITS)
        f->bits[f->bit_count++] = (uint8_t)((bit ^ f->invert) & 1);
}

void gbv_fsy_config(int chan, int len, int search_tol, int check_tol, int flywheel, int tfvn, int scid,
                    int check_en, int seed)
{
    fsy_stream_t *f = &fstreams[chan & 1];
    f->cfg.len = len;
    f->cfg.search_tol = search_tol;
    f->cfg.check_tol = check_tol;
    f->cfg.flywheel = flywheel;
    f->cfg.tfvn = tfvn;
    f->cfg.scid = scid;
    f->cfg.check_en = check_en;
    f->cfg.chan = chan & 1;
    f->aos.tfvn = tfvn;
    f->aos.scid = scid;
    f->aos.vcid = 9 + 20 * (chan & 1);
    f->aos.seed = (uint32_t)seed;
    f->count = 0x01FFF0u + 0x100u * (uint32_t)chan;
    f->rng = 0xA5A5A5A5ull + (uint64_t)seed;
    f->kept_count = 0;
    gbm_fsy_restart(&f->fsy, &f->cfg);
}

void gbv_fsy_clear(int chan)
{
    fsy_stream_t *f = &fstreams[chan & 1];
    f->bit_count = 0;
    f->fed = 0;
}

void gbv_fsy_noise(int chan, int bits)
{
    fsy_stream_t *f = &fstreams[chan & 1];
    int i;
    for (i = 0; i < bits; i++)
        fsy_push(f, (int)(next64(&f->rng) >> 40) & 1);
}

void gbv_fsy_invert(int chan, int invert)
{
    fstreams[chan & 1].invert = invert & 1;
}

/* fault: 0 none, 1 payload bit flipped (CRC), 2 wrong SCID with a good CRC, 3 wrong TFVN with a good CRC */
void gbv_fsy_frames(int chan, int count, int len, int asm_errors, int fault)
{
    fsy_stream_t *f = &fstreams[chan & 1];
    uint8_t frame[GBM_MAX_FRAME];
    int k, i, b;

    for (k = 0; k < count; k++) {
        uint32_t marker = GBM_ASM;
        uint32_t flips = 0;
        int n = 0;
        uint16_t crc;
        while (n < asm_errors && n < 32) {
            uint32_t bit = 1u << (next64(&f->rng) % 32u);
            if (!(flips & bit)) {
                flips |= bit;
                n++;
            }
        }
        marker ^= flips;
        f->aos.len = len;
        gbm_aos_frame(&f->aos, f->count++ & 0xFFFFFFu, frame);
        if (fault == 2 || fault == 3) {
            if (fault == 2)
                frame[1] ^= 0x40;
            else
                frame[0] ^= 0x40;
            crc = gbm_crc16(frame, len - 2);
            frame[len - 2] = (uint8_t)(crc >> 8);
            frame[len - 1] = (uint8_t)crc;
        } else if (fault == 1) {
            i = 6 + (int)(next64(&f->rng) % (uint64_t)(len - 6));
            frame[i] ^= (uint8_t)(1u << (next64(&f->rng) % 8u));
        }
        for (b = 31; b >= 0; b--)
            fsy_push(f, (int)((marker >> b) & 1u));
        for (i = 0; i < len; i++)
            for (b = 7; b >= 0; b--)
                fsy_push(f, (frame[i] >> b) & 1);
    }
}

void gbv_fsy_truncate(int chan, int bits)
{
    fsy_stream_t *f = &fstreams[chan & 1];
    f->bit_count = bits < f->bit_count ? (bits < 0 ? 0 : bits) : f->bit_count;
}

int gbv_fsy_stream_len(int chan)
{
    return fstreams[chan & 1].bit_count;
}

/* next stream bit into the model: bit 0 the bit, bit 1 a frame started, bit 2 a frame ended, -1 when done */
int gbv_fsy_feed(int chan)
{
    fsy_stream_t *f = &fstreams[chan & 1];
    int bit, before_frames, before_in, result;
    if (f->fed >= f->bit_count)
        return -1;
    bit = f->bits[f->fed++];
    before_frames = f->fsy.frame_count;
    before_in = f->fsy.in_frame;
    gbm_fsy_bit(&f->fsy, bit);
    result = bit;
    if (f->fsy.in_frame && (!before_in || f->fsy.frame_count != before_frames) && f->fsy.frame_bits == 0)
        result |= 2;
    if (f->fsy.frame_count != before_frames) {
        result |= 4;
        if (f->kept_count < FSY_MAX_KEPT)
            f->kept[f->kept_count++] = f->fsy.frames[f->fsy.frame_count - 1];
    }
    return result;
}

/* restart of the sync context with a new length, returns 1 when a frame was cut short */
int gbv_fsy_restart(int chan, int len)
{
    fsy_stream_t *f = &fstreams[chan & 1];
    int cut = f->fsy.in_frame;
    f->cfg.len = len;
    gbm_fsy_restart(&f->fsy, &f->cfg);
    return cut;
}

int gbv_fsy_frame_count(int chan)
{
    return fstreams[chan & 1].kept_count;
}

static gbm_fsy_frame_t *kept(int chan, int frame)
{
    fsy_stream_t *f = &fstreams[chan & 1];
    return (frame >= 0 && frame < f->kept_count) ? &f->kept[frame] : 0;
}

int gbv_fsy_frame_len(int chan, int frame)
{
    return kept(chan, frame) ? kept(chan, frame)->len : -1;
}

int gbv_fsy_frame_byte(int chan, int frame, int index)
{
    gbm_fsy_frame_t *k = kept(chan, frame);
    return (k && index >= 0 && index < k->len) ? k->data[index] : -1;
}

int gbv_fsy_frame_status(int chan, int frame)
{
    return kept(chan, frame) ? (int)kept(chan, frame)->status : 0;
}

int gbv_fsy_frame_outcome(int chan, int frame)
{
    return kept(chan, frame) ? kept(chan, frame)->outcome : -1;
}

int gbv_fsy_lock(int chan)
{
    return fstreams[chan & 1].fsy.state == GBM_FSY_LOCK;
}

int gbv_fsy_polarity(int chan)
{
    return fstreams[chan & 1].fsy.polarity;
}
