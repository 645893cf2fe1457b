// Frequency path of the DDC. A third-order CIC decimates the mixer output by
// eight, and a half-band filter decimates by two more to 5.12 Msps. The
// half-band works through its taps one per cycle, I first and then Q, so a
// single pre-adder and shift-add multiplier serve both rails.
module gb_ddc_freq #(
    parameter MIX_W = 13
) (
    input wire clk,
    input wire rst_n,
    input wire reg_srst,
    input wire [MIX_W-1:0] ddc_mix_i_s3,
    input wire [MIX_W-1:0] ddc_mix_q_s3,
    output wire ddc_fq_valid,
    output wire [15:0] ddc_fq_i,
    output wire [15:0] ddc_fq_q
);

  // shared header, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam CIC_W = 22;
  localparam CIC_PHASE = 3'd5;
  localparam HB_SUM_W = CIC_W + 1;
  localparam HB_ACC_W = 32;
  localparam HB_SHIFT = 15;
  localparam [HB_ACC_W-1:0] HB_ROUND = 32'd16384;
  localparam signed [HB_ACC_W-HB_SHIFT-1:0] FQ_MAX = 17'sd32767;
  localparam signed [HB_ACC_W-HB_SHIFT-1:0] FQ_MIN = -17'sd32768;

  // CIC integrators and decimation phase
  reg [CIC_W-1:0] ddc_int1_i;
  reg [CIC_W-1:0] ddc_int2_i;
  reg [CIC_W-1:0] ddc_int3_i;
  reg [CIC_W-1:0] ddc_int1_q;
  reg [CIC_W-1:0] ddc_int2_q;
  reg [CIC_W-1:0] ddc_int3_q;
  reg [2:0] ddc_cic_count;
  reg ddc_cic_primed;
  wire [CIC_W-1:0] ddc_mix_i_wide = {{(CIC_W - MIX_W) {ddc_mix_i_s3[MIX_W-1]}}, ddc_mix_i_s3};
  wire [CIC_W-1:0] ddc_mix_q_wide = {{(CIC_W - MIX_W) {ddc_mix_q_s3[MIX_W-1]}}, ddc_mix_q_s3};
  wire ddc_cic_take = (ddc_cic_count == CIC_PHASE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_int1_i <= {CIC_W{1'b0}};
      ddc_int2_i <= {CIC_W{1'b0}};
      ddc_int3_i <= {CIC_W{1'b0}};
      ddc_int1_q <= {CIC_W{1'b0}};
      ddc_int2_q <= {CIC_W{1'b0}};
      ddc_int3_q <= {CIC_W{1'b0}};
      ddc_cic_count <= 3'd0;
      ddc_cic_primed <= 1'b0;
    end else if (reg_srst) begin
      ddc_int1_i <= {CIC_W{1'b0}};
      ddc_int2_i <= {CIC_W{1'b0}};
      ddc_int3_i <= {CIC_W{1'b0}};
      ddc_int1_q <= {CIC_W{1'b0}};
      ddc_int2_q <= {CIC_W{1'b0}};
      ddc_int3_q <= {CIC_W{1'b0}};
      ddc_cic_count <= 3'd0;
      ddc_cic_primed <= 1'b0;
    end else begin
      ddc_int1_i <= ddc_int1_i + ddc_mix_i_wide;
      ddc_int2_i <= ddc_int2_i + ddc_int1_i;
      ddc_int3_i <= ddc_int3_i + ddc_int2_i;
      ddc_int1_q <= ddc_int1_q + ddc_mix_q_wide;
      ddc_int2_q <= ddc_int2_q + ddc_int1_q;
      ddc_int3_q <= ddc_int3_q + ddc_int2_q;
      ddc_cic_count <= ddc_cic_count + 3'd1;
      if (ddc_cic_take) ddc_cic_primed <= 1'b1;
    end
  end

  // CIC combs
  // The registered integrators delay the cascade by three cycles and the
  // mixer by three more, so output m is taken in cycle 8m + 13. The first
  // take, in cycle 5, only holds zeros and is skipped.
  reg [CIC_W-1:0] ddc_comb0_i;
  reg [CIC_W-1:0] ddc_comb1_i;
  reg [CIC_W-1:0] ddc_comb2_i;
  reg [CIC_W-1:0] ddc_comb0_q;
  reg [CIC_W-1:0] ddc_comb1_q;
  reg [CIC_W-1:0] ddc_comb2_q;
  wire [CIC_W-1:0] ddc_diff1_i = ddc_int3_i - ddc_comb0_i;
  wire [CIC_W-1:0] ddc_diff2_i = ddc_diff1_i - ddc_comb1_i;
  wire [CIC_W-1:0] ddc_cic_i = ddc_diff2_i - ddc_comb2_i;
  wire [CIC_W-1:0] ddc_diff1_q = ddc_int3_q - ddc_comb0_q;
  wire [CIC_W-1:0] ddc_diff2_q = ddc_diff1_q - ddc_comb1_q;
  wire [CIC_W-1:0] ddc_cic_q = ddc_diff2_q - ddc_comb2_q;
  wire ddc_cic_push = ddc_cic_take && ddc_cic_primed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_comb0_i <= {CIC_W{1'b0}};
      ddc_comb1_i <= {CIC_W{1'b0}};
      ddc_comb2_i <= {CIC_W{1'b0}};
      ddc_comb0_q <= {CIC_W{1'b0}};
      ddc_comb1_q <= {CIC_W{1'b0}};
      ddc_comb2_q <= {CIC_W{1'b0}};
    end else if (reg_srst) begin
      ddc_comb0_i <= {CIC_W{1'b0}};
      ddc_comb1_i <= {CIC_W{1'b0}};
      ddc_comb2_i <= {CIC_W{1'b0}};
      ddc_comb0_q <= {CIC_W{1'b0}};
      ddc_comb1_q <= {CIC_W{1'b0}};
      ddc_comb2_q <= {CIC_W{1'b0}};
    end else if (ddc_cic_push) begin
      ddc_comb0_i <= ddc_int3_i;
      ddc_comb1_i <= ddc_diff1_i;
      ddc_comb2_i <= ddc_diff2_i;
      ddc_comb0_q <= ddc_int3_q;
      ddc_comb1_q <= ddc_diff1_q;
      ddc_comb2_q <= ddc_diff2_q;
    end
  end

  // half-band delay lines
  reg [CIC_W-1:0] ddc_odd_i[0:5];
  reg [CIC_W-1:0] ddc_odd_q[0:5];
  reg [CIC_W-1:0] ddc_even_i[0:2];
  reg [CIC_W-1:0] ddc_even_q[0:2];
  reg ddc_cic_odd;
  integer tap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tap = 0; tap < 6; tap = tap + 1) begin
        ddc_odd_i[tap] <= {CIC_W{1'b0}};
        ddc_odd_q[tap] <= {CIC_W{1'b0}};
      end
      for (tap = 0; tap < 3; tap = tap + 1) begin
        ddc_even_i[tap] <= {CIC_W{1'b0}};
        ddc_even_q[tap] <= {CIC_W{1'b0}};
      end
      ddc_cic_odd <= 1'b0;
    end else if (reg_srst) begin
      for (tap = 0; tap < 6; tap = tap + 1) begin
        ddc_odd_i[tap] <= {CIC_W{1'b0}};
        ddc_odd_q[tap] <= {CIC_W{1'b0}};
      end
      for (tap = 0; tap < 3; tap = tap + 1) begin
        ddc_even_i[tap] <= {CIC_W{1'b0}};
        ddc_even_q[tap] <= {CIC_W{1'b0}};
      end
      ddc_cic_odd <= 1'b0;
    end else if (ddc_cic_push) begin
      ddc_cic_odd <= ~ddc_cic_odd;
      if (ddc_cic_odd) begin
        ddc_odd_i[0] <= ddc_cic_i;
        ddc_odd_q[0] <= ddc_cic_q;
        for (tap = 1; tap < 6; tap = tap + 1) begin
          ddc_odd_i[tap] <= ddc_odd_i[tap-1];
          ddc_odd_q[tap] <= ddc_odd_q[tap-1];
        end
      end else begin
        ddc_even_i[0] <= ddc_cic_i;
        ddc_even_q[0] <= ddc_cic_q;
        for (tap = 1; tap < 3; tap = tap + 1) begin
          ddc_even_i[tap] <= ddc_even_i[tap-1];
          ddc_even_q[tap] <= ddc_even_q[tap-1];
        end
      end
    end
  end

  // Half-band taps, one per cycle, I in steps 0-3 and Q in steps 4-7
  // The eight steps fill the cycles after an odd CIC output, while the even
  // lines are still, so the step is the CIC phase. The run flag only holds the
  // filter off until the first odd output after a reset.
  reg ddc_hb_run;
  wire ddc_hb_active = ddc_hb_run && !ddc_cic_odd;
  wire [2:0] ddc_hb_step = ddc_cic_count - (CIC_PHASE + 3'd1);
  reg [HB_SUM_W-1:0] ddc_hb_pre;
  wire ddc_hb_rail_q = ddc_hb_step[2];
  wire [1:0] ddc_hb_tap = ddc_hb_step[1:0];
  wire [CIC_W-1:0] ddc_hb_center = ddc_hb_rail_q ? ddc_even_q[2] : ddc_even_i[2];
  reg [CIC_W-1:0] ddc_hb_first;
  reg [CIC_W-1:0] ddc_hb_last;

  always @(*) begin
    case (ddc_hb_tap)
      2'd1: begin
        ddc_hb_first = ddc_hb_rail_q ? ddc_odd_q[2] : ddc_odd_i[2];
        ddc_hb_last  = ddc_hb_rail_q ? ddc_odd_q[3] : ddc_odd_i[3];
      end
      2'd2: begin
        ddc_hb_first = ddc_hb_rail_q ? ddc_odd_q[1] : ddc_odd_i[1];
        ddc_hb_last  = ddc_hb_rail_q ? ddc_odd_q[4] : ddc_odd_i[4];
      end
      2'd3: begin
        ddc_hb_first = ddc_hb_rail_q ? ddc_odd_q[0] : ddc_odd_i[0];
        ddc_hb_last  = ddc_hb_rail_q ? ddc_odd_q[5] : ddc_odd_i[5];
      end
      default: begin
        ddc_hb_first = ddc_hb_center;
        ddc_hb_last  = {CIC_W{1'b0}};
      end
    endcase
    ddc_hb_pre = {ddc_hb_first[CIC_W-1], ddc_hb_first} + {ddc_hb_last[CIC_W-1], ddc_hb_last};
  end

  // The pre-adder sum and the term of a step are registered in turn, and the
  // sum takes the term a cycle later.
  reg ddc_hb_pre_valid;
  reg [2:0] ddc_hb_pre_step;
  reg [HB_SUM_W-1:0] ddc_hb_pre_q;
  wire [1:0] ddc_hb_pre_tap = ddc_hb_pre_step[1:0];
  wire [HB_ACC_W-1:0] ddc_hb_pre_wide = {
    {(HB_ACC_W - HB_SUM_W) {ddc_hb_pre_q[HB_SUM_W-1]}}, ddc_hb_pre_q
  };
  wire [HB_ACC_W-1:0] ddc_hb_times3 = (ddc_hb_pre_wide << 1) + ddc_hb_pre_wide;
  wire [HB_ACC_W-1:0] ddc_hb_times25 = (ddc_hb_pre_wide << 4) + (ddc_hb_pre_wide << 3) + ddc_hb_pre_wide;
  wire [HB_ACC_W-1:0] ddc_hb_times150 = (ddc_hb_pre_wide << 7) + (ddc_hb_pre_wide << 4) + (ddc_hb_pre_wide << 2) + (ddc_hb_pre_wide << 1);
  reg [HB_ACC_W-1:0] ddc_hb_term;

  always @(*) begin
    case (ddc_hb_pre_tap)
      2'd1: ddc_hb_term = ddc_hb_times150;
      2'd2: ddc_hb_term = -ddc_hb_times25;
      2'd3: ddc_hb_term = ddc_hb_times3;
      default: ddc_hb_term = ddc_hb_pre_wide << 8;
    endcase
  end

  // The sum starts each rail at the rounding constant, so that the last term
  // gives the rounded output without another adder.
  reg ddc_hb_term_valid;
  reg [2:0] ddc_hb_term_step;
  reg [HB_ACC_W-1:0] ddc_hb_term_q;
  reg [HB_ACC_W-1:0] ddc_hb_acc;
  reg signed [GB_FQ_W-1:0] ddc_hb_i_hold;
  reg signed [GB_FQ_W-1:0] ddc_fq_i_out;
  reg signed [GB_FQ_W-1:0] ddc_fq_q_out;
  reg ddc_fq_valid_out;
  // verilator lint_off UNUSEDSIGNAL
  wire [HB_ACC_W-1:0] ddc_hb_rounded = ddc_hb_acc + ddc_hb_term_q;  // low bits are rounded away
  // verilator lint_on UNUSEDSIGNAL
  wire signed [HB_ACC_W-HB_SHIFT-1:0] ddc_hb_scaled = ddc_hb_rounded[HB_ACC_W-1:HB_SHIFT];
  wire signed [GB_FQ_W-1:0] ddc_hb_out = (ddc_hb_scaled > FQ_MAX) ? FQ_MAX[GB_FQ_W-1:0] :
      (ddc_hb_scaled < FQ_MIN) ? FQ_MIN[GB_FQ_W-1:0] : ddc_hb_scaled[GB_FQ_W-1:0];
  wire ddc_hb_start = ddc_cic_push && ddc_cic_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_hb_run <= 1'b0;
      ddc_hb_pre_valid <= 1'b0;
      ddc_hb_pre_step <= 3'd0;
      ddc_hb_pre_q <= {HB_SUM_W{1'b0}};
      ddc_hb_term_valid <= 1'b0;
      ddc_hb_term_step <= 3'd0;
      ddc_hb_term_q <= {HB_ACC_W{1'b0}};
      ddc_hb_acc <= HB_ROUND;
      ddc_hb_i_hold <= {GB_FQ_W{1'b0}};
      ddc_fq_i_out <= {GB_FQ_W{1'b0}};
      ddc_fq_q_out <= {GB_FQ_W{1'b0}};
      ddc_fq_valid_out <= 1'b0;
    end else if (reg_srst) begin
      ddc_hb_run <= 1'b0;
      ddc_hb_pre_valid <= 1'b0;
      ddc_hb_pre_step <= 3'd0;
      ddc_hb_pre_q <= {HB_SUM_W{1'b0}};
      ddc_hb_term_valid <= 1'b0;
      ddc_hb_term_step <= 3'd0;
      ddc_hb_term_q <= {HB_ACC_W{1'b0}};
      ddc_hb_acc <= HB_ROUND;
      ddc_hb_i_hold <= {GB_FQ_W{1'b0}};
      ddc_fq_i_out <= {GB_FQ_W{1'b0}};
      ddc_fq_q_out <= {GB_FQ_W{1'b0}};
      ddc_fq_valid_out <= 1'b0;
    end else begin
      ddc_fq_valid_out <= 1'b0;
      if (ddc_hb_start) ddc_hb_run <= 1'b1;
      ddc_hb_pre_valid <= ddc_hb_active;
      ddc_hb_pre_step <= ddc_hb_step;
      ddc_hb_pre_q <= ddc_hb_pre;
      ddc_hb_term_valid <= ddc_hb_pre_valid;
      ddc_hb_term_step <= ddc_hb_pre_step;
      ddc_hb_term_q <= ddc_hb_term;
      if (ddc_hb_term_valid) begin
        ddc_hb_acc <= (ddc_hb_term_step[1:0] == 2'd3) ? HB_ROUND : ddc_hb_rounded;
        if (ddc_hb_term_step == 3'd3) ddc_hb_i_hold <= ddc_hb_out;
        if (ddc_hb_term_step == 3'd7) begin
          ddc_fq_i_out <= ddc_hb_i_hold;
          ddc_fq_q_out <= ddc_hb_out;
          ddc_fq_valid_out <= 1'b1;
        end
      end
    end
  end

  assign ddc_fq_valid = ddc_fq_valid_out;
  assign ddc_fq_i = ddc_fq_i_out;
  assign ddc_fq_q = ddc_fq_q_out;

endmodule
