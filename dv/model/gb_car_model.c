/* Return-link carrier model */
#include <math.h>
#include <string.h>
#include "gb_car_model.h"

#define TWO32 4294967296LL
#define SUM_BITS 40

static int sine_table[256];
static int sine_ready;

static int64_t sign_word(uint32_t word)
{
    return (int64_t)(int32_t)word;
}

static int64_t wrap_sum(int64_t x)
{
    uint64_t u = (uint64_t)x & ((1ULL << SUM_BITS) - 1);
    if (u >> (SUM_BITS - 1))
        return (int64_t)u - (int64_t)(1ULL << SUM_BITS);
    return (int64_t)u;
}

static int64_t floor_div(int64_t a, int64_t b)
{
    int64_t q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0)))
        q--;
    return q;
}

/* T[k] = min(511, round(512 sin(2 pi k / 1024))); no entry lies near a tie */
int gb_car_ref_sine_entry(int k)
{
    if (!sine_ready) {
        const long double pi = 3.14159265358979323846264338327950288L;
        int i;
        for (i = 0; i < 256; i++) {
            long double x = 512.0L * sinl(2.0L * pi * (long double)i / 1024.0L);
            long value = lroundl(x);
            sine_table[i] = value > 511 ? 511 : (int)value;
        }
        sine_ready = 1;
    }
    return (k >= 0 && k < 256) ? sine_table[k] : 0;
}

static int magnitude(int k, int amp)
{
    if (k == 0)
        return 0;
    if (k == 256)
        return amp;
    return (amp * gb_car_ref_sine_entry(k) + 256) >> 9;
}

void gb_car_ref_dac_pair(uint32_t phase, uint32_t amp, int chip_on, int chip_neg, int *dac_i, int *dac_q)
{
    int quadrant = (int)(phase >> 30);
    int a = (int)((phase >> 22) & 0xFF);
    int level = (int)(amp & 0x7FF);
    int sine, cosine;

    switch (quadrant) {
    case 0:
        sine = magnitude(a, level);
        cosine = magnitude(256 - a, level);
        break;
    case 1:
        sine = magnitude(256 - a, level);
        cosine = -magnitude(a, level);
        break;
    case 2:
        sine = -magnitude(a, level);
        cosine = -magnitude(256 - a, level);
        break;
    default:
        sine = -magnitude(256 - a, level);
        cosine = magnitude(a, level);
        break;
    }
    if (!chip_on) {
        *dac_i = 0;
        *dac_q = 0;
    } else if (chip_neg) {
        *dac_i = -cosine;
        *dac_q = -sine;
    } else {
        *dac_i = cosine;
        *dac_q = sine;
    }
}

/* floor((sigma*m*x + k) / n) and its remainder; a divisor of 0 gives 0 and 0 */
void gb_car_ref_divide(int sigma, uint32_t m, int64_t x, uint32_t k, uint32_t n, uint32_t *quot, uint32_t *rem,
                       int64_t *quot_exact)
{
    int64_t numerator, q;
    if (n == 0) {
        *quot = 0;
        *rem = 0;
        *quot_exact = 0;
        return;
    }
    numerator = (int64_t)sigma * (int64_t)m * x + (int64_t)k;
    q = floor_div(numerator, (int64_t)n);
    *quot_exact = q;
    *quot = (uint32_t)(uint64_t)q;
    *rem = (uint32_t)(numerator - q * (int64_t)n);
}

void gb_car_ref_reset(gb_car_ref_t *m, int nch)
{
    gb_car_ref_relation_t rel = m->rel;
    uint64_t jobs[4];
    uint64_t holding = m->commits_holding, following = m->commits_following;
    uint64_t sum_pending = m->commits_sum_pending, n_down = m->commits_n_down;
    uint64_t above = m->residue_above_n, collisions = m->refresh_collisions;
    int64_t peak = m->sum_peak;

    memcpy(jobs, m->jobs, sizeof(jobs));
    memset(m, 0, sizeof(*m));
    m->nch = nch < 1 ? 1 : (nch > GB_CAR_REF_MAX_CHAN ? GB_CAR_REF_MAX_CHAN : nch);
    m->refresh_flag = 1;
    m->after_reset = 1;

    /* the counts and the relation's tallies live across resets */
    rel.valid = 0;
    rel.rebase = 0;
    rel.last_valid = 0;
    m->rel = rel;
    memcpy(m->jobs, jobs, sizeof(jobs));
    m->commits_holding = holding;
    m->commits_following = following;
    m->commits_sum_pending = sum_pending;
    m->commits_n_down = n_down;
    m->residue_above_n = above;
    m->refresh_collisions = collisions;
    m->sum_peak = peak;
}

