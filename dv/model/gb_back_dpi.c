/* DPI entry points of the back-end model */
#include <stdlib.h>
#include <string.h>
#include "gb_model_back.h"

#ifdef __cplusplus
extern "C" {
#endif

int gbm_link_new(int len, int tfvn, int scid, int vcid, int seed, int first_count);
void gbm_link_frames(int link, int count);
int gbm_link_frame_count(int link);
int gbm_link_symbol_count(int link);
int gbm_link_symbol(int link, int index);
int gbm_link_frame_byte(int link, int frame, int index);
void gbm_rec_byte(int index, int value);
int gbm_rec_check(int link, int len);
int gbm_sb_matched(int link);
int gbm_sb_gaps(int link);
int gbm_sb_missing(int link);
int gbm_sb_errors(int link);
int gbm_sb_last(int link);
int gbm_crc16_bytes(int len);
int gbm_selftest(void);
int gbm_rec_size(int payload_len);
int gbm_rec_header(int payload_len, int ring, int seq);
int gbm_ring_free(int size, int rptr, int iptr);
int gbm_bursts(int base, int size, int offset, int record_bytes);
int gbm_burst_addr(int index);
int gbm_burst_beats(int index);
int gbm_rec_status_check(int link, int frame, int chan, int status);

#ifdef __cplusplus
}
#endif

#define LINK_SLOTS 8
#define BURST_SLOTS 80

static gbm_link_t *links[LINK_SLOTS];
static gbm_sb_t boards[LINK_SLOTS];
static int link_used;
static uint8_t record[GBM_MAX_FRAME + 64];
static gbm_burst_t bursts[BURST_SLOTS];
static int burst_count;

static gbm_link_t *slot(int link)
{
    return (link >= 0 && link < link_used) ? links[link] : 0;
}

int gbm_link_new(int len, int tfvn, int scid, int vcid, int seed, int first_count)
{
    gbm_aos_cfg_t aos;
    if (link_used >= LINK_SLOTS || len < 8 || len > GBM_MAX_FRAME)
        return -1;
    aos.tfvn = tfvn;
    aos.scid = scid;
    aos.vcid = vcid;
    aos.len = len;
    aos.seed = (uint32_t)seed;
    links[link_used] = (gbm_link_t *)calloc(1, sizeof(gbm_link_t));
    gbm_link_init(links[link_used], &aos, (uint32_t)first_count);
    gbm_sb_reset(&boards[link_used]);
    return link_used++;
}

void gbm_link_frames(int link, int count)
{
    if (slot(link))
        gbm_link_add_frames(slot(link), count);
}

int gbm_link_frame_count(int link)
{
    return slot(link) ? slot(link)->frames : 0;
}

int gbm_link_symbol_count(int link)
{
    return slot(link) ? slot(link)->symbol_count : 0;
}

int gbm_link_symbol(int link, int index)
{
    gbm_link_t *l = slot(link);
    return (l && index >= 0 && index < l->symbol_count) ? l->symbols[index] : 0;
}

int gbm_link_frame_byte(int link, int frame, int index)
{
    gbm_link_t *l = slot(link);
    if (!l || frame < 0 || frame >= l->frames || index < 0 || index >= l->aos.len)
        return -1;
    return l->frame[frame][index];
}

void gbm_rec_byte(int index, int value)
{
    if (index >= 0 && index < (int)sizeof(record))
        record[index] = (uint8_t)value;
}

int gbm_rec_check(int link, int len)
{
    if (!slot(link) || len < 0 || len > GBM_MAX_FRAME)
        return -1;
    return gbm_sb_check(&boards[link], slot(link), record, len);
}

int gbm_sb_matched(int link) { return slot(link) ? boards[link].matched : 0; }
int gbm_sb_gaps(int link) { return slot(link) ? boards[link].gaps : 0; }
int gbm_sb_missing(int link) { return slot(link) ? boards[link].missing : 0; }
int gbm_sb_last(int link) { return slot(link) ? boards[link].last_index : -1; }

int gbm_sb_errors(int link)
{
    return slot(link) ? boards[link].mismatches + boards[link].duplicates : 1;
}

int gbm_crc16_bytes(int len)
{
    if (len < 0 || len > (int)sizeof(record))
        return -1;
    return gbm_crc16(record, len);
}

/* records and bursts */
int gbm_rec_size(int payload_len)
{
    return gbm_rec_bytes(payload_len);
}

int gbm_rec_header(int payload_len, int ring, int seq)
{
    return (int)gbm_rec_word0(payload_len, ring, seq);
}

int gbm_ring_free(int size, int rptr, int iptr)
{
    return gbm_dma_free((uint32_t)size, (uint32_t)rptr, (uint32_t)iptr);
}

