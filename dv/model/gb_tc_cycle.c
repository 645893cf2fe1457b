/* Telecommand decoder unit cycle by cycle, as its ports see it */
#include <stdio.h>
#include <string.h>
#include "gb_tc_model.h"

void gbm_tc_unit_reset(gbm_tc_unit_t *u, int nch)
{
    int c;
    memset(u, 0, sizeof(*u));
    u->nch = nch < 1 ? 1 : nch > 2 ? 2 : nch;
    for (c = 0; c < 2; c++)
        gbm_tc_dec_reset(&u->ctx[c], c);
}

/* A soft reset outranks a loss of TRACK, but the sequencer's own abort does
   not, because it rises in the cycle in which seq_track falls on a loss of
   lock. The unit model has no upsets, so UPSET never comes from here. */
static int cause_of(const gbm_tc_port_in_t *in)
{
    if (in->srst)
        return GBM_TC_END_ABORT;
    if (!in->track)
        return GBM_TC_END_TRACK_LOSS;
    if (in->abort)
        return GBM_TC_END_ABORT;
    if (!in->lock)
        return GBM_TC_END_SYM_LOSS;
    if (in->commit || !in->mode)
        return GBM_TC_END_COMMIT;
    return GBM_TC_END_NONE;
}

/* the step of the second pass after which the middle word is written */
static int middle_step(const gbm_tc_job_t *job)
{
    switch (job->first_octet % 4) {
    case 2:
        return 47;
    case 3:
        return 39;
    default:
        return -1;
    }
}

/* Outputs of one cycle from its inputs, then the state at the end of it.
   The ends are seen before the bits, as every cause is a level that also
   keeps the channel from taking bits. */
