// Shared FFT engine: an in-place radix-2 decimation-in-time transform of 128
// to 16,384 points over four single-port banks, two points per word. Reads of
// a butterfly's two points go out in even cycles and the results come back in
// odd cycles, so the banks never see a read and a write together. Stage 0 runs
// two twiddle-free butterflies per read. The job arbiter decides which client
// port the engine listens to.
module gb_fft #(
    parameter NCH = 2,
    parameter WEAK_EN = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH-1:0] seq_fll_req,
    input wire weak_req,
    input wire [NCH-1:0] seq_abort,
    output wire fft_fll_grant,
    output wire [0:0] fft_grant_chan,
    output wire fft_weak_grant,
    output wire fft_busy,
    input wire fqa_release,
    input wire fqa_wr_valid,
    input wire [13:0] fqa_wr_addr,
    input wire [31:0] fqa_wr_data,
    input wire fqa_start,
    input wire [3:0] fqa_log2n,
    input wire fqa_scale_fixed,
    input wire [13:0] fqa_sched,
    input wire fqa_rd_valid,
    input wire [13:0] fqa_rd_addr,
    input wire weak_release,
    input wire weak_wr_valid,
    input wire [13:0] weak_wr_addr,
    input wire [31:0] weak_wr_data,
    input wire weak_start,
    input wire [3:0] weak_log2n,
    input wire [13:0] weak_base,
    input wire weak_scale_fixed,
    input wire [13:0] weak_sched,
    input wire weak_rd_valid,
    input wire [13:0] weak_rd_addr,
    output wire fft_wr_ready,
    output wire fft_done,
    output wire [4:0] fft_exponent,
    output wire fft_rd_ready,
    output wire fft_rd_data_valid,
    output wire [31:0] fft_rd_data,
    output wire [NCH-1:0] fft_abort_ack,
    output wire fft_illegal,
    output wire [NCH-1:0] fft_fault
);

  // shared header, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam ADDR_W = GB_FFT_ADDR_W;
  localparam PT_W = GB_FFT_PT_W;
  localparam WORD_W = 2 * PT_W;
  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam DEPTH = 2048;
  localparam WADDR_W = 11;
  localparam LOG_W = 4;
  localparam SLOT_W = ADDR_W - 1;
  localparam TWIDX_W = 13;
  localparam TW_W = 18;
  localparam EXP_W = GB_FFT_EXP_W;
  localparam [LOG_W-1:0] LOG_MIN = 4'd7;
  localparam [LOG_W-1:0] LOG_MAX = 4'd14;
  localparam signed [TW_W-1:0] TW_ONE = 18'sd65536;
  localparam signed [TW_W-1:0] TW_ZERO = 18'sd0;
  localparam signed [15:0] BIG_HI = 16'sd8191;
  localparam signed [15:0] BIG_LO = -16'sd8192;

  // bank, word and half of a point
  function automatic [BANK_W-1:0] bank_of;
    input [ADDR_W-1:0] point;
    begin
      bank_of = {point[ADDR_W-1], ^point[ADDR_W-1:1]};
    end
  endfunction

  // The bank bits of the point are not part of the word address.
  // verilator lint_off UNUSEDSIGNAL
  function automatic [WADDR_W-1:0] word_of;
    input [ADDR_W-1:0] point;
    begin
      word_of = point[WADDR_W:1];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic [LOG_W-1:0] clamp_log2n;
    input [LOG_W-1:0] log2n;
    begin
      if (log2n < LOG_MIN) clamp_log2n = LOG_MIN;
      else if (log2n > LOG_MAX) clamp_log2n = LOG_MAX;
      else clamp_log2n = log2n;
    end
  endfunction

  function automatic [ADDR_W-1:0] low_mask;
    input [LOG_W-1:0] log2n;
    begin
      low_mask = ~({ADDR_W{1'b1}} << log2n);
    end
  endfunction

  function automatic [ADDR_W-1:0] bitrev;
    input [ADDR_W-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < ADDR_W; bit_index = bit_index + 1) begin
        bitrev[bit_index] = value[ADDR_W-1-bit_index];
      end
    end
  endfunction

  function automatic part_big;
    input [PT_W-1:0] point;
    reg signed [15:0] re;
    reg signed [15:0] im;
    begin
      re = point[31:16];
      im = point[15:0];
      part_big = (re > BIG_HI) || (re < BIG_LO) || (im > BIG_HI) || (im < BIG_LO);
    end
  endfunction

  // arbiter
  wire arb_own_fll;
  wire arb_own_weak;
  wire arb_job_end;
  wire arb_bad;
  wire eng_bad;
  wire fft_bad = arb_bad || eng_bad;

  gb_fft_arb #(
      .NCH(NCH),
      .WEAK_EN(WEAK_EN)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fll_req(seq_fll_req),
      .weak_req(weak_req),
      .seq_abort(seq_abort),
      .fqa_release(fqa_release),
      .weak_release(weak_release),
      .fft_bad(fft_bad),
      .arb_fll_grant(fft_fll_grant),
      .arb_grant_chan(fft_grant_chan),
      .arb_weak_grant(fft_weak_grant),
      .arb_busy(fft_busy),
      .arb_abort_ack(fft_abort_ack),
      .arb_own_fll(arb_own_fll),
      .arb_own_weak(arb_own_weak),
      .arb_job_end(arb_job_end),
      .arb_bad(arb_bad)
  );

  // client port of the owner
  wire use_weak = arb_own_weak && (WEAK_EN != 0);
  wire cl_wr_valid = use_weak ? weak_wr_valid : (arb_own_fll && fqa_wr_valid);
  wire [ADDR_W-1:0] cl_wr_addr = use_weak ? weak_wr_addr : fqa_wr_addr;
  wire [PT_W-1:0] cl_wr_data = use_weak ? weak_wr_data : fqa_wr_data;
  wire cl_start = use_weak ? weak_start : (arb_own_fll && fqa_start);
  wire [LOG_W-1:0] cl_log2n = clamp_log2n(use_weak ? weak_log2n : fqa_log2n);
  wire cl_fixed = use_weak ? weak_scale_fixed : fqa_scale_fixed;
  wire [ADDR_W-1:0] cl_sched = use_weak ? weak_sched : fqa_sched;
  wire [ADDR_W-1:0] cl_base = use_weak ? weak_base : {ADDR_W{1'b0}};
  wire cl_rd_valid = use_weak ? weak_rd_valid : (arb_own_fll && fqa_rd_valid);
  wire [ADDR_W-1:0] cl_rd_addr = use_weak ? weak_rd_addr : fqa_rd_addr;

  reg eng_run;
  reg [ADDR_W-1:0] eng_base;
  reg [LOG_W-1:0] eng_log2n;
  wire eng_owned = arb_own_fll || use_weak;
  wire eng_open = eng_owned && !eng_run && !arb_job_end && !fft_bad;

  // A weak job may store its next bit in the half that is not being
  // transformed. We drop a client write into the running half so that it
  // cannot corrupt the transform, and the checker flags it as an error.
  wire eng_fill = use_weak && eng_run && !arb_job_end && !fft_bad;
  wire eng_half = eng_base[ADDR_W-1];
  wire cl_wr_clash = eng_fill && ((eng_log2n == LOG_MAX) || (cl_wr_addr[ADDR_W-1] == eng_half));

  assign fft_wr_ready = eng_open || eng_fill;
  assign fft_rd_ready = eng_open && !cl_wr_valid;

  wire cl_wr_go = cl_wr_valid && (eng_open || eng_fill) && !cl_wr_clash;
  wire cl_rd_go = cl_rd_valid && eng_open && !cl_wr_valid;
  wire cl_start_go = cl_start && eng_open;

  // write address in bit-reversed order
  wire [ADDR_W-1:0] cl_wr_mask = low_mask(cl_log2n);
  wire [ADDR_W-1:0] cl_wr_rev = bitrev(cl_wr_addr & cl_wr_mask) >> (LOG_MAX - cl_log2n);
  wire [ADDR_W-1:0] cl_wr_point = (cl_wr_addr & ~cl_wr_mask) | cl_wr_rev;
  wire cl_wr_big = cl_wr_go && part_big(cl_wr_data);

  // transform setup
  reg eng_fixed;
  reg [ADDR_W-1:0] eng_sched;
  reg eng_in_big;
  reg eng_big;
  reg [EXP_W-1:0] eng_exp;
  reg eng_issuing;
  reg eng_phase;
  reg [LOG_W-1:0] iss_stage;
  reg [SLOT_W-1:0] iss_slot;
  reg [1:0] iss_gap;

  // pipeline control, c0 (read) to c5 (write)
  reg [5:0] pipe_valid;
  reg [ADDR_W-1:0] pipe_p0[0:5];
  reg [ADDR_W-1:0] pipe_p1[0:5];
  reg [5:0] pipe_s0;
  reg [3:0] pipe_sc;
  reg [5:0] pipe_last;
  reg [TWIDX_W-1:0] iss_twiddle;

  wire eng_kill = arb_job_end || fft_bad;
  wire [1:0] lane_big;
  wire eng_big_now = eng_big || (pipe_valid[5] && (lane_big[0] || (pipe_s0[5] && lane_big[1])));

  // slot addresses
  wire iss_go = eng_run && eng_issuing && !eng_phase;
  wire iss_first = (iss_gap == 2'd0) && (iss_slot == {SLOT_W{1'b0}});
  wire iss_stage0 = (iss_stage == {LOG_W{1'b0}});
  wire [SLOT_W-1:0] iss_slot_max = iss_stage0 ? ({SLOT_W{1'b1}} >> (LOG_MAX - eng_log2n + 1'b1))
                                              : ({SLOT_W{1'b1}} >> (LOG_MAX - eng_log2n));
  wire iss_last_slot = (iss_slot == iss_slot_max);
  wire iss_last_stage = (iss_stage == eng_log2n - 1'b1);
  wire [ADDR_W-1:0] iss_span = {{(ADDR_W - 1) {1'b0}}, 1'b1} << iss_stage;
  wire [ADDR_W-1:0] iss_low = iss_span - 1'b1;
  wire [ADDR_W-1:0] iss_slot_wide = {1'b0, iss_slot};
  wire [ADDR_W-1:0] iss_i0 = iss_stage0 ? {iss_slot[SLOT_W-2:0], 2'b00}
                                        : (((iss_slot_wide & ~iss_low) << 1) | (iss_slot_wide & iss_low));
  wire [ADDR_W-1:0] iss_i1 = iss_stage0 ? (iss_i0 | 14'd2) : (iss_i0 | iss_span);
  // The twiddle index is below 2^13 by construction.
  // verilator lint_off UNUSEDSIGNAL
  wire [ADDR_W-1:0] iss_tw_wide = (iss_slot_wide & iss_low) << (4'd13 - iss_stage);
  // verilator lint_on UNUSEDSIGNAL
  wire [15:0] eng_sched_wide = {2'b00, eng_sched};
  wire iss_sc = eng_fixed ? eng_sched_wide[iss_stage] : eng_big_now;

  // sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_run <= 1'b0;
      eng_issuing <= 1'b0;
      eng_phase <= 1'b0;
      iss_stage <= {LOG_W{1'b0}};
      iss_slot <= {SLOT_W{1'b0}};
      iss_gap <= 2'd0;
      eng_log2n <= LOG_MAX;
      eng_fixed <= 1'b0;
      eng_sched <= {ADDR_W{1'b0}};
      eng_base <= {ADDR_W{1'b0}};
      eng_in_big <= 1'b0;
      eng_big <= 1'b0;
      eng_exp <= {EXP_W{1'b0}};
      pipe_valid <= 6'd0;
      pipe_s0 <= 6'd0;
      pipe_sc <= 4'd0;
      pipe_last <= 6'd0;
      iss_twiddle <= {TWIDX_W{1'b0}};
    end else begin
      // input range flag for stage 0
      if (!eng_owned || cl_start_go) begin
        eng_in_big <= 1'b0;
      end else if (cl_wr_big) begin
        eng_in_big <= 1'b1;
      end

      pipe_valid[5:1] <= pipe_valid[4:0];
      pipe_s0[5:1] <= pipe_s0[4:0];
      pipe_sc[3:1] <= pipe_sc[2:0];
      pipe_last[5:1] <= pipe_last[4:0];
      pipe_valid[0] <= 1'b0;

      if (eng_kill) begin
        eng_run <= 1'b0;
        eng_issuing <= 1'b0;
        pipe_valid <= 6'd0;
        if (fft_bad) begin
          eng_phase <= 1'b0;
          iss_stage <= {LOG_W{1'b0}};
          iss_slot  <= {SLOT_W{1'b0}};
          iss_gap   <= 2'd0;
          eng_log2n <= LOG_MAX;
        end
      end else if (cl_start_go) begin
        eng_run <= 1'b1;
        eng_issuing <= 1'b1;
        eng_phase <= 1'b0;
        iss_stage <= {LOG_W{1'b0}};
        iss_slot <= {SLOT_W{1'b0}};
        iss_gap <= 2'd0;
        eng_log2n <= cl_log2n;
        eng_fixed <= cl_fixed;
        eng_sched <= cl_sched;
        eng_base <= cl_base & ~low_mask(cl_log2n);
        eng_big <= eng_in_big || cl_wr_big;
        eng_exp <= {EXP_W{1'b0}};
      end else if (eng_run) begin
        eng_phase <= !eng_phase;
        if (pipe_valid[5] && pipe_last[5]) begin
          eng_run <= 1'b0;
        end
        if (pipe_valid[5] && (lane_big[0] || (pipe_s0[5] && lane_big[1]))) begin
          eng_big <= 1'b1;
        end
        if (iss_go) begin
          if (iss_gap == 2'd0) begin
            pipe_valid[0] <= 1'b1;
            pipe_s0[0] <= iss_stage0;
            pipe_last[0] <= iss_last_stage && iss_last_slot;
            iss_twiddle <= iss_stage0 ? {TWIDX_W{1'b0}} : iss_tw_wide[TWIDX_W-1:0];
            if (iss_first) begin
              pipe_sc[0] <= iss_sc;
              eng_exp <= eng_exp + {{(EXP_W - 1) {1'b0}}, iss_sc};
              eng_big <= 1'b0;
            end else begin
              pipe_sc[0] <= pipe_sc[0];
            end
            if (iss_last_slot) begin
              iss_slot <= {SLOT_W{1'b0}};
              if (iss_last_stage) begin
                eng_issuing <= 1'b0;
              end else begin
                iss_gap <= 2'd2;
              end
            end else begin
              iss_slot <= iss_slot + 1'b1;
            end
          end else begin
            iss_gap <= iss_gap - 1'b1;
            if (iss_gap == 2'd1) begin
              iss_stage <= iss_stage + 1'b1;
            end
          end
        end
      end
    end
  end

  // point addresses follow the control pipeline
  integer pipe_index;

  always @(posedge clk) begin
    if (iss_go) begin
      pipe_p0[0] <= eng_base | iss_i0;
      pipe_p1[0] <= eng_base | iss_i1;
    end
    for (pipe_index = 1; pipe_index < 6; pipe_index = pipe_index + 1) begin
      pipe_p0[pipe_index] <= pipe_p0[pipe_index-1];
      pipe_p1[pipe_index] <= pipe_p1[pipe_index-1];
    end
  end

  // memory banks
  reg [BANKS-1:0] mem_cs;
  reg [BANKS-1:0] mem_we;
  reg [WADDR_W-1:0] mem_addr[0:BANKS-1];
  reg [WORD_W-1:0] mem_wdata[0:BANKS-1];
  reg [WORD_W-1:0] mem_wmask[0:BANKS-1];
  wire [WORD_W-1:0] mem_rdata[0:BANKS-1];

  wire [PT_W-1:0] lane0_x0;
  wire [PT_W-1:0] lane0_x1;
  wire [PT_W-1:0] lane1_x0;
  wire [PT_W-1:0] lane1_x1;

  wire eng_wr5 = pipe_valid[5] && !eng_kill;
  wire [ADDR_W-1:0] wr5_p0 = pipe_p0[5];
  wire [ADDR_W-1:0] wr5_p1 = pipe_p1[5];
  wire [WORD_W-1:0] wr5_data0 = pipe_s0[5] ? {lane0_x1, lane0_x0} : {lane0_x0, lane0_x0};
  wire [WORD_W-1:0] wr5_data1 = pipe_s0[5] ? {lane1_x1, lane1_x0} : {lane0_x1, lane0_x1};
  wire [WORD_W-1:0] wr5_mask0 = pipe_s0[5] ? {WORD_W{1'b1}} :
                                wr5_p0[0] ? {{PT_W{1'b1}}, {PT_W{1'b0}}} : {{PT_W{1'b0}}, {PT_W{1'b1}}};
  wire [WORD_W-1:0] wr5_mask1 = pipe_s0[5] ? {WORD_W{1'b1}} :
                                wr5_p1[0] ? {{PT_W{1'b1}}, {PT_W{1'b0}}} : {{PT_W{1'b0}}, {PT_W{1'b1}}};
  wire [WORD_W-1:0] cl_wr_mask_word = cl_wr_point[0] ? {{PT_W{1'b1}}, {PT_W{1'b0}}} : {{PT_W{1'b0}}, {PT_W{1'b1}}};

  integer bank;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      mem_cs[bank] = 1'b0;
      mem_we[bank] = 1'b0;
      mem_addr[bank] = {WADDR_W{1'b0}};
      mem_wdata[bank] = {WORD_W{1'b0}};
      if (eng_wr5 && bank_of(wr5_p0) == bank[BANK_W-1:0]) begin
        mem_cs[bank] = 1'b1;
        mem_we[bank] = 1'b1;
        mem_addr[bank] = word_of(wr5_p0);
        mem_wdata[bank] = wr5_data0;
      end else if (eng_wr5 && bank_of(wr5_p1) == bank[BANK_W-1:0]) begin
        mem_cs[bank] = 1'b1;
        mem_we[bank] = 1'b1;
        mem_addr[bank] = word_of(wr5_p1);
        mem_wdata[bank] = wr5_data1;
      end else if (pipe_valid[0] && bank_of(pipe_p0[0]) == bank[BANK_W-1:0]) begin
        mem_cs[bank]   = 1'b1;
        mem_addr[bank] = word_of(pipe_p0[0]);
      end else if (pipe_valid[0] && bank_of(pipe_p1[0]) == bank[BANK_W-1:0]) begin
        mem_cs[bank]   = 1'b1;
        mem_addr[bank] = word_of(pipe_p1[0]);
      end else if (cl_wr_go && bank_of(cl_wr_point) == bank[BANK_W-1:0]) begin
        mem_cs[bank] = 1'b1;
        mem_we[bank] = 1'b1;
        mem_addr[bank] = word_of(cl_wr_point);
        mem_wdata[bank] = {cl_wr_data, cl_wr_data};
      end else if (cl_rd_go && bank_of(cl_rd_addr) == bank[BANK_W-1:0]) begin
        mem_cs[bank]   = 1'b1;
        mem_addr[bank] = word_of(cl_rd_addr);
      end
    end
  end

  // The masks count only where a bank writes, so they are chosen without the
  // abort and the client's handshake, which keeps those off the mask pins. A
  // bank of the engine's writes never takes a client write in the same cycle,
  // because a weak bit is stored in the other half, which is in other banks.
  integer mask_bank;

  always @(*) begin
    for (mask_bank = 0; mask_bank < BANKS; mask_bank = mask_bank + 1) begin
      if (pipe_valid[5] && bank_of(wr5_p0) == mask_bank[BANK_W-1:0]) begin
        mem_wmask[mask_bank] = wr5_mask0;
      end else if (pipe_valid[5] && bank_of(wr5_p1) == mask_bank[BANK_W-1:0]) begin
        mem_wmask[mask_bank] = wr5_mask1;
      end else begin
        mem_wmask[mask_bank] = cl_wr_mask_word;
      end
    end
  end

  genvar bank_gen;
  generate
    for (bank_gen = 0; bank_gen < BANKS; bank_gen = bank_gen + 1) begin : g_bank
      gb_ram_sp #(
          .DEPTH (DEPTH),
          .WIDTH (WORD_W),
          .ADDR_W(WADDR_W)
      ) u_ram (
          .clk(clk),
          .ram_cs(mem_cs[bank_gen]),
          .ram_we(mem_we[bank_gen]),
          .ram_addr(mem_addr[bank_gen]),
          .ram_wdata(mem_wdata[bank_gen]),
          .ram_wmask(mem_wmask[bank_gen]),
          .ram_rdata(mem_rdata[bank_gen])
      );
    end
  endgenerate

  // operands, c1 and c2
  wire [WORD_W-1:0] rd1_word0 = mem_rdata[bank_of(pipe_p0[1])];
  wire [WORD_W-1:0] rd1_word1 = mem_rdata[bank_of(pipe_p1[1])];
  wire [PT_W-1:0] rd1_a = pipe_p0[1][0] ? rd1_word0[WORD_W-1:PT_W] : rd1_word0[PT_W-1:0];
  wire [PT_W-1:0] rd1_b = pipe_s0[1] ? rd1_word0[WORD_W-1:PT_W] :
                          pipe_p1[1][0] ? rd1_word1[WORD_W-1:PT_W] : rd1_word1[PT_W-1:0];

  reg [PT_W-1:0] lane0_a_s2;
  reg [PT_W-1:0] lane0_b_s2;
  reg [PT_W-1:0] lane1_a_s2;
  reg [PT_W-1:0] lane1_b_s2;
  reg [PT_W-1:0] lane0_a_s3;
  reg [PT_W-1:0] lane0_b_s3;
  reg [PT_W-1:0] lane1_a_s3;
  reg [PT_W-1:0] lane1_b_s3;

  always @(posedge clk) begin
    lane0_a_s2 <= rd1_a;
    lane0_b_s2 <= rd1_b;
    lane1_a_s2 <= rd1_word1[PT_W-1:0];
    lane1_b_s2 <= rd1_word1[WORD_W-1:PT_W];
    lane0_a_s3 <= lane0_a_s2;
    lane0_b_s3 <= lane0_b_s2;
    lane1_a_s3 <= lane1_a_s2;
    lane1_b_s3 <= lane1_b_s2;
  end

  // twiddle, ready in c3
  wire signed [TW_W-1:0] tw_re;
  wire signed [TW_W-1:0] tw_im;

  gb_fft_twiddle u_twiddle (
      .clk(clk),
      .tw_index(iss_twiddle),
      .tw_re(tw_re),
      .tw_im(tw_im)
  );

  // butterflies, c3 and c4
  gb_fft_bfly u_lane0 (
      .clk(clk),
      .bfly_a(lane0_a_s3),
      .bfly_b(lane0_b_s3),
      .bfly_wr(tw_re),
      .bfly_wi(tw_im),
      .bfly_sc(pipe_sc[3]),
      .bfly_x0(lane0_x0),
      .bfly_x1(lane0_x1),
      .bfly_big(lane_big[0])
  );

  gb_fft_bfly u_lane1 (
      .clk(clk),
      .bfly_a(lane1_a_s3),
      .bfly_b(lane1_b_s3),
      .bfly_wr(TW_ONE),
      .bfly_wi(TW_ZERO),
      .bfly_sc(pipe_sc[3]),
      .bfly_x0(lane1_x0),
      .bfly_x1(lane1_x1),
      .bfly_big(lane_big[1])
  );

  // legal values of the engine control
  assign eng_bad = (eng_issuing && !eng_run) || (eng_run && !eng_owned) ||
                   ((pipe_valid != 6'd0) && !eng_run) || (iss_gap == 2'd3) ||
                   (eng_run && !eng_issuing && (pipe_valid == 6'd0)) ||
                   (eng_log2n < LOG_MIN) || (eng_log2n > LOG_MAX) ||
                   (eng_issuing && (iss_stage >= eng_log2n));

  // Faults go to the channel of an FLL job. A weak job, or a state that names
  // no single owner, faults every channel.
  wire fft_fault_all = arb_own_weak || (eng_run && !arb_own_fll);
  genvar fault_chan;
  generate
    for (fault_chan = 0; fault_chan < NCH; fault_chan = fault_chan + 1) begin : g_fault
      localparam integer FAULT_INT = fault_chan;
      localparam [0:0] FAULT_ID = FAULT_INT[0:0];
      assign fft_fault[fault_chan] = fft_bad &&
          (fft_fault_all || (arb_own_fll && (fft_grant_chan == FAULT_ID)));
    end
  endgenerate

  assign fft_illegal = fft_bad;

  // done and exponent
  reg eng_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_done <= 1'b0;
    end else begin
      eng_done <= eng_run && pipe_valid[5] && pipe_last[5] && !eng_kill;
    end
  end

  assign fft_done = eng_done;
  assign fft_exponent = eng_exp;

  // client reads, two cycles
  reg rd_valid_s1;
  reg [BANK_W-1:0] rd_bank_s1;
  reg rd_half_s1;
  reg rd_valid_s2;
  reg [PT_W-1:0] rd_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
    end else begin
      rd_valid_s1 <= cl_rd_go;
      rd_valid_s2 <= rd_valid_s1;
    end
  end

  wire [WORD_W-1:0] rd_word_s1 = mem_rdata[rd_bank_s1];

  always @(posedge clk) begin
    rd_bank_s1 <= bank_of(cl_rd_addr);
    rd_half_s1 <= cl_rd_addr[0];
    if (rd_valid_s1) begin
      rd_data_s2 <= rd_half_s1 ? rd_word_s1[WORD_W-1:PT_W] : rd_word_s1[PT_W-1:0];
    end
  end

  assign fft_rd_data_valid = rd_valid_s2;
  assign fft_rd_data = rd_data_s2;

endmodule
