/* DPI access to the symbol sync model for the unit test */
#include "../../model/gb_model_back.h"

#ifdef __cplusplus
extern "C" {
#endif

void tb_sym_restart(int sf, int hist_log2);
int tb_sym_chip(int value);
int tb_sym_lock(void);
int tb_sym_edge(void);
int tb_sym_boundaries(void);

#ifdef __cplusplus
}
#endif

static gbm_sym_t model;

void tb_sym_restart(int sf, int hist_log2)
{
    gbm_sym_restart(&model, sf, hist_log2);
}

int tb_sym_chip(int value)
{
    return gbm_sym_chip(&model, value);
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
