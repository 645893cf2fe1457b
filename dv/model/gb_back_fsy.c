/* Frame sync model */
#include <stdlib.h>
#include <string.h>
#include "gb_model_back.h"

static int popcount32(uint32_t x)
{
    int n = 0;
    while (x) {
        x &= x - 1;
        n++;
    }
    return n;
}

uint32_t gbm_frame_status(const gbm_fsy_cfg_t *cfg, const uint8_t *frame, int len, int polarity, int missed,
                          int marker_errors, int *outcome)
{
    int crc_ok = gbm_crc16(frame, len) == 0;
    int tfvn = frame[0] >> 6;
    int scid = ((frame[0] & 0x3F) << 2) | (frame[1] >> 6);
    int hdr_ok = !cfg->check_en || (tfvn == cfg->tfvn && scid == cfg->scid);
    uint32_t status;

    if (marker_errors > 15)
        marker_errors = 15;
    status = (uint32_t)crc_ok;
    status |= (uint32_t)hdr_ok << 1;
    status |= (uint32_t)(polarity & 1) << 2;
    status |= (uint32_t)(missed & 1) << 3;
    status |= (uint32_t)marker_errors << 4;
    status |= (uint32_t)(cfg->chan & 1) << 8;
    status |= (uint32_t)(frame[1] & 0x3F) << 10;
    status |= ((uint32_t)frame[3] << 24) | ((uint32_t)frame[4] << 16);
    if (outcome)
        *outcome = !crc_ok ? GBM_FRAME_CRC_FAIL : !hdr_ok ? GBM_FRAME_HDR_FAIL : GBM_FRAME_OK;
    return status;
}

void gbm_fsy_restart(gbm_fsy_t *fsy, const gbm_fsy_cfg_t *cfg)
{
    free(fsy->frames);
    memset(fsy, 0, sizeof(*fsy));
    fsy->cfg = *cfg;
    fsy->state = GBM_FSY_SEARCH;
}

void gbm_fsy_free(gbm_fsy_t *fsy)
{
    free(fsy->frames);
    fsy->frames = 0;
}

static void start_frame(gbm_fsy_t *fsy, int errors, int missed)
{
    int len = fsy->cfg.len;
    if (len < 8)
        len = 8;
    if (len > GBM_MAX_FRAME)
        len = GBM_MAX_FRAME;
    fsy->frame_len = len;
    fsy->in_frame = 1;
    fsy->frame_bits = 0;
    fsy->marker_errors = errors;
    fsy->marker_missed = missed;
    memset(fsy->cur, 0, sizeof(fsy->cur));
}

static void end_frame(gbm_fsy_t *fsy)
{
    gbm_fsy_frame_t *f;
    if (fsy->frame_count == fsy->frame_cap) {
        fsy->frame_cap = fsy->frame_cap ? 2 * fsy->frame_cap : 16;
        fsy->frames = (gbm_fsy_frame_t *)realloc(fsy->frames, sizeof(gbm_fsy_frame_t) * (size_t)fsy->frame_cap);
    }
    f = &fsy->frames[fsy->frame_count++];
    memcpy(f->data, fsy->cur, (size_t)fsy->frame_len);
    f->len = fsy->frame_len;
    f->status = gbm_frame_status(&fsy->cfg, fsy->cur, fsy->frame_len, fsy->polarity, fsy->marker_missed,
                                 fsy->marker_errors, &f->outcome);
    fsy->in_frame = 0;
    fsy->check_bits = 0;
}

void gbm_fsy_bit(gbm_fsy_t *fsy, int bit)
{
    uint32_t marker;
    int errors;

    bit &= 1;
    fsy->shift = (fsy->shift << 1) | (uint32_t)bit;

    if (fsy->in_frame) {
        int k = fsy->frame_bits;
        fsy->cur[k >> 3] |= (uint8_t)((bit ^ fsy->polarity) << (7 - (k & 7)));
        fsy->frame_bits++;
        if (fsy->frame_bits == 8 * fsy->frame_len)
            end_frame(fsy);
        return;
    }

    if (fsy->state == GBM_FSY_SEARCH) {
        if (fsy->search_bits < 32)
            fsy->search_bits++;
        if (fsy->search_bits < 32)
            return;
        errors = popcount32(fsy->shift ^ GBM_ASM);
        if (errors <= fsy->cfg.search_tol) {
            fsy->polarity = 0;
        } else {
            errors = popcount32(fsy->shift ^ ~GBM_ASM);
            if (errors > fsy->cfg.search_tol)
                return;
            fsy->polarity = 1;
        }
        fsy->state = GBM_FSY_VERIFY;
        start_frame(fsy, errors, 0);
        return;
    }

    /* marker check after a frame */
    fsy->check_bits++;
    if (fsy->check_bits < 32)
        return;
    marker = fsy->polarity ? ~GBM_ASM : GBM_ASM;
    errors = popcount32(fsy->shift ^ marker);
    if (errors <= fsy->cfg.check_tol) {
        fsy->state = GBM_FSY_LOCK;
        fsy->misses = 0;
        start_frame(fsy, errors, 0);
    } else if (fsy->state == GBM_FSY_LOCK && fsy->misses + 1 <= fsy->cfg.flywheel) {
        fsy->misses++;
        start_frame(fsy, errors, 1);
    } else {
        fsy->state = GBM_FSY_SEARCH;
        fsy->misses = 0;
        fsy->search_bits = 0;
    }
}