int gbm_bursts(int base, int size, int offset, int record_bytes)
{
    burst_count = gbm_dma_bursts((uint32_t)base, (uint32_t)size, (uint32_t)offset, record_bytes, bursts, BURST_SLOTS);
    return burst_count;
}

int gbm_burst_addr(int index)
{
    return (index >= 0 && index < burst_count) ? (int)bursts[index].addr : -1;
}

int gbm_burst_beats(int index)
{
    return (index >= 0 && index < burst_count) ? bursts[index].beats : -1;
}

/* status of a delivered frame, with the marker fields left free: 0 when it agrees */
int gbm_rec_status_check(int link, int frame, int chan, int status)
{
    gbm_link_t *l = slot(link);
    gbm_fsy_cfg_t cfg;
    uint32_t expected;
    const uint32_t fixed = 0xFFFFFF03u;
    if (!l || frame < 0 || frame >= l->frames)
        return -1;
    memset(&cfg, 0, sizeof(cfg));
    cfg.check_en = 1;
    cfg.tfvn = l->aos.tfvn;
    cfg.scid = l->aos.scid;
    cfg.chan = chan;
    expected = gbm_frame_status(&cfg, l->frame[frame], l->aos.len, 0, 0, 0, 0);
    return ((uint32_t)status & fixed) == (expected & fixed) ? 0 : 1;
}

/* decode a link through the decoder and frame sync models */
static int chain_check(gbm_link_t *link, int invert)
{
    gbm_vit_t vit;
    gbm_fsy_t fsy;
    gbm_fsy_cfg_t cfg = {0, 2, 3, 2, 0, 0, 1, 0};
    int i, errors = 0, first = -1;

    cfg.len = link->aos.len;
    cfg.tfvn = link->aos.tfvn;
    cfg.scid = link->aos.scid;
    memset(&vit, 0, sizeof(vit));
    memset(&fsy, 0, sizeof(fsy));
    gbm_vit_restart(&vit);
    gbm_fsy_restart(&fsy, &cfg);
    for (i = 0; i < link->symbol_count; i++) {
        int soft = link->symbols[i] > 0 ? 0 : 7;
        gbm_vit_symbol(&vit, invert ? 7 - soft : soft);
    }
    for (i = 0; i < vit.bit_count; i++)
        gbm_fsy_bit(&fsy, vit.bits[i]);
    if (fsy.frame_count < link->frames - 3 || vit.slips != 0)
        errors++;
    for (i = 0; i < fsy.frame_count; i++) {
        int j;
        for (j = 0; j < link->frames; j++)
            if (memcmp(link->frame[j], fsy.frames[i].data, (size_t)link->aos.len) == 0)
                break;
        if (j == link->frames || (first >= 0 && j != first + i) || fsy.frames[i].outcome != GBM_FRAME_OK ||
            ((fsy.frames[i].status >> 2) & 1u) != (uint32_t)invert)
            errors++;
        if (first < 0)
            first = j;
    }
    gbm_vit_free(&vit);
    gbm_fsy_free(&fsy);
    return errors;
}

/* known-answer checks of the coding functions */
int gbm_selftest(void)
{
    static const uint8_t check[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
    gbm_link_t *link;
    gbm_aos_cfg_t aos = {1, 0x5A, 3, 64, 7};
    uint8_t bits[4096];
    int soft[8192];
    int errors = 0, i, b, n;

    if (gbm_crc16(check, 9) != 0x29B1)
        errors++;

    link = (gbm_link_t *)calloc(1, sizeof(gbm_link_t));
    gbm_link_init(link, &aos, 0);
    gbm_link_add_frames(link, 3);
    if (!gbm_aos_crc_ok(link->frame[1], aos.len))
        errors++;

    n = link->symbol_count / 2;
    for (i = 0; i < 2 * n; i++)
        soft[i] = link->symbols[i];
    gbm_viterbi_block(soft, n, bits);
    for (i = 0; i < 32; i++)
        if (bits[i] != ((GBM_ASM >> (31 - i)) & 1u))
            errors++;
    for (i = 0; i < aos.len; i++)
        for (b = 0; b < 8; b++)
            if (bits[32 + 8 * i + b] != ((link->frame[0][i] >> (7 - b)) & 1))
                errors++;

    gbm_link_add_frames(link, 20);
    errors += chain_check(link, 0);
    errors += chain_check(link, 1);

    /* documented burst example */
    if (gbm_dma_bursts(0x80000000u, 0x4000u, 0x3FF8u, 40, bursts, BURST_SLOTS) != 2 ||
        bursts[0].addr != 0x80003FF8u || bursts[0].beats != 2 || bursts[1].addr != 0x80000000u ||
        bursts[1].beats != 8)
        errors++;

    free(link->symbols);
    free(link);
    return errors;
}
