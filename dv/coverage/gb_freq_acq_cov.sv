// Frequency acquisition states
module gb_freq_acq_cov (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state
);

  covergroup cg_fqa with function sample (logic [2:0] now);
    cp_state: coverpoint now {
      bins idle = {3'd0};
      bins capture = {3'd1};
      bins start = {3'd2};
      bins xform = {3'd3};
      bins search = {3'd4};
      bins interp = {3'd5};
      bins update = {3'd6};
      bins report = {3'd7};
    }
  endgroup

  cg_fqa cover_fqa = new();

  always @(posedge clk) if (rst_n) cover_fqa.sample(state);

endmodule

bind gb_freq_acq gb_freq_acq_cov u_freq_acq_cov (
    .clk(clk),
    .rst_n(rst_n),
    .state(fqa_state)
);