/* free with both at 0, or a one-hot kind with the counter at 1 .. 53 */
int gb_car_ref_engine_legal(int kind, int count)
{
    if (kind == 0)
        return count == 0;
    if ((kind & (kind - 1)) != 0 || kind > GB_CAR_REF_JOB_REFRESH)
        return 0;
    return count >= 1 && count <= GB_CAR_REF_LOAD_COUNT;
}

static int channel_of(const gb_car_ref_t *m, int ch)
{
    return m->nch == 1 ? 0 : (ch & 1);
}

static int sigma_of(int sign)
{
    return sign ? -1 : 1;
}

void gb_car_ref_eval(gb_car_ref_t *m, const gb_car_ref_in_t *in)
{
    int ch = channel_of(m, in->ch);
    uint32_t n = in->n & 0xFFF;

    m->in_reset = !in->rst_n || in->srst;
    m->follow = !m->in_reset && in->en && in->track[ch] && in->carr_lock[ch];
    m->hold = !m->in_reset && in->en && !m->follow;
    m->n_zero = n == 0;
    m->illegal = !m->in_reset && !gb_car_ref_engine_legal(m->job.kind, m->job.count);
    m->loads = !m->in_reset && !m->illegal && m->job.kind != 0 && m->job.count == GB_CAR_REF_LOAD_COUNT;
    m->apply = m->loads && m->job.kind == GB_CAR_REF_JOB_COMMIT;

    m->start_kind = 0;
    if (!m->in_reset && m->job.kind == 0) {
        if (in->pending)
            m->start_kind = GB_CAR_REF_JOB_COMMIT;
        else if (n != 0 && m->src != m->div)
            m->start_kind = GB_CAR_REF_JOB_COMPARE;
        else if (n != 0 && m->sum != 0)
            m->start_kind = GB_CAR_REF_JOB_REPAY;
        else if (n != 0 && m->refresh_flag)
            m->start_kind = GB_CAR_REF_JOB_REFRESH;
    }
}

static void start_job(gb_car_ref_t *m, const gb_car_ref_in_t *in, int kind)
{
    gb_car_ref_job_t *job = &m->job;
    int sigma_d = sigma_of(in->sign);
    uint32_t m_d = in->m & 0xFFF, n_d = in->n & 0xFFF, k_d = in->cnum & 0xFFF;

    job->kind = kind;
    job->count = 1;
    job->word = m->src;
    job->take = m->sum;
    if (kind == GB_CAR_REF_JOB_COMMIT) {
        int ch = channel_of(m, in->ch_shadow);
        if (!in->en_shadow)
            job->word = 0;
        else if (in->track[ch] && in->carr_lock[ch])
            job->word = in->doppler[ch];
        sigma_d = sigma_of(in->sign_shadow);
        m_d = in->m_shadow & 0xFFF;
        n_d = in->n_shadow & 0xFFF;
        k_d = in->cnum_shadow & 0xFFF;
        if (m->follow)
            m->commits_following++;
        if (m->hold)
            m->commits_holding++;
        if (m->sum != 0)
            m->commits_sum_pending++;
        if (n_d != 0 && n_d < (in->n & 0xFFF) && m->residue >= n_d)
            m->commits_n_down++;
    }
    gb_car_ref_divide(sigma_d, m_d, sign_word(job->word), k_d, n_d, &job->quot, &job->rem, &job->quot_exact);
    gb_car_ref_divide(sigma_of(in->sign), in->m & 0xFFF, job->take, 0, in->n & 0xFFF, &job->repay_quot,
                      &job->repay_rem, &job->repay_exact);
    m->jobs[kind == 1 ? 0 : kind == 2 ? 1 : kind == 4 ? 2 : 3]++;
}

