// Upset classes seen by the design: register parity by group, illegal state
// by unit, frame buffer CRC, ring range halt and a vote that outvotes a copy
module gb_regs_seu_cov #(
    parameter GROUPS = 5,
    parameter GROUP_WORDS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [GROUPS*GROUP_WORDS-1:0] par_fail,
    input logic [12:0] illegal,
    input logic buf_err
);

  logic [12:0] illegal_q;

  covergroup cg_upset_parity with function sample (logic [2:0] group);
    cp_group: coverpoint group {
      bins global = {3'd0};
      bins rings = {3'd1};
      bins channel0 = {3'd2};
      bins channel1 = {3'd3};
      bins tx = {3'd4};
    }
  endgroup

  covergroup cg_upset_illegal with function sample (logic [3:0] unit);
    cp_unit: coverpoint unit {
      bins seq0 = {4'd0};
      bins seq1 = {4'd1};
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
      bins regs = {4'd12};
    }
  endgroup

  covergroup cg_upset_buffer with function sample (logic hit);
    cp_buffer_crc: coverpoint hit {bins hit = {1'b1};}
  endgroup

  cg_upset_parity cover_parity = new();
  cg_upset_illegal cover_illegal = new();
  cg_upset_buffer cover_buffer = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) illegal_q <= '0;
    else illegal_q <= illegal;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < GROUPS; g++) if (|par_fail[g*GROUP_WORDS+:GROUP_WORDS]) cover_parity.sample(3'(g));
      for (int u = 0; u < 13; u++) if (illegal[u] && !illegal_q[u]) cover_illegal.sample(4'(u));
      if (buf_err) cover_buffer.sample(1'b1);
    end
  end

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

module gb_dma_tmr_cov (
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
    .illegal(core_illegal),
    .buf_err(dma_evt_buf_err)
);

bind gb_dma_ring gb_dma_ring_cov u_dma_ring_cov (
    .clk(clk),
    .rst_n(rst_n),
    .range_halt(dma_ring_range_halt)
);

bind gb_dma_tmr gb_dma_tmr_cov u_dma_tmr_cov (
    .clk(clk),
    .rst_n(rst_n),
    .split((copy0 != copy1) || (copy1 != copy2))
);
