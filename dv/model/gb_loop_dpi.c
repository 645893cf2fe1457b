/* DPI entry points of the loop model for the top-level reference */
#include <stdlib.h>
#include "gb_model_back.h"

#ifdef __cplusplus
extern "C" {
#endif

void *gbm_loop_new(void);
void gbm_loop_begin(void *handle, int loop0, int loop1, int loop2, int sf, int dump_len, int doppler_word);
int gbm_loop_take(void *handle, int tracking, int half, int ei, int eq, int pi, int pq, int li, int lq);
int gbm_loop_word(void *handle);
int gbm_loop_offset(void *handle);
int gbm_loop_locks(void *handle);

#ifdef __cplusplus
}
#endif

void *gbm_loop_new(void)
{
    return calloc(1, sizeof(gbm_loop_t));
}

void gbm_loop_begin(void *handle, int loop0, int loop1, int loop2, int sf, int dump_len, int doppler_word)
{
    gbm_loop_start((gbm_loop_t *)handle, (uint32_t)loop0, (uint32_t)loop1, (uint32_t)loop2, sf, dump_len,
                   doppler_word);
}

/* 1 when the dump ends an interval */
int gbm_loop_take(void *handle, int tracking, int half, int ei, int eq, int pi, int pq, int li, int lq)
{
    long long sums[6];
    sums[0] = ei;
    sums[1] = eq;
    sums[2] = pi;
    sums[3] = pq;
    sums[4] = li;
    sums[5] = lq;
    return gbm_loop_dump((gbm_loop_t *)handle, tracking, half, sums);
}

int gbm_loop_word(void *handle)
{
    return ((gbm_loop_t *)handle)->word;
}

int gbm_loop_offset(void *handle)
{
    return ((gbm_loop_t *)handle)->offset;
}

/* code lock in bit 1, carrier lock in bit 0 */
int gbm_loop_locks(void *handle)
{
    gbm_loop_t *loop = (gbm_loop_t *)handle;
    return (loop->code_lock << 1) | loop->carr_lock;
}