void gb_car_ref_step_cycle(gb_car_ref_t *m, const gb_car_ref_in_t *in)
{
    int ch = channel_of(m, in->ch);
    uint32_t n = in->n & 0xFFF;
    uint32_t cword = in->cword;
    uint32_t phase_next, residue_next, src_next, div_next;
    int64_t sum_next;
    int wrap, dac_i, dac_q;

    gb_car_ref_eval(m, in);
    if (m->in_reset) {
        gb_car_ref_reset(m, m->nch);
        return;
    }

    /* DAC sample of the next cycle from the phase of the cycle before */
    gb_car_ref_dac_pair(m->table_phase, in->amp, in->chip_on, in->chip_neg, &dac_i, &dac_q);
    m->dac_i = dac_i;
    m->dac_q = dac_q;
    m->table_phase = m->phase;

    /* phase and residue */
    if (n == 0) {
        phase_next = m->phase + cword;
        residue_next = m->residue;
        m->phase_exact += cword;
    } else {
        uint32_t repay_quot = m->loads ? m->job.repay_quot : 0;
        uint32_t repay_rem = m->loads ? m->job.repay_rem : 0;
        int64_t repay_exact = m->loads ? m->job.repay_exact : 0;
        uint32_t total = m->residue + m->rem + repay_rem;
        uint32_t carry = total >= 2 * n ? 2 : (total >= n ? 1 : 0);
        phase_next = m->phase + cword + m->quot + repay_quot + carry;
        residue_next = total - carry * n;
        m->phase_exact += (__int128)cword + m->quot_exact + repay_exact + carry;
    }

    /* error sum, divided word and followed word */
    if (n == 0)
        sum_next = 0;
    else
        sum_next = wrap_sum(m->sum + sign_word(m->src) - sign_word(m->div) - (m->loads ? m->job.take : 0));
    div_next = m->loads ? m->job.word : (n == 0 ? m->src : m->div);
    if (m->apply)
        src_next = m->job.word;
    else if (!in->en)
        src_next = 0;
    else if (m->follow)
        src_next = in->doppler[ch];
    else
        src_next = m->src;

    if (m->loads) {
        m->quot = m->job.quot;
        m->rem = m->job.rem;
        m->quot_exact = m->job.quot_exact;
        if (m->apply || m->after_reset)
            m->rel.rebase = 1;
        m->after_reset = 0;
    }

    /* engine; an illegal kind frees it without a load */
    if (m->illegal) {
        memset(&m->job, 0, sizeof(m->job));
    } else if (m->job.kind != 0) {
        if (m->job.count == GB_CAR_REF_LOAD_COUNT)
            memset(&m->job, 0, sizeof(m->job));
        else
            m->job.count++;
    } else if (m->start_kind) {
        start_job(m, in, m->start_kind);
    }

    /* refresh flag: the wrap sets it even in the cycle of a job start */
    wrap = m->refresh_count == GB_CAR_REF_REFRESH_CYCLES - 1;
    if (m->start_kind && wrap)
        m->refresh_collisions++;
    if (wrap)
        m->refresh_flag = 1;
    else if (m->start_kind)
        m->refresh_flag = 0;
    m->refresh_count = (m->refresh_count + 1) & (GB_CAR_REF_REFRESH_CYCLES - 1);

    m->phase = phase_next;
    m->residue = residue_next;
    m->sum = sum_next;
    m->div = div_next;
    m->src = src_next;

    if (n != 0 && m->residue >= n)
        m->residue_above_n++;
    if ((m->sum < 0 ? -m->sum : m->sum) > m->sum_peak)
        m->sum_peak = m->sum < 0 ? -m->sum : m->sum;
}

/* an upset of the job kind register, seen in the current cycle */
void gb_car_ref_upset_kind(gb_car_ref_t *m, int kind)
{
    m->job.kind = kind & 0xF;
}

