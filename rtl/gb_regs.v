// APB4 register block. Accesses take no wait states once the internal reset has
// been released, and PREADY is held low during reset and for the first cycle
// after it. Read data is registered at the edge that starts the access cycle,
// so a read returns the state of its setup cycle. Per-channel rate registers
// are written to a shadow copy and moved to the active copy by a commit, at the
// next symbol boundary while the channel tracks and at once in any other state.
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
    input  wire [   NCH*3-1:0] seq_state,
    input  wire [     NCH-1:0] sym_boundary,
    input  wire [NCH*6*32-1:0] core_ch_ro,
    input  wire [   NCH*6-1:0] core_ch_cnt_evt,
    output wire                reg_dma_enable,
    output wire                reg_dma_stop,
    output wire [    3*32-1:0] reg_ring_base,
    output wire [    3*32-1:0] reg_ring_size,
    output wire [    3*32-1:0] reg_ring_rptr,
    output wire [         2:0] reg_ring_init,
    input  wire [    3*32-1:0] dma_ring_wptr,
    input  wire [         2:0] dma_ring_halted,
    input  wire                dma_idle,
    input  wire [         2:0] dma_evt_drop,
    output wire [        23:0] reg_irq_enable,
    output wire [        23:0] reg_irq_clear,
    input  wire [        23:0] irq_status
);

  // The shared headers are included whole, so most of their names are unused.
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
  localparam CNT_N = 6;
  localparam SHADOW_N = 11;
  localparam DIRECT_N = 5;
  localparam CTRL_W = 8;
  localparam [CTRL_W-1:0] CTRL_MASK = 8'hF3;
  localparam [7:0] REVISION = 8'd1;
  localparam NCH_W = 2;
  localparam BUILD_WEAK = 4;
  localparam BUILD_REV_LSB = 8;

  // read-only words of a channel in core_ch_ro order
  localparam RO_STATUS = 0;
  localparam RO_DOPPLER = 1;
  localparam RO_CODE_RATE = 2;
  localparam RO_CODE_PHASE = 3;
  localparam RO_SRCH_RESULT = 4;
  localparam RO_AGC_GAIN = 5;

  // shadowed registers, index 0 in the low bits
  localparam [SHADOW_N*OFFSET_W-1:0] SHADOW_OFFSET = {
    REG_CH_AOS,
    REG_CH_FRAME,
    REG_CH_TRK,
    REG_CH_LOOP2,
    REG_CH_LOOP1,
    REG_CH_LOOP0,
    REG_CH_FLL,
    REG_CH_SRCH_CODE,
    REG_CH_THETA,
    REG_CH_SRCH,
    REG_CH_SF
  };
  localparam [SHADOW_N*DATA_W-1:0] SHADOW_MASK = {
    REG_CH_AOS_MASK,
    REG_CH_FRAME_MASK,
    REG_CH_TRK_MASK,
    REG_CH_LOOP2_MASK,
    REG_CH_LOOP1_MASK,
    REG_CH_LOOP0_MASK,
    REG_CH_FLL_MASK,
    REG_CH_SRCH_CODE_MASK,
    REG_CH_THETA_MASK,
    REG_CH_SRCH_MASK,
    REG_CH_SF_MASK
  };
  localparam [SHADOW_N*DATA_W-1:0] SHADOW_RST = {
    REG_CH_AOS_RST,
    REG_CH_FRAME_RST,
    REG_CH_TRK_RST,
    REG_CH_LOOP2_RST,
    REG_CH_LOOP1_RST,
    REG_CH_LOOP0_RST,
    REG_CH_FLL_RST,
    REG_CH_SRCH_CODE_RST,
    REG_CH_THETA_RST,
    REG_CH_SRCH_RST,
    REG_CH_SF_RST
  };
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

  // registers written at once
  localparam [DIRECT_N*OFFSET_W-1:0] DIRECT_OFFSET = {
    REG_CH_DOP_CENTRE, REG_CH_LIMITS, REG_CH_AGC, REG_CH_CODE_INIT, REG_CH_CODE_TAPS
  };
  localparam [DIRECT_N*DATA_W-1:0] DIRECT_MASK = {
    REG_CH_DOP_CENTRE_MASK,
    REG_CH_LIMITS_MASK,
    REG_CH_AGC_MASK,
    REG_CH_CODE_INIT_MASK,
    REG_CH_CODE_TAPS_MASK
  };
  localparam [DIRECT_N*DATA_W-1:0] DIRECT_RST = {
    REG_CH_DOP_CENTRE_RST,
    REG_CH_LIMITS_RST,
    REG_CH_AGC_RST,
    REG_CH_CODE_INIT_RST,
    REG_CH_CODE_TAPS_RST
  };
  localparam [CNT_N*OFFSET_W-1:0] CNT_OFFSET = {
    REG_CH_CNT_DROP_FAIL,
    REG_CH_CNT_DROP_LOCK,
    REG_CH_CNT_DROP_SLOT,
    REG_CH_CNT_HDR_FAIL,
    REG_CH_CNT_CRC_FAIL,
    REG_CH_CNT_FRAMES
  };
  localparam DI_CODE_TAPS = 0;
  localparam DI_CODE_INIT = 1;
  localparam DI_AGC = 2;
  localparam DI_LIMITS = 3;
  localparam DI_DOP_CENTRE = 4;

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

  // global registers
  reg [DATA_W-1:0] if_fcw_q;
  reg [DATA_W-1:0] code_fcw_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg dma_enable_q;
  reg dma_stop_q;

  wire wr_if_fcw = apb_write && (word_addr == REG_IF_FCW);
  wire wr_code_fcw = apb_write && (word_addr == REG_CODE_FCW);
  wire wr_irq_status = apb_write && (word_addr == REG_IRQ_STATUS);
  wire wr_irq_enable = apb_write && (word_addr == REG_IRQ_ENABLE);
  wire wr_dma_ctrl = apb_write && (word_addr == REG_DMA_CTRL);
  wire [DATA_W-1:0] dma_ctrl_merged = write_merge(
      {{(DATA_W - 2) {1'b0}}, dma_stop_q, dma_enable_q}, pwdata, byte_mask
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if_fcw_q     <= REG_IF_FCW_RST;
      code_fcw_q   <= REG_CODE_FCW_RST;
      irq_enable_q <= {IRQ_W{1'b0}};
      dma_enable_q <= 1'b0;
      dma_stop_q   <= 1'b0;
    end else begin
      if (wr_if_fcw) begin
        if_fcw_q <= write_merge(if_fcw_q, pwdata, byte_mask);
      end
      if (wr_code_fcw) begin
        code_fcw_q <= write_merge(code_fcw_q, pwdata, byte_mask);
      end
      if (wr_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~byte_mask[IRQ_W-1:0]) | (pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]);
      end
      if (wr_dma_ctrl) begin
        dma_enable_q <= dma_ctrl_merged[DMA_CTRL_ENABLE];
        dma_stop_q   <= dma_ctrl_merged[DMA_CTRL_STOP];
      end
    end
  end

  assign reg_if_fcw = if_fcw_q;
  assign reg_code_fcw = code_fcw_q;
  assign reg_irq_enable = irq_enable_q;
  assign reg_irq_clear = wr_irq_status ? (pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]) : {IRQ_W{1'b0}};
  assign reg_dma_enable = dma_enable_q;
  assign reg_dma_stop = dma_stop_q;

  // global read
  reg              global_hit;
  reg [DATA_W-1:0] global_rdata;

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
      REG_DMA_CTRL: begin
        global_rdata[DMA_CTRL_ENABLE] = dma_enable_q;
        global_rdata[DMA_CTRL_STOP]   = dma_stop_q;
      end
      REG_DMA_STATUS: begin
        global_rdata[DMA_STATUS_IDLE] = dma_idle;
        global_rdata[DMA_STATUS_HALT_LSB+:RING_N] = dma_ring_halted;
      end
      default: global_hit = 1'b0;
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

        reg  [DATA_W-1:0] base_q;
        reg  [DATA_W-1:0] size_q;
        reg  [DATA_W-1:0] rptr_q;
        reg  [DATA_W-1:0] drop_q;
        reg               init_q;
        reg               hit;
        reg  [DATA_W-1:0] rdata;

        wire              wr_base = apb_write && (word_addr == BASE_ADDR);
        wire              wr_size = apb_write && (word_addr == SIZE_ADDR);
        wire              wr_rptr = apb_write && (word_addr == RPTR_ADDR);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            base_q <= {DATA_W{1'b0}};
            size_q <= {DATA_W{1'b0}};
            rptr_q <= {DATA_W{1'b0}};
            drop_q <= {DATA_W{1'b0}};
            init_q <= 1'b0;
          end else begin
            init_q <= wr_base || wr_size;
            if (wr_base) begin
              base_q <= write_merge(base_q, pwdata, byte_mask);
            end
            if (wr_size) begin
              size_q <= write_merge(size_q, pwdata, byte_mask);
            end
            if (wr_rptr) begin
              rptr_q <= write_merge(rptr_q, pwdata, byte_mask);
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

      end else begin : g_off

        // The small build has no ring for channel 1, so its DMA inputs are unused.
        // verilator lint_off UNUSEDSIGNAL
        wire ring_unused = &{1'b0, dma_ring_wptr[ring*DATA_W+:DATA_W], dma_evt_drop[ring]};
        // verilator lint_on UNUSEDSIGNAL

        assign reg_ring_base[ring*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign reg_ring_size[ring*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign reg_ring_rptr[ring*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        assign reg_ring_init[ring] = 1'b0;
        assign ring_hit[ring] = 1'b0;
        assign ring_rdata[ring*DATA_W+:DATA_W] = {DATA_W{1'b0}};

      end
    end
  endgenerate

  // channel blocks
  wire [       NCH-1:0] ch_hit;
  wire [NCH*DATA_W-1:0] ch_rdata;

  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_ch
      localparam [ADDR_W-1:0] CH_ADDR = REG_CH_BASE0 + ch * REG_CH_STRIDE;

      reg [CTRL_W-1:0] ctrl_q;
      reg pending_q;
      reg apply_q;
      reg [SHADOW_N*DATA_W-1:0] shadow_q;
      reg [SHADOW_N*DATA_W-1:0] active_q;
      reg [DIRECT_N*DATA_W-1:0] direct_q;
      reg [CNT_N*DATA_W-1:0] count_q;
      reg hit;
      reg [DATA_W-1:0] rdata;
      integer index;

      wire ch_sel = (word_addr[ADDR_W-1:BLOCK_LSB] == CH_ADDR[ADDR_W-1:BLOCK_LSB]);
      wire [OFFSET_W-1:0] offset = word_addr[OFFSET_W-1:0];
      wire ch_write = apb_write && ch_sel;
      wire wr_ctrl = ch_write && (offset == REG_CH_CTRL);
      wire [DATA_W-1:0] ctrl_merged = write_merge(
          {{(DATA_W - CTRL_W) {1'b0}}, ctrl_q}, pwdata, byte_mask
      );
      wire commit_write = wr_ctrl && ctrl_merged[CH_CTRL_COMMIT];
      wire in_track = (seq_state[ch*GB_SEQ_W+:GB_SEQ_W] == GB_SEQ_TRACK);
      wire apply_now = pending_q && (!in_track || sym_boundary[ch]);
      wire [DATA_W-1:0] ro_status = core_ch_ro[(ch*RO_N+RO_STATUS)*DATA_W+:DATA_W];

      // commit
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= 1'b0;
          apply_q   <= 1'b0;
          active_q  <= SHADOW_RST;
        end else begin
          apply_q <= apply_now;
          if (commit_write) begin
            pending_q <= 1'b1;
          end else if (apply_now) begin
            pending_q <= 1'b0;
          end
          if (apply_now) begin
            active_q <= shadow_q;
          end
        end
      end

      // software writes
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctrl_q   <= {CTRL_W{1'b0}};
          shadow_q <= SHADOW_RST;
          direct_q <= DIRECT_RST;
        end else begin
          if (wr_ctrl) begin
            ctrl_q <= ctrl_merged[CTRL_W-1:0] & CTRL_MASK;
          end
          for (index = 0; index < SHADOW_N; index = index + 1) begin
            if (ch_write && (offset == SHADOW_OFFSET[index*OFFSET_W+:OFFSET_W])) begin
              shadow_q[index*DATA_W+:DATA_W] <=
                  write_merge(shadow_q[index*DATA_W+:DATA_W], pwdata, byte_mask) &
                  SHADOW_MASK[index*DATA_W+:DATA_W];
            end
          end
          for (index = 0; index < DIRECT_N; index = index + 1) begin
            if (ch_write && (offset == DIRECT_OFFSET[index*OFFSET_W+:OFFSET_W])) begin
              direct_q[index*DATA_W+:DATA_W] <=
                  write_merge(direct_q[index*DATA_W+:DATA_W], pwdata, byte_mask) &
                  DIRECT_MASK[index*DATA_W+:DATA_W];
            end
          end
        end
      end

      // event counters
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {(CNT_N * DATA_W) {1'b0}};
        end else begin
          for (index = 0; index < CNT_N; index = index + 1) begin
            if (core_ch_cnt_evt[ch*CNT_N+index]) begin
              count_q[index*DATA_W+:DATA_W] <= count_q[index*DATA_W+:DATA_W] + 1'b1;
            end
          end
        end
      end

      // channel read
      always @(*) begin
        hit   = 1'b0;
        rdata = {DATA_W{1'b0}};
        case (offset)
          REG_CH_CTRL: begin
            hit   = 1'b1;
            rdata = {{(DATA_W - CTRL_W) {1'b0}}, ctrl_q};
          end
          REG_CH_STATUS: begin
            hit = 1'b1;
            rdata = ro_status;
            rdata[CH_STATUS_COMMIT_PENDING] = ro_status[CH_STATUS_COMMIT_PENDING] | pending_q;
          end
          REG_CH_DOPPLER: begin
            hit   = 1'b1;
            rdata = core_ch_ro[(ch*RO_N+RO_DOPPLER)*DATA_W+:DATA_W];
          end
          REG_CH_CODE_RATE: begin
            hit   = 1'b1;
            rdata = core_ch_ro[(ch*RO_N+RO_CODE_RATE)*DATA_W+:DATA_W];
          end
          REG_CH_CODE_PHASE: begin
            hit   = 1'b1;
            rdata = core_ch_ro[(ch*RO_N+RO_CODE_PHASE)*DATA_W+:DATA_W];
          end
          REG_CH_SRCH_RESULT: begin
            hit   = 1'b1;
            rdata = core_ch_ro[(ch*RO_N+RO_SRCH_RESULT)*DATA_W+:DATA_W];
          end
          REG_CH_AGC_GAIN: begin
            hit   = 1'b1;
            rdata = core_ch_ro[(ch*RO_N+RO_AGC_GAIN)*DATA_W+:DATA_W];
          end
          default: begin
            hit = 1'b0;
          end
        endcase
        for (index = 0; index < SHADOW_N; index = index + 1) begin
          if (offset == SHADOW_OFFSET[index*OFFSET_W+:OFFSET_W]) begin
            hit   = 1'b1;
            rdata = shadow_q[index*DATA_W+:DATA_W];
          end
        end
        for (index = 0; index < DIRECT_N; index = index + 1) begin
          if (offset == DIRECT_OFFSET[index*OFFSET_W+:OFFSET_W]) begin
            hit   = 1'b1;
            rdata = direct_q[index*DATA_W+:DATA_W];
          end
        end
        for (index = 0; index < CNT_N; index = index + 1) begin
          if (offset == CNT_OFFSET[index*OFFSET_W+:OFFSET_W]) begin
            hit   = 1'b1;
            rdata = count_q[index*DATA_W+:DATA_W];
          end
        end
      end

      assign ch_hit[ch] = hit && ch_sel;
      assign ch_rdata[ch*DATA_W+:DATA_W] = rdata;

      // outputs
      assign reg_ch_ctrl[ch*CTRL_W+:CTRL_W] = ctrl_q;
      assign reg_commit_apply[ch] = apply_q;
      assign reg_ch_sf[ch*DATA_W+:DATA_W] = active_q[SH_SF*DATA_W+:DATA_W];
      assign reg_ch_srch[ch*DATA_W+:DATA_W] = active_q[SH_SRCH*DATA_W+:DATA_W];
      assign reg_ch_theta[ch*DATA_W+:DATA_W] = active_q[SH_THETA*DATA_W+:DATA_W];
      assign reg_ch_srch_code[ch*DATA_W+:DATA_W] = active_q[SH_SRCH_CODE*DATA_W+:DATA_W];
      assign reg_ch_fll[ch*DATA_W+:DATA_W] = active_q[SH_FLL*DATA_W+:DATA_W];
      assign reg_ch_loop0[ch*DATA_W+:DATA_W] = active_q[SH_LOOP0*DATA_W+:DATA_W];
      assign reg_ch_loop1[ch*DATA_W+:DATA_W] = active_q[SH_LOOP1*DATA_W+:DATA_W];
      assign reg_ch_loop2[ch*DATA_W+:DATA_W] = active_q[SH_LOOP2*DATA_W+:DATA_W];
      assign reg_ch_trk[ch*DATA_W+:DATA_W] = active_q[SH_TRK*DATA_W+:DATA_W];
      assign reg_ch_frame[ch*DATA_W+:DATA_W] = active_q[SH_FRAME*DATA_W+:DATA_W];
      assign reg_ch_aos[ch*DATA_W+:DATA_W] = active_q[SH_AOS*DATA_W+:DATA_W];
      assign reg_ch_code_taps[ch*DATA_W+:DATA_W] = direct_q[DI_CODE_TAPS*DATA_W+:DATA_W];
      assign reg_ch_code_init[ch*DATA_W+:DATA_W] = direct_q[DI_CODE_INIT*DATA_W+:DATA_W];
      assign reg_ch_agc[ch*DATA_W+:DATA_W] = direct_q[DI_AGC*DATA_W+:DATA_W];
      assign reg_ch_limits[ch*DATA_W+:DATA_W] = direct_q[DI_LIMITS*DATA_W+:DATA_W];
      assign reg_ch_dop_centre[ch*DATA_W+:DATA_W] = direct_q[DI_DOP_CENTRE*DATA_W+:DATA_W];
    end
  endgenerate

  // read mux and response
  reg                  any_hit;
  reg     [DATA_W-1:0] any_rdata;
  integer              unit;

  always @(*) begin
    any_hit   = global_hit;
    any_rdata = global_rdata & {DATA_W{global_hit}};
    for (unit = 0; unit < RING_N; unit = unit + 1) begin
      any_hit   = any_hit | ring_hit[unit];
      any_rdata = any_rdata | (ring_rdata[unit*DATA_W+:DATA_W] & {DATA_W{ring_hit[unit]}});
    end
    for (unit = 0; unit < NCH; unit = unit + 1) begin
      any_hit   = any_hit | ch_hit[unit];
      any_rdata = any_rdata | (ch_rdata[unit*DATA_W+:DATA_W] & {DATA_W{ch_hit[unit]}});
    end
  end

  // Read data and the error flag are taken from the address one cycle ahead,
  // in the setup phase or a wait state, so that no path runs from PADDR to
  // PRDATA or PSLVERR through the decoder.
  reg  [DATA_W-1:0] read_q;
  reg               error_q;
  wire              apb_pending = psel && !(penable && ready_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= {DATA_W{1'b0}};
      error_q <= 1'b0;
    end else if (apb_pending) begin
      read_q  <= pwrite ? {DATA_W{1'b0}} : any_rdata;
      error_q <= !any_hit;
    end else begin
      read_q  <= {DATA_W{1'b0}};
      error_q <= 1'b0;
    end
  end

  assign pready  = ready_q;
  assign pslverr = apb_access && error_q;
  assign prdata  = read_q;

endmodule
