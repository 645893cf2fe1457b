/* Chip stimulus and direct-sum expectations for the code search smoke test */
#include <stdint.h>
#include <math.h>

#ifdef __cplusplus
extern "C" {
#endif
void srch_tb_init(int seed);
int srch_tb_code_bit(int k);
int srch_tb_chip(int ch, int g, int idx, int offset, int amp, int sigma16, int sf);
void srch_tb_expect(int ch, int g_end, int nlog2, int start, int theta, int *rn, int *amag,
                    int *hit);
#ifdef __cplusplus
}
#endif

#define CODE_LEN 1023
#define HIST 4096

static uint8_t gold[CODE_LEN];
static int hist_i[2][HIST];
static int hist_q[2][HIST];
static uint64_t rng_state;

static uint64_t rng_next(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
}

static double rng_uniform(void)
{
    return ((double)(rng_next() >> 11) + 0.5) / 9007199254740992.0;
}

static double rng_gauss(void)
{
    double u1 = rng_uniform();
    double u2 = rng_uniform();
    return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* Gold code from two 10-stage registers, taps 3,10 and 2,3,6,8,9,10 */
void srch_tb_init(int seed)
{
    int g1[11], g2[11], k, s;
    rng_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)(uint32_t)seed;
    for (s = 1; s <= 10; s++) {
        g1[s] = 1;
        g2[s] = 1;
    }
    for (k = 0; k < CODE_LEN; k++) {
        int f1 = g1[3] ^ g1[10];
        int f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
        gold[k] = (uint8_t)(g1[10] ^ g2[10]);
        for (s = 10; s > 1; s--) {
            g1[s] = g1[s - 1];
            g2[s] = g2[s - 1];
        }
        g1[1] = f1;
        g2[1] = f2;
    }
}

int srch_tb_code_bit(int k)
{
    return gold[((k % CODE_LEN) + CODE_LEN) % CODE_LEN];
}

static int quantize(double x)
{
    int v = (int)floor(x / 2.0);
    if (v < -8)
        v = -8;
    if (v > 7)
        v = 7;
    return v;
}

/* chip g of a channel: local chip idx, received code ahead by offset chips */
int srch_tb_chip(int ch, int g, int idx, int offset, int amp, int sigma16, int sf)
{
    static int data_sign[2] = {1, 1};
    double sigma = sigma16 / 16.0;
    int c = srch_tb_code_bit(idx + offset) ? -1 : 1;
    int vi, vq;
    if (sf > 0 && g % sf == 0)
        data_sign[ch] = (rng_next() & 1) ? -1 : 1;
    vi = quantize(amp * 0.8 * data_sign[ch] * c + sigma * rng_gauss());
    vq = quantize(amp * 0.6 * data_sign[ch] * c + sigma * rng_gauss());
    hist_i[ch][g & (HIST - 1)] = 2 * vi + 1;
    hist_q[ch][g & (HIST - 1)] = 2 * vq + 1;
    return ((vi & 15) << 4) | (vq & 15);
}

/* direct N-segment sum over chips g_end-255 .. g_end against chips start .. start+255 */
void srch_tb_expect(int ch, int g_end, int nlog2, int start, int theta, int *rn, int *amag,
                    int *hit)
{
    int n = 1 << nlog2;
    int m = 256 / n;
    int j, i;
    int64_t sum = 0;
    int64_t a = 0;
    for (j = 0; j < n; j++) {
        int64_t ti = 0, tq = 0;
        for (i = 0; i < m; i++) {
            int k = j * m + i;
            int g = (g_end - 255 + k) & (HIST - 1);
            int neg = srch_tb_code_bit(start + k);
            ti += neg ? -hist_i[ch][g] : hist_i[ch][g];
            tq += neg ? -hist_q[ch][g] : hist_q[ch][g];
        }
        sum += (ti / 2) * (ti / 2) + (tq / 2) * (tq / 2);
    }
    for (i = 0; i < 256; i++) {
        int g = (g_end - i) & (HIST - 1);
        double r = sqrt((double)(hist_i[ch][g] * hist_i[ch][g] + hist_q[ch][g] * hist_q[ch][g]));
        a += (int64_t)floor(2.0 * r + 0.5);
    }
    *rn = (int)sum;
    *amag = (int)a;
    *hit = (sum << (20 + nlog2)) >= (int64_t)theta * a * a;
}
