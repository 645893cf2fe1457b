// Register block of one receive channel. Rate registers are written to a
// shadow copy and moved to the active copy by a commit, at the next symbol
// boundary while the channel tracks and at once in any other state. Every
// writable word carries a parity bit, and a scrub takes one word at a time
// through the read mux and checks it in the next cycle.
module gb_regs_ch #(
    parameter WEAK_EN = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             ch_sel,
    input  wire             ch_write,
    input  wire [      7:0] offset,
    input  wire [     31:0] pwdata,
    input  wire [     31:0] byte_mask,
    input  wire             write_parity,
    input  wire             enable_write,
    input  wire             enable_value,
    input  wire [      5:0] scrub_word,
    input  wire             scrub_turn,
    input  wire [      2:0] seq_state,
    input  wire             sym_boundary,
    input  wire [ 6*32-1:0] ro_words,
    input  wire [     12:0] cnt_evt,
    input  wire [ 4*32-1:0] weak_stat,
    output wire [      7:0] ctrl,
    output wire             commit_apply,
    output wire [11*32-1:0] active,
    output wire [ 5*32-1:0] direct,
    output wire [ 3*32-1:0] weak_cfg,
    output wire             hit,
    output wire [     31:0] rdata,
    output wire [     31:0] write_mask,
    output wire [     33:0] par_fail,
    output wire [     33:0] par_write
);

  // shared headers, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam DATA_W = GB_APB_DATA_W;
  localparam OFFSET_W = 8;
  localparam CNT_N = 13;
  localparam SHADOW_N = 11;
  localparam DIRECT_N = 5;
  localparam WEAK_N = 3;
  localparam STAT_N = 4;
  localparam CTRL_W = 8;
  localparam [CTRL_W-1:0] CTRL_MASK = 8'hF3;

  // shadowed timing words
  localparam SH_SF = 0;
  localparam SH_FRAME = 9;
  localparam SH_AOS = 10;

  // parity word numbers
  localparam PAR_CTRL = 0;
  localparam PAR_SHADOW = 1;
  localparam PAR_ACTIVE = 12;
  localparam PAR_DIRECT = 23;
  localparam PAR_WEAK_SHADOW = 28;
  localparam PAR_WEAK_ACTIVE = 31;
  localparam PAR_N = 34;
  localparam SCRUB_W = 6;

  // read-only words in ro_words order
  localparam RO_STATUS = 0;
  localparam RO_DOPPLER = 1;
  localparam RO_CODE_RATE = 2;
  localparam RO_CODE_PHASE = 3;
  localparam RO_SRCH_RESULT = 4;
  localparam RO_AGC_GAIN = 5;

  // shadowed registers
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
    REG_CH_CNT_TC_EMPTY,
    REG_CH_CNT_TC_ABANDON,
    REG_CH_CNT_TC_CB_REJ,
    REG_CH_CNT_TC_CB_CORR,
    REG_CH_CNT_TC_CB_OK,
    REG_CH_CNT_TC_CLTU,
    REG_CH_CNT_RESYNC,
    REG_CH_CNT_DROP_FAIL,
    REG_CH_CNT_DROP_LOCK,
    REG_CH_CNT_DROP_SLOT,
    REG_CH_CNT_HDR_FAIL,
    REG_CH_CNT_CRC_FAIL,
    REG_CH_CNT_FRAMES
  };

  // entry-search settings
  localparam [WEAK_N*OFFSET_W-1:0] WEAK_OFFSET = {REG_CH_WEAK2, REG_CH_WEAK1, REG_CH_WEAK0};
  localparam [WEAK_N*DATA_W-1:0] WEAK_MASK = {
    REG_CH_WEAK2_MASK, REG_CH_WEAK1_MASK, REG_CH_WEAK0_MASK
  };
  localparam [WEAK_N*DATA_W-1:0] WEAK_RST = {REG_CH_WEAK2_RST, REG_CH_WEAK1_RST, REG_CH_WEAK0_RST};
  localparam [STAT_N*OFFSET_W-1:0] STAT_OFFSET = {
    REG_CH_WEAK_SPREAD, REG_CH_WEAK_MEAN, REG_CH_WEAK_PEAK, REG_CH_WEAK_RESULT
  };

  function [DATA_W-1:0] write_merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] new_value;
    input [DATA_W-1:0] lane_mask;
    begin
      write_merge = (old_value & ~lane_mask) | (new_value & lane_mask);
    end
  endfunction

  integer index;

  reg [CTRL_W-1:0] ctrl_q;
  reg ctrl_par_q;
  reg pending_q;
  reg apply_q;
  reg [SHADOW_N*DATA_W-1:0] shadow_q;
  reg [SHADOW_N-1:0] shadow_par_q;
  reg [SHADOW_N*DATA_W-1:0] active_q;
  reg [SHADOW_N-1:0] active_par_q;
  reg [DIRECT_N*DATA_W-1:0] direct_q;
  reg [DIRECT_N-1:0] direct_par_q;
  reg [CNT_N*DATA_W-1:0] count_q;
  reg [SHADOW_N-1:0] shadow_write;
  reg [DIRECT_N-1:0] direct_write;
  reg [SHADOW_N*DATA_W-1:0] shadow_new;
  reg [DIRECT_N*DATA_W-1:0] direct_new;
  reg [DATA_W-1:0] mask_sel;
  reg ch_hit;
  reg [DATA_W-1:0] ch_rdata;
  reg [OFFSET_W-1:0] read_offset;

  wire wr_ctrl = ch_write && (offset == REG_CH_CTRL);
  wire [DATA_W-1:0] ctrl_merged = write_merge(
      {{(DATA_W - CTRL_W) {1'b0}}, ctrl_q}, pwdata, byte_mask
  );
  wire [CTRL_W-1:0] ctrl_new = ctrl_merged[CTRL_W-1:0] & CTRL_MASK;
  wire commit_write = wr_ctrl && ctrl_merged[CH_CTRL_COMMIT];
  wire in_track = (seq_state == GB_SEQ_TRACK);
  wire apply_now = pending_q && (!in_track || sym_boundary);
  wire [DATA_W-1:0] active_sf = active_q[SH_SF*DATA_W+:DATA_W];
  wire [DATA_W-1:0] active_frame = active_q[SH_FRAME*DATA_W+:DATA_W];
  wire [DATA_W-1:0] active_aos = active_q[SH_AOS*DATA_W+:DATA_W];

  // The stored words are compared, parity aside. A commit that repairs an
  // upset active SF, frame or AOS word therefore restarts the sync chain,
  // because the channel really was running on another value.
  wire sync_change = (shadow_q[SH_SF*DATA_W+:DATA_W] != active_sf) ||
      (shadow_q[SH_FRAME*DATA_W+:DATA_W] != active_frame) ||
      (shadow_q[SH_AOS*DATA_W+:DATA_W] != active_aos);
  wire [DATA_W-1:0] ro_status = ro_words[RO_STATUS*DATA_W+:DATA_W];

  // write decode
  always @(*) begin
    mask_sel = {DATA_W{1'b1}};
    if (offset == REG_CH_CTRL) begin
      mask_sel = {{(DATA_W - CTRL_W) {1'b0}}, CTRL_MASK};
    end
    for (index = 0; index < SHADOW_N; index = index + 1) begin
      shadow_write[index] = ch_write && (offset == SHADOW_OFFSET[index*OFFSET_W+:OFFSET_W]);
      shadow_new[index*DATA_W+:DATA_W] = write_merge(shadow_q[index*DATA_W+:DATA_W], pwdata,
                                                     byte_mask) & SHADOW_MASK[index*DATA_W+:DATA_W];
      if (offset == SHADOW_OFFSET[index*OFFSET_W+:OFFSET_W]) begin
        mask_sel = SHADOW_MASK[index*DATA_W+:DATA_W];
      end
    end
    for (index = 0; index < DIRECT_N; index = index + 1) begin
      direct_write[index] = ch_write && (offset == DIRECT_OFFSET[index*OFFSET_W+:OFFSET_W]);
      direct_new[index*DATA_W+:DATA_W] = write_merge(direct_q[index*DATA_W+:DATA_W], pwdata,
                                                     byte_mask) & DIRECT_MASK[index*DATA_W+:DATA_W];
      if (offset == DIRECT_OFFSET[index*OFFSET_W+:OFFSET_W]) begin
        mask_sel = DIRECT_MASK[index*DATA_W+:DATA_W];
      end
    end
    for (index = 0; index < WEAK_N; index = index + 1) begin
      if (WEAK_EN != 0 && offset == WEAK_OFFSET[index*OFFSET_W+:OFFSET_W]) begin
        mask_sel = WEAK_MASK[index*DATA_W+:DATA_W];
      end
    end
  end

  // Commit. The active copy takes the shadow's stored parity, so that an
  // upset shadow word stays visible after the copy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      apply_q   <= 1'b0;
      active_q  <= SHADOW_RST;
      for (index = 0; index < SHADOW_N; index = index + 1) begin
        active_par_q[index] <= ^SHADOW_RST[index*DATA_W+:DATA_W];
      end
    end else begin
      apply_q <= apply_now && sync_change;
      if (commit_write) begin
        pending_q <= 1'b1;
      end else if (apply_now) begin
        pending_q <= 1'b0;
      end
      if (apply_now) begin
        active_q <= shadow_q;
        active_par_q <= shadow_par_q;
      end
    end
  end

  // software writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= {CTRL_W{1'b0}};
      ctrl_par_q <= 1'b0;
      shadow_q <= SHADOW_RST;
      direct_q <= DIRECT_RST;
      for (index = 0; index < SHADOW_N; index = index + 1) begin
        shadow_par_q[index] <= ^SHADOW_RST[index*DATA_W+:DATA_W];
      end
      for (index = 0; index < DIRECT_N; index = index + 1) begin
        direct_par_q[index] <= ^DIRECT_RST[index*DATA_W+:DATA_W];
      end
    end else begin
      if (wr_ctrl) begin
        ctrl_q <= ctrl_new;
        ctrl_par_q <= write_parity;
      end

      // A CH_ENABLE write flips the parity bit along with ENABLE, so a word
      // that already fails keeps failing and its upset is still reported.
      if (enable_write) begin
        ctrl_q[CH_CTRL_ENABLE] <= enable_value;
        ctrl_par_q <= ctrl_par_q ^ (ctrl_q[CH_CTRL_ENABLE] ^ enable_value);
      end
      for (index = 0; index < SHADOW_N; index = index + 1) begin
        if (shadow_write[index]) begin
          shadow_q[index*DATA_W+:DATA_W] <= shadow_new[index*DATA_W+:DATA_W];
          shadow_par_q[index] <= write_parity;
        end
      end
      for (index = 0; index < DIRECT_N; index = index + 1) begin
        if (direct_write[index]) begin
          direct_q[index*DATA_W+:DATA_W] <= direct_new[index*DATA_W+:DATA_W];
          direct_par_q[index] <= write_parity;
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
        if (cnt_evt[index]) begin
          count_q[index*DATA_W+:DATA_W] <= count_q[index*DATA_W+:DATA_W] + 1'b1;
        end
      end
    end
  end

  // Parity scrub of the word named by scrub_word. In a scrub turn the read
  // mux serves the scrub, so a word that software can read is taken from it
  // and only the active copies need a mux of their own.
  reg  [         OFFSET_W-1:0] scrub_offset;
  reg                          scrub_active;
  reg  [           DATA_W-1:0] active_sel;
  reg                          parity_sel;
  reg  [            PAR_N-1:0] fail;
  reg  [            PAR_N-1:0] written;
  reg  [             DATA_W:0] scrub_sel;
  wire [WEAK_N*(DATA_W+1)-1:0] weak_shadow_words;
  wire [WEAK_N*(DATA_W+1)-1:0] weak_active_words;
  wire [           WEAK_N-1:0] weak_shadow_write;
  wire [           WEAK_N-1:0] weak_active_write;
  wire [                 31:0] scrub_at = {{(32 - SCRUB_W) {1'b0}}, scrub_word};

  always @(*) begin
    scrub_offset = REG_CH_CTRL;
    scrub_active = 1'b0;
    active_sel   = {DATA_W{1'b0}};
    parity_sel   = ctrl_par_q;
    for (index = 0; index < SHADOW_N; index = index + 1) begin
      if (scrub_at == PAR_SHADOW + index) begin
        scrub_offset = SHADOW_OFFSET[index*OFFSET_W+:OFFSET_W];
        parity_sel   = shadow_par_q[index];
      end
      if (scrub_at == PAR_ACTIVE + index) begin
        scrub_active = 1'b1;
        active_sel   = active_q[index*DATA_W+:DATA_W];
        parity_sel   = active_par_q[index];
      end
    end
    for (index = 0; index < DIRECT_N; index = index + 1) begin
      if (scrub_at == PAR_DIRECT + index) begin
        scrub_offset = DIRECT_OFFSET[index*OFFSET_W+:OFFSET_W];
        parity_sel   = direct_par_q[index];
      end
    end
    for (index = 0; index < WEAK_N; index = index + 1) begin
      if (scrub_at == PAR_WEAK_SHADOW + index) begin
        scrub_offset = WEAK_OFFSET[index*OFFSET_W+:OFFSET_W];
        parity_sel   = weak_shadow_words[index*(DATA_W+1)+DATA_W];
      end
      if (scrub_at == PAR_WEAK_ACTIVE + index) begin
        scrub_active = 1'b1;
        active_sel   = weak_active_words[index*(DATA_W+1)+:DATA_W];
        parity_sel   = weak_active_words[index*(DATA_W+1)+DATA_W];
      end
    end
    read_offset = scrub_turn ? scrub_offset : offset;
  end

  always @(*) begin
    scrub_sel = {parity_sel, scrub_active ? active_sel : ch_rdata};
  end

  // Scrub sample, checked one cycle later. Registering the word keeps the
  // bus address out of the parity tree. A sample whose word is written in
  // its own cycle is dropped, and a write in the next cycle wins through
  // par_write, so a rewritten word is never reported.
  reg               sample_valid_q;
  reg [SCRUB_W-1:0] sample_word_q;
  reg [   DATA_W:0] sample_q;
  reg               sample_written;

  always @(*) begin
    sample_written = 1'b0;
    for (index = 0; index < PAR_N; index = index + 1) begin
      if (scrub_at == index) begin
        sample_written = written[index];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q <= 1'b0;
      sample_word_q  <= {SCRUB_W{1'b0}};
      sample_q       <= {(DATA_W + 1) {1'b0}};
    end else begin
      sample_valid_q <= scrub_turn && !sample_written;
      if (scrub_turn) begin
        sample_word_q <= scrub_word;
        sample_q      <= scrub_sel;
      end
    end
  end

  wire scrub_fail = ^sample_q;
  wire [31:0] sample_at = {{(32 - SCRUB_W) {1'b0}}, sample_word_q};

  always @(*) begin
    fail = {PAR_N{1'b0}};
    for (index = 0; index < PAR_N; index = index + 1) begin
      fail[index] = sample_valid_q && scrub_fail && (sample_at == index);
    end
  end

  always @(*) begin
    written = {PAR_N{1'b0}};
    written[PAR_CTRL] = wr_ctrl;
    for (index = 0; index < SHADOW_N; index = index + 1) begin
      written[PAR_SHADOW+index] = shadow_write[index];
      written[PAR_ACTIVE+index] = apply_now;
    end
    for (index = 0; index < DIRECT_N; index = index + 1) begin
      written[PAR_DIRECT+index] = direct_write[index];
    end
    written[PAR_WEAK_SHADOW+:WEAK_N] = weak_shadow_write;
    written[PAR_WEAK_ACTIVE+:WEAK_N] = weak_active_write;
  end

  // entry-search words, large build only
  wire [DATA_W-1:0] weak_rdata;

  generate
    if (WEAK_EN != 0) begin : g_weak
      reg [WEAK_N*DATA_W-1:0] weak_shadow_q;
      reg [WEAK_N-1:0] weak_shadow_par_q;
      reg [WEAK_N*DATA_W-1:0] weak_active_q;
      reg [WEAK_N-1:0] weak_active_par_q;
      reg [WEAK_N-1:0] weak_write;
      reg [WEAK_N*DATA_W-1:0] weak_new;
      reg [WEAK_N*(DATA_W+1)-1:0] shadow_words;
      reg [WEAK_N*(DATA_W+1)-1:0] active_words;
      reg [DATA_W-1:0] stat_rdata;
      integer entry;

      always @(*) begin
        for (entry = 0; entry < WEAK_N; entry = entry + 1) begin
          weak_write[entry] = ch_write && (offset == WEAK_OFFSET[entry*OFFSET_W+:OFFSET_W]);
          weak_new[entry*DATA_W+:DATA_W] = write_merge(weak_shadow_q[entry*DATA_W+:DATA_W], pwdata,
                                                       byte_mask) & WEAK_MASK[entry*DATA_W+:DATA_W];
          shadow_words[entry*(DATA_W+1)+:DATA_W+1] = {
            weak_shadow_par_q[entry], weak_shadow_q[entry*DATA_W+:DATA_W]
          };
          active_words[entry*(DATA_W+1)+:DATA_W+1] = {
            weak_active_par_q[entry], weak_active_q[entry*DATA_W+:DATA_W]
          };
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          weak_shadow_q <= WEAK_RST;
          weak_active_q <= WEAK_RST;
          for (entry = 0; entry < WEAK_N; entry = entry + 1) begin
            weak_shadow_par_q[entry] <= ^WEAK_RST[entry*DATA_W+:DATA_W];
            weak_active_par_q[entry] <= ^WEAK_RST[entry*DATA_W+:DATA_W];
          end
        end else begin
          for (entry = 0; entry < WEAK_N; entry = entry + 1) begin
            if (weak_write[entry]) begin
              weak_shadow_q[entry*DATA_W+:DATA_W] <= weak_new[entry*DATA_W+:DATA_W];
              weak_shadow_par_q[entry] <= write_parity;
            end
          end
          if (apply_now) begin
            weak_active_q <= weak_shadow_q;
            weak_active_par_q <= weak_shadow_par_q;
          end
        end
      end

      always @(*) begin
        stat_rdata = {DATA_W{1'b0}};
        for (entry = 0; entry < WEAK_N; entry = entry + 1) begin
          if (read_offset == WEAK_OFFSET[entry*OFFSET_W+:OFFSET_W]) begin
            stat_rdata = weak_shadow_q[entry*DATA_W+:DATA_W];
          end
        end
        for (entry = 0; entry < STAT_N; entry = entry + 1) begin
          if (read_offset == STAT_OFFSET[entry*OFFSET_W+:OFFSET_W]) begin
            stat_rdata = weak_stat[entry*DATA_W+:DATA_W];
          end
        end
      end

      assign weak_rdata = stat_rdata;

      assign weak_cfg = weak_active_q;
      assign weak_shadow_words = shadow_words;
      assign weak_active_words = active_words;
      assign weak_shadow_write = weak_write;
      assign weak_active_write = {WEAK_N{apply_now}};

    end else begin : g_no_weak

      // The small build has no entry search, so its results are not read.
      // verilator lint_off UNUSEDSIGNAL
      wire stat_unused = &{1'b0, weak_stat};
      // verilator lint_on UNUSEDSIGNAL

      assign weak_rdata = {DATA_W{1'b0}};

      assign weak_cfg = {(WEAK_N * DATA_W) {1'b0}};
      assign weak_shadow_words = {(WEAK_N * (DATA_W + 1)) {1'b0}};
      assign weak_active_words = {(WEAK_N * (DATA_W + 1)) {1'b0}};
      assign weak_shadow_write = {WEAK_N{1'b0}};
      assign weak_active_write = {WEAK_N{1'b0}};
    end
  endgenerate

  // Bus decode, kept apart from the read mux, which the scrub borrows in the
  // setup cycle of a write.
  always @(*) begin
    ch_hit = 1'b0;
    case (offset)
      REG_CH_CTRL, REG_CH_STATUS, REG_CH_DOPPLER, REG_CH_CODE_RATE, REG_CH_CODE_PHASE,
          REG_CH_SRCH_RESULT, REG_CH_AGC_GAIN:
      ch_hit = 1'b1;
      default: ;
    endcase
    for (index = 0; index < SHADOW_N; index = index + 1) begin
      if (offset == SHADOW_OFFSET[index*OFFSET_W+:OFFSET_W]) ch_hit = 1'b1;
    end
    for (index = 0; index < DIRECT_N; index = index + 1) begin
      if (offset == DIRECT_OFFSET[index*OFFSET_W+:OFFSET_W]) ch_hit = 1'b1;
    end
    for (index = 0; index < CNT_N; index = index + 1) begin
      if (offset == CNT_OFFSET[index*OFFSET_W+:OFFSET_W]) ch_hit = 1'b1;
    end
    for (index = 0; index < WEAK_N; index = index + 1) begin
      if (WEAK_EN != 0 && offset == WEAK_OFFSET[index*OFFSET_W+:OFFSET_W]) ch_hit = 1'b1;
    end
    for (index = 0; index < STAT_N; index = index + 1) begin
      if (WEAK_EN != 0 && offset == STAT_OFFSET[index*OFFSET_W+:OFFSET_W]) ch_hit = 1'b1;
    end
  end

  // channel read mux
  always @(*) begin
    ch_rdata = {DATA_W{1'b0}};
    case (read_offset)
      REG_CH_CTRL: begin
        ch_rdata = {{(DATA_W - CTRL_W) {1'b0}}, ctrl_q};
      end
      REG_CH_STATUS: begin
        ch_rdata = ro_status;
        ch_rdata[CH_STATUS_COMMIT_PENDING] = ro_status[CH_STATUS_COMMIT_PENDING] | pending_q;
      end
      REG_CH_DOPPLER: begin
        ch_rdata = ro_words[RO_DOPPLER*DATA_W+:DATA_W];
      end
      REG_CH_CODE_RATE: begin
        ch_rdata = ro_words[RO_CODE_RATE*DATA_W+:DATA_W];
      end
      REG_CH_CODE_PHASE: begin
        ch_rdata = ro_words[RO_CODE_PHASE*DATA_W+:DATA_W];
      end
      REG_CH_SRCH_RESULT: begin
        ch_rdata = ro_words[RO_SRCH_RESULT*DATA_W+:DATA_W];
      end
      REG_CH_AGC_GAIN: begin
        ch_rdata = ro_words[RO_AGC_GAIN*DATA_W+:DATA_W];
      end
      default: begin
        ch_rdata = weak_rdata;
      end
    endcase
    for (index = 0; index < SHADOW_N; index = index + 1) begin
      if (read_offset == SHADOW_OFFSET[index*OFFSET_W+:OFFSET_W]) begin
        ch_rdata = shadow_q[index*DATA_W+:DATA_W];
      end
    end
    for (index = 0; index < DIRECT_N; index = index + 1) begin
      if (read_offset == DIRECT_OFFSET[index*OFFSET_W+:OFFSET_W]) begin
        ch_rdata = direct_q[index*DATA_W+:DATA_W];
      end
    end
    for (index = 0; index < CNT_N; index = index + 1) begin
      if (read_offset == CNT_OFFSET[index*OFFSET_W+:OFFSET_W]) begin
        ch_rdata = count_q[index*DATA_W+:DATA_W];
      end
    end
  end

  assign hit = ch_hit && ch_sel;
  assign rdata = ch_rdata;
  assign write_mask = ch_sel ? mask_sel : {DATA_W{1'b1}};
  assign ctrl = ctrl_q;
  assign commit_apply = apply_q;
  assign active = active_q;
  assign direct = direct_q;
  assign par_fail = fail;
  assign par_write = written;

endmodule
