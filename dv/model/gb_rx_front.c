/* Receive front-end model */
#include <math.h>
#include <string.h>
#include "gb_model_rx.h"

static int sine_ready;
static int sine_table[256];

static void sine_init(void)
{
    const double pi = 3.14159265358979323846;
    int a;
    if (sine_ready)
        return;
    for (a = 0; a < 256; a++)
        sine_table[a] = (int)floor(511.0 * sin(2.0 * pi * (a + 0.5) / 1024.0) + 0.5);
    sine_ready = 1;
}

void gb_ddc_sincos(uint32_t theta, int *s, int *c)
{
    int p = (int)(theta >> 22);
    int q = (p >> 8) & 3;
    int a = p & 255;
    sine_init();
    switch (q) {
    case 0:
        *s = sine_table[a];
        *c = sine_table[255 - a];
        break;
    case 1:
        *s = sine_table[255 - a];
        *c = -sine_table[a];
        break;
    case 2:
        *s = -sine_table[a];
        *c = -sine_table[255 - a];
        break;
    default:
        *s = -sine_table[255 - a];
        *c = sine_table[a];
        break;
    }
}

static int32_t sat_n(int64_t x, int bits)
{
    int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
    int64_t lo = -((int64_t)1 << (bits - 1));
    return (int32_t)(x > hi ? hi : (x < lo ? lo : x));
}

void gb_ddc_init(gb_ddc_t *d, uint32_t if_fcw)
{
    memset(d, 0, sizeof(*d));
    d->if_fcw = if_fcw;
}

static const int cic_taps[22] = {1, 3, 6, 10, 15, 21, 28, 36, 42, 46, 48, 48, 46, 42, 36, 28, 21, 15, 10, 6, 3, 1};
static const int hb_taps[11] = {3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3};

/* One sample. Strobes mark sample s as the first of a new chip on a grid,
   and a dump is reported in dump_valid[g] with the value the DDC puts out four
   cycles later. */
void gb_ddc_step(gb_ddc_t *d, int x, const int strobe[3], gb_ddc_out_t *out)
{
    int s, c, g, j, i;
    int64_t mi, mq;

    gb_ddc_sincos(d->theta, &s, &c);
    mi = ((int64_t)x * c + 32) >> 6;
    mq = (-((int64_t)x * s) + 32) >> 6;
    out->mi = (int32_t)mi;
    out->mq = (int32_t)mq;

    for (g = 0; g < 3; g++) {
        out->dump_valid[g] = 0;
        if (strobe[g]) {
            out->dump_valid[g] = 1;
            out->dump_i[g] = d->acc_i[g];
            out->dump_q[g] = d->acc_q[g];
            d->acc_i[g] = sat_n(mi, 18);
            d->acc_q[g] = sat_n(mq, 18);
        } else {
            d->acc_i[g] = sat_n((int64_t)d->acc_i[g] + mi, 18);
            d->acc_q[g] = sat_n((int64_t)d->acc_q[g] + mq, 18);
        }
    }

    /* frequency path history, newest first */
    memmove(&d->hist_i[1], &d->hist_i[0], sizeof(d->hist_i) - sizeof(d->hist_i[0]));
    memmove(&d->hist_q[1], &d->hist_q[0], sizeof(d->hist_q) - sizeof(d->hist_q[0]));
    d->hist_i[0] = (int32_t)mi;
    d->hist_q[0] = (int32_t)mq;

    out->fq_valid = 0;
    if ((d->sample & 7) == 7) {
        int64_t ci = 0, cq = 0;
        for (j = 0; j < 22; j++) {
            ci += (int64_t)cic_taps[j] * d->hist_i[j];
            cq += (int64_t)cic_taps[j] * d->hist_q[j];
        }
        memmove(&d->cic_i[1], &d->cic_i[0], sizeof(d->cic_i) - sizeof(d->cic_i[0]));
        memmove(&d->cic_q[1], &d->cic_q[0], sizeof(d->cic_q) - sizeof(d->cic_q[0]));
        d->cic_i[0] = ci;
        d->cic_q[0] = cq;
        if ((d->sample & 15) == 15) {
            int64_t yi = 0, yq = 0;
            for (i = 0; i < 11; i++) {
                yi += (int64_t)hb_taps[i] * d->cic_i[i];
                yq += (int64_t)hb_taps[i] * d->cic_q[i];
            }
            out->fq_valid = 1;
            out->fq_i = sat_n((yi + (1 << 14)) >> 15, 16);
            out->fq_q = sat_n((yq + (1 << 14)) >> 15, 16);
        }
    }

    d->theta = d->theta + d->if_fcw + d->dop;
    d->dop_phase += (uint64_t)(int64_t)(int32_t)d->dop;
    d->sample++;
}

