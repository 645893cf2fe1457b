/* Noise-alone R^ of the code search at every N, from the search model */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "gb_model_rx.h"

#define CODE_TAPS_G1 0x204
#define CODE_TAPS_G2 0x3A6
#define CODE_INIT 0x3FF
#define FALSE_ALARM 2.5e-5

static uint64_t rng_state = 0x243F6A8885A308D3ull;

static uint64_t next64(void)
{
    uint64_t x = rng_state;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    rng_state = x;
    return x;
}

static double gauss(void)
{
    static int have_spare;
    static double spare;
    double u, v, r;
    if (have_spare) {
        have_spare = 0;
        return spare;
    }
    u = ((double)(next64() >> 11) + 0.5) / 9007199254740992.0;
    v = ((double)(next64() >> 11) + 0.5) / 9007199254740992.0;
    r = sqrt(-2.0 * log(u));
    spare = r * sin(6.283185307179586 * v);
    have_spare = 1;
    return r * cos(6.283185307179586 * v);
}

/* the AGC quantizer on a unit-variance component, step in units of sigma */
static int quantize(double x, double step)
{
    double a = fabs(x);
    int u = (int)floor(a / step);
    if (u > 7)
        u = 7;
    return x >= 0.0 ? 2 * u + 1 : -(2 * u + 1);
}

/* mean |L| of one component for a given step, by the normal distribution */
static double mean_level(double step)
{
    double sum = 0.0;
    int u;
    for (u = 0; u < 8; u++) {
        double lo = u * step, hi = u < 7 ? (u + 1) * step : 1e9;
        double p = erfc(lo / sqrt(2.0)) - erfc(hi / sqrt(2.0));
        sum += (2 * u + 1) * p;
    }
    return sum;
}

/* the step at which the AGC settles on the wanted mean |L| */
static double agc_step(double level)
{
    double lo = 0.01, hi = 3.0;
    int i;
    for (i = 0; i < 60; i++) {
        double mid = 0.5 * (lo + hi);
        if (mean_level(mid) > level)
            lo = mid;
        else
            hi = mid;
    }
    return 0.5 * (lo + hi);
}

static int compare_desc(const void *a, const void *b)
{
    int64_t x = *(const int64_t *)a, y = *(const int64_t *)b;
    return x < y ? 1 : x > y ? -1 : 0;
}

/* Keep the largest critical theta values in a min-heap. */
static void heap_push(int64_t *heap, int *size, int cap, int64_t v)
{
    int i, parent;
    if (*size == cap) {
        if (v <= heap[0])
            return;
        heap[0] = v;
        i = 0;
        for (;;) {
            int l = 2 * i + 1, r = l + 1, m = i;
            int64_t t;
            if (l < *size && heap[l] < heap[m])
                m = l;
            if (r < *size && heap[r] < heap[m])
                m = r;
            if (m == i)
                break;
            t = heap[i];
            heap[i] = heap[m];
            heap[m] = t;
            i = m;
        }
        return;
    }
    i = (*size)++;
    heap[i] = v;
    while (i > 0) {
        int64_t t;
        parent = (i - 1) / 2;
        if (heap[parent] <= heap[i])
            break;
        t = heap[i];
        heap[i] = heap[parent];
        heap[parent] = t;
        i = parent;
    }
}

/* Critical theta values of the largest cells of one scan of noise, and the mean R^ */
static double scan(int nlog2, long cells, double step, const uint8_t *code, int64_t *heap, int cap)
{
    int ring_i[256], ring_q[256], win_i[256], win_q[256];
    int n = 1 << nlog2, size = 0, k;
    double sum = 0.0;
    long c;

    rng_state = 0x243F6A8885A308D3ull + (uint64_t)nlog2 + (uint64_t)(step * 1e6);
    for (k = 0; k < 256; k++) {
        ring_i[k] = quantize(gauss(), step);
        ring_q[k] = quantize(gauss(), step);
    }
    for (c = 0; c < cells; c++) {
        gb_srch_result_t res;
        int head = (int)(c & 255);
        ring_i[head] = quantize(gauss(), step);
        ring_q[head] = quantize(gauss(), step);
        for (k = 0; k < 256; k++) {
            win_i[k] = ring_i[(head + 1 + k) & 255];
            win_q[k] = ring_q[(head + 1 + k) & 255];
        }
        gb_srch_direct(win_i, win_q, code, nlog2, 0, &res);
        sum += 16.0 * n * (double)res.rn / ((double)res.amag * (double)res.amag);
        /* the cell hits for every reg_srch_theta up to this value */
        heap_push(heap, &size, cap, (res.rn << (20 + nlog2)) / (res.amag * res.amag));
    }
    qsort(heap, (size_t)size, sizeof(int64_t), compare_desc);
    return sum / cells;
}

static int over(const int64_t *heap, int cap, int64_t reg)
{
    int k, count = 0;
    for (k = 0; k < cap; k++)
        if (heap[k] >= reg)
            count++;
    return count;
}

/* The AGC holds the mean level magnitude between 7/8 and 9/8 of its target,
   and the coarser step of the lower edge gives the higher tail. */
int main(int argc, char **argv)
{
    long cells = argc > 1 ? atol(argv[1]) : 4000000;
    double step = agc_step(5.0), coarse = agc_step(5.0 * 7.0 / 8.0);
    int cap = (int)(FALSE_ALARM * cells) + 1;
    int64_t *heap = (int64_t *)malloc(sizeof(int64_t) * (size_t)cap);
    int64_t *heap_coarse = (int64_t *)malloc(sizeof(int64_t) * (size_t)cap);
    uint8_t chips[1023], code[256];
    int nlog2, k;

    gb_code_gen(CODE_TAPS_G1, CODE_TAPS_G2, CODE_INIT, CODE_INIT, chips);
    for (k = 0; k < 256; k++)
        code[k] = chips[k];

    printf("noise alone, %ld cells per N at each AGC step (%.4f and %.4f sigma, mean |L| %.3f and %.3f)\n", cells, step,
           coarse, mean_level(step), mean_level(coarse));
    printf("%4s %8s %10s %10s %10s %8s %8s %12s\n", "N", "mean R^", "N/256*4/pi", "R^ 2.5e-5", "coarse", "theta",
           "reg", "false alarm");
    for (nlog2 = 0; nlog2 <= 6; nlog2++) {
        int n = 1 << nlog2;
        double mean = scan(nlog2, cells, step, code, heap, cap);
        double tail, tail_coarse, theta;
        int64_t reg;
        scan(nlog2, cells, coarse, code, heap_coarse, cap);
        tail = heap[cap - 1] / 65536.0;
        tail_coarse = heap_coarse[cap - 1] / 65536.0;
        /* at least 0.005 above the higher tail, for the spread of the estimate */
        theta = ceil(100.0 * ((tail > tail_coarse ? tail : tail_coarse) + 0.005)) / 100.0;
        reg = (int64_t)ceil(theta * 65536.0);
        printf("%4d %8.4f %10.4f %10.4f %10.4f %8.2f %8lld %5d/%ld\n", n, mean, n / 256.0 * 4.0 / M_PI, tail,
               tail_coarse, theta, (long long)reg, over(heap_coarse, cap, reg), cells);
        fflush(stdout);
    }
    free(heap);
    free(heap_coarse);
    return 0;
}
