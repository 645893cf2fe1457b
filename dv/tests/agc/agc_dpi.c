/* DPI glue for the AGC test */
#include <stdint.h>
#include "../../model/gb_model_rx.h"

#ifdef __cplusplus
extern "C" {
#endif

int agc_model_code(int dump, int gain);
int agc_model_next_gain(int gain, int m, int window, int target);

#ifdef __cplusplus
}
#endif

int agc_model_code(int dump, int gain) { return gb_agc_code((int32_t)dump, gain); }
int agc_model_next_gain(int gain, int m, int window, int target)
{
    return gb_agc_next_gain(gain, (int64_t)m, window, target);
}
