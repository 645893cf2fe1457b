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
  KIND_DMA_STATUS = 10,
  KIND_SEU_PARITY = 11,
  KIND_ILLEGAL = 12,
  KIND_ILLEGAL_CNT = 13,
  KIND_BUF_CNT = 14,
  KIND_W1P = 15,
  KIND_HW = 16,
  KIND_TX_CTRL = 17,
  KIND_TX_SHADOW = 18,
  KIND_FIFO = 19,
  KIND_TX_CNT = 20,
  KIND_TX_STATUS = 21,
  KIND_CH_ENABLE = 22,
  KIND_COH = 23
};

/* sources of the words read from hardware inputs (KIND_HW) */
enum {
  HW_MEAS_DROP_CNT = 0,
  HW_MEAS_SEQ = 1,
  HW_MEAS_SNAP = 2,
  HW_TX_CODE_PHASE = 18,
  HW_TX_EPOCH = 19,
  HW_WEAK_STAT = 20,
  HW_MEAS_SNAP16 = 28,
  HW_TX_CARR_PHASE = 31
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
  OUT_LIMITS = 13,
  OUT_MEAS_CTRL = 7,
  OUT_MEAS_PERIOD = 8,
  OUT_TX_CODE_TAPS = 20,
  OUT_TX_CODE_INIT = 21,
  OUT_TX_AMP = 22
};

/* one parity-checked word: its address, whether it is the active copy, and
   its group and number as the interface document lists them */
typedef struct {
  unsigned addr;
  int active;
  int group;
  int word;
} par_entry_t;

#define PAR_MAX 128
static par_entry_t par_table[PAR_MAX];
static int par_size;

static void par_add(unsigned addr, int active, int group, int word) {
  par_entry_t *entry = &par_table[par_size++];
  entry->addr = addr;
  entry->active = active;
  entry->group = group;
  entry->word = word;
}

typedef struct {
  unsigned addr;
  int kind;
  unsigned reset;
  unsigned mask;
  int unit;
  int index;
} regs_entry_t;

