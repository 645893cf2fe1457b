/* Register table for the register test, built from the software header */
#include "../../../sw/gb_ttc_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
  KIND_NONE = 0,
  KIND_RW = 1,
  KIND_SHADOW = 2,
  KIND_CTRL = 3,
  KIND_CONST = 4,
  KIND_W1C = 5,
  KIND_CH_RO = 6,
  KIND_COUNTER = 7,
  KIND_RING_WPTR = 8,
  KIND_RING_DROP = 9,
  KIND_DMA_STATUS = 10
};

/* indices of the plain read-write registers, as the testbench names outputs */
enum {
  OUT_IF_FCW = 0,
  OUT_CODE_FCW = 1,
  OUT_IRQ_ENABLE = 2,
  OUT_DMA_CTRL = 3,
  OUT_RING_BASE = 4,
  OUT_RING_SIZE = 5,
  OUT_RING_RPTR = 6,
  OUT_CODE_TAPS = 10,
  OUT_CODE_INIT = 11,
  OUT_AGC = 12,
  OUT_LIMITS = 13
};

typedef struct {
  unsigned addr;
  int kind;
  unsigned reset;
  unsigned mask;
  int unit;
  int index;
} regs_entry_t;

#define TABLE_MAX 128
static regs_entry_t table[TABLE_MAX];
static int table_size;

static void add(unsigned addr, int kind, unsigned reset, unsigned mask, int unit, int index) {
  regs_entry_t *entry = &table[table_size++];
  entry->addr = addr;
  entry->kind = kind;
  entry->reset = reset;
  entry->mask = mask;
  entry->unit = unit;
  entry->index = index;
}

int regs_table_build(int nch, int weak_en) {
  static const unsigned shadow_ofs[11] = {
    GB_TTC_CH_SF, GB_TTC_CH_SRCH, GB_TTC_CH_THETA, GB_TTC_CH_SRCH_CODE, GB_TTC_CH_FLL,
    GB_TTC_CH_LOOP0, GB_TTC_CH_LOOP1, GB_TTC_CH_LOOP2, GB_TTC_CH_TRK, GB_TTC_CH_FRAME,
    GB_TTC_CH_AOS};
  static const unsigned shadow_rst[11] = {
    GB_TTC_CH_SF_RST, GB_TTC_CH_SRCH_RST, GB_TTC_CH_THETA_RST, GB_TTC_CH_SRCH_CODE_RST,
    GB_TTC_CH_FLL_RST, GB_TTC_CH_LOOP0_RST, GB_TTC_CH_LOOP1_RST, GB_TTC_CH_LOOP2_RST,
    GB_TTC_CH_TRK_RST, GB_TTC_CH_FRAME_RST, GB_TTC_CH_AOS_RST};
  static const unsigned shadow_mask[11] = {
    GB_TTC_CH_SF_MASK, GB_TTC_CH_SRCH_MASK, GB_TTC_CH_THETA_MASK, GB_TTC_CH_SRCH_CODE_MASK,
    GB_TTC_CH_FLL_MASK, GB_TTC_CH_LOOP0_MASK, GB_TTC_CH_LOOP1_MASK, GB_TTC_CH_LOOP2_MASK,
    GB_TTC_CH_TRK_MASK, GB_TTC_CH_FRAME_MASK, GB_TTC_CH_AOS_MASK};
  static const unsigned direct_ofs[5] = {
    GB_TTC_CH_CODE_TAPS, GB_TTC_CH_CODE_INIT, GB_TTC_CH_AGC, GB_TTC_CH_LIMITS,
    GB_TTC_CH_DOP_CENTRE};
  static const unsigned direct_rst[5] = {
    GB_TTC_CH_CODE_TAPS_RST, GB_TTC_CH_CODE_INIT_RST, GB_TTC_CH_AGC_RST, GB_TTC_CH_LIMITS_RST,
    GB_TTC_CH_DOP_CENTRE_RST};
  static const unsigned direct_mask[5] = {
    GB_TTC_CH_CODE_TAPS_MASK, GB_TTC_CH_CODE_INIT_MASK, GB_TTC_CH_AGC_MASK,
    GB_TTC_CH_LIMITS_MASK, GB_TTC_CH_DOP_CENTRE_MASK};
  static const unsigned ro_ofs[6] = {
    GB_TTC_CH_STATUS, GB_TTC_CH_DOPPLER, GB_TTC_CH_CODE_RATE, GB_TTC_CH_CODE_PHASE,
    GB_TTC_CH_SRCH_RESULT, GB_TTC_CH_AGC_GAIN};
  static const unsigned count_ofs[6] = {
    GB_TTC_CH_CNT_FRAMES, GB_TTC_CH_CNT_CRC_FAIL, GB_TTC_CH_CNT_HDR_FAIL,
    GB_TTC_CH_CNT_DROP_SLOT, GB_TTC_CH_CNT_DROP_LOCK, GB_TTC_CH_CNT_DROP_FAIL};
  unsigned build = (nch == 2 && weak_en) ? GB_TTC_BUILD_LARGE : GB_TTC_BUILD_SMALL;
  int ring, ch, k;

  table_size = 0;

  /* global block */
  add(GB_TTC_ID, KIND_CONST, GB_TTC_ID_VALUE, 0, -1, 0);
  add(GB_TTC_BUILD, KIND_CONST, build, 0, -1, 0);
  add(GB_TTC_IF_FCW, KIND_RW, GB_TTC_IF_FCW_RST, 0xFFFFFFFFu, -1, OUT_IF_FCW);
  add(GB_TTC_CODE_FCW, KIND_RW, GB_TTC_CODE_FCW_RST, 0xFFFFFFFFu, -1, OUT_CODE_FCW);
  add(GB_TTC_IRQ_STATUS, KIND_W1C, 0, GB_TTC_IRQ_ENABLE_MASK, -1, 0);
  add(GB_TTC_IRQ_ENABLE, KIND_RW, 0, GB_TTC_IRQ_ENABLE_MASK, -1, OUT_IRQ_ENABLE);
  add(GB_TTC_DMA_CTRL, KIND_RW, 0, GB_TTC_DMA_CTRL_MASK, -1, OUT_DMA_CTRL);
  add(GB_TTC_DMA_STATUS, KIND_DMA_STATUS, 0, 0, -1, 0);

  /* rings */
  for (ring = 0; ring < (int)GB_TTC_RING_COUNT; ring++) {
    if (ring == (int)GB_TTC_RING_CH1 && nch < 2) continue;
    add(GB_TTC_RING_BASE(ring), KIND_RW, 0, 0xFFFFFFFFu, ring, OUT_RING_BASE);
    add(GB_TTC_RING_SIZE(ring), KIND_RW, 0, 0xFFFFFFFFu, ring, OUT_RING_SIZE);
    add(GB_TTC_RING_WPTR(ring), KIND_RING_WPTR, 0, 0, ring, 0);
    add(GB_TTC_RING_RPTR(ring), KIND_RW, 0, 0xFFFFFFFFu, ring, OUT_RING_RPTR);
    add(GB_TTC_RING_DROP(ring), KIND_RING_DROP, 0, 0, ring, 0);
  }

  /* channel blocks */
  for (ch = 0; ch < nch; ch++) {
    add(GB_TTC_CH(ch, GB_TTC_CH_CTRL), KIND_CTRL, GB_TTC_CH_CTRL_RST, GB_TTC_CH_CTRL_MASK, ch, 0);
    for (k = 0; k < 11; k++)
      add(GB_TTC_CH(ch, shadow_ofs[k]), KIND_SHADOW, shadow_rst[k], shadow_mask[k], ch, k);
    for (k = 0; k < 5; k++)
      add(GB_TTC_CH(ch, direct_ofs[k]), KIND_RW, direct_rst[k], direct_mask[k], ch,
          OUT_CODE_TAPS + k);
    for (k = 0; k < 6; k++)
      add(GB_TTC_CH(ch, ro_ofs[k]), KIND_CH_RO, 0, 0, ch, k);
    for (k = 0; k < 6; k++)
      add(GB_TTC_CH(ch, count_ofs[k]), KIND_COUNTER, 0, 0, ch, k);
  }
  return table_size;
}

