// APB4 register block with no wait states once the internal reset is over.
// Read data is registered at the edge that starts the access cycle, so a read
// returns the state of its setup cycle. The channel and return-link words sit
// in gb_regs_ch and gb_regs_tx, and gb_regs_seu keeps the parity status. The
// parity of a write is computed here once, and the channel words are checked by
// a scrub that borrows the read mux whenever the bus leaves it free.
module gb_regs #(
    parameter NCH = 2,
    parameter WEAK_EN = 1
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                psel,
    input  wire                penable,
    input  wire                pwrite,
    input  wire [        11:0] paddr,
    input  wire [        31:0] pwdata,
    input  wire [         3:0] pstrb,
    input  wire [         2:0] pprot,
    output wire [        31:0] prdata,
    output wire                pready,
    output wire                pslverr,
    output wire [        31:0] reg_if_fcw,
    output wire [        31:0] reg_code_fcw,
    output wire [   NCH*8-1:0] reg_ch_ctrl,
    output wire [     NCH-1:0] reg_commit_apply,
    output wire [  NCH*32-1:0] reg_ch_sf,
    output wire [  NCH*32-1:0] reg_ch_srch,
    output wire [  NCH*32-1:0] reg_ch_theta,
    output wire [  NCH*32-1:0] reg_ch_srch_code,
    output wire [  NCH*32-1:0] reg_ch_code_taps,
    output wire [  NCH*32-1:0] reg_ch_code_init,
    output wire [  NCH*32-1:0] reg_ch_fll,
    output wire [  NCH*32-1:0] reg_ch_loop0,
    output wire [  NCH*32-1:0] reg_ch_loop1,
    output wire [  NCH*32-1:0] reg_ch_loop2,
    output wire [  NCH*32-1:0] reg_ch_agc,
    output wire [  NCH*32-1:0] reg_ch_trk,
    output wire [  NCH*32-1:0] reg_ch_limits,
    output wire [  NCH*32-1:0] reg_ch_frame,
    output wire [  NCH*32-1:0] reg_ch_aos,
    output wire [  NCH*32-1:0] reg_ch_dop_centre,
    output wire [  NCH*96-1:0] reg_weak_cfg,
    input  wire [ NCH*128-1:0] weak_stat,
    input  wire [   NCH*3-1:0] seq_state,
    input  wire [     NCH-1:0] sym_boundary,
    input  wire [NCH*6*32-1:0] core_ch_ro,
    input  wire [  NCH*13-1:0] core_ch_cnt_evt,
    output wire                reg_dma_enable,
    output wire                reg_dma_stop,
    output wire [    3*32-1:0] reg_ring_base,
    output wire [    3*32-1:0] reg_ring_size,
    output wire [    3*32-1:0] reg_ring_rptr,
    output wire [         2:0] reg_ring_init,
    output wire [         2:0] reg_ring_par_err,
    input  wire [    3*32-1:0] dma_ring_wptr,
    input  wire [         2:0] dma_ring_halted,
    input  wire [         2:0] dma_ring_range_halt,
    input  wire [         2:0] dma_ring_par_halt,
    input  wire                dma_idle,
    input  wire [         2:0] dma_evt_drop,
    input  wire                dma_evt_buf_err,
    output wire [         1:0] reg_meas_ctrl,
    output wire [        31:0] reg_meas_period,
    output wire                reg_meas_trig,
    input  wire [       607:0] meas_snapshot,
    input  wire [        15:0] meas_seq,
    input  wire [        31:0] meas_drop_count,
    output wire [         4:0] reg_tx_ctrl,
    output wire [        14:0] reg_tx_sf,
    output wire [        10:0] reg_tx_frame_len,
    output wire [        31:0] reg_tx_code_taps,
    output wire [        31:0] reg_tx_code_init,
    output wire [        10:0] reg_tx_amp,
    output wire                reg_tx_wr_valid,
    output wire [        31:0] reg_tx_wr_data,
    input  wire                tx_wr_ready,
    input  wire                tx_frame_boundary,
    input  wire [        31:0] tx_status,
    input  wire                tx_evt_frame,
    input  wire                tx_evt_idle,
    input  wire [         9:0] tx_code_chip,
    input  wire [        31:0] tx_code_frac,
    input  wire [        31:0] tx_code_epoch,
    input  wire                tx_slaved,
    input  wire                car_apply,
    input  wire [        31:0] car_phase,
    input  wire                car_follow,
    input  wire                car_hold,
    input  wire                car_n_zero,
    output wire                reg_coh_en,
    output wire                reg_coh_sign,
    output wire                reg_coh_ch,
    output wire [        11:0] reg_coh_m,
    output wire [        11:0] reg_coh_n,
    output wire [        11:0] reg_coh_cnum,
    output wire [        31:0] reg_coh_cword,
    output wire                reg_coh_en_shadow,
    output wire                reg_coh_sign_shadow,
    output wire                reg_coh_ch_shadow,
    output wire [        11:0] reg_coh_m_shadow,
    output wire [        11:0] reg_coh_n_shadow,
    output wire [        11:0] reg_coh_cnum_shadow,
    output wire                reg_coh_pending,
    input  wire [        14:0] core_illegal,
    output wire                reg_evt_parity,
    output wire [        23:0] reg_irq_enable,
    output wire [        23:0] reg_irq_clear,
    input  wire [        23:0] irq_status
);

  // shared headers, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam DATA_W = GB_APB_DATA_W;
  localparam ADDR_W = GB_APB_ADDR_W;
  localparam STRB_W = DATA_W / 8;
  localparam OFFSET_W = 8;
  localparam BLOCK_LSB = 8;
  localparam RING_N = GB_RING_MAX;
  localparam RO_N = 6;
  localparam CNT_N = 13;
  localparam SHADOW_N = 11;
  localparam DIRECT_N = 5;
  localparam WEAK_WORDS = 3;
  localparam STAT_WORDS = 4;
  localparam CTRL_W = 8;
  localparam [7:0] REVISION = 8'd1;
  localparam NCH_W = 2;
  localparam BUILD_WEAK = 4;
  localparam BUILD_REV_LSB = 8;
  localparam MEAS_CTRL_W = 2;
  localparam MEAS_SEQ_W = 16;
  localparam SNAP_LSB = 6;
  localparam SNAP_INDEX_W = 4;
  localparam [ADDR_W-1:0] REG_MEAS_SNAP17 = REG_MEAS_SNAP16 + 12'h4;
  localparam [ADDR_W-1:0] REG_MEAS_SNAP18 = REG_MEAS_SNAP16 + 12'h8;
  localparam SCRUB_W = SEU_PARITY_WORD_W;

  // channel word order
  localparam SH_SF = 0;
  localparam SH_SRCH = 1;
  localparam SH_THETA = 2;
  localparam SH_SRCH_CODE = 3;
  localparam SH_FLL = 4;
  localparam SH_LOOP0 = 5;
  localparam SH_LOOP1 = 6;
  localparam SH_LOOP2 = 7;
  localparam SH_TRK = 8;
  localparam SH_FRAME = 9;
  localparam SH_AOS = 10;
  localparam DI_CODE_TAPS = 0;
  localparam DI_CODE_INIT = 1;
  localparam DI_AGC = 2;
  localparam DI_LIMITS = 3;
  localparam DI_DOP_CENTRE = 4;

  // parity word groups
  localparam GROUPS = 5;
  localparam GROUP_WORDS = 64;
  localparam PAR_W = GROUPS * GROUP_WORDS;
  localparam GLOBAL_WORDS = 6;
  localparam RING_WORDS = 3;
  localparam CH_WORDS = 34;
  localparam TX_WORDS = 16;
  localparam PG_IF_FCW = 0;
  localparam PG_CODE_FCW = 1;
  localparam PG_IRQ_ENABLE = 2;
  localparam PG_DMA_CTRL = 3;
  localparam PG_MEAS_CTRL = 4;
  localparam PG_MEAS_PERIOD = 5;
  localparam PR_BASE = 0;
  localparam PR_SIZE = 1;
  localparam PR_RPTR = 2;

  function [DATA_W-1:0] write_merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] new_value;
    input [DATA_W-1:0] lane_mask;
    begin
      write_merge = (old_value & ~lane_mask) | (new_value & lane_mask);
    end
  endfunction

  // APB access phase
  reg               ready_q;
  wire              apb_access = psel && penable && ready_q;
  wire              apb_write = apb_access && pwrite;
  wire [ADDR_W-1:0] word_addr = {paddr[ADDR_W-1:2], 2'b00};
  wire [STRB_W-1:0] strobe = pstrb;
  wire [DATA_W-1:0] byte_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};

  // PPROT and the byte offset carry no meaning in this block.
  // verilator lint_off UNUSEDSIGNAL
  wire              apb_unused = &{1'b0, pprot, paddr[1:0]};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // parity status inputs of every group
  reg [PAR_W-1:0] par_fail;
  reg [PAR_W-1:0] par_write;
  // Only the ring words' errors leave the block, the rest are read as groups.
  // verilator lint_off UNUSEDSIGNAL
  wire [PAR_W-1:0] par_err;
  // verilator lint_on UNUSEDSIGNAL
  wire [RING_N*RING_WORDS-1:0] ring_par_fail;
  wire [RING_N*RING_WORDS-1:0] ring_par_write;
  wire [NCH*GROUP_WORDS-1:0] ch_par_fail;
  wire [NCH*GROUP_WORDS-1:0] ch_par_write;
  wire [TX_WORDS-1:0] tx_par_fail;
  wire [TX_WORDS-1:0] tx_par_write;
  wire write_parity;

  // global registers
  reg [DATA_W-1:0] if_fcw_q;
  reg [DATA_W-1:0] code_fcw_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg dma_enable_q;
  reg dma_stop_q;
  reg [MEAS_CTRL_W-1:0] meas_ctrl_q;
  reg [DATA_W-1:0] meas_period_q;
  reg meas_trig_q;
  reg [GLOBAL_WORDS-1:0] global_par_q;

  wire wr_if_fcw = apb_write && (word_addr == REG_IF_FCW);
  wire wr_code_fcw = apb_write && (word_addr == REG_CODE_FCW);
  wire wr_irq_status = apb_write && (word_addr == REG_IRQ_STATUS);
  wire wr_irq_enable = apb_write && (word_addr == REG_IRQ_ENABLE);
  wire wr_dma_ctrl = apb_write && (word_addr == REG_DMA_CTRL);
  wire wr_meas_ctrl = apb_write && (word_addr == REG_MEAS_CTRL);
  wire wr_meas_period = apb_write && (word_addr == REG_MEAS_PERIOD);
  wire wr_meas_trig = apb_write && (word_addr == REG_MEAS_TRIG);
  wire wr_seu_illegal = apb_write && (word_addr == REG_SEU_ILLEGAL);
  wire [DATA_W-1:0] if_fcw_new = write_merge(if_fcw_q, pwdata, byte_mask);
  wire [DATA_W-1:0] code_fcw_new = write_merge(code_fcw_q, pwdata, byte_mask);
  wire [IRQ_W-1:0] irq_enable_new = (irq_enable_q & ~byte_mask[IRQ_W-1:0]) |
      (pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]);
  wire [DATA_W-1:0] dma_ctrl_merged = write_merge(
      {{(DATA_W - 2) {1'b0}}, dma_stop_q, dma_enable_q}, pwdata, byte_mask
  );
  wire [MEAS_CTRL_W-1:0] meas_ctrl_new = ((meas_ctrl_q & ~byte_mask[MEAS_CTRL_W-1:0]) |
      (pwdata[MEAS_CTRL_W-1:0] & byte_mask[MEAS_CTRL_W-1:0])) & REG_MEAS_CTRL_MASK[MEAS_CTRL_W-1:0];
  wire [DATA_W-1:0] meas_period_new = write_merge(
      meas_period_q, pwdata, byte_mask
  ) & REG_MEAS_PERIOD_MASK;
  wire [DATA_W-1:0] meas_trig_merged = pwdata & byte_mask;

  // narrow global word masks
  reg [DATA_W-1:0] global_mask;

  always @(*) begin
    case (word_addr)
      REG_IRQ_ENABLE: global_mask = {{(DATA_W - IRQ_W) {1'b0}}, {IRQ_W{1'b1}}};
      REG_DMA_CTRL: begin
        global_mask = {DATA_W{1'b0}};
        global_mask[DMA_CTRL_ENABLE] = 1'b1;
        global_mask[DMA_CTRL_STOP] = 1'b1;
      end
      REG_MEAS_CTRL: global_mask = REG_MEAS_CTRL_MASK;
      REG_MEAS_PERIOD: global_mask = REG_MEAS_PERIOD_MASK;
      default: global_mask = {DATA_W{1'b1}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if_fcw_q <= REG_IF_FCW_RST;
      code_fcw_q <= REG_CODE_FCW_RST;
      irq_enable_q <= {IRQ_W{1'b0}};
      dma_enable_q <= 1'b0;
      dma_stop_q <= 1'b0;
      meas_ctrl_q <= REG_MEAS_CTRL_RST[MEAS_CTRL_W-1:0];
      meas_period_q <= REG_MEAS_PERIOD_RST;
      meas_trig_q <= 1'b0;
      global_par_q[PG_IF_FCW] <= ^REG_IF_FCW_RST;
      global_par_q[PG_CODE_FCW] <= ^REG_CODE_FCW_RST;
      global_par_q[PG_IRQ_ENABLE] <= 1'b0;
      global_par_q[PG_DMA_CTRL] <= 1'b0;
      global_par_q[PG_MEAS_CTRL] <= ^REG_MEAS_CTRL_RST;
      global_par_q[PG_MEAS_PERIOD] <= ^REG_MEAS_PERIOD_RST;
    end else begin
      meas_trig_q <= wr_meas_trig && meas_trig_merged[MEAS_TRIG_GO];
      if (wr_if_fcw) begin
        if_fcw_q <= if_fcw_new;
        global_par_q[PG_IF_FCW] <= write_parity;
      end
      if (wr_code_fcw) begin
        code_fcw_q <= code_fcw_new;
        global_par_q[PG_CODE_FCW] <= write_parity;
      end
      if (wr_irq_enable) begin
        irq_enable_q <= irq_enable_new;
        global_par_q[PG_IRQ_ENABLE] <= write_parity;
      end
      if (wr_dma_ctrl) begin
        dma_enable_q <= dma_ctrl_merged[DMA_CTRL_ENABLE];
        dma_stop_q <= dma_ctrl_merged[DMA_CTRL_STOP];
        global_par_q[PG_DMA_CTRL] <= write_parity;
      end
      if (wr_meas_ctrl) begin
        meas_ctrl_q <= meas_ctrl_new;
        global_par_q[PG_MEAS_CTRL] <= write_parity;
      end
      if (wr_meas_period) begin
        meas_period_q <= meas_period_new;
        global_par_q[PG_MEAS_PERIOD] <= write_parity;
      end
    end
  end

  // Scrub position, the same word number in every channel group. The read
  // mux belongs to the bus in the setup cycle of a read and the access cycle
  // of a write, and to the scrub in every other cycle.
  reg [SCRUB_W-1:0] scrub_q;
  wire scrub_turn = !(psel && !(penable && ready_q) && !pwrite) && !apb_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q <= {SCRUB_W{1'b0}};
    end else if (scrub_turn) begin
      scrub_q <= (scrub_q == CH_WORDS - 1) ? {SCRUB_W{1'b0}} : scrub_q + 1'b1;
    end
  end

  // channel enable view
  wire wr_ch_enable = apb_write && (word_addr == REG_CH_ENABLE) && strobe[0];

  assign reg_if_fcw = if_fcw_q;
  assign reg_code_fcw = code_fcw_q;
  assign reg_irq_enable = irq_enable_q;
  assign reg_irq_clear = wr_irq_status ? (pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]) : {IRQ_W{1'b0}};
  assign reg_dma_enable = dma_enable_q;
  assign reg_dma_stop = dma_stop_q;
  assign reg_meas_ctrl = meas_ctrl_q;
  assign reg_meas_period = meas_period_q;
  assign reg_meas_trig = meas_trig_q;

  always @(*) begin
    par_fail = {PAR_W{1'b0}};
    par_write = {PAR_W{1'b0}};
    par_fail[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_IF_FCW] = ^{if_fcw_q, global_par_q[PG_IF_FCW]};
    par_fail[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_CODE_FCW] = ^{code_fcw_q, global_par_q[PG_CODE_FCW]};
    par_fail[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_IRQ_ENABLE] = ^{irq_enable_q,
                                                            global_par_q[PG_IRQ_ENABLE]};
    par_fail[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_DMA_CTRL] = ^{dma_enable_q, dma_stop_q,
                                                          global_par_q[PG_DMA_CTRL]};
    par_fail[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_MEAS_CTRL] = ^{meas_ctrl_q,
                                                           global_par_q[PG_MEAS_CTRL]};
    par_fail[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_MEAS_PERIOD] = ^{meas_period_q,
                                                             global_par_q[PG_MEAS_PERIOD]};
    par_write[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_IF_FCW] = wr_if_fcw;
    par_write[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_CODE_FCW] = wr_code_fcw;
    par_write[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_IRQ_ENABLE] = wr_irq_enable;
    par_write[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_DMA_CTRL] = wr_dma_ctrl;
    par_write[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_MEAS_CTRL] = wr_meas_ctrl;
    par_write[PAR_GROUP_GLOBAL*GROUP_WORDS+PG_MEAS_PERIOD] = wr_meas_period;
    par_fail[PAR_GROUP_RINGS*GROUP_WORDS+:RING_N*RING_WORDS] = ring_par_fail;
    par_write[PAR_GROUP_RINGS*GROUP_WORDS+:RING_N*RING_WORDS] = ring_par_write;
    par_fail[PAR_GROUP_CH0*GROUP_WORDS+:NCH*GROUP_WORDS] = ch_par_fail;
    par_write[PAR_GROUP_CH0*GROUP_WORDS+:NCH*GROUP_WORDS] = ch_par_write;
    par_fail[PAR_GROUP_TX*GROUP_WORDS+:TX_WORDS] = tx_par_fail;
    par_write[PAR_GROUP_TX*GROUP_WORDS+:TX_WORDS] = tx_par_write;
  end

  // upset status
  wire [GROUPS-1:0] group_err;
  wire first_valid;
  wire [SEU_PARITY_WORD_W-1:0] first_word;
  wire [SEU_PARITY_FIRST_GROUP_W-1:0] first_group;
  wire [SEU_UNIT_W-1:0] illegal_status;
  wire [DATA_W-1:0] illegal_count;
  wire [DATA_W-1:0] buf_err_count;

  gb_regs_seu #(
      .GROUPS(GROUPS),
      .GROUP_WORDS(GROUP_WORDS)
  ) u_seu (
      .clk(clk),
      .rst_n(rst_n),
      .par_fail(par_fail),
      .par_write(par_write),
      .core_illegal(core_illegal),
      .illegal_clear(wr_seu_illegal ? (pwdata[SEU_UNIT_W-1:0] & byte_mask[SEU_UNIT_W-1:0]) :
                     {SEU_UNIT_W{1'b0}}),
      .dma_evt_buf_err(dma_evt_buf_err),
      .par_err(par_err),
      .group_err(group_err),
      .first_valid(first_valid),
      .first_word(first_word),
      .first_group(first_group),
      .illegal_status(illegal_status),
      .illegal_count(illegal_count),
      .buf_err_count(buf_err_count),
      .evt_parity(reg_evt_parity)
  );

  // global read
  reg global_hit;
  reg [DATA_W-1:0] global_rdata;
  integer enable_ch;
  wire snap_sel = word_addr[ADDR_W-1:SNAP_LSB] == REG_MEAS_SNAP0[ADDR_W-1:SNAP_LSB];
  wire [SNAP_INDEX_W-1:0] snap_index = word_addr[SNAP_LSB-1:2];

  always @(*) begin
    global_hit   = 1'b1;
    global_rdata = {DATA_W{1'b0}};
    case (word_addr)
      REG_ID: global_rdata = REG_ID_VALUE;
      REG_BUILD: begin
        global_rdata[NCH_W-1:0] = NCH[NCH_W-1:0];
        global_rdata[BUILD_WEAK] = (WEAK_EN != 0);
        global_rdata[BUILD_REV_LSB+:8] = REVISION;
      end
      REG_IF_FCW: global_rdata = if_fcw_q;
      REG_CODE_FCW: global_rdata = code_fcw_q;
      REG_IRQ_STATUS: global_rdata[IRQ_W-1:0] = irq_status;
      REG_IRQ_ENABLE: global_rdata[IRQ_W-1:0] = irq_enable_q;
      REG_CH_ENABLE: begin
        for (enable_ch = 0; enable_ch < NCH; enable_ch = enable_ch + 1) begin
          global_rdata[enable_ch] = reg_ch_ctrl[enable_ch*CTRL_W+CH_CTRL_ENABLE];
        end
      end
      REG_VERSION: global_rdata = REG_VERSION_VALUE;
      REG_DMA_CTRL: begin
        global_rdata[DMA_CTRL_ENABLE] = dma_enable_q;
        global_rdata[DMA_CTRL_STOP]   = dma_stop_q;
      end
      REG_DMA_STATUS: begin
        global_rdata[DMA_STATUS_IDLE] = dma_idle;
        global_rdata[DMA_STATUS_HALT_LSB+:RING_N] = dma_ring_halted;
        global_rdata[DMA_STATUS_RANGE_LSB+:RING_N] = dma_ring_range_halt;
        global_rdata[DMA_STATUS_PARITY_LSB+:RING_N] = dma_ring_par_halt;
      end
      REG_SEU_PARITY: begin
        global_rdata[SEU_PARITY_GROUP_LSB+:GROUPS] = group_err;
        global_rdata[SEU_PARITY_WORD_LSB+:SEU_PARITY_WORD_W] = first_word;
        global_rdata[SEU_PARITY_FIRST_GROUP_LSB+:SEU_PARITY_FIRST_GROUP_W] = first_group;
        global_rdata[SEU_PARITY_FIRST_VALID] = first_valid;
      end
      REG_SEU_ILLEGAL: global_rdata[SEU_UNIT_W-1:0] = illegal_status;
      REG_SEU_ILLEGAL_CNT: global_rdata = illegal_count;
      REG_SEU_BUF_ERR_CNT: global_rdata = buf_err_count;
      REG_MEAS_CTRL: global_rdata[MEAS_CTRL_W-1:0] = meas_ctrl_q;
      REG_MEAS_PERIOD: global_rdata = meas_period_q;
      REG_MEAS_TRIG: global_rdata = {DATA_W{1'b0}};
      REG_MEAS_DROP_CNT: global_rdata = meas_drop_count;
      REG_MEAS_SEQ: global_rdata[MEAS_SEQ_W-1:0] = meas_seq;
      REG_MEAS_SNAP16: global_rdata = meas_snapshot[MREC_CARR_PHASE*DATA_W+:DATA_W];
      REG_MEAS_SNAP17: global_rdata = meas_snapshot[MREC_CARR_WORD*DATA_W+:DATA_W];
      REG_MEAS_SNAP18: global_rdata = meas_snapshot[MREC_CARR_STATE*DATA_W+:DATA_W];
      default: begin
        global_hit   = snap_sel;
        global_rdata = meas_snapshot[snap_index*DATA_W+:DATA_W];
      end
    endcase
  end

  // DMA rings
  wire [       RING_N-1:0] ring_hit;
  wire [RING_N*DATA_W-1:0] ring_rdata;

  genvar ring;
  generate
    for (ring = 0; ring < RING_N; ring = ring + 1) begin : g_ring
      if (ring != RING_CH1 || NCH > 1) begin : g_on
        localparam [ADDR_W-1:0] RING_ADDR = REG_RING_BASE0 + ring * REG_RING_STRIDE;
        localparam [ADDR_W-1:0] BASE_ADDR = RING_ADDR + {{(ADDR_W - 4) {1'b0}}, REG_RING_BASE};
        localparam [ADDR_W-1:0] SIZE_ADDR = RING_ADDR + {{(ADDR_W - 4) {1'b0}}, REG_RING_SIZE};
        localparam [ADDR_W-1:0] WPTR_ADDR = RING_ADDR + {{(ADDR_W - 4) {1'b0}}, REG_RING_WPTR};
        localparam [ADDR_W-1:0] RPTR_ADDR = RING_ADDR + {{(ADDR_W - 4) {1'b0}}, REG_RING_RPTR};
        localparam [ADDR_W-1:0] DROP_ADDR = REG_RING_DROP0 + ring * 4;

        reg [DATA_W-1:0] base_q;
        reg [DATA_W-1:0] size_q;
        reg [DATA_W-1:0] rptr_q;
        reg [RING_WORDS-1:0] par_q;
        reg [DATA_W-1:0] drop_q;
        reg init_q;
        reg hit;
        reg [DATA_W-1:0] rdata;

        wire wr_base = apb_write && (word_addr == BASE_ADDR);
        wire wr_size = apb_write && (word_addr == SIZE_ADDR);
        wire wr_rptr = apb_write && (word_addr == RPTR_ADDR);
        wire [DATA_W-1:0] base_new = write_merge(base_q, pwdata, byte_mask);
        wire [DATA_W-1:0] size_new = write_merge(size_q, pwdata, byte_mask);
        wire [DATA_W-1:0] rptr_new = write_merge(rptr_q, pwdata, byte_mask);
        wire [RING_WORDS-1:0] fail = {
          ^{rptr_q, par_q[PR_RPTR]}, ^{size_q, par_q[PR_SIZE]}, ^{base_q, par_q[PR_BASE]}
        };

        // A rewrite of unchanged words must not restart a running ring, so only
        // a change, a halted ring or a failing word starts an initialization.
        wire ring_stop = dma_ring_halted[ring] || (|fail);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            base_q <= {DATA_W{1'b0}};
            size_q <= {DATA_W{1'b0}};
            rptr_q <= {DATA_W{1'b0}};
            par_q  <= {RING_WORDS{1'b0}};
            drop_q <= {DATA_W{1'b0}};
            init_q <= 1'b0;
          end else begin
            init_q <= (wr_base && ((base_new != base_q) || ring_stop)) ||
                (wr_size && ((size_new != size_q) || ring_stop));
            if (wr_base) begin
              base_q <= base_new;
              par_q[PR_BASE] <= write_parity;
            end
            if (wr_size) begin
              size_q <= size_new;
              par_q[PR_SIZE] <= write_parity;
            end
            if (wr_rptr) begin
              rptr_q <= rptr_new;
              par_q[PR_RPTR] <= write_parity;
            end
            if (dma_evt_drop[ring]) begin
              drop_q <= drop_q + 1'b1;
            end
          end
        end

        always @(*) begin
          hit   = 1'b1;
          rdata = {DATA_W{1'b0}};
          case (word_addr)
            BASE_ADDR: rdata = base_q;
            SIZE_ADDR: rdata = size_q;
            WPTR_ADDR: rdata = dma_ring_wptr[ring*DATA_W+:DATA_W];
            RPTR_ADDR: rdata = rptr_q;
            DROP_ADDR: rdata = drop_q;
            default:   hit = 1'b0;
          endcase
        end

        assign reg_ring_base[ring*DATA_W+:DATA_W] = base_q;
        assign reg_ring_size[ring*DATA_W+:DATA_W] = size_q;
        assign reg_ring_rptr[ring*DATA_W+:DATA_W] = rptr_q;
        assign reg_ring_init[ring] = init_q;
        assign ring_hit[ring] = hit;
        assign ring_rdata[ring*DATA_W+:DATA_W] = rdata;
        assign ring_par_fail[ring*RING_WORDS+:RING_WORDS] = fail;
        assign ring_par_write[ring*RING_WORDS+:RING_WORDS] = {wr_rptr, wr_size, wr_base};

        // The DMA sees a failing word at once, before its error is registered.
        assign reg_ring_par_err[ring] = |(fail |
            par_err[PAR_GROUP_RINGS*GROUP_WORDS+ring*RING_WORDS+:RING_WORDS]);

      end else begin : g_off

        // The small build has no ring for channel 1, so its DMA inputs are unused.
        // verilator lint_off UNUSEDSIGNAL
        wire ring_unused = &{
          1'b0,
          dma_ring_wptr[ring*DATA_W+:DATA_W],
          dma_evt_drop[ring],
          dma_ring_range_halt[ring],
          dma_ring_par_halt[ring]
        };
        // verilator lint_on UNUSEDSIGNAL

        assign reg_ring_base[ring*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign reg_ring_size[ring*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign reg_ring_rptr[ring*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign reg_ring_init[ring] = 1'b0;
        assign ring_hit[ring] = 1'b0;
        assign ring_rdata[ring*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign ring_par_fail[ring*RING_WORDS+:RING_WORDS] = {RING_WORDS{1'b0}};
        assign ring_par_write[ring*RING_WORDS+:RING_WORDS] = {RING_WORDS{1'b0}};
        assign reg_ring_par_err[ring] = 1'b0;

      end
    end
  endgenerate

  // channel blocks
  wire [NCH-1:0] ch_hit;
  wire [NCH*DATA_W-1:0] ch_rdata;
  wire [NCH*DATA_W-1:0] ch_mask;

  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_ch
      localparam [ADDR_W-1:0] CH_ADDR = REG_CH_BASE0 + ch * REG_CH_STRIDE;

      wire ch_sel = (word_addr[ADDR_W-1:BLOCK_LSB] == CH_ADDR[ADDR_W-1:BLOCK_LSB]);
      wire [SHADOW_N*DATA_W-1:0] active;
      wire [DIRECT_N*DATA_W-1:0] direct;

      gb_regs_ch #(
          .WEAK_EN(WEAK_EN)
      ) u_ch (
          .clk(clk),
          .rst_n(rst_n),
          .ch_sel(ch_sel),
          .ch_write(apb_write && ch_sel),
          .offset(word_addr[OFFSET_W-1:0]),
          .pwdata(pwdata),
          .byte_mask(byte_mask),
          .write_parity(write_parity),
          .enable_write(wr_ch_enable),
          .enable_value(pwdata[ch]),
          .scrub_word(scrub_q),
          .scrub_turn(scrub_turn),
          .seq_state(seq_state[ch*GB_SEQ_W+:GB_SEQ_W]),
          .sym_boundary(sym_boundary[ch]),
          .ro_words(core_ch_ro[ch*RO_N*DATA_W+:RO_N*DATA_W]),
          .cnt_evt(core_ch_cnt_evt[ch*CNT_N+:CNT_N]),
          .weak_stat(weak_stat[ch*STAT_WORDS*DATA_W+:STAT_WORDS*DATA_W]),
          .ctrl(reg_ch_ctrl[ch*CTRL_W+:CTRL_W]),
          .commit_apply(reg_commit_apply[ch]),
          .active(active),
          .direct(direct),
          .weak_cfg(reg_weak_cfg[ch*WEAK_WORDS*DATA_W+:WEAK_WORDS*DATA_W]),
          .hit(ch_hit[ch]),
          .rdata(ch_rdata[ch*DATA_W+:DATA_W]),
          .write_mask(ch_mask[ch*DATA_W+:DATA_W]),
          .par_fail(ch_par_fail[ch*GROUP_WORDS+:CH_WORDS]),
          .par_write(ch_par_write[ch*GROUP_WORDS+:CH_WORDS])
      );

      assign ch_par_fail[ch*GROUP_WORDS+CH_WORDS+:GROUP_WORDS-CH_WORDS] =
          {(GROUP_WORDS - CH_WORDS) {1'b0}};
      assign ch_par_write[ch*GROUP_WORDS+CH_WORDS+:GROUP_WORDS-CH_WORDS] =
          {(GROUP_WORDS - CH_WORDS) {1'b0}};

      assign reg_ch_sf[ch*DATA_W+:DATA_W] = active[SH_SF*DATA_W+:DATA_W];
      assign reg_ch_srch[ch*DATA_W+:DATA_W] = active[SH_SRCH*DATA_W+:DATA_W];
      assign reg_ch_theta[ch*DATA_W+:DATA_W] = active[SH_THETA*DATA_W+:DATA_W];
      assign reg_ch_srch_code[ch*DATA_W+:DATA_W] = active[SH_SRCH_CODE*DATA_W+:DATA_W];
      assign reg_ch_fll[ch*DATA_W+:DATA_W] = active[SH_FLL*DATA_W+:DATA_W];
      assign reg_ch_loop0[ch*DATA_W+:DATA_W] = active[SH_LOOP0*DATA_W+:DATA_W];
      assign reg_ch_loop1[ch*DATA_W+:DATA_W] = active[SH_LOOP1*DATA_W+:DATA_W];
      assign reg_ch_loop2[ch*DATA_W+:DATA_W] = active[SH_LOOP2*DATA_W+:DATA_W];
      assign reg_ch_trk[ch*DATA_W+:DATA_W] = active[SH_TRK*DATA_W+:DATA_W];
      assign reg_ch_frame[ch*DATA_W+:DATA_W] = active[SH_FRAME*DATA_W+:DATA_W];
      assign reg_ch_aos[ch*DATA_W+:DATA_W] = active[SH_AOS*DATA_W+:DATA_W];
      assign reg_ch_code_taps[ch*DATA_W+:DATA_W] = direct[DI_CODE_TAPS*DATA_W+:DATA_W];
      assign reg_ch_code_init[ch*DATA_W+:DATA_W] = direct[DI_CODE_INIT*DATA_W+:DATA_W];
      assign reg_ch_agc[ch*DATA_W+:DATA_W] = direct[DI_AGC*DATA_W+:DATA_W];
      assign reg_ch_limits[ch*DATA_W+:DATA_W] = direct[DI_LIMITS*DATA_W+:DATA_W];
      assign reg_ch_dop_centre[ch*DATA_W+:DATA_W] = direct[DI_DOP_CENTRE*DATA_W+:DATA_W];
    end
  endgenerate

  // return link
  reg tx_fifo_sel_q;
  reg tx_coh_sel_q;
  wire tx_coh_word;
  wire tx_hit;
  wire [DATA_W-1:0] tx_rdata;
  wire [DATA_W-1:0] tx_mask;

  gb_regs_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .apb_write(apb_write),
      .word_addr(word_addr),
      .pwdata(pwdata),
      .byte_mask(byte_mask),
      .write_parity(write_parity),
      .fifo_access(apb_write && tx_fifo_sel_q),
      .tx_wr_ready(tx_wr_ready),
      .tx_frame_boundary(tx_frame_boundary),
      .tx_status(tx_status),
      .tx_evt_frame(tx_evt_frame),
      .tx_evt_idle(tx_evt_idle),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .car_apply(car_apply),
      .car_phase(car_phase),
      .car_follow(car_follow),
      .car_hold(car_hold),
      .car_n_zero(car_n_zero),
      .reg_tx_ctrl(reg_tx_ctrl),
      .reg_tx_sf(reg_tx_sf),
      .reg_tx_frame_len(reg_tx_frame_len),
      .reg_tx_code_taps(reg_tx_code_taps),
      .reg_tx_code_init(reg_tx_code_init),
      .reg_tx_amp(reg_tx_amp),
      .reg_tx_wr_valid(reg_tx_wr_valid),
      .reg_tx_wr_data(reg_tx_wr_data),
      .reg_coh_en(reg_coh_en),
      .reg_coh_sign(reg_coh_sign),
      .reg_coh_ch(reg_coh_ch),
      .reg_coh_m(reg_coh_m),
      .reg_coh_n(reg_coh_n),
      .reg_coh_cnum(reg_coh_cnum),
      .reg_coh_cword(reg_coh_cword),
      .reg_coh_en_shadow(reg_coh_en_shadow),
      .reg_coh_sign_shadow(reg_coh_sign_shadow),
      .reg_coh_ch_shadow(reg_coh_ch_shadow),
      .reg_coh_m_shadow(reg_coh_m_shadow),
      .reg_coh_n_shadow(reg_coh_n_shadow),
      .reg_coh_cnum_shadow(reg_coh_cnum_shadow),
      .reg_coh_pending(reg_coh_pending),
      .coh_word(tx_coh_word),
      .hit(tx_hit),
      .rdata(tx_rdata),
      .write_mask(tx_mask),
      .par_fail(tx_par_fail),
      .par_write(tx_par_write)
  );

  // read mux and response
  reg                  any_hit;
  reg     [DATA_W-1:0] any_rdata;
  reg     [DATA_W-1:0] write_mask;
  integer              unit;

  always @(*) begin
    any_hit    = global_hit | tx_hit;
    any_rdata  = (global_rdata & {DATA_W{global_hit}}) | (tx_rdata & {DATA_W{tx_hit}});
    write_mask = global_mask & tx_mask;
    for (unit = 0; unit < RING_N; unit = unit + 1) begin
      any_hit   = any_hit | ring_hit[unit];
      any_rdata = any_rdata | (ring_rdata[unit*DATA_W+:DATA_W] & {DATA_W{ring_hit[unit]}});
    end
    for (unit = 0; unit < NCH; unit = unit + 1) begin
      any_hit    = any_hit | ch_hit[unit];
      any_rdata  = any_rdata | (ch_rdata[unit*DATA_W+:DATA_W] & {DATA_W{ch_hit[unit]}});
      write_mask = write_mask & ch_mask[unit*DATA_W+:DATA_W];
    end
  end

  // The read data of a writable word is its stored value, so it serves as the
  // old value of the merge. Every unit masks its own stored bits again.
  assign write_parity = ^(write_merge(any_rdata, pwdata, byte_mask) & write_mask);

  // Read data and the error flag are taken from the address one cycle ahead,
  // in the setup phase or a wait state, so that no path runs from PADDR to
  // PRDATA or PSLVERR through the decoder. A TX FIFO write is refused with
  // PSLVERR when the FIFO is not ready in the access cycle itself, and a
  // carrier word write when a carrier commit is pending in that cycle.
  reg  [DATA_W-1:0] read_q;
  reg               error_q;
  wire              apb_pending = psel && !(penable && ready_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= {DATA_W{1'b0}};
      error_q <= 1'b0;
      tx_fifo_sel_q <= 1'b0;
      tx_coh_sel_q <= 1'b0;
    end else if (apb_pending) begin
      read_q <= pwrite ? {DATA_W{1'b0}} : any_rdata;
      error_q <= !any_hit;
      tx_fifo_sel_q <= pwrite && (word_addr == REG_TX_FIFO_DATA);
      tx_coh_sel_q <= pwrite && tx_coh_word;
    end else begin
      read_q <= {DATA_W{1'b0}};
      error_q <= 1'b0;
      tx_fifo_sel_q <= 1'b0;
      tx_coh_sel_q <= 1'b0;
    end
  end

  assign pready = ready_q;
  assign pslverr = apb_access && (error_q || (tx_fifo_sel_q && !tx_wr_ready) ||
      (tx_coh_sel_q && reg_coh_pending));
  assign prdata = read_q;

endmodule