/* AGC quantizer: 4-bit code of an 18-bit dump */
int gb_agc_code(int32_t dump, int gain)
{
    int64_t a = dump >= 0 ? dump : -(int64_t)dump - 1;
    int64_t u;
    if (gain == 0)
        u = 7;
    else {
        u = a / (4 * (int64_t)gain);
        if (u > 7)
            u = 7;
    }
    return dump >= 0 ? (int)u : (int)(-u - 1);
}

/* gain at the end of a window with magnitude sum m over 2^window chips */
int gb_agc_next_gain(int gain, int64_t m, int window, int target)
{
    int64_t n = (int64_t)1 << window;
    int64_t t = (int64_t)(target + 10) * n;
    int64_t step = (gain >> 4) > 1 ? (gain >> 4) : 1;
    int64_t g;
    if (m >= 2 * t)
        g = 2 * (int64_t)gain;
    else if (2 * m < t)
        g = gain >> 1;
    else if (8 * m > 9 * t)
        g = gain + step;
    else if (8 * m < 7 * t)
        g = gain - step;
    else
        g = gain;
    if (g < 1)
        g = 1;
    if (g > 4095)
        g = 4095;
    return (int)g;
}

/* code NCO, one cycle, with the grids' strobes in strobe[]. A chip change
 * less than STROBE_GAP cycles after the grid's last strobe is held until
 * that many cycles have passed. */
#define STROBE_GAP 4

void gb_code_nco_init(gb_code_nco_t *nco, uint32_t fcw, int spacing)
{
    int g;
    memset(nco, 0, sizeof(*nco));
    nco->fcw = fcw;
    nco->delta = (uint64_t)spacing * fcw;
    for (g = 0; g < 3; g++)
        nco->since_strobe[g] = STROBE_GAP;
}

static int64_t grid_chip(const gb_code_nco_t *nco, int g)
{
    /* extended phase in 2^-32 chips; epoch taken as a signed count */
    __int128 phi = ((__int128)((int64_t)(int32_t)nco->epoch * 1023 + nco->chip) << 32) + nco->frac;
    if (g == 0)
        phi += nco->delta;
    else if (g == 2)
        phi -= nco->delta;
    return (int64_t)(phi >> 32);
}

void gb_code_nco_step(gb_code_nco_t *nco, int slew_valid, int slew_chips, int slew_frac, int strobe[3])
{
    uint64_t fp;
    int64_t k, t;
    int g;
    for (g = 0; g < 3; g++)
        nco->last_grid[g] = grid_chip(nco, g);
    fp = (uint64_t)nco->frac + (uint32_t)(nco->fcw + nco->offset) + (slew_valid ? ((uint64_t)(slew_frac & 255) << 24) : 0);
    k = (int64_t)(fp >> 32);
    t = nco->chip + k + (slew_valid ? slew_chips : 0);
    nco->chip = (int)(((t % 1023) + 1023) % 1023);
    nco->epoch += (uint32_t)(int32_t)((t - nco->chip) / 1023);
    nco->frac = (uint32_t)fp;
    for (g = 0; g < 3; g++) {
        int due = grid_chip(nco, g) != nco->last_grid[g] || nco->strobe_owed[g];
        if (nco->since_strobe[g] < STROBE_GAP)
            nco->since_strobe[g]++;
        strobe[g] = due && nco->since_strobe[g] >= STROBE_GAP;
        nco->strobe_owed[g] = due && !strobe[g];
        if (strobe[g])
            nco->since_strobe[g] = 0;
    }
}