void regs_table_entry(int i, int *addr, int *kind, int *reset, int *mask, int *unit, int *index) {
  *addr = (int)table[i].addr;
  *kind = table[i].kind;
  *reset = (int)table[i].reset;
  *mask = (int)table[i].mask;
  *unit = table[i].unit;
  *index = table[i].index;
}

int regs_commit_bit(void) { return (int)GB_TTC_CH_CTRL_COMMIT; }
int regs_pending_bit(void) { return (int)GB_TTC_CH_STATUS_COMMIT_PENDING; }
int regs_ch_addr(int ch, int ofs) { return (int)GB_TTC_CH(ch, (unsigned)ofs); }
int regs_ofs_ctrl(void) { return (int)GB_TTC_CH_CTRL; }
int regs_ofs_status(void) { return (int)GB_TTC_CH_STATUS; }
int regs_ofs_sf(void) { return (int)GB_TTC_CH_SF; }
int regs_ofs_srch(void) { return (int)GB_TTC_CH_SRCH; }
int regs_ofs_agc(void) { return (int)GB_TTC_CH_AGC; }
int regs_ofs_cnt_frames(void) { return (int)GB_TTC_CH_CNT_FRAMES; }
int regs_irq_status(void) { return (int)GB_TTC_IRQ_STATUS; }
int regs_irq_enable(void) { return (int)GB_TTC_IRQ_ENABLE; }
int regs_srst_bit(void) { return (int)GB_TTC_CH_CTRL_SRST; }
int regs_seq_track(void) { return (int)GB_TTC_SEQ_TRACK; }
int regs_seq_idle(void) { return (int)GB_TTC_SEQ_IDLE; }

int regs_ring_reg(int ring, int which) {
  switch (which) {
    case 0: return (int)GB_TTC_RING_BASE((unsigned)ring);
    case 1: return (int)GB_TTC_RING_SIZE((unsigned)ring);
    case 2: return (int)GB_TTC_RING_WPTR((unsigned)ring);
    default: return (int)GB_TTC_RING_RPTR((unsigned)ring);
  }
}

#ifdef __cplusplus
}
#endif
