// Measurement latch triggers and the full record queue
module gb_meas_cov (
    input logic clk,
    input logic rst_n,
    input logic [2:0] source,
    input logic busy,
    input logic drop
);

  covergroup cg_meas with function sample (logic periodic, logic external, logic software, logic full, logic lost);
    cp_periodic: coverpoint periodic {bins trigger = {1'b1};}
    cp_external: coverpoint external {bins trigger = {1'b1};}
    cp_register: coverpoint software {bins trigger = {1'b1};}
    cp_queue_full: coverpoint full {bins full = {1'b1};}
    cp_drop: coverpoint lost {bins drop = {1'b1};}
  endgroup

  cg_meas cover_meas = new();

  always @(posedge clk) if (rst_n) cover_meas.sample(source[0], source[1], source[2], busy, drop);

endmodule

bind gb_meas gb_meas_cov u_meas_cov (
    .clk(clk),
    .rst_n(rst_n),
    .source(meas_src_s1),
    .busy(meas_queue_busy),
    .drop(meas_drop)
);
