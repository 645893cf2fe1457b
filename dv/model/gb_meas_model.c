/* Measurement latch model */
#include <string.h>
#include "gb_meas_model.h"

#define TIME_MASK ((1ULL << 48) - 1)

void gb_meas_ref_reset(gb_meas_ref_t *m, int nch)
{
    memset(m, 0, sizeof(*m));
    m->nch = nch;
}

void gb_meas_ref_pack_words(const gb_meas_ref_t *m, uint64_t time, int sources, uint32_t drops, uint32_t seq,
                   uint32_t words[GB_MEAS_REF_WORDS])
{
    int c;
    memset(words, 0, sizeof(uint32_t) * GB_MEAS_REF_WORDS);
    words[0] = (uint32_t)time;
    words[1] = (uint32_t)((time >> 32) & 0xFFFF) | ((uint32_t)(sources & 7) << 16);

    for (c = 0; c < m->nch && c < GB_MEAS_REF_MAX_CHAN; c++) {
        const gb_meas_ref_chan_t *ch = &m->chan[c];
        uint32_t *w = &words[2 + 5 * c];
        int locks = !ch->srst;
        w[0] = ch->epoch;
        w[1] = (ch->chip & 0x3FF) | (((ch->frac >> 24) & 0xFF) << 16) | ((ch->state & 7) << 24) |
               ((uint32_t)(locks && ch->code_lock) << 27) | ((uint32_t)(locks && ch->carr_lock) << 28) |
               ((uint32_t)(locks && ch->frame_lock) << 29) | ((uint32_t)(ch->srst != 0) << 30) | (1u << 31);
        w[2] = (uint32_t)(ch->dop_phase >> 32);
        w[3] = (uint32_t)ch->dop_phase;
        w[4] = ch->dop_word;
    }

    words[12] = (m->tx.chip & 0x3FF) | (((m->tx.frac >> 24) & 0xFF) << 16) | ((uint32_t)(m->tx.slaved != 0) << 31);
    words[13] = m->tx.epoch;
    words[14] = drops & 0xFFFF;
    words[15] = seq & 0xFFFF;

    /* the small build has only channel 0 to follow */
    words[16] = m->car.phase;
    words[17] = m->car.src_word;
    words[18] = (m->car.residue & 0xFFF) | ((uint32_t)(m->nch > 1 && m->car.coh_ch) << 28) |
                ((uint32_t)(m->car.pending != 0) << 29) | ((uint32_t)(m->car.follow != 0) << 30) |
                ((uint32_t)(m->car.coh_en != 0) << 31);
}

void gb_meas_ref_step_cycle(gb_meas_ref_t *m, uint32_t ctrl, uint32_t period, int reg_trig, int ext_level, int dma_ready)
{
    int fire = 0;
    int popped;
    int i;

    m->evt_record = 0;
    m->evt_drop = 0;

    /* take: the trigger detected in the previous cycle */
    popped = m->queue_count > 0 && dma_ready;
    if (m->pending) {
        if (m->queue_count >= GB_MEAS_REF_QUEUE) {
            m->evt_drop = 1;
        } else {
            uint32_t words[GB_MEAS_REF_WORDS];
            gb_meas_ref_pack_words(m, m->time, m->pending, m->drops, m->seq + 1, words);
            if (popped) {
                for (i = 0; i + 1 < m->queue_count; i++)
                    memcpy(m->queue[i], m->queue[i + 1], sizeof(words));
                memcpy(m->queue[m->queue_count - 1], words, sizeof(words));
                popped = 0;
            } else {
                memcpy(m->queue[m->queue_count], words, sizeof(words));
                m->queue_count++;
            }
            memcpy(m->snapshot, words, sizeof(words));
            m->seq = (m->seq + 1) & 0xFFFF;
            m->evt_record = 1;
        }
    }
    if (popped) {
        for (i = 0; i + 1 < m->queue_count; i++)
            memcpy(m->queue[i], m->queue[i + 1], sizeof(m->queue[0]));
        m->queue_count--;
    }
    if (m->evt_drop)
        m->drops++;

    /* detect */
    if (ctrl & 1) {
        if ((uint64_t)m->period_count + 1 >= (uint64_t)period) {
            fire |= GB_MEAS_REF_SRC_PERIODIC;
            m->period_count = 0;
        } else {
            m->period_count++;
        }
    } else {
        m->period_count = 0;
    }
    if ((ctrl & 2) && ext_level && !m->ext_prev)
        fire |= GB_MEAS_REF_SRC_EXTERNAL;
    m->ext_prev = ext_level != 0;
    if (reg_trig)
        fire |= GB_MEAS_REF_SRC_REGISTER;
    m->pending = fire;

    m->time = (m->time + 1) & TIME_MASK;
}
