// DMA record states, and each ring wrapping and full
module gb_dma_cov (
    input logic clk,
    input logic rst_n,
    input logic [3:0] state,
    input logic [1:0] ring,
    input logic start,
    input logic drop,
    input logic halted,
    input logic [31:0] iptr,
    input logic [31:0] size,
    input logic [31:0] record_bytes
);

  covergroup cg_dma with function sample (logic [3:0] now);
    cp_state: coverpoint now {
      bins idle = {4'b0001};
      bins check = {4'b0010};
      bins run = {4'b0100};
      bins drain = {4'b1000};
    }
  endgroup

  // a record that reaches the end of its ring, and a record refused for room
  covergroup cg_dma_ring with function sample (logic [1:0] number, logic [1:0] kind);
    cp_ring: coverpoint number {
      bins ring0 = {2'd0};
      bins ring1 = {2'd1};
      bins ring2 = {2'd2};
    }
    cp_kind: coverpoint kind {
      bins wrap = {2'd1};
      bins full = {2'd2};
    }
    x_ring_kind: cross cp_ring, cp_kind;
  endgroup

  cg_dma cover_dma = new();
  cg_dma_ring cover_ring = new();

  wire [32:0] end_offset = {1'b0, iptr} + {1'b0, record_bytes};

  always @(posedge clk) begin
    if (rst_n) begin
      cover_dma.sample(state);
      if (start && end_offset >= {1'b0, size}) cover_ring.sample(ring, 2'd1);
      if (drop && !halted) cover_ring.sample(ring, 2'd2);
    end
  end

endmodule

bind gb_dma gb_dma_cov u_dma_cov (
    .clk(clk),
    .rst_n(rst_n),
    .state(rec_state),
    .ring(chk_ring),
    .start(rec_start),
    .drop(rec_drop),
    .halted(chk_halted),
    .iptr(chk_iptr),
    .size(chk_size),
    .record_bytes(rec_record_bytes)
);
