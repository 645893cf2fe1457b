/* Weak-search bit data and its expected 128-point transform */
#include <stdint.h>
#include "../../model/gb_model_rx.h"

#ifdef __cplusplus
extern "C" {
#endif
void arb_vec_gen(int seed);
int arb_vec_in(int index);
void arb_vec_run(int sched);
int arb_vec_out(int index);
#ifdef __cplusplus
}
#endif

static int32_t vec_in_re[128], vec_in_im[128], vec_out_re[128], vec_out_im[128];

void arb_vec_gen(int seed)
{
    gb_rng_t rng;
    int n;
    gb_rng_seed(&rng, (uint64_t)seed);
    for (n = 0; n < 128; n++) {
        vec_in_re[n] = (int32_t)(3000.0 * gb_rng_gauss(&rng));
        vec_in_im[n] = (int32_t)(3000.0 * gb_rng_gauss(&rng));
    }
}

int arb_vec_in(int index)
{
    return (int)(((uint32_t)(vec_in_re[index] & 0xFFFF) << 16) | (uint32_t)(vec_in_im[index] & 0xFFFF));
}

void arb_vec_run(int sched)
{
    int mask = 0, sat = 0;
    gb_fft_model(vec_in_re, vec_in_im, vec_out_re, vec_out_im, 7, 1, sched, &mask, &sat);
}

int arb_vec_out(int index)
{
    return (int)(((uint32_t)(vec_out_re[index] & 0xFFFF) << 16) | (uint32_t)(vec_out_im[index] & 0xFFFF));
}
