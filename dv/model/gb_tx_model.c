/* Return-link modulator model */
#include <string.h>
#include "gb_tx_model.h"
#include "gb_model_rx.h"

#define ASM_WORD 0x1ACFFC1Du
#define TWO32 4294967296LL

static int parity7(unsigned x)
{
    x &= 0x7F;
    x ^= x >> 4;
    x ^= x >> 2;
    x ^= x >> 1;
    return (int)(x & 1u);
}

static int clamp_int(int x, int lo, int hi)
{
    return x < lo ? lo : (x > hi ? hi : x);
}

static int frame_len_of(uint32_t reg)
{
    return clamp_int((int)(reg & 0x7FF), 8, 1024);
}

static int sf_of(uint32_t reg)
{
    return clamp_int((int)(reg & 0x7FFF), 12, 30690);
}

uint16_t gb_tx_ref_crc(const uint8_t *data, int len)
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

void gb_tx_ref_idle_frame(int len, uint8_t *frame)
{
    uint16_t crc;
    int i;
    memset(frame, 0, (size_t)len);
    frame[0] = 0x40;
    frame[1] = 0x3F;
    for (i = 6; i < len - 2; i++)
        frame[i] = 0x55;
    crc = gb_tx_ref_crc(frame, len - 2);
    frame[len - 2] = (uint8_t)(crc >> 8);
    frame[len - 1] = (uint8_t)crc;
}

void gb_tx_ref_reset(gb_tx_ref_t *m, int hard)
{
    memset(m, 0, sizeof(*m));
    m->first_after_hard = hard;
    m->in_soft = !hard;
}

int gb_tx_ref_ready(const gb_tx_ref_t *m, const gb_tx_ref_in_t *in)
{
    return !(in->ctrl & 2) && !m->first_after_hard && !m->slot_full[m->wr_slot];
}

int gb_tx_ref_boundary(const gb_tx_ref_t *m)
{
    return !m->sending || m->first_cycle_of_frame;
}

uint32_t gb_tx_ref_status(const gb_tx_ref_t *m, const gb_tx_ref_in_t *in)
{
    uint32_t s = 0;
    s |= (uint32_t)(m->slaved != 0);
    s |= (uint32_t)(m->steering != 0) << 1;
    s |= (uint32_t)((in->ctrl & 2) != 0) << 2;
    s |= (uint32_t)(m->slot_full[0] + m->slot_full[1]) << 4;
    s |= (uint32_t)(m->sending && m->kind == GB_TX_REF_KIND_IDLE) << 6;
    s |= (uint32_t)(m->wr_count & 0x1FF) << 16;
    return s;
}

static int frame_bit(const gb_tx_ref_t *m, int k)
{
    int b, byte;
    if (k < 32)
        return (int)((ASM_WORD >> (31 - k)) & 1u);
    b = k - 32;
    if (m->kind == GB_TX_REF_KIND_IDLE) {
        byte = m->idle[b / 8];
    } else {
        int slot = m->rd_slot;
        byte = (int)((m->words[slot][(b / 8) / 4] >> (8 * ((b / 8) % 4))) & 0xFF);
    }
    return (byte >> (7 - (b % 8))) & 1;
}

/* the channel symbol that sym_idx of the frame carries */
static void next_symbol(gb_tx_ref_t *m)
{
    if ((m->sym_idx & 1) == 0) {
        int bit = frame_bit(m, m->sym_idx / 2);
        m->enc = ((m->enc >> 1) | ((unsigned)bit << 6)) & 0x7F;
        m->d = parity7(m->enc & 0x79);
        m->g2_next = parity7(m->enc & 0x5B) ^ 1;
    } else {
        m->d = m->g2_next;
    }
}

static void start_frame(gb_tx_ref_t *m)
{
    m->sending = 1;
    if (m->slot_full[m->rd_slot]) {
        m->kind = GB_TX_REF_KIND_DATA;
        m->len = m->slot_len[m->rd_slot];
        m->len_pending = 0;
    } else {
        m->kind = GB_TX_REF_KIND_IDLE;
        m->len = 0;
        m->len_pending = 1;
    }
    m->sym_idx = 0;
    m->chip_idx = 0;
    next_symbol(m);
}

static int64_t wrap_error(uint32_t nt, uint32_t ft, uint32_t n, uint32_t f)
{
    const int64_t span = 1023LL * TWO32;
    const int64_t half = 512LL * TWO32;
    int64_t d = ((int64_t)nt - (int64_t)n) * TWO32 + ((int64_t)ft - (int64_t)f);
    int64_t x = (d + half) % span;
    if (x < 0)
        x += span;
    return x - half;
}

