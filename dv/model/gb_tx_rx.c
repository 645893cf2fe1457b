/* Testbench receiver of the return link */
#include <stdlib.h>
#include <string.h>
#include "gb_tx_model.h"

#define ASM_WORD 0x1ACFFC1Du
#define EXPECT_MAX 64

enum { RX_SEARCH, RX_FRAME, RX_NEXT_ASM };

typedef struct {
    uint8_t data[1024];
    int len;
    int number;
} rx_expect_t;

typedef struct {
    /* decoder */
    unsigned prev6;
    int have_g1;
    int g1;
    long long symbol_errors;

    /* frame parser */
    int state;
    uint32_t shift;
    int bits_since;
    uint8_t frame[1024];
    int bytes;
    int bit_in_byte;
    int len;
    int is_idle;
    int idle_len;

    /* frames software wrote, oldest first */
    rx_expect_t expect[EXPECT_MAX];
    int expect_head, expect_count;
    uint8_t building[1024];
    int building_len;
    int next_number;

    /* results */
    long long data_ok, idle_ok, frame_errors, asm_missing, unexpected;
    long long bits;
} gb_tx_rx_t;

static int parity7(unsigned x)
{
    x &= 0x7F;
    x ^= x >> 4;
    x ^= x >> 2;
    x ^= x >> 1;
    return (int)(x & 1u);
}

static void rx_restart_parser(gb_tx_rx_t *rx)
{
    rx->state = RX_SEARCH;
    rx->shift = 0;
    rx->bits_since = 0;
    rx->bytes = 0;
    rx->bit_in_byte = 0;
    rx->have_g1 = 0;
}

static void rx_frame_done(gb_tx_rx_t *rx)
{
    if (rx->is_idle) {
        uint8_t idle[1024];
        gb_tx_ref_idle_frame(rx->len, idle);
        if (memcmp(idle, rx->frame, (size_t)rx->len) == 0)
            rx->idle_ok++;
        else
            rx->frame_errors++;
    } else if (rx->expect_count == 0) {
        rx->unexpected++;
    } else {
        rx_expect_t *x = &rx->expect[rx->expect_head];
        if (x->len == rx->len && memcmp(x->data, rx->frame, (size_t)rx->len) == 0) {
            rx->data_ok++;
        } else {
            rx->frame_errors++;
        }
        rx->expect_head = (rx->expect_head + 1) % EXPECT_MAX;
        rx->expect_count--;
    }
    rx->state = RX_NEXT_ASM;
    rx->bits_since = 0;
    rx->shift = 0;
}

static void rx_bit(gb_tx_rx_t *rx, int bit)
{
    rx->bits++;
    if (rx->state != RX_FRAME) {
        rx->shift = (rx->shift << 1) | (uint32_t)bit;
        rx->bits_since++;
        if (rx->bits_since >= 32 && rx->shift == ASM_WORD) {
            rx->state = RX_FRAME;
            rx->bytes = 0;
            rx->bit_in_byte = 0;
            rx->len = 0;
            return;
        }
        if (rx->state == RX_NEXT_ASM && rx->bits_since >= 32) {
            rx->asm_missing++;
            rx->state = RX_SEARCH;
        }
        return;
    }

    if (rx->bit_in_byte == 0)
        rx->frame[rx->bytes] = 0;
    rx->frame[rx->bytes] |= (uint8_t)(bit << (7 - rx->bit_in_byte));
    if (++rx->bit_in_byte < 8)
        return;
    rx->bit_in_byte = 0;
    rx->bytes++;

    /* the header tells an idle frame from data */
    if (rx->bytes == 6) {
        rx->is_idle = rx->frame[0] == 0x40 && (rx->frame[1] & 0x3F) == 0x3F;
        if (rx->is_idle)
            rx->len = rx->idle_len;
        else
            rx->len = rx->expect_count ? rx->expect[rx->expect_head].len : 1024;
    }
    if (rx->bytes >= 6 && rx->bytes >= rx->len)
        rx_frame_done(rx);
}

