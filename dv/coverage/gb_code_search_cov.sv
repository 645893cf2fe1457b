// Code search states and phases, and the segment count N of each job
module gb_code_search_cov (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state,
    input logic [1:0] phase,
    input logic [2:0] nlog2
);

  logic [2:0] state_last;

  covergroup cg_srch with function sample (logic [2:0] now, logic [1:0] step);
    cp_state: coverpoint now {
      bins idle = {3'd0};
      bins load = {3'd1};
      bins first = {3'd2};
      bins pass = {3'd3};
      bins gap = {3'd5};
    }
    cp_phase: coverpoint step {
      bins scan = {2'd0};
      bins candidate = {2'd1};
      bins verify = {2'd2};
      bins done = {2'd3};
    }
  endgroup

  // N = 2^nlog2, taken when a job goes from LOAD to FIRST
  covergroup cg_srch_n with function sample (logic [2:0] log2);
    cp_n: coverpoint log2 {
      bins n1 = {3'd0};
      bins n2 = {3'd1};
      bins n4 = {3'd2};
      bins n8 = {3'd3};
      bins n16 = {3'd4};
      bins n32 = {3'd5};
      bins n64 = {3'd6};
    }
  endgroup

  cg_srch cover_srch = new();
  cg_srch_n cover_srch_n = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_last <= 3'd0;
    else state_last <= state;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover_srch.sample(state, phase);
      if (state_last == 3'd1 && state == 3'd2) cover_srch_n.sample(nlog2);
    end
  end

endmodule

bind gb_code_search gb_code_search_cov u_code_search_cov (
    .clk(clk),
    .rst_n(rst_n),
    .state(srch_state),
    .phase(srch_phase),
    .nlog2(srch_cfg_nlog2)
);