void gb_tx_ref_step_cycle(gb_tx_ref_t *m, const gb_tx_ref_in_t *in)
{
    int enable = (in->ctrl & 1) != 0;
    int slave_en = (in->ctrl & 8) != 0;
    int slave_ch = (in->ctrl >> 4) & 1;
    int ready, q, mode, k, wrapped;
    uint32_t r, step, n_next;
    uint64_t fsum;
    int64_t e, sum, corr_next;
    int chip_start_next, started = 0;

    if (in->ctrl & 2) {
        gb_tx_ref_reset(m, 0);
        m->in_soft = 1;
        return;
    }
    ready = gb_tx_ref_ready(m, in);
    if (m->first_after_hard || m->in_soft)
        gb_code_gen((int)(in->taps & 0x3FF), (int)((in->taps >> 16) & 0x3FF), (int)(in->init & 0x3FF),
                    (int)((in->init >> 16) & 0x3FF), m->code);
    m->first_after_hard = 0;
    m->in_soft = 0;
    m->evt_frame = 0;
    m->evt_idle = 0;
    m->evt_slot_free = 0;

    /* idle frame length, from the cycle after the frame's first cycle */
    if (m->sending && m->len_pending && !m->first_cycle_of_frame) {
        m->len = frame_len_of(in->frame_len);
        m->len_pending = 0;
        gb_tx_ref_idle_frame(m->len, m->idle);
    }

    /* slave condition and the step of this cycle */
    q = slave_en && in->seq_track && in->code_lock && slave_ch == m->slave_ch_prev;
    mode = m->q1 && m->q2;
    r = m->fr1 - m->fr2;
    e = wrap_error(m->nr2, m->fr2, m->n, m->f);
    if (mode) {
        sum = (int64_t)r + m->corr;
        if (sum < 0)
            sum = 0;
        if (sum > 0xFFFFFFFFLL)
            sum = 0xFFFFFFFFLL;
        step = (uint32_t)sum;
    } else {
        step = m->hold_valid ? m->hold : in->code_fcw;
    }
    m->last_error = e;
    m->last_step = step;
    m->last_mode_slaved = mode;

    fsum = (uint64_t)m->f + step;
    k = (int)(fsum >> 32);
    wrapped = (int)m->n + k >= 1023;
    n_next = (m->n + (uint32_t)k) % 1023;
    chip_start_next = n_next != m->n;

    if (q && m->q1) {
        corr_next = e - m->corr;
        if (corr_next > GB_TX_REF_B)
            corr_next = GB_TX_REF_B;
        if (corr_next < -GB_TX_REF_B)
            corr_next = -GB_TX_REF_B;
    } else {
        corr_next = 0;
    }
    if (mode) {
        m->hold = r;
        m->hold_valid = 1;
    }

    /* chip level of this cycle, carried by the DAC sample of the next */
    m->dac_sending = m->sending;
    m->dac_code_bit = m->code[m->n];
    m->dac_neg = m->sending && (m->code[m->n] ^ m->d);
    m->dac_chip_first = m->chip_start_cur;
    m->dac_chip_n = (int)m->n;
    m->dac_symbol_first = m->chip_start_cur && m->sending && m->chip_idx == 0;
    m->dac_frame_first = m->first_cycle_of_frame;

    /* frames advance at chip starts */
    if (chip_start_next) {
        if (n_next == 0)
            gb_code_gen((int)(in->taps & 0x3FF), (int)((in->taps >> 16) & 0x3FF), (int)(in->init & 0x3FF),
                        (int)((in->init >> 16) & 0x3FF), m->code);
        if (m->sending) {
            if (m->chip_idx >= sf_of(in->sf) - 1) {
                m->chip_idx = 0;
                m->sym_idx++;
                if (m->sym_idx >= 2 * (32 + 8 * m->len) && !m->len_pending) {
                    if (m->kind == GB_TX_REF_KIND_DATA) {
                        m->evt_frame = 1;
                        m->evt_slot_free = 1;
                        m->slot_full[m->rd_slot] = 0;
                        m->rd_slot ^= 1;
                    } else {
                        m->evt_idle = 1;
                    }
                    if (enable) {
                        start_frame(m);
                        started = 1;
                    } else {
                        m->sending = 0;
                    }
                } else {
                    next_symbol(m);
                }
            } else {
                m->chip_idx++;
            }
        } else if (enable && n_next == 0) {
            start_frame(m);
            started = 1;
        }
    }
    m->first_cycle_of_frame = started;
    m->chip_start_cur = chip_start_next;

    /* FIFO write, after the frame decision of this cycle */
    if (in->wr_valid && ready) {
        int len = frame_len_of(in->frame_len);
        m->words[m->wr_slot][m->wr_count & 0xFF] = in->wr_data;
        m->wr_count++;
        if (m->wr_count == (len + 3) / 4) {
            m->slot_full[m->wr_slot] = 1;
            m->slot_len[m->wr_slot] = len;
            m->wr_slot ^= 1;
            m->wr_count = 0;
        }
    }

    /* flags, pipeline and phase for the next cycle */
    m->slaved = mode && e == 0;
    m->steering = mode && e != 0;
    m->corr = corr_next;
    m->q2 = m->q1;
    m->q1 = q;
    m->slave_ch_prev = slave_ch;
    m->nr2 = m->nr1;
    m->fr2 = m->fr1;
    m->nr1 = in->trk_chip;
    m->fr1 = in->trk_frac;
    m->f = (uint32_t)fsum;
    m->n = n_next;
    if (wrapped)
        m->e_count++;
}
