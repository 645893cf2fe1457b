/* N-segment code search model */
#include <stdlib.h>
#include <string.h>
#include "gb_model_rx.h"

static const int srch_mag_table[8][8] = {
    {3, 6, 10, 14, 18, 22, 26, 30},
    {6, 8, 12, 15, 19, 23, 27, 31},
    {10, 12, 14, 17, 21, 24, 28, 32},
    {14, 15, 17, 20, 23, 26, 30, 33},
    {18, 19, 21, 23, 25, 28, 32, 35},
    {22, 23, 24, 26, 28, 31, 34, 37},
    {26, 27, 28, 30, 32, 34, 37, 40},
    {30, 31, 32, 33, 35, 37, 40, 42},
};

int gb_srch_level(int code4)
{
    int v = code4 & 0xF;
    if (v & 0x8)
        v -= 16;
    return 2 * v + 1;
}

int gb_srch_mag(int level_i, int level_q)
{
    int a = level_i < 0 ? -level_i : level_i;
    int b = level_q < 0 ? -level_q : level_q;
    return srch_mag_table[(a - 1) / 2][(b - 1) / 2];
}

/* win_*[k] holds chip t-255+k as levels, code[k] is local code bit k */
void gb_srch_direct(const int *win_i, const int *win_q, const uint8_t *code, int nlog2,
                    int theta, gb_srch_result_t *res)
{
    int n, m, j, i, k;
    int64_t rn = 0, amag = 0;
    if (nlog2 > 6)
        nlog2 = 6;
    n = 1 << nlog2;
    m = 256 / n;
    for (j = 0; j < n; j++) {
        int64_t ti = 0, tq = 0;
        for (i = 0; i < m; i++) {
            k = j * m + i;
            ti += code[k] ? -win_i[k] : win_i[k];
            tq += code[k] ? -win_q[k] : win_q[k];
        }
        res->t_i[j] = (int32_t)ti;
        res->t_q[j] = (int32_t)tq;
        res->z[j] = (ti / 2) * (ti / 2) + (tq / 2) * (tq / 2);
        rn += res->z[j];
    }
    for (k = 0; k < 256; k++)
        amag += gb_srch_mag(win_i[k], win_q[k]);
    res->rn = rn;
    res->amag = amag;
    res->hit = (rn << (20 + nlog2)) >= (int64_t)theta * amag * amag;
}

/* b beats a when R_N(b) A(a)^2 > R_N(a) A(b)^2 */
static int srch_larger(int64_t rn_b, int64_t a_b, int64_t rn_a, int64_t a_a)
{
    __int128 lhs = (__int128)rn_b * a_a * a_a;
    __int128 rhs = (__int128)rn_a * a_b * a_b;
    return lhs > rhs;
}

void gb_srch_job_start(gb_srch_job_t *job, int nlog2, int klog2, int dwells, int accept,
                       int passes, int theta, int code_start, const uint8_t *local_code)
{
    int k;
    memset(job, 0, sizeof(*job));
    job->nlog2 = nlog2 > 6 ? 6 : nlog2;
    job->klog2 = klog2;
    job->dwells = dwells;
    job->accept = accept;
    job->passes = passes;
    job->theta = theta;
    job->code_start = code_start;
    for (k = 0; k < 256; k++)
        job->code[k] = local_code[(code_start + k) % 1023];
    job->chip = 0;
    job->pass = 0;
    job->state = GB_SRCH_SCAN;
}

static void obs_push(gb_srch_job_t *job, int index, const gb_srch_result_t *r)
{
    gb_srch_obs_t *o;
    if (job->obs_count == GB_SRCH_OBS_MAX)
        return;
    o = &job->obs[(job->obs_head + job->obs_count) % GB_SRCH_OBS_MAX];
    o->index = index;
    o->rn = r->rn;
    o->amag = r->amag;
    o->hit = r->hit;
    job->obs_count++;
}

int gb_srch_obs_pop(gb_srch_job_t *job, gb_srch_obs_t *o)
{
    if (job->obs_count == 0)
        return 0;
    *o = job->obs[job->obs_head];
    job->obs_head = (job->obs_head + 1) % GB_SRCH_OBS_MAX;
    job->obs_count--;
    return 1;
}

static void pass_end(gb_srch_job_t *job, int success)
{
    job->end_chip = job->chip + 2;
    job->success = success;
    job->state = GB_SRCH_ENDING;
}

static void outcome(gb_srch_job_t *job, int remaining)
{
    if (job->crossings >= job->accept)
        pass_end(job, 1);
    else if (job->crossings + remaining < job->accept)
        pass_end(job, 0);
}

/* One chip sample of the served channel after the code load. Returns the
   action due in this chip's strobe cycle. */
int gb_srch_job_chip(gb_srch_job_t *job, int code_i, int code_q, int index)
{
    int t = job->chip;
    gb_srch_result_t r;

    if (job->state == GB_SRCH_DONE)
        return GB_SRCH_ACT_NONE;

    /* sample register, oldest first */
    memmove(&job->win_i[0], &job->win_i[1], sizeof(int) * 255);
    memmove(&job->win_q[0], &job->win_q[1], sizeof(int) * 255);
    job->win_i[255] = gb_srch_level(code_i);
    job->win_q[255] = gb_srch_level(code_q);

    if (job->state == GB_SRCH_ENDING) {
        if (t == job->end_chip) {
            if (job->success) {
                int e = (int)(((job->end_chip - 2 - job->cand) % 1023 + 1023) % 1023);
                job->found = 1;
                job->target = (job->code_start + 258 + e) % 1023;
                job->state = GB_SRCH_DONE;
                return GB_SRCH_ACT_DONE;
            }
            if (job->pass + 1 >= job->passes) {
                job->found = 0;
                job->target = 0;
                job->state = GB_SRCH_DONE;
                return GB_SRCH_ACT_DONE;
            }
            job->pass++;
            job->state = GB_SRCH_SCAN;
            job->have_cand = 0;
            job->chip = 0;
            return job->klog2 ? GB_SRCH_ACT_SLEW : GB_SRCH_ACT_NONE;
        }
        job->chip++;
        return GB_SRCH_ACT_NONE;
    }

    if (t == 0 && job->passes == 0) {
        job->found = 0;
        job->target = 0;
        job->state = GB_SRCH_DONE;
        return GB_SRCH_ACT_DONE;
    }

    if (t >= 256) {
        gb_srch_direct(job->win_i, job->win_q, job->code, job->nlog2, job->theta, &r);
        obs_push(job, index, &r);
        job->obs_total++;

        if (job->state == GB_SRCH_SCAN) {
            /* largest crossing of the scan */
            if (r.hit && (!job->have_cand ||
                          srch_larger(r.rn, r.amag, job->cand_rn, job->cand_a))) {
                if (!job->have_cand)
                    job->t0 = t;
                job->have_cand = 1;
                job->cand = t;
                job->cand_rn = r.rn;
                job->cand_a = r.amag;
            }

            /* settle at the last scan hypothesis */
            if (t == 1278) {
                if (job->have_cand) {
                    job->peak_metric = job->cand_rn;
                    job->crossings = 0;
                    job->dwell = 0;
                    job->state = GB_SRCH_VERIFY;
                    outcome(job, job->dwells);
                } else {
                    pass_end(job, 0);
                }
            }
        } else if (job->state == GB_SRCH_VERIFY) {
            if (t == job->cand + 1023 * (job->dwell + 1)) {
                job->dwell++;
                job->crossings += r.hit;
                outcome(job, job->dwells - job->dwell);
            }
        }
    }
    job->chip++;
    return GB_SRCH_ACT_NONE;
}