#define TABLE_MAX 256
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
  static const unsigned count_ofs[13] = {
    GB_TTC_CH_CNT_FRAMES, GB_TTC_CH_CNT_CRC_FAIL, GB_TTC_CH_CNT_HDR_FAIL,
    GB_TTC_CH_CNT_DROP_SLOT, GB_TTC_CH_CNT_DROP_LOCK, GB_TTC_CH_CNT_DROP_FAIL,
    GB_TTC_CH_CNT_RESYNC, GB_TTC_CH_CNT_TC_CLTU, GB_TTC_CH_CNT_TC_CB_OK,
    GB_TTC_CH_CNT_TC_CB_CORR, GB_TTC_CH_CNT_TC_CB_REJ, GB_TTC_CH_CNT_TC_ABANDON,
    GB_TTC_CH_CNT_TC_EMPTY};
  static const unsigned weak_ofs[3] = {GB_TTC_CH_WEAK0, GB_TTC_CH_WEAK1, GB_TTC_CH_WEAK2};
  static const unsigned weak_rst[3] = {
    GB_TTC_CH_WEAK0_RST, GB_TTC_CH_WEAK1_RST, GB_TTC_CH_WEAK2_RST};
  static const unsigned weak_mask[3] = {
    GB_TTC_CH_WEAK0_MASK, GB_TTC_CH_WEAK1_MASK, GB_TTC_CH_WEAK2_MASK};
  static const unsigned stat_ofs[4] = {
    GB_TTC_CH_WEAK_RESULT, GB_TTC_CH_WEAK_PEAK, GB_TTC_CH_WEAK_MEAN, GB_TTC_CH_WEAK_SPREAD};
  static const unsigned coh_ofs[4] = {
    GB_TTC_TX_COH_CTRL, GB_TTC_TX_COH_RATIO, GB_TTC_TX_COH_CWORD, GB_TTC_TX_COH_CNUM};
  static const unsigned coh_rst[4] = {
    GB_TTC_TX_COH_CTRL_RST, GB_TTC_TX_COH_RATIO_RST, GB_TTC_TX_COH_CWORD_RST, GB_TTC_TX_COH_CNUM_RST};
  static const unsigned coh_mask[4] = {
    GB_TTC_TX_COH_CTRL_MASK, GB_TTC_TX_COH_RATIO_MASK, GB_TTC_TX_COH_CWORD_MASK, GB_TTC_TX_COH_CNUM_MASK};
  static const int coh_par[4] = {
    GB_TTC_PAR_TX_COH_CTRL, GB_TTC_PAR_TX_COH_RATIO, GB_TTC_PAR_TX_COH_CWORD, GB_TTC_PAR_TX_COH_CNUM};
  static const int coh_par_active[4] = {
    GB_TTC_PAR_TX_COH_CTRL_ACTIVE, GB_TTC_PAR_TX_COH_RATIO_ACTIVE, GB_TTC_PAR_TX_COH_CWORD_ACTIVE,
    GB_TTC_PAR_TX_COH_CNUM_ACTIVE};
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
  add(GB_TTC_CH_ENABLE, KIND_CH_ENABLE, 0, (1u << nch) - 1u, -1, 0);
  add(GB_TTC_VERSION, KIND_CONST, GB_TTC_VERSION_VALUE, 0, -1, 0);
  add(GB_TTC_DMA_CTRL, KIND_RW, 0, GB_TTC_DMA_CTRL_MASK, -1, OUT_DMA_CTRL);
  add(GB_TTC_DMA_STATUS, KIND_DMA_STATUS, 0, 0, -1, 0);
  add(GB_TTC_SEU_PARITY, KIND_SEU_PARITY, 0, 0, -1, 0);
  add(GB_TTC_SEU_ILLEGAL, KIND_ILLEGAL, 0, (1u << GB_TTC_SEU_UNIT_W) - 1u, -1, 0);
  add(GB_TTC_SEU_ILLEGAL_CNT, KIND_ILLEGAL_CNT, 0, 0, -1, 0);
  add(GB_TTC_SEU_BUF_ERR_CNT, KIND_BUF_CNT, 0, 0, -1, 0);
  add(GB_TTC_MEAS_CTRL, KIND_RW, GB_TTC_MEAS_CTRL_RST, GB_TTC_MEAS_CTRL_MASK, -1, OUT_MEAS_CTRL);
  add(GB_TTC_MEAS_PERIOD, KIND_RW, GB_TTC_MEAS_PERIOD_RST, GB_TTC_MEAS_PERIOD_MASK, -1,
      OUT_MEAS_PERIOD);
  add(GB_TTC_MEAS_TRIG, KIND_W1P, 0, 0, -1, 0);
  add(GB_TTC_MEAS_DROP_CNT, KIND_HW, 0, 0, -1, HW_MEAS_DROP_CNT);
  add(GB_TTC_MEAS_SEQ, KIND_HW, 0, 0, -1, HW_MEAS_SEQ);
  for (k = 0; k < 16; k++)
    add(GB_TTC_MEAS_SNAP0 + 4u * (unsigned)k, KIND_HW, 0, 0, -1, HW_MEAS_SNAP + k);
  for (k = 16; k < GB_TTC_MEAS_WORDS; k++)
    add(GB_TTC_MEAS_SNAP16 + 4u * (unsigned)(k - 16), KIND_HW, 0, 0, -1, HW_MEAS_SNAP16 + k - 16);

  /* return link */
  add(GB_TTC_TX_CTRL, KIND_TX_CTRL, GB_TTC_TX_CTRL_RST, GB_TTC_TX_CTRL_MASK, -1, 0);
  add(GB_TTC_TX_STATUS, KIND_TX_STATUS, 0, 0, -1, 0);
  add(GB_TTC_TX_SF, KIND_TX_SHADOW, GB_TTC_TX_SF_RST, GB_TTC_TX_SF_MASK, -1, 0);
  add(GB_TTC_TX_FRAME, KIND_TX_SHADOW, GB_TTC_TX_FRAME_RST, GB_TTC_TX_FRAME_MASK, -1, 1);
  add(GB_TTC_TX_CODE_TAPS, KIND_RW, GB_TTC_TX_CODE_TAPS_RST, GB_TTC_TX_CODE_TAPS_MASK, -1,
      OUT_TX_CODE_TAPS);
  add(GB_TTC_TX_CODE_INIT, KIND_RW, GB_TTC_TX_CODE_INIT_RST, GB_TTC_TX_CODE_INIT_MASK, -1,
      OUT_TX_CODE_INIT);
  add(GB_TTC_TX_AMP, KIND_RW, GB_TTC_TX_AMP_RST, GB_TTC_TX_AMP_MASK, -1, OUT_TX_AMP);
  add(GB_TTC_TX_FIFO_DATA, KIND_FIFO, 0, 0, -1, 0);
  add(GB_TTC_TX_CNT_FRAMES, KIND_TX_CNT, 0, 0, -1, 0);
  add(GB_TTC_TX_CNT_IDLE, KIND_TX_CNT, 0, 0, -1, 1);
  add(GB_TTC_TX_CNT_REFUSED, KIND_TX_CNT, 0, 0, -1, 2);
  add(GB_TTC_TX_CODE_PHASE, KIND_HW, 0, 0, -1, HW_TX_CODE_PHASE);
  add(GB_TTC_TX_EPOCH, KIND_HW, 0, 0, -1, HW_TX_EPOCH);
  for (k = 0; k < 4; k++)
    add(coh_ofs[k], KIND_COH, coh_rst[k], coh_mask[k], -1, k);
  add(GB_TTC_TX_CARR_PHASE, KIND_HW, 0, 0, -1, HW_TX_CARR_PHASE);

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
    for (k = 0; k < 13; k++)
      add(GB_TTC_CH(ch, count_ofs[k]), KIND_COUNTER, 0, 0, ch, k);
    if (weak_en) {
      for (k = 0; k < 3; k++)
        add(GB_TTC_CH(ch, weak_ofs[k]), KIND_SHADOW, weak_rst[k], weak_mask[k], ch, 11 + k);
      for (k = 0; k < 4; k++)
        add(GB_TTC_CH(ch, stat_ofs[k]), KIND_HW, 0, 0, ch, HW_WEAK_STAT + 4 * ch + k);
    }
  }

  /* parity words, numbered as in the interface document */
  par_size = 0;
  par_add(GB_TTC_IF_FCW, 0, GB_TTC_PAR_GROUP_GLOBAL, GB_TTC_PAR_IF_FCW);
  par_add(GB_TTC_CODE_FCW, 0, GB_TTC_PAR_GROUP_GLOBAL, GB_TTC_PAR_CODE_FCW);
  par_add(GB_TTC_IRQ_ENABLE, 0, GB_TTC_PAR_GROUP_GLOBAL, GB_TTC_PAR_IRQ_ENABLE);
  par_add(GB_TTC_DMA_CTRL, 0, GB_TTC_PAR_GROUP_GLOBAL, GB_TTC_PAR_DMA_CTRL);
  par_add(GB_TTC_MEAS_CTRL, 0, GB_TTC_PAR_GROUP_GLOBAL, GB_TTC_PAR_MEAS_CTRL);
  par_add(GB_TTC_MEAS_PERIOD, 0, GB_TTC_PAR_GROUP_GLOBAL, GB_TTC_PAR_MEAS_PERIOD);
  for (ring = 0; ring < (int)GB_TTC_RING_COUNT; ring++) {
    if (ring == (int)GB_TTC_RING_CH1 && nch < 2) continue;
    par_add(GB_TTC_RING_BASE(ring), 0, GB_TTC_PAR_GROUP_RINGS, GB_TTC_PAR_RING_BASE(ring));
    par_add(GB_TTC_RING_SIZE(ring), 0, GB_TTC_PAR_GROUP_RINGS, GB_TTC_PAR_RING_SIZE(ring));
    par_add(GB_TTC_RING_RPTR(ring), 0, GB_TTC_PAR_GROUP_RINGS, GB_TTC_PAR_RING_RPTR(ring));
  }
  for (ch = 0; ch < nch; ch++) {
    int group = ch == 0 ? GB_TTC_PAR_GROUP_CH0 : GB_TTC_PAR_GROUP_CH1;
    par_add(GB_TTC_CH(ch, GB_TTC_CH_CTRL), 0, group, GB_TTC_PAR_CH_CTRL);
    for (k = 0; k < 11; k++) {
      par_add(GB_TTC_CH(ch, shadow_ofs[k]), 0, group, GB_TTC_PAR_CH_SHADOW(k));
      par_add(GB_TTC_CH(ch, shadow_ofs[k]), 1, group, GB_TTC_PAR_CH_ACTIVE(k));
    }
    for (k = 0; k < 5; k++)
      par_add(GB_TTC_CH(ch, direct_ofs[k]), 0, group, GB_TTC_PAR_CH_DIRECT(k));
    if (weak_en) {
      for (k = 0; k < 3; k++) {
        par_add(GB_TTC_CH(ch, weak_ofs[k]), 0, group, GB_TTC_PAR_CH_WEAK_SHADOW(k));
        par_add(GB_TTC_CH(ch, weak_ofs[k]), 1, group, GB_TTC_PAR_CH_WEAK_ACTIVE(k));
      }
    }
  }
  par_add(GB_TTC_TX_CTRL, 0, GB_TTC_PAR_GROUP_TX, GB_TTC_PAR_TX_CTRL);
  par_add(GB_TTC_TX_SF, 0, GB_TTC_PAR_GROUP_TX, GB_TTC_PAR_TX_SF);
  par_add(GB_TTC_TX_FRAME, 0, GB_TTC_PAR_GROUP_TX, GB_TTC_PAR_TX_FRAME);
  par_add(GB_TTC_TX_SF, 1, GB_TTC_PAR_GROUP_TX, GB_TTC_PAR_TX_SF_ACTIVE);
  par_add(GB_TTC_TX_FRAME, 1, GB_TTC_PAR_GROUP_TX, GB_TTC_PAR_TX_FRAME_ACTIVE);
  par_add(GB_TTC_TX_CODE_TAPS, 0, GB_TTC_PAR_GROUP_TX, GB_TTC_PAR_TX_CODE_TAPS);
  par_add(GB_TTC_TX_CODE_INIT, 0, GB_TTC_PAR_GROUP_TX, GB_TTC_PAR_TX_CODE_INIT);
  for (k = 0; k < 4; k++)
    par_add(coh_ofs[k], 0, GB_TTC_PAR_GROUP_TX, coh_par[k]);
  for (k = 0; k < 4; k++)
    par_add(coh_ofs[k], 1, GB_TTC_PAR_GROUP_TX, coh_par_active[k]);
  /* the register test upsets the last word as a plain one */
  par_add(GB_TTC_TX_AMP, 0, GB_TTC_PAR_GROUP_TX, GB_TTC_PAR_TX_AMP);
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

