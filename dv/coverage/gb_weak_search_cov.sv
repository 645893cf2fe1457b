// Weak search and accumulator states
module gb_weak_search_cov (
    input logic clk,
    input logic rst_n,
    input logic [3:0] state
);

  covergroup cg_weak with function sample (logic [3:0] now);
    cp_state: coverpoint now {
      bins idle = {4'd0};
      bins clear = {4'd1};
      bins latch = {4'd2};
      bins word = {4'd3};
      bins rate = {4'd4};
      bins dwell = {4'd5};
      bins decide = {4'd6};
      bins next = {4'd7};
      bins step = {4'd8};
      bins first = {4'd9};
      bins drift = {4'd10};
      bins fold = {4'd11};
      bins second = {4'd12};
      bins done = {4'd13};
    }
  endgroup

  cg_weak cover_weak = new();

  always @(posedge clk) if (rst_n) cover_weak.sample(state);

endmodule

module gb_weak_acc_cov (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state
);

  covergroup cg_weak_acc with function sample (logic [2:0] now);
    cp_state: coverpoint now {
      bins idle = {3'd0};
      bins clear = {3'd1};
      bins start = {3'd2};
      bins wait_fft = {3'd3};
      bins read = {3'd4};
      bins sum = {3'd5};
      bins deviation = {3'd6};
      bins test = {3'd7};
    }
  endgroup

  cg_weak_acc cover_acc = new();

  always @(posedge clk) if (rst_n) cover_acc.sample(state);

endmodule

bind gb_weak_search gb_weak_search_cov u_weak_search_cov (
    .clk(clk),
    .rst_n(rst_n),
    .state(ws_state)
);

bind gb_weak_acc gb_weak_acc_cov u_weak_acc_cov (
    .clk(clk),
    .rst_n(rst_n),
    .state(acc_state)
);
