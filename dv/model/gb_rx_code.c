/* Gold code generator */
#include "gb_model_rx.h"

static int parity10(int x)
{
    x &= 0x3FF;
    x ^= x >> 8;
    x ^= x >> 4;
    x ^= x >> 2;
    x ^= x >> 1;
    return x & 1;
}

/* Bit i-1 of a state or taps word is stage i. Each chip shifts stage i into
   stage i+1 and the feedback into stage 1. */
void gb_code_gen(int g1_taps, int g2_taps, int g1_init, int g2_init, uint8_t chips[1023])
{
    int g1 = g1_init & 0x3FF;
    int g2 = g2_init & 0x3FF;
    int k, f1, f2;
    for (k = 0; k < 1023; k++) {
        chips[k] = (uint8_t)(((g1 >> 9) ^ (g2 >> 9)) & 1);
        f1 = parity10(g1 & g1_taps);
        f2 = parity10(g2 & g2_taps);
        g1 = ((g1 << 1) | f1) & 0x3FF;
        g2 = ((g2 << 1) | f2) & 0x3FF;
    }
}
