// Soft symbol values taken by the decoder input
module gb_vit_input_cov (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic [2:0] symbol
);

  covergroup cg_vit_soft with function sample (logic [2:0] value);
    cp_soft: coverpoint value {bins value[] = {[0 : 7]};}
  endgroup

  cg_vit_soft cover_soft = new();

  always @(posedge clk) if (rst_n && valid) cover_soft.sample(symbol);

endmodule

bind gb_vit_input gb_vit_input_cov u_vit_input_cov (
    .clk(clk),
    .rst_n(rst_n),
    .valid(sym_valid),
    .symbol(sym_soft)
);
