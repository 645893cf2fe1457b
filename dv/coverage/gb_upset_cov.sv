// Upset classes seen by the design: register parity by group, illegal state
// by unit, frame buffer CRC, ring range halt and a vote that outvotes a copy
module gb_regs_seu_cov #(
    parameter GROUPS = 5,
    parameter GROUP_WORDS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [GROUPS*GROUP_WORDS-1:0] par_fail,
    input logic buf_err
);

  covergroup cg_upset_parity with function sample (logic [2:0] group);
    cp_group: coverpoint group {
      bins global = {3'd0};
      bins rings = {3'd1};
      bins channel0 = {3'd2};
      bins channel1 = {3'd3};
      bins tx = {3'd4};
    }
  endgroup

  covergroup cg_upset_buffer with function sample (logic hit);
    cp_buffer_crc: coverpoint hit {bins hit = {1'b1};}
  endgroup

  cg_upset_parity cover_parity = new();
  cg_upset_buffer cover_buffer = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < GROUPS; g++) if (|par_fail[g*GROUP_WORDS+:GROUP_WORDS]) cover_parity.sample(3'(g));
      if (buf_err) cover_buffer.sample(1'b1);
    end
  end

endmodule

// An illegal state caught by a unit's own check, bound to each unit with
// its number
module gb_illegal_cov #(
    parameter int UNIT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic illegal
);

  logic illegal_q;

  covergroup cg_upset_illegal with function sample (logic [3:0] number);
    cp_unit: coverpoint number {
      bins sequencer = {4'd0};
      bins fft = {4'd2};
      bins fqa = {4'd3};
      bins srch = {4'd4};
      bins weak_search = {4'd5};
      bins loop = {4'd6};
      bins vit = {4'd7};
      bins fsy = {4'd8};
      bins dma = {4'd9};
      bins meas = {4'd10};
      bins tx = {4'd11};
      bins carrier = {4'd13};
    }
  endgroup

  cg_upset_illegal cover_illegal = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) illegal_q <= 1'b0;
    else illegal_q <= illegal;
  end

  always @(posedge clk) if (rst_n && illegal && !illegal_q) cover_illegal.sample(4'(UNIT));

endmodule

module gb_dma_ring_cov (
    input logic clk,
    input logic rst_n,
    input logic [2:0] range_halt
);

  logic [2:0] range_halt_q;

  covergroup cg_upset_range with function sample (logic hit);
    cp_range_halt: coverpoint hit {bins hit = {1'b1};}
  endgroup

  cg_upset_range cover_range = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) range_halt_q <= '0;
    else range_halt_q <= range_halt;
  end

  always @(posedge clk) if (rst_n && |(range_halt & ~range_halt_q)) cover_range.sample(1'b1);

endmodule

module gb_vote_reg_cov (
    input logic clk,
    input logic rst_n,
    input logic split
);

  covergroup cg_upset_vote with function sample (logic hit);
    cp_outvoted: coverpoint hit {bins hit = {1'b1};}
  endgroup

  cg_upset_vote cover_vote = new();

  always @(posedge clk) if (rst_n && split) cover_vote.sample(1'b1);

endmodule

bind gb_regs_seu gb_regs_seu_cov #(
    .GROUPS(GROUPS),
    .GROUP_WORDS(GROUP_WORDS)
) u_regs_seu_cov (
    .clk(clk),
    .rst_n(rst_n),
    .par_fail(par_fail),
    .buf_err(dma_evt_buf_err)
);

bind gb_dma_ring gb_dma_ring_cov u_dma_ring_cov (
    .clk(clk),
    .rst_n(rst_n),
    .range_halt(dma_ring_range_halt)
);

bind gb_vote_reg gb_vote_reg_cov u_vote_reg_cov (
    .clk(clk),
    .rst_n(rst_n),
    .split((copy0 != copy1) || (copy1 != copy2))
);

bind gb_chan_seq gb_illegal_cov #(
    .UNIT(0)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(seq_illegal)
);

bind gb_fft gb_illegal_cov #(
    .UNIT(2)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(fft_illegal)
);

bind gb_freq_acq gb_illegal_cov #(
    .UNIT(3)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(fqa_illegal)
);

bind gb_code_search gb_illegal_cov #(
    .UNIT(4)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(srch_illegal)
);

bind gb_weak_search gb_illegal_cov #(
    .UNIT(5)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(weak_illegal)
);

bind gb_loop gb_illegal_cov #(
    .UNIT(6)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(loop_illegal)
);

bind gb_viterbi gb_illegal_cov #(
    .UNIT(7)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(vit_illegal)
);

bind gb_frame_sync gb_illegal_cov #(
    .UNIT(8)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(fsy_illegal)
);

bind gb_dma gb_illegal_cov #(
    .UNIT(9)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(dma_illegal)
);

bind gb_meas gb_illegal_cov #(
    .UNIT(10)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(meas_illegal)
);

bind gb_tx_mod gb_illegal_cov #(
    .UNIT(11)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(tx_illegal)
);

bind gb_tx_carrier gb_illegal_cov #(
    .UNIT(13)
) u_illegal_cov (
    .clk(clk),
    .rst_n(rst_n),
    .illegal(car_illegal)
);
