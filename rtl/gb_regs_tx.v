// Return-link registers. TX_SF and TX_FRAME are shadowed and a commit moves
// them to the active copy at the next frame boundary while the link is
// enabled, at once otherwise. The same commit moves the four carrier words at
// the carrier's apply pulse, and the carrier words refuse writes until then.
// A TX FIFO word is passed on only if the FIFO takes it in the access cycle,
// and a refused word is counted.
module gb_regs_tx (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        apb_write,
    input  wire [11:0] word_addr,
    input  wire [31:0] pwdata,
    input  wire [31:0] byte_mask,
    input  wire        write_parity,
    input  wire        fifo_access,
    input  wire        tx_wr_ready,
    input  wire        tx_frame_boundary,
    input  wire [31:0] tx_status,
    input  wire        tx_evt_frame,
    input  wire        tx_evt_idle,
    input  wire [ 9:0] tx_code_chip,
    input  wire [31:0] tx_code_frac,
    input  wire [31:0] tx_code_epoch,
    input  wire        tx_slaved,
    input  wire        car_apply,
    input  wire [31:0] car_phase,
    input  wire        car_follow,
    input  wire        car_hold,
    input  wire        car_n_zero,
    output wire [ 4:0] reg_tx_ctrl,
    output wire [14:0] reg_tx_sf,
    output wire [10:0] reg_tx_frame_len,
    output wire [31:0] reg_tx_code_taps,
    output wire [31:0] reg_tx_code_init,
    output wire [10:0] reg_tx_amp,
    output wire        reg_tx_wr_valid,
    output wire [31:0] reg_tx_wr_data,
    output wire        reg_coh_en,
    output wire        reg_coh_sign,
    output wire        reg_coh_ch,
    output wire [11:0] reg_coh_m,
    output wire [11:0] reg_coh_n,
    output wire [11:0] reg_coh_cnum,
    output wire [31:0] reg_coh_cword,
    output wire        reg_coh_en_shadow,
    output wire        reg_coh_sign_shadow,
    output wire        reg_coh_ch_shadow,
    output wire [11:0] reg_coh_m_shadow,
    output wire [11:0] reg_coh_n_shadow,
    output wire [11:0] reg_coh_cnum_shadow,
    output wire        reg_coh_pending,
    output wire        coh_word,
    output wire        hit,
    output wire [31:0] rdata,
    output wire [31:0] write_mask,
    output wire [15:0] par_fail,
    output wire [15:0] par_write
);

  // shared headers, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam DATA_W = GB_APB_DATA_W;
  localparam CTRL_W = 5;
  localparam SF_W = 15;
  localparam FRAME_W = 11;
  localparam AMP_W = 11;
  localparam FRAC_HI = 31;
  localparam FRAC_LO = 24;
  localparam COH_CTRL_W = 3;
  localparam RATIO_W = TX_COH_RATIO_W;
  localparam CNUM_W = TX_COH_RATIO_W;

  // parity word numbers
  localparam PAR_CTRL = 0;
  localparam PAR_SF = 1;
  localparam PAR_FRAME = 2;
  localparam PAR_SF_ACTIVE = 3;
  localparam PAR_FRAME_ACTIVE = 4;
  localparam PAR_CODE_TAPS = 5;
  localparam PAR_CODE_INIT = 6;
  localparam PAR_AMP = 7;
  localparam PAR_COH_CTRL = 8;
  localparam PAR_COH_RATIO = 9;
  localparam PAR_COH_CWORD = 10;
  localparam PAR_COH_CNUM = 11;
  localparam PAR_COH_CTRL_ACTIVE = 12;
  localparam PAR_COH_RATIO_ACTIVE = 13;
  localparam PAR_COH_CWORD_ACTIVE = 14;
  localparam PAR_COH_CNUM_ACTIVE = 15;
  localparam PAR_N = 16;
  localparam COH_PAR_BASE = PAR_COH_CTRL;

  function [DATA_W-1:0] write_merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] new_value;
    input [DATA_W-1:0] lane_mask;
    begin
      write_merge = (old_value & ~lane_mask) | (new_value & lane_mask);
    end
  endfunction

  reg [CTRL_W-1:0] ctrl_q;
  reg [SF_W-1:0] sf_q;
  reg [FRAME_W-1:0] frame_q;
  reg [SF_W-1:0] sf_active_q;
  reg [FRAME_W-1:0] frame_active_q;
  reg [DATA_W-1:0] code_taps_q;
  reg [DATA_W-1:0] code_init_q;
  reg [AMP_W-1:0] amp_q;
  reg [PAR_N-1:0] par_q;
  reg pending_q;
  reg [DATA_W-1:0] count_frames_q;
  reg [DATA_W-1:0] count_idle_q;
  reg [DATA_W-1:0] count_refused_q;
  reg [COH_CTRL_W-1:0] coh_ctrl_q;
  reg [DATA_W-1:0] coh_ratio_q;
  reg [DATA_W-1:0] coh_cword_q;
  reg [CNUM_W-1:0] coh_cnum_q;
  reg [COH_CTRL_W-1:0] coh_ctrl_active_q;
  reg [DATA_W-1:0] coh_ratio_active_q;
  reg [DATA_W-1:0] coh_cword_active_q;
  reg [CNUM_W-1:0] coh_cnum_active_q;
  reg [PAR_N-PAR_COH_CTRL-1:0] coh_par_q;
  reg coh_pending_q;

  wire wr_ctrl = apb_write && (word_addr == REG_TX_CTRL);
  wire wr_sf = apb_write && (word_addr == REG_TX_SF);
  wire wr_frame = apb_write && (word_addr == REG_TX_FRAME);
  wire wr_code_taps = apb_write && (word_addr == REG_TX_CODE_TAPS);
  wire wr_code_init = apb_write && (word_addr == REG_TX_CODE_INIT);
  wire wr_amp = apb_write && (word_addr == REG_TX_AMP);

  // The carrier words keep the values a commit job has read until it applies
  // them, so a write while the commit is pending is refused and the parent
  // answers it with PSLVERR.
  wire coh_open = !coh_pending_q;
  wire wr_coh_ctrl = apb_write && coh_open && (word_addr == REG_TX_COH_CTRL);
  wire wr_coh_ratio = apb_write && coh_open && (word_addr == REG_TX_COH_RATIO);
  wire wr_coh_cword = apb_write && coh_open && (word_addr == REG_TX_COH_CWORD);
  wire wr_coh_cnum = apb_write && coh_open && (word_addr == REG_TX_COH_CNUM);

  wire [DATA_W-1:0] ctrl_merged = write_merge(
      {{(DATA_W - CTRL_W) {1'b0}}, ctrl_q}, pwdata, byte_mask
  );
  wire [CTRL_W-1:0] ctrl_new = ctrl_merged[CTRL_W-1:0] & REG_TX_CTRL_MASK[CTRL_W-1:0];
  wire [SF_W-1:0] sf_new = ((sf_q & ~byte_mask[SF_W-1:0]) |
      (pwdata[SF_W-1:0] & byte_mask[SF_W-1:0])) & REG_TX_SF_MASK[SF_W-1:0];
  wire [FRAME_W-1:0] frame_new = ((frame_q & ~byte_mask[FRAME_W-1:0]) |
      (pwdata[FRAME_W-1:0] & byte_mask[FRAME_W-1:0])) & REG_TX_FRAME_MASK[FRAME_W-1:0];
  wire [DATA_W-1:0] code_taps_new = write_merge(
      code_taps_q, pwdata, byte_mask
  ) & REG_TX_CODE_TAPS_MASK;
  wire [DATA_W-1:0] code_init_new = write_merge(
      code_init_q, pwdata, byte_mask
  ) & REG_TX_CODE_INIT_MASK;
  wire [AMP_W-1:0] amp_new = ((amp_q & ~byte_mask[AMP_W-1:0]) |
      (pwdata[AMP_W-1:0] & byte_mask[AMP_W-1:0])) & REG_TX_AMP_MASK[AMP_W-1:0];
  wire [COH_CTRL_W-1:0] coh_ctrl_new = ((coh_ctrl_q & ~byte_mask[COH_CTRL_W-1:0]) |
      (pwdata[COH_CTRL_W-1:0] & byte_mask[COH_CTRL_W-1:0])) &
      REG_TX_COH_CTRL_MASK[COH_CTRL_W-1:0];
  wire [DATA_W-1:0] coh_ratio_new = write_merge(
      coh_ratio_q, pwdata, byte_mask
  ) & REG_TX_COH_RATIO_MASK;
  wire [DATA_W-1:0] coh_cword_new = write_merge(
      coh_cword_q, pwdata, byte_mask
  ) & REG_TX_COH_CWORD_MASK;
  wire [CNUM_W-1:0] coh_cnum_new = ((coh_cnum_q & ~byte_mask[CNUM_W-1:0]) |
      (pwdata[CNUM_W-1:0] & byte_mask[CNUM_W-1:0])) & REG_TX_COH_CNUM_MASK[CNUM_W-1:0];
  wire commit_write = wr_ctrl && ctrl_merged[TX_CTRL_COMMIT];
  wire apply_now = pending_q && tx_frame_boundary;
  wire fifo_take = fifo_access && tx_wr_ready;
  wire fifo_refuse = fifo_access && !tx_wr_ready;

  // Every value below is zero outside its mask, so the parity of the stored
  // field equals that of the 32-bit word, which the parent computes.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= REG_TX_CTRL_RST[CTRL_W-1:0];
      sf_q <= REG_TX_SF_RST[SF_W-1:0];
      frame_q <= REG_TX_FRAME_RST[FRAME_W-1:0];
      sf_active_q <= REG_TX_SF_RST[SF_W-1:0];
      frame_active_q <= REG_TX_FRAME_RST[FRAME_W-1:0];
      code_taps_q <= REG_TX_CODE_TAPS_RST;
      code_init_q <= REG_TX_CODE_INIT_RST;
      amp_q <= REG_TX_AMP_RST[AMP_W-1:0];
      par_q[PAR_CTRL] <= ^REG_TX_CTRL_RST;
      par_q[PAR_SF] <= ^REG_TX_SF_RST;
      par_q[PAR_FRAME] <= ^REG_TX_FRAME_RST;
      par_q[PAR_SF_ACTIVE] <= ^REG_TX_SF_RST;
      par_q[PAR_FRAME_ACTIVE] <= ^REG_TX_FRAME_RST;
      par_q[PAR_CODE_TAPS] <= ^REG_TX_CODE_TAPS_RST;
      par_q[PAR_CODE_INIT] <= ^REG_TX_CODE_INIT_RST;
      par_q[PAR_AMP] <= ^REG_TX_AMP_RST;
      pending_q <= 1'b0;
    end else begin
      if (wr_ctrl) begin
        ctrl_q <= ctrl_new;
        par_q[PAR_CTRL] <= write_parity;
      end
      if (wr_sf) begin
        sf_q <= sf_new;
        par_q[PAR_SF] <= write_parity;
      end
      if (wr_frame) begin
        frame_q <= frame_new;
        par_q[PAR_FRAME] <= write_parity;
      end
      if (wr_code_taps) begin
        code_taps_q <= code_taps_new;
        par_q[PAR_CODE_TAPS] <= write_parity;
      end
      if (wr_code_init) begin
        code_init_q <= code_init_new;
        par_q[PAR_CODE_INIT] <= write_parity;
      end
      if (wr_amp) begin
        amp_q <= amp_new;
        par_q[PAR_AMP] <= write_parity;
      end

      // commit with parity
      if (commit_write) begin
        pending_q <= 1'b1;
      end else if (apply_now) begin
        pending_q <= 1'b0;
      end
      if (apply_now) begin
        sf_active_q <= sf_q;
        frame_active_q <= frame_q;
        par_q[PAR_SF_ACTIVE] <= par_q[PAR_SF];
        par_q[PAR_FRAME_ACTIVE] <= par_q[PAR_FRAME];
      end
    end
  end

  // carrier words and their commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coh_ctrl_q <= REG_TX_COH_CTRL_RST[COH_CTRL_W-1:0];
      coh_ratio_q <= REG_TX_COH_RATIO_RST;
      coh_cword_q <= REG_TX_COH_CWORD_RST;
      coh_cnum_q <= REG_TX_COH_CNUM_RST[CNUM_W-1:0];
      coh_ctrl_active_q <= REG_TX_COH_CTRL_RST[COH_CTRL_W-1:0];
      coh_ratio_active_q <= REG_TX_COH_RATIO_RST;
      coh_cword_active_q <= REG_TX_COH_CWORD_RST;
      coh_cnum_active_q <= REG_TX_COH_CNUM_RST[CNUM_W-1:0];
      coh_par_q[PAR_COH_CTRL-COH_PAR_BASE] <= ^REG_TX_COH_CTRL_RST;
      coh_par_q[PAR_COH_RATIO-COH_PAR_BASE] <= ^REG_TX_COH_RATIO_RST;
      coh_par_q[PAR_COH_CWORD-COH_PAR_BASE] <= ^REG_TX_COH_CWORD_RST;
      coh_par_q[PAR_COH_CNUM-COH_PAR_BASE] <= ^REG_TX_COH_CNUM_RST;
      coh_par_q[PAR_COH_CTRL_ACTIVE-COH_PAR_BASE] <= ^REG_TX_COH_CTRL_RST;
      coh_par_q[PAR_COH_RATIO_ACTIVE-COH_PAR_BASE] <= ^REG_TX_COH_RATIO_RST;
      coh_par_q[PAR_COH_CWORD_ACTIVE-COH_PAR_BASE] <= ^REG_TX_COH_CWORD_RST;
      coh_par_q[PAR_COH_CNUM_ACTIVE-COH_PAR_BASE] <= ^REG_TX_COH_CNUM_RST;
      coh_pending_q <= 1'b0;
    end else begin
      if (wr_coh_ctrl) begin
        coh_ctrl_q <= coh_ctrl_new;
        coh_par_q[PAR_COH_CTRL-COH_PAR_BASE] <= write_parity;
      end
      if (wr_coh_ratio) begin
        coh_ratio_q <= coh_ratio_new;
        coh_par_q[PAR_COH_RATIO-COH_PAR_BASE] <= write_parity;
      end
      if (wr_coh_cword) begin
        coh_cword_q <= coh_cword_new;
        coh_par_q[PAR_COH_CWORD-COH_PAR_BASE] <= write_parity;
      end
      if (wr_coh_cnum) begin
        coh_cnum_q <= coh_cnum_new;
        coh_par_q[PAR_COH_CNUM-COH_PAR_BASE] <= write_parity;
      end

      // A COMMIT write in the apply cycle keeps the flag, so a second commit
      // job follows, as for the channel commits.
      if (commit_write) begin
        coh_pending_q <= 1'b1;
      end else if (car_apply) begin
        coh_pending_q <= 1'b0;
      end
      if (car_apply) begin
        coh_ctrl_active_q <= coh_ctrl_q;
        coh_ratio_active_q <= coh_ratio_q;
        coh_cword_active_q <= coh_cword_q;
        coh_cnum_active_q <= coh_cnum_q;
        coh_par_q[PAR_COH_CTRL_ACTIVE-COH_PAR_BASE] <= coh_par_q[PAR_COH_CTRL-COH_PAR_BASE];
        coh_par_q[PAR_COH_RATIO_ACTIVE-COH_PAR_BASE] <= coh_par_q[PAR_COH_RATIO-COH_PAR_BASE];
        coh_par_q[PAR_COH_CWORD_ACTIVE-COH_PAR_BASE] <= coh_par_q[PAR_COH_CWORD-COH_PAR_BASE];
        coh_par_q[PAR_COH_CNUM_ACTIVE-COH_PAR_BASE] <= coh_par_q[PAR_COH_CNUM-COH_PAR_BASE];
      end
    end
  end

  // mask of the addressed word
  reg [DATA_W-1:0] mask_sel;

  always @(*) begin
    case (word_addr)
      REG_TX_CTRL: mask_sel = REG_TX_CTRL_MASK;
      REG_TX_SF: mask_sel = REG_TX_SF_MASK;
      REG_TX_FRAME: mask_sel = REG_TX_FRAME_MASK;
      REG_TX_CODE_TAPS: mask_sel = REG_TX_CODE_TAPS_MASK;
      REG_TX_CODE_INIT: mask_sel = REG_TX_CODE_INIT_MASK;
      REG_TX_AMP: mask_sel = REG_TX_AMP_MASK;
      REG_TX_COH_CTRL: mask_sel = REG_TX_COH_CTRL_MASK;
      REG_TX_COH_RATIO: mask_sel = REG_TX_COH_RATIO_MASK;
      REG_TX_COH_CWORD: mask_sel = REG_TX_COH_CWORD_MASK;
      REG_TX_COH_CNUM: mask_sel = REG_TX_COH_CNUM_MASK;
      default: mask_sel = {DATA_W{1'b1}};
    endcase
  end

  // counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_frames_q <= {DATA_W{1'b0}};
      count_idle_q <= {DATA_W{1'b0}};
      count_refused_q <= {DATA_W{1'b0}};
    end else begin
      if (tx_evt_frame) begin
        count_frames_q <= count_frames_q + 1'b1;
      end
      if (tx_evt_idle) begin
        count_idle_q <= count_idle_q + 1'b1;
      end
      if (fifo_refuse) begin
        count_refused_q <= count_refused_q + 1'b1;
      end
    end
  end

  // read
  reg tx_hit;
  reg [DATA_W-1:0] tx_rdata;

  always @(*) begin
    tx_hit   = 1'b1;
    tx_rdata = {DATA_W{1'b0}};
    case (word_addr)
      REG_TX_CTRL: tx_rdata[CTRL_W-1:0] = ctrl_q;
      REG_TX_STATUS: begin
        tx_rdata = tx_status;
        tx_rdata[TX_STATUS_COMMIT_PENDING] = tx_status[TX_STATUS_COMMIT_PENDING] | pending_q |
            coh_pending_q;
        tx_rdata[TX_STATUS_COH_FOLLOW] = tx_status[TX_STATUS_COH_FOLLOW] | car_follow;
        tx_rdata[TX_STATUS_COH_HOLD] = tx_status[TX_STATUS_COH_HOLD] | car_hold;
        tx_rdata[TX_STATUS_COH_N_ZERO] = tx_status[TX_STATUS_COH_N_ZERO] | car_n_zero;
        tx_rdata[TX_STATUS_COH_PENDING] = tx_status[TX_STATUS_COH_PENDING] | coh_pending_q;
      end
      REG_TX_SF: tx_rdata[SF_W-1:0] = sf_q;
      REG_TX_FRAME: tx_rdata[FRAME_W-1:0] = frame_q;
      REG_TX_CODE_TAPS: tx_rdata = code_taps_q;
      REG_TX_CODE_INIT: tx_rdata = code_init_q;
      REG_TX_AMP: tx_rdata[AMP_W-1:0] = amp_q;
      REG_TX_FIFO_DATA: tx_rdata = {DATA_W{1'b0}};
      REG_TX_CNT_FRAMES: tx_rdata = count_frames_q;
      REG_TX_CNT_IDLE: tx_rdata = count_idle_q;
      REG_TX_CNT_REFUSED: tx_rdata = count_refused_q;
      REG_TX_CODE_PHASE: begin
        tx_rdata[TX_PHASE_CHIP_LSB+:10] = tx_code_chip;
        tx_rdata[TX_PHASE_FRAC_LSB+:8] = tx_code_frac[FRAC_HI:FRAC_LO];
        tx_rdata[TX_PHASE_SLAVED] = tx_slaved;
      end
      REG_TX_EPOCH: tx_rdata = tx_code_epoch;
      REG_TX_COH_CTRL: tx_rdata[COH_CTRL_W-1:0] = coh_ctrl_q;
      REG_TX_COH_RATIO: tx_rdata = coh_ratio_q;
      REG_TX_COH_CWORD: tx_rdata = coh_cword_q;
      REG_TX_COH_CNUM: tx_rdata[CNUM_W-1:0] = coh_cnum_q;
      REG_TX_CARR_PHASE: tx_rdata = car_phase;
      default: tx_hit = 1'b0;
    endcase
  end

  // The fraction below 1/256 chip is not readable here.
  // verilator lint_off UNUSEDSIGNAL
  wire frac_unused = &{1'b0, tx_code_frac[FRAC_LO-1:0]};
  // verilator lint_on UNUSEDSIGNAL

  assign reg_tx_ctrl = ctrl_q;
  assign reg_tx_sf = sf_active_q;
  assign reg_tx_frame_len = frame_active_q;
  assign reg_tx_code_taps = code_taps_q;
  assign reg_tx_code_init = code_init_q;
  assign reg_tx_amp = amp_q;
  assign reg_tx_wr_valid = fifo_take;
  assign reg_tx_wr_data = pwdata;
  assign reg_coh_en = coh_ctrl_active_q[TX_COH_CTRL_EN];
  assign reg_coh_sign = coh_ctrl_active_q[TX_COH_CTRL_SIGN];
  assign reg_coh_ch = coh_ctrl_active_q[TX_COH_CTRL_CH];
  assign reg_coh_m = coh_ratio_active_q[TX_COH_RATIO_M_LSB+:RATIO_W];
  assign reg_coh_n = coh_ratio_active_q[TX_COH_RATIO_N_LSB+:RATIO_W];
  assign reg_coh_cnum = coh_cnum_active_q;
  assign reg_coh_cword = coh_cword_active_q;
  assign reg_coh_en_shadow = coh_ctrl_q[TX_COH_CTRL_EN];
  assign reg_coh_sign_shadow = coh_ctrl_q[TX_COH_CTRL_SIGN];
  assign reg_coh_ch_shadow = coh_ctrl_q[TX_COH_CTRL_CH];
  assign reg_coh_m_shadow = coh_ratio_q[TX_COH_RATIO_M_LSB+:RATIO_W];
  assign reg_coh_n_shadow = coh_ratio_q[TX_COH_RATIO_N_LSB+:RATIO_W];
  assign reg_coh_cnum_shadow = coh_cnum_q;
  assign reg_coh_pending = coh_pending_q;
  assign coh_word = (word_addr == REG_TX_COH_CTRL) || (word_addr == REG_TX_COH_RATIO) ||
      (word_addr == REG_TX_COH_CWORD) || (word_addr == REG_TX_COH_CNUM);
  assign hit = tx_hit;
  assign rdata = tx_rdata;
  assign write_mask = mask_sel;

  assign par_fail[PAR_CTRL] = ^{ctrl_q, par_q[PAR_CTRL]};
  assign par_fail[PAR_SF] = ^{sf_q, par_q[PAR_SF]};
  assign par_fail[PAR_FRAME] = ^{frame_q, par_q[PAR_FRAME]};
  assign par_fail[PAR_SF_ACTIVE] = ^{sf_active_q, par_q[PAR_SF_ACTIVE]};
  assign par_fail[PAR_FRAME_ACTIVE] = ^{frame_active_q, par_q[PAR_FRAME_ACTIVE]};
  assign par_fail[PAR_CODE_TAPS] = ^{code_taps_q, par_q[PAR_CODE_TAPS]};
  assign par_fail[PAR_CODE_INIT] = ^{code_init_q, par_q[PAR_CODE_INIT]};
  assign par_fail[PAR_AMP] = ^{amp_q, par_q[PAR_AMP]};
  assign par_fail[PAR_COH_CTRL] = ^{coh_ctrl_q, coh_par_q[PAR_COH_CTRL-COH_PAR_BASE]};
  assign par_fail[PAR_COH_RATIO] = ^{coh_ratio_q, coh_par_q[PAR_COH_RATIO-COH_PAR_BASE]};
  assign par_fail[PAR_COH_CWORD] = ^{coh_cword_q, coh_par_q[PAR_COH_CWORD-COH_PAR_BASE]};
  assign par_fail[PAR_COH_CNUM] = ^{coh_cnum_q, coh_par_q[PAR_COH_CNUM-COH_PAR_BASE]};
  assign par_fail[PAR_COH_CTRL_ACTIVE] = ^{
    coh_ctrl_active_q, coh_par_q[PAR_COH_CTRL_ACTIVE-COH_PAR_BASE]
  };
  assign par_fail[PAR_COH_RATIO_ACTIVE] = ^{
    coh_ratio_active_q, coh_par_q[PAR_COH_RATIO_ACTIVE-COH_PAR_BASE]
  };
  assign par_fail[PAR_COH_CWORD_ACTIVE] = ^{
    coh_cword_active_q, coh_par_q[PAR_COH_CWORD_ACTIVE-COH_PAR_BASE]
  };
  assign par_fail[PAR_COH_CNUM_ACTIVE] = ^{
    coh_cnum_active_q, coh_par_q[PAR_COH_CNUM_ACTIVE-COH_PAR_BASE]
  };

  assign par_write[PAR_CTRL] = wr_ctrl;
  assign par_write[PAR_SF] = wr_sf;
  assign par_write[PAR_FRAME] = wr_frame;
  assign par_write[PAR_SF_ACTIVE] = apply_now;
  assign par_write[PAR_FRAME_ACTIVE] = apply_now;
  assign par_write[PAR_CODE_TAPS] = wr_code_taps;
  assign par_write[PAR_CODE_INIT] = wr_code_init;
  assign par_write[PAR_AMP] = wr_amp;
  assign par_write[PAR_COH_CTRL] = wr_coh_ctrl;
  assign par_write[PAR_COH_RATIO] = wr_coh_ratio;
  assign par_write[PAR_COH_CWORD] = wr_coh_cword;
  assign par_write[PAR_COH_CNUM] = wr_coh_cnum;
  assign par_write[PAR_COH_CTRL_ACTIVE] = car_apply;
  assign par_write[PAR_COH_RATIO_ACTIVE] = car_apply;
  assign par_write[PAR_COH_CWORD_ACTIVE] = car_apply;
  assign par_write[PAR_COH_CNUM_ACTIVE] = car_apply;

endmodule
