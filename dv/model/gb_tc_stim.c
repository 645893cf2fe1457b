/* Telecommand bit streams as the data bits of the ADC stimulus */
#include <math.h>
#include <stdlib.h>
#include "gb_model_rx.h"
#include "gb_tc_model.h"

#ifdef __cplusplus
extern "C" {
#endif

void gbt_stim_source(void *stim, int stream);
int gbt_stim_check(int stream, int sf, int symbols);

#ifdef __cplusplus
}
#endif

static int stream_bit(void *context, int64_t index)
{
    return gbm_tc_bit_at((const gbm_tc_stream_t *)context, index);
}

/* symbol k of the generator carries stream bit k - 1, so bit 0 starts at m0 */
void gbt_stim_source(void *stim, int stream)
{
    gb_stim_dpi_bits(stim, stream_bit, (void *)gbt_stream_at(stream));
}

/* Despread a noise-free signal at zero Doppler with a code and carrier
   replica and count the symbols whose sign is not the stream's bit. */
int gbt_stim_check(int stream, int sf, int symbols)
{
    const double pi = 3.14159265358979323846;
    const gbm_tc_stream_t *bits = gbt_stream_at(stream);
    gb_stim_cfg_t cfg;
    gb_stim_t *st;
    uint8_t chips[1023];
    double sum = 0.0;
    int errors = 0, current = 0;
    int64_t n;

    gb_stim_default(&cfg);
    cfg.sf = sf;
    cfg.rf_hz = 1e30;
    gb_code_gen(cfg.g1_taps, cfg.g2_taps, cfg.g1_init, cfg.g2_init, chips);
    st = gb_stim_create(&cfg);
    gb_stim_set_bits(st, stream_bit, (void *)bits);

    for (n = 0;; n++) {
        double chip_pos = (double)n * GB_CHIP_HZ / GB_FS_HZ;
        int symbol = (int)floor(chip_pos / sf);
        int chip = (int)((int64_t)floor(chip_pos) % 1023);
        double carrier = cos(2.0 * pi * (double)((875 * (n % 512)) % 512) / 512.0);
        int x = gb_stim_sample(st);
        if (symbol != current) {
            if ((sum < 0.0) != (gbm_tc_bit_at(bits, current) != 0))
                errors++;
            sum = 0.0;
            current = symbol;
            if (current >= symbols)
                break;
        }
        sum += x * (chips[chip] ? -1.0 : 1.0) * carrier;
    }
    gb_stim_free(st);
    return errors;
}