/* exact value of the relation's left side less its growth, for one observer */
static __int128 relation_value(const gb_car_ref_relation_t *rel, __int128 phase, uint32_t residue, int64_t sum,
                               __int128 sum_src)
{
    __int128 sigma_m = (__int128)rel->sigma * (__int128)rel->m;
    __int128 growth = (__int128)rel->n * (__int128)rel->cword + (__int128)rel->cnum;
    return (__int128)rel->n * phase + residue + sigma_m * sum - sigma_m * sum_src - growth * (__int128)rel->time;
}

static __int128 reduce(__int128 x, __int128 modulus)
{
    __int128 y = x % modulus;
    return y < 0 ? y + modulus : y;
}

static int same_ratio(const gb_car_ref_relation_t *rel, const gb_car_ref_in_t *in)
{
    return rel->n == (in->n & 0xFFF) && rel->m == (in->m & 0xFFF) && rel->cnum == (in->cnum & 0xFFF) &&
           rel->cword == in->cword && rel->sigma == sigma_of(in->sign);
}

/*
 * Checks the relation in the current cycle, on the model's exact phase and
 * on the DUT's phase, residue, error sum and followed word, modulo N*2^32.
 * Returns bit 0 for a model failure and bit 1 for a DUT failure. Call it
 * after gb_car_ref_eval and before gb_car_ref_step_cycle, in every cycle.
 */
int gb_car_ref_relation(gb_car_ref_t *m, const gb_car_ref_in_t *in, uint32_t phase, uint32_t residue, int64_t sum,
                        uint32_t src)
{
    gb_car_ref_relation_t *rel = &m->rel;
    uint32_t n = in->n & 0xFFF;
    int result = 0;

    if (m->in_reset) {
        rel->valid = 0;
        rel->rebase = 0;
        rel->last_valid = 0;
        return 0;
    }

    /* with N = 0 the phase steps by C and the residue and sum stay put */
    if (rel->last_valid) {
        rel->checks++;
        if (m->phase != rel->last_phase_model + rel->last_cword || m->residue != rel->last_residue_model ||
            m->sum != 0) {
            rel->model_errors++;
            result |= 1;
        }
        if (phase != rel->last_phase_dut + rel->last_cword || residue != rel->last_residue_dut || sum != 0) {
            rel->dut_errors++;
            result |= 2;
        }
    }

    if (rel->rebase) {
        rel->rebase = 0;
        rel->rebases++;
        rel->valid = n != 0;
        rel->n = n;
        rel->m = in->m & 0xFFF;
        rel->cnum = in->cnum & 0xFFF;
        rel->cword = in->cword;
        rel->sigma = sigma_of(in->sign);
        rel->time = 0;
        rel->model.sum_src = 0;
        rel->dut.sum_src = 0;
        rel->model.base = relation_value(rel, m->phase_exact, m->residue, m->sum, 0);
        rel->dut.base = relation_value(rel, phase, residue, sum, 0);
    } else if (rel->valid) {
        if (!same_ratio(rel, in)) {
            rel->ratio_jumps++;
            rel->valid = 0;
        } else {
            __int128 modulus = (__int128)rel->n * TWO32;
            rel->checks++;
            if (relation_value(rel, m->phase_exact, m->residue, m->sum, rel->model.sum_src) != rel->model.base ||
                (uint32_t)m->phase_exact != m->phase) {
                rel->model_errors++;
                result |= 1;
            }
            if (reduce(relation_value(rel, phase, residue, sum, rel->dut.sum_src), modulus) !=
                reduce(rel->dut.base, modulus)) {
                rel->dut_errors++;
                result |= 2;
            }
        }
    }

    if (rel->valid) {
        rel->model.sum_src += sign_word(m->src);
        rel->dut.sum_src += sign_word(src);
        rel->time++;
    }
    rel->last_valid = n == 0;
    rel->last_cword = in->cword;
    rel->last_phase_model = m->phase;
    rel->last_phase_dut = phase;
    rel->last_residue_model = m->residue;
    rel->last_residue_dut = residue;
    return result;
}
