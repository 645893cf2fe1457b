/* Goatsbeard-TTC back-end reference model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "gb_model_back.h"

static uint32_t xorshift32(uint32_t *state)
{
    uint32_t x = *state ? *state : 0x9E3779B9u;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    *state = x;
    return x;
}

static int parity7(unsigned x)
{
    x &= 0x7F;
    x ^= x >> 4;
    x ^= x >> 2;
    x ^= x >> 1;
    return (int)(x & 1u);
}

/* CRC */
uint16_t gbm_crc16(const uint8_t *data, int len)
{
    uint16_t crc = 0xFFFF;
    int i, b;
    for (i = 0; i < len; i++) {
        crc ^= (uint16_t)(data[i] << 8);
        for (b = 0; b < 8; b++)
            crc = (crc & 0x8000) ? (uint16_t)((crc << 1) ^ 0x1021) : (uint16_t)(crc << 1);
    }
    return crc;
}

/* AOS frames */
void gbm_aos_frame(const gbm_aos_cfg_t *cfg, uint32_t count, uint8_t *frame)
{
    uint32_t rng = cfg->seed * 2654435761u + count * 40503u + 1u;
    uint16_t crc;
    int i;

    frame[0] = (uint8_t)(((cfg->tfvn & 3) << 6) | ((cfg->scid >> 2) & 0x3F));
    frame[1] = (uint8_t)(((cfg->scid & 3) << 6) | (cfg->vcid & 0x3F));
    frame[2] = (uint8_t)(count >> 16);
    frame[3] = (uint8_t)(count >> 8);
    frame[4] = (uint8_t)count;
    frame[5] = 0;

    for (i = GBM_AOS_HDR_BYTES; i < cfg->len - GBM_FECF_BYTES; i++)
        frame[i] = (uint8_t)(xorshift32(&rng) >> 24);

    crc = gbm_crc16(frame, cfg->len - GBM_FECF_BYTES);
    frame[cfg->len - 2] = (uint8_t)(crc >> 8);
    frame[cfg->len - 1] = (uint8_t)crc;
}

int gbm_aos_crc_ok(const uint8_t *frame, int len)
{
    return gbm_crc16(frame, len) == 0;
}

/* convolutional encoder, newest bit in bit 6 */
void gbm_conv_reset(gbm_conv_t *conv)
{
    conv->shift = 0;
}

void gbm_conv_bit(gbm_conv_t *conv, int bit, int *sym_g1, int *sym_g2)
{
    conv->shift = ((conv->shift >> 1) | ((unsigned)(bit & 1) << 6)) & 0x7F;
    *sym_g1 = parity7(conv->shift & 0x79);
    *sym_g2 = parity7(conv->shift & 0x5B) ^ 1;
}

/* reference Viterbi, soft > 0 means channel bit 0 */
int gbm_viterbi_block(const int *soft, int symbol_pairs, uint8_t *bits)
{
    long metric[64], next[64];
    uint8_t *decision;
    int t, s, best;

    decision = (uint8_t *)malloc((size_t)symbol_pairs * 64);
    if (!decision)
        return -1;
    for (s = 0; s < 64; s++)
        metric[s] = s ? -1000000L : 0;

    /* state holds the last six bits, newest in bit 5 */
    for (t = 0; t < symbol_pairs; t++) {
        for (s = 0; s < 64; s++)
            next[s] = -2000000000L;
        for (s = 0; s < 64; s++) {
            int bit;
            for (bit = 0; bit < 2; bit++) {
                unsigned reg = ((unsigned)bit << 6) | (unsigned)s;
                int c1 = parity7(reg & 0x79);
                int c2 = parity7(reg & 0x5B) ^ 1;
                long m = metric[s] + (c1 ? -soft[2 * t] : soft[2 * t]) + (c2 ? -soft[2 * t + 1] : soft[2 * t + 1]);
                int ns = (int)(reg >> 1);
                if (m > next[ns]) {
                    next[ns] = m;
                    decision[(size_t)t * 64 + ns] = (uint8_t)(s & 1);
                }
            }
        }
        memcpy(metric, next, sizeof(metric));
    }

    best = 0;
    for (s = 1; s < 64; s++)
        if (metric[s] > metric[best])
            best = s;
    for (t = symbol_pairs - 1; t >= 0; t--) {
        bits[t] = (uint8_t)((best >> 5) & 1);
        best = ((best << 1) & 0x3F) | decision[(size_t)t * 64 + best];
    }
    free(decision);
    return 0;
}

/* transmit link */
static void link_push(gbm_link_t *link, int chan_bit)
{
    if (link->symbol_count == link->symbol_cap) {
        link->symbol_cap = link->symbol_cap ? 2 * link->symbol_cap : 4096;
        link->symbols = (int *)realloc(link->symbols, sizeof(int) * (size_t)link->symbol_cap);
    }
    link->symbols[link->symbol_count++] = chan_bit ? -1 : 1;
}

static void link_bit(gbm_link_t *link, int bit)
{
    int g1, g2;
    gbm_conv_bit(&link->conv, bit, &g1, &g2);
    link_push(link, g1);
    link_push(link, g2);
}

void gbm_link_init(gbm_link_t *link, const gbm_aos_cfg_t *aos, uint32_t first_count)
{
    free(link->symbols);
    memset(link, 0, sizeof(*link));
    link->aos = *aos;
    link->first_count = first_count;
    gbm_conv_reset(&link->conv);
}

void gbm_link_add_frames(gbm_link_t *link, int count)
{
    int k, i, b;
    if (link->frames + count > GBM_MAX_FRAMES) {
        fprintf(stderr, "model: a link holds at most %d frames, %d asked\n", GBM_MAX_FRAMES,
                link->frames + count);
        exit(1);
    }
    for (k = 0; k < count && link->frames < GBM_MAX_FRAMES; k++) {
        uint8_t *frame = link->frame[link->frames];
        gbm_aos_frame(&link->aos, (link->first_count + (uint32_t)link->frames) & 0xFFFFFFu, frame);
        for (b = 31; b >= 0; b--)
            link_bit(link, (int)((GBM_ASM >> b) & 1u));
        for (i = 0; i < link->aos.len; i++)
            for (b = 7; b >= 0; b--)
                link_bit(link, (frame[i] >> b) & 1);
        link->frames++;
    }
}

/* scoreboard */
void gbm_sb_reset(gbm_sb_t *sb)
{
    memset(sb, 0, sizeof(*sb));
    sb->last_index = -1;
}

/* returns the frame index, or -1 for a frame never sent, -2 for a repeat or reorder */
int gbm_sb_check(gbm_sb_t *sb, const gbm_link_t *link, const uint8_t *payload, int len)
{
    int j;
    if (len == link->aos.len) {
        for (j = sb->last_index + 1; j < link->frames; j++) {
            if (memcmp(link->frame[j], payload, (size_t)len) == 0) {
                if (sb->last_index >= 0 && j > sb->last_index + 1) {
                    sb->gaps++;
                    sb->missing += j - sb->last_index - 1;
                }
                sb->last_index = j;
                sb->matched++;
                return j;
            }
        }
        for (j = 0; j <= sb->last_index && j < link->frames; j++) {
            if (memcmp(link->frame[j], payload, (size_t)len) == 0) {
                sb->duplicates++;
                return -2;
            }
        }
    }
    sb->mismatches++;
    return -1;
}