#ifdef __cplusplus
extern "C" {
#endif
int gb_tx_rx_new(void);
void gb_tx_rx_reset(int rx, int clear_expected);
void gb_tx_rx_gap(int rx);
void gb_tx_rx_idle_len(int rx, int len);
void gb_tx_rx_push_byte(int rx, int value);
int gb_tx_rx_push_end(int rx);
void gb_tx_rx_symbol(int rx, int bit);
int gb_tx_rx_count(int rx, int what);
#ifdef __cplusplus
}
#endif

#define RECEIVERS 4
static gb_tx_rx_t *receivers[RECEIVERS];
static int receivers_used;

static gb_tx_rx_t *rx_slot(int rx)
{
    return (rx >= 0 && rx < receivers_used) ? receivers[rx] : receivers[0];
}

int gb_tx_rx_new(void)
{
    gb_tx_rx_t *rx;
    if (receivers_used >= RECEIVERS)
        return -1;
    rx = (gb_tx_rx_t *)calloc(1, sizeof(gb_tx_rx_t));
    rx->idle_len = 1024;
    rx_restart_parser(rx);
    receivers[receivers_used] = rx;
    return receivers_used++;
}

/* after a reset of the modulator: encoder state zero, frames in its FIFO gone */
void gb_tx_rx_reset(int id, int clear_expected)
{
    gb_tx_rx_t *rx = rx_slot(id);
    rx->prev6 = 0;
    rx_restart_parser(rx);
    if (clear_expected) {
        rx->expect_head = 0;
        rx->expect_count = 0;
    }
}

/* the transmitter stopped: the next symbol is the G1 symbol of a new frame */
void gb_tx_rx_gap(int id)
{
    gb_tx_rx_t *rx = rx_slot(id);
    if (rx->state == RX_FRAME)
        rx->frame_errors++;
    rx_restart_parser(rx);
}

void gb_tx_rx_idle_len(int id, int len)
{
    rx_slot(id)->idle_len = len < 8 ? 8 : (len > 1024 ? 1024 : len);
}

void gb_tx_rx_push_byte(int id, int value)
{
    gb_tx_rx_t *rx = rx_slot(id);
    if (rx->building_len < 1024)
        rx->building[rx->building_len++] = (uint8_t)value;
}

int gb_tx_rx_push_end(int id)
{
    gb_tx_rx_t *rx = rx_slot(id);
    rx_expect_t *x;
    int number = rx->next_number++;
    if (rx->expect_count < EXPECT_MAX) {
        x = &rx->expect[(rx->expect_head + rx->expect_count) % EXPECT_MAX];
        memcpy(x->data, rx->building, (size_t)rx->building_len);
        x->len = rx->building_len;
        x->number = number;
        rx->expect_count++;
    }
    rx->building_len = 0;
    return number;
}

/* one hard channel symbol; pairs are inverted through the encoder */
void gb_tx_rx_symbol(int id, int bit)
{
    gb_tx_rx_t *rx = rx_slot(id);
    if (!rx->have_g1) {
        rx->g1 = bit & 1;
        rx->have_g1 = 1;
        return;
    }
    rx->have_g1 = 0;
    {
        int b = rx->g1 ^ parity7(rx->prev6 & 0x39);
        unsigned u = ((unsigned)b << 6) | rx->prev6;
        if ((bit & 1) != (parity7(u & 0x5B) ^ 1))
            rx->symbol_errors++;
        rx->prev6 = u >> 1;
        rx_bit(rx, b);
    }
}

int gb_tx_rx_count(int id, int what)
{
    gb_tx_rx_t *rx = rx_slot(id);
    switch (what) {
    case 0: return (int)rx->data_ok;
    case 1: return (int)rx->idle_ok;
    case 2: return (int)rx->frame_errors;
    case 3: return (int)rx->asm_missing;
    case 4: return (int)rx->unexpected;
    case 5: return (int)rx->symbol_errors;
    case 6: return rx->expect_count;
    case 8: return (int)rx->bits;
    case 9: return rx->state;
    case 10: return rx->bytes;
    default: return -1;
    }
}
