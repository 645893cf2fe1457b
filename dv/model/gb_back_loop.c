/* Loop processor model */
#include <string.h>
#include "gb_model_back.h"

static long long sat(long long x, int bits)
{
    long long hi = (1ll << (bits - 1)) - 1;
    long long lo = -(1ll << (bits - 1));
    return x > hi ? hi : x < lo ? lo : x;
}

static long long gain(unsigned field, long long e)
{
    long long m = field & 0xFFu;
    int x = (int)((field >> 8) & 0xFu);
    return (e * m) * (1ll << x);
}

/* arithmetic shift right, rounding towards minus infinity */
static long long asr(long long x, int n)
{
    return x >= 0 ? x >> n : -((-x + (1ll << n) - 1) >> n);
}

void gbm_loop_start(gbm_loop_t *loop, uint32_t loop0, uint32_t loop1, uint32_t loop2, int sf, int dump_len,
                    int32_t doppler_word)
{
    memset(loop, 0, sizeof(*loop));
    loop->loop0 = loop0;
    loop->loop1 = loop1;
    loop->loop2 = loop2;
    loop->sf = sf;
    loop->dump_len = dump_len;
    loop->freq = (long long)doppler_word * 65536ll;
}

static int bit_length(long long x)
{
    int n = 0;
    while (x > 0) {
        n++;
        x >>= 1;
    }
    return n;
}

/* balance of intervals against the lock bit, flipped at 4*(field + 1) */
static void detector(int pass, int *lock, int *count, int in, int out)
{
    int field = *lock ? out : in;

    if (pass == *lock) {
        *count = *count > 0 ? *count - 1 : 0;
        return;
    }
    if (*count + 1 >= 4 * (field + 1)) {
        *lock = !*lock;
        *count = 0;
    } else {
        (*count)++;
    }
}

int gbm_loop_dump(gbm_loop_t *loop, int tracking, int half, const long long sums[6])
{
    int shift = (int)((loop->loop0 >> 24) & 0xFu);
    int dumps = 1 << ((loop->loop0 >> 28) & 7u);
    int err_shift = (int)((loop->loop1 >> 24) & 0x1Fu);
    int power_avg = (int)(loop->loop1 >> 29);
    long long ei = sat(asr(sums[0], shift), 16), eq = sat(asr(sums[1], shift), 16);
    long long pi = sat(asr(sums[2], shift), 16), pq = sat(asr(sums[3], shift), 16);
    long long li = sat(asr(sums[4], shift), 16), lq = sat(asr(sums[5], shift), 16);
    long long e_code, e_pll, e_fll, fll_term, w, aid;
    int carr_pass, fll_hold, power, carr_shift, code_shift, length_bits, fll_down, fll_up;
    unsigned ratio = loop->loop2 & 0xFFFFu;
    int code_th = (int)((loop->loop2 >> 16) & 0xFu), carr_th = (int)((loop->loop2 >> 20) & 0xFu);

    /* dumps up to the first whole one after activation began before it */
    if (!loop->stale_dropped) {
        loop->stale_dropped = !half;
        return 0;
    }

    loop->se += ei * ei + eq * eq;
    loop->sl += li * li + lq * lq;
    if (half) {
        loop->half_marked = 1;
        return 0;
    }

    loop->sp += pi * pi + pq * pq;
    loop->sn += pi * pi - pq * pq;
    loop->sc += pi * pq;
    if (loop->have_prev) {
        long long dot = loop->pi0 * pi + loop->pq0 * pq;
        loop->sx += (dot < 0 ? -1 : 1) * (loop->pi0 * pq - loop->pq0 * pi);
    }
    loop->pi0 = pi;
    loop->pq0 = pq;
    loop->have_prev = 1;

    if (++loop->dumps < dumps)
        return 0;
    loop->dumps = 0;

    /* scale by the averaged prompt power */
    if (!loop->have_power)
        loop->power = loop->sp;
    else
        loop->power += asr(loop->sp - loop->power, power_avg);
    loop->have_power = 1;
    power = bit_length(loop->power);
    carr_shift = power + err_shift - 23 > 0 ? power + err_shift - 23 : 0;
    code_shift = power + err_shift - 22 > 0 ? power + err_shift - 22 : 0;

    /* half dumps give about half the early and late power of whole ones, so
       the code error of such an interval takes the finer carrier shift */
    if (loop->half_marked)
        code_shift = carr_shift;

    /* FLL referred to a dump of 1,023 chips */
    length_bits = bit_length(loop->dump_len != 0 && loop->dump_len < loop->sf ? loop->dump_len : loop->sf);
    fll_down = length_bits > 10 ? length_bits - 10 : 0;
    fll_up = length_bits < 10 ? 10 - length_bits : 0;

    e_code = sat(asr(loop->se - loop->sl, code_shift), 16);
    e_pll = sat(asr(loop->sc, carr_shift), 16);
    e_fll = (!tracking || (loop->loop0 >> 31)) ? sat(asr(loop->sx, carr_shift + fll_down), 16) : 0;
    carr_pass = 16 * loop->sn >= carr_th * loop->sp;

    /* no FLL term in a passing interval, nor while the carrier detector is
       locked or leans towards lock */
    fll_hold = carr_pass || loop->carr_lock || loop->carr_count > 0;
    fll_term = fll_hold ? 0 : gain(loop->loop0 >> 12, e_fll) * (1ll << fll_up);
    loop->freq = sat(loop->freq + gain(loop->loop1 >> 12, e_pll) + fll_term, 48);
    w = sat(asr(loop->freq + gain(loop->loop1, e_pll), 16), 32);
    aid = asr(w * (long long)ratio, 24);
    loop->word = (int32_t)w;
    loop->offset = (int32_t)sat(asr(gain(loop->loop0, e_code), 7) - aid, 32);

    detector(8 * loop->sp >= code_th * (loop->se + loop->sl), &loop->code_lock, &loop->code_count,
             (int)((loop->loop2 >> 24) & 0xFu), (int)(loop->loop2 >> 28));
    detector(carr_pass, &loop->carr_lock, &loop->carr_count,
             (int)((loop->loop2 >> 24) & 0xFu), (int)(loop->loop2 >> 28));

    loop->se = loop->sl = loop->sp = loop->sn = loop->sc = loop->sx = 0;
    loop->half_marked = 0;
    return 1;
}

int32_t gbm_loop_aid(uint32_t loop2, int32_t doppler_word)
{
    return (int32_t)-asr((long long)doppler_word * (long long)(loop2 & 0xFFFFu), 24);
}