int regs_par_count(void) { return par_size; }

void regs_par_entry(int i, int *addr, int *active, int *group, int *word) {
  *addr = (int)par_table[i].addr;
  *active = par_table[i].active;
  *group = par_table[i].group;
  *word = par_table[i].word;
}

int regs_tx_commit_bit(void) { return (int)(1u << GB_TTC_TX_CTRL_COMMIT); }
int regs_tx_enable_bit(void) { return (int)(1u << GB_TTC_TX_CTRL_ENABLE); }
int regs_tx_pending_bit(void) { return (int)(1u << GB_TTC_TX_STATUS_COMMIT_PENDING); }
int regs_tx_status(void) { return (int)GB_TTC_TX_STATUS; }
int regs_coh_pending_bit(void) { return (int)(1u << GB_TTC_TX_STATUS_COH_PENDING); }
int regs_coh_follow_lsb(void) { return GB_TTC_TX_STATUS_COH_FOLLOW; }
int regs_coh_ctrl(void) { return (int)GB_TTC_TX_COH_CTRL; }
int regs_tx_carr_phase(void) { return (int)GB_TTC_TX_CARR_PHASE; }
int regs_meas_snap16(void) { return (int)GB_TTC_MEAS_SNAP16; }
int regs_unit_carrier(void) { return GB_TTC_SEU_UNIT_CARRIER; }
int regs_unit_tc(void) { return GB_TTC_SEU_UNIT_TC; }
int regs_tx_ctrl(void) { return (int)GB_TTC_TX_CTRL; }
int regs_tx_fifo(void) { return (int)GB_TTC_TX_FIFO_DATA; }
int regs_tx_cnt_refused(void) { return (int)GB_TTC_TX_CNT_REFUSED; }
int regs_seu_parity(void) { return (int)GB_TTC_SEU_PARITY; }
int regs_seu_illegal(void) { return (int)GB_TTC_SEU_ILLEGAL; }
int regs_meas_trig(void) { return (int)GB_TTC_MEAS_TRIG; }
int regs_irq_parity(void) { return GB_TTC_IRQ_PARITY; }
int regs_seu_word_lsb(void) { return GB_TTC_SEU_PARITY_WORD_LSB; }
int regs_seu_group_lsb(void) { return GB_TTC_SEU_PARITY_FIRST_GROUP_LSB; }
int regs_seu_valid_bit(void) { return GB_TTC_SEU_PARITY_FIRST_VALID; }
int regs_dma_range_lsb(void) { return GB_TTC_DMA_STATUS_RANGE_LSB; }
int regs_dma_parity_lsb(void) { return GB_TTC_DMA_STATUS_PARITY_LSB; }
int regs_group_rings(void) { return GB_TTC_PAR_GROUP_RINGS; }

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
int regs_ch_enable(void) { return (int)GB_TTC_CH_ENABLE; }
int regs_version(void) { return (int)GB_TTC_VERSION; }
int regs_enable_mask(void) { return (int)GB_TTC_CH_CTRL_ENABLE; }
int regs_group_ch0(void) { return GB_TTC_PAR_GROUP_CH0; }
int regs_group_ch1(void) { return GB_TTC_PAR_GROUP_CH1; }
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
