/* DPI access to the symbol sync model for the unit test */
#include "../../model/gb_model_back.h"

#ifdef __cplusplus
extern "C" {
#endif

void tb_sym_restart(int sf, int hist_log2, int sym_passes);
int tb_sym_chip_held(int value, int hold);
void tb_sym_hold(void);
int tb_sym_lock(void);
int tb_sym_edge(void);
int tb_sym_boundaries(void);
int tb_sym_level(void);
void tb_sym_timing(int cycles);
int tb_sym_chip_at(int value, int hold, long long cycle);
void tb_sym_advance(long long cycle);
int tb_sym_deciding(void);

#ifdef __cplusplus
}
#endif

static gbm_sym_t model;

void tb_sym_restart(int sf, int hist_log2, int sym_passes)
{
    gbm_sym_restart(&model, sf, hist_log2, sym_passes);
}

int tb_sym_chip_held(int value, int hold)
{
    return gbm_sym_chip_held(&model, value, hold);
}

void tb_sym_hold(void)
{
    gbm_sym_hold(&model);
}

int tb_sym_lock(void)
{
    return model.lock;
}

int tb_sym_edge(void)
{
    return model.edge;
}

int tb_sym_boundaries(void)
{
    return (int)model.boundaries;
}

int tb_sym_level(void)
{
    return model.level;
}

void tb_sym_timing(int cycles)
{
    gbm_sym_timing(&model, cycles);
}

int tb_sym_chip_at(int value, int hold, long long cycle)
{
    return gbm_sym_chip_at(&model, value, hold, cycle);
}

void tb_sym_advance(long long cycle)
{
    gbm_sym_advance(&model, cycle);
}

int tb_sym_deciding(void)
{
    return model.decide_pending;
}
