/* DPI access to the loop processor model for the unit test */
#include "../../model/gb_model_back.h"

#ifdef __cplusplus
extern "C" {
#endif

void tb_loop_start(int ch, int loop0, int loop1, int loop2, int sf, int dump_len, int doppler_word);
int tb_loop_dump(int ch, int tracking, int half, int ei, int eq, int pi, int pq, int li, int lq);
int tb_loop_word(int ch);
int tb_loop_offset(int ch);
int tb_loop_code_lock(int ch);
int tb_loop_carr_lock(int ch);
int tb_loop_aid(int loop2, int doppler_word);
int tb_loop_power_bits(int ch);
void tb_loop_set_loop2(int ch, int loop2);

#ifdef __cplusplus
}
#endif

static gbm_loop_t model[2];

void tb_loop_start(int ch, int loop0, int loop1, int loop2, int sf, int dump_len, int doppler_word)
{
    gbm_loop_start(&model[ch], (uint32_t)loop0, (uint32_t)loop1, (uint32_t)loop2, sf, dump_len, doppler_word);
}

int tb_loop_dump(int ch, int tracking, int half, int ei, int eq, int pi, int pq, int li, int lq)
{
    long long sums[6];
    sums[0] = ei;
    sums[1] = eq;
    sums[2] = pi;
    sums[3] = pq;
    sums[4] = li;
    sums[5] = lq;
    return gbm_loop_dump(&model[ch], tracking, half, sums);
}

int tb_loop_word(int ch)
{
    return model[ch].word;
}

int tb_loop_offset(int ch)
{
    return model[ch].offset;
}

int tb_loop_code_lock(int ch)
{
    return model[ch].code_lock;
}

int tb_loop_carr_lock(int ch)
{
    return model[ch].carr_lock;
}

int tb_loop_aid(int loop2, int doppler_word)
{
    return gbm_loop_aid((uint32_t)loop2, doppler_word);
}

int tb_loop_power_bits(int ch)
{
    long long a = model[ch].power;
    int n = 0;
    while (a > 0) {
        n++;
        a >>= 1;
    }
    return n;
}

void tb_loop_set_loop2(int ch, int loop2)
{
    model[ch].loop2 = (uint32_t)loop2;
}
