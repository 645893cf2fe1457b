// Return-link registers. TX_SF and TX_FRAME are shadowed and a commit moves
// them to the active copy at the next frame boundary while the link is
// enabled, at once otherwise. A TX FIFO word is passed on only if the FIFO
// takes it in the access cycle, and a refused word is counted.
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
    output wire [ 4:0] reg_tx_ctrl,
    output wire [14:0] reg_tx_sf,
    output wire [10:0] reg_tx_frame_len,
    output wire [31:0] reg_tx_code_taps,
    output wire [31:0] reg_tx_code_init,
    output wire [10:0] reg_tx_amp,
    output wire        reg_tx_wr_valid,
    output wire [31:0] reg_tx_wr_data,
    output wire        hit,
    output wire [31:0] rdata,
    output wire [31:0] write_mask,
    output wire [ 7:0] par_fail,
    output wire [ 7:0] par_write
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

  // parity word numbers
  localparam PAR_CTRL = 0;
  localparam PAR_SF = 1;
  localparam PAR_FRAME = 2;
  localparam PAR_SF_ACTIVE = 3;
  localparam PAR_FRAME_ACTIVE = 4;
  localparam PAR_CODE_TAPS = 5;
  localparam PAR_CODE_INIT = 6;
  localparam PAR_AMP = 7;
  localparam PAR_N = 8;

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

  wire wr_ctrl = apb_write && (word_addr == REG_TX_CTRL);
  wire wr_sf = apb_write && (word_addr == REG_TX_SF);
  wire wr_frame = apb_write && (word_addr == REG_TX_FRAME);
  wire wr_code_taps = apb_write && (word_addr == REG_TX_CODE_TAPS);
  wire wr_code_init = apb_write && (word_addr == REG_TX_CODE_INIT);
  wire wr_amp = apb_write && (word_addr == REG_TX_AMP);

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
        tx_rdata[TX_STATUS_COMMIT_PENDING] = tx_status[TX_STATUS_COMMIT_PENDING] | pending_q;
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

  assign par_write[PAR_CTRL] = wr_ctrl;
  assign par_write[PAR_SF] = wr_sf;
  assign par_write[PAR_FRAME] = wr_frame;
  assign par_write[PAR_SF_ACTIVE] = apply_now;
  assign par_write[PAR_FRAME_ACTIVE] = apply_now;
  assign par_write[PAR_CODE_TAPS] = wr_code_taps;
  assign par_write[PAR_CODE_INIT] = wr_code_init;
  assign par_write[PAR_AMP] = wr_amp;

endmodule
