/* Goatsbeard-TTC back-end reference model: frames, coding, records */
#ifndef GB_MODEL_BACK_H
#define GB_MODEL_BACK_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GBM_ASM 0x1ACFFC1Du
#define GBM_AOS_HDR_BYTES 6
#define GBM_FECF_BYTES 2
#define GBM_MAX_CHAN 2
#define GBM_MAX_FRAME 1024
#define GBM_MAX_FRAMES 512

/* CRC-16-CCITT, 0x1021, preset 0xFFFF, no reflection, no final inversion */
uint16_t gbm_crc16(const uint8_t *data, int len);

/* AOS transfer frame with header, seeded payload and FECF */
typedef struct {
    int tfvn;
    int scid;
    int vcid;
    int len;
    uint32_t seed;
} gbm_aos_cfg_t;

void gbm_aos_frame(const gbm_aos_cfg_t *cfg, uint32_t count, uint8_t *frame);
int gbm_aos_crc_ok(const uint8_t *frame, int len);

/* K = 7 rate 1/2 encoder, 171 and 133 octal, second output inverted */
typedef struct {
    unsigned shift;
} gbm_conv_t;

void gbm_conv_reset(gbm_conv_t *conv);
void gbm_conv_bit(gbm_conv_t *conv, int bit, int *sym_g1, int *sym_g2);

/* soft-decision Viterbi with full-block traceback, not bit-exact to the decoder */
int gbm_viterbi_block(const int *soft, int symbol_pairs, uint8_t *bits);

/* transmit link: frames, ASM and encoder per channel, symbols as +1 or -1 */
typedef struct {
    gbm_aos_cfg_t aos;
    gbm_conv_t conv;
    uint32_t first_count;
    int frames;
    uint8_t frame[GBM_MAX_FRAMES][GBM_MAX_FRAME];
    int *symbols;
    int symbol_count;
    int symbol_cap;
} gbm_link_t;

void gbm_link_init(gbm_link_t *link, const gbm_aos_cfg_t *aos, uint32_t first_count);
void gbm_link_add_frames(gbm_link_t *link, int count);

/* frame scoreboard: records checked against the link's frames */
typedef struct {
    int matched;
    int last_index;
    int gaps;
    int missing;
    int mismatches;
    int duplicates;
} gbm_sb_t;

void gbm_sb_reset(gbm_sb_t *sb);
int gbm_sb_check(gbm_sb_t *sb, const gbm_link_t *link, const uint8_t *payload, int len);

#ifdef __cplusplus
}
#endif

#endif
