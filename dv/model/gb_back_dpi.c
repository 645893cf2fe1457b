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

#ifdef __cplusplus
}
#endif

#define LINK_SLOTS 8

static gbm_link_t *links[LINK_SLOTS];
static gbm_sb_t boards[LINK_SLOTS];
static int link_used;
static uint8_t record[GBM_MAX_FRAME + 64];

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

    free(link->symbols);
    free(link);
    return errors;
}