void gbm_tc_unit_cycle(gbm_tc_unit_t *u, const gbm_tc_port_in_t *in, int ack, gbm_tc_port_out_t *out, int *req,
                       int *addr, uint32_t *wdata)
{
    int cause[2] = {GBM_TC_END_NONE, GBM_TC_END_NONE};
    int busy = u->phase != GBM_TC_JOB_IDLE;
    int taken = -1;
    int c;

    *req = 0;
    *addr = 0;
    *wdata = 0;
    for (c = 0; c < u->nch; c++) {
        gbm_tc_link_t link;
        link.sec = in[c].sec;
        link.derand = in[c].derand;
        link.tol = in[c].tol;
        gbm_tc_dec_link(&u->ctx[c], &link);
        cause[c] = cause_of(&in[c]);
        memset(&out[c], 0, sizeof(out[c]));
        out[c].decode = u->ctx[c].decode;
        out[c].invert = u->ctx[c].decode && u->ctx[c].invert;
        out[c].abort_ack = u->abort_seen[c];
    }

    /* job of one channel, unless an end of that channel drops it */
    if (busy && cause[u->job_chan] == GBM_TC_END_NONE) {
        gbm_tc_dec_t *d = &u->ctx[u->job_chan];
        gbm_tc_job_t *job = &d->job;
        int word = -1;

        switch (u->phase) {
        case GBM_TC_JOB_FIRST_PASS:
            if (u->step < 63) {
                u->step++;
            } else if (gbm_tc_dec_decide(d)) {
                u->phase = GBM_TC_JOB_SECOND_PASS;
                u->step = 0;
            } else {
                u->phase = GBM_TC_JOB_IDLE;
            }
            break;
        case GBM_TC_JOB_SECOND_PASS:
            if (u->step == middle_step(job))
                u->phase = GBM_TC_JOB_MIDDLE_WORD;
            else if (u->step == 62)
                u->phase = GBM_TC_JOB_CHECK;
            else
                u->step++;
            break;
        case GBM_TC_JOB_MIDDLE_WORD:
            word = 0;
            if (ack) {
                u->phase = GBM_TC_JOB_SECOND_PASS;
                u->step++;
            }
            break;
        case GBM_TC_JOB_CHECK:
            u->phase = gbm_tc_dec_check(d, in[u->job_chan].slot_free, in[u->job_chan].slot_next)
                           ? GBM_TC_JOB_LAST_WORD
                           : GBM_TC_JOB_IDLE;
            break;
        case GBM_TC_JOB_LAST_WORD:
            word = job->words - 2;
            if (ack)
                u->phase = GBM_TC_JOB_FIRST_WORD;
            break;
        case GBM_TC_JOB_FIRST_WORD:
            word = job->words - 1;
            if (ack) {
                gbm_tc_dec_commit(d);
                u->phase = GBM_TC_JOB_IDLE;
            }
            break;
        default:
            break;
        }
        if (word >= 0) {
            *req = 1;
            *addr = ((u->job_chan & 1) << 9) | ((job->slot & 1) << 8) | (job->word[word] & 0xFF);
            *wdata = job->data[word];
            if (!ack)
                u->waits++;
        }
        if (u->phase == GBM_TC_JOB_IDLE && u->cycle - u->job_bit > u->longest_job)
            u->longest_job = u->cycle - u->job_bit;
    }

    /* ends from outside, which drop the channel's job */
    for (c = 0; c < u->nch; c++) {
        if (cause[c] == GBM_TC_END_NONE)
            continue;
        if (busy && u->job_chan == c)
            u->phase = GBM_TC_JOB_IDLE;
        gbm_tc_dec_end(&u->ctx[c], cause[c]);
    }

    /* one bit a cycle, channel 0 first, none while a job runs */
    if (!busy) {
        for (c = 0; c < u->nch && taken < 0; c++)
            if (u->full[c] && cause[c] == GBM_TC_END_NONE)
                taken = c;
        if (taken >= 0) {
            int64_t wait = u->cycle - u->loaded_at[taken];
            if (wait > u->longest_wait[taken])
                u->longest_wait[taken] = wait;
            u->taken[taken]++;
            if (gbm_tc_dec_bit(&u->ctx[taken], u->held_bit[taken]) == GBM_TC_BIT_CODEBLOCK) {
                u->phase = GBM_TC_JOB_FIRST_PASS;
                u->job_chan = taken;
                u->job_bit = u->cycle;
                u->step = 0;
            }
        }
    }

    /* input registers */
    for (c = 0; c < u->nch; c++) {
        if (cause[c] != GBM_TC_END_NONE) {
            u->full[c] = 0;
        } else {
            if (taken == c)
                u->full[c] = 0;
            if (in[c].valid) {
                if (u->full[c]) {
                    u->overflows[c]++;
                } else {
                    u->full[c] = 1;
                    u->held_bit[c] = in[c].bit & 1;
                    u->loaded_at[c] = u->cycle;
                }
            }
        }
        u->abort_seen[c] = in[c].abort;
    }

    /* what the contexts did in this cycle */
    for (c = 0; c < u->nch; c++) {
        gbm_tc_act_t a;
        int offers = 0;
        while (gbm_tc_dec_pop(&u->ctx[c], &a)) {
            switch (a.kind) {
            case GBM_TC_ACT_CLTU:
                out[c].evt[GBM_TC_CNT_CLTU]++;
                break;
            case GBM_TC_ACT_CB_OK:
                out[c].evt[GBM_TC_CNT_CB_OK]++;
                break;
            case GBM_TC_ACT_CB_CORR:
                out[c].evt[GBM_TC_CNT_CB_CORR]++;
                break;
            case GBM_TC_ACT_CB_REJ:
                out[c].evt[GBM_TC_CNT_CB_REJ]++;
                break;
            case GBM_TC_ACT_ABANDON:
                out[c].evt[GBM_TC_CNT_ABANDON]++;
                break;
            case GBM_TC_ACT_EMPTY:
                out[c].evt[GBM_TC_CNT_EMPTY]++;
                break;
            case GBM_TC_ACT_TAKE:
                out[c].slot_take = 1;
                break;
            case GBM_TC_ACT_OFFER:
                offers++;
                out[c].piece_valid = 1;
                out[c].piece_slot = a.slot;
                out[c].piece_bytes = a.bytes;
                out[c].piece_status = a.status;
                out[c].piece_crc = a.crc;
                out[c].piece_ref = a.ref;
                break;
            default:
                break;
            }
        }
        if (offers > 1) {
            fprintf(stderr, "tc model: channel %d offers %d pieces in one cycle\n", c, offers);
            u->faults++;
        }
        u->faults += u->ctx[c].misuse + u->ctx[c].act_lost;
        u->ctx[c].misuse = 0;
        u->ctx[c].act_lost = 0;
    }
    u->cycle++;
}
