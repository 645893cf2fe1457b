/* DPI glue for the DDC test: one model instance */
#include <stdint.h>
#include "../../model/gb_model_rx.h"

#ifdef __cplusplus
extern "C" {
#endif

void ddc_model_init(int if_fcw);
void ddc_model_set_dop(int dop);
void ddc_model_step(int x, int early, int prompt, int late);
int ddc_model_dump_valid(int grid);
int ddc_model_dump_i(int grid);
int ddc_model_dump_q(int grid);
int ddc_model_fq_valid(void);
int ddc_model_fq_i(void);
int ddc_model_fq_q(void);
long long ddc_model_dop_phase(void);

#ifdef __cplusplus
}
#endif

static gb_ddc_t model;
static gb_ddc_out_t last;

void ddc_model_init(int if_fcw) { gb_ddc_init(&model, (uint32_t)if_fcw); }
void ddc_model_set_dop(int dop) { model.dop = (uint32_t)dop; }

void ddc_model_step(int x, int early, int prompt, int late)
{
    int strobe[3];
    strobe[0] = early;
    strobe[1] = prompt;
    strobe[2] = late;
    gb_ddc_step(&model, x, strobe, &last);
}

int ddc_model_dump_valid(int grid) { return last.dump_valid[grid]; }
int ddc_model_dump_i(int grid) { return last.dump_i[grid]; }
int ddc_model_dump_q(int grid) { return last.dump_q[grid]; }
int ddc_model_fq_valid(void) { return last.fq_valid; }
int ddc_model_fq_i(void) { return last.fq_i; }
int ddc_model_fq_q(void) { return last.fq_q; }
long long ddc_model_dop_phase(void) { return (long long)model.dop_phase; }
