// FFT sizes started by each client and the requester pairs meeting at the arbiter
module gb_fft_cov #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] seq_fll_req,
    input logic weak_req,
    input logic fqa_start,
    input logic [3:0] fqa_log2n,
    input logic weak_start,
    input logic [3:0] weak_log2n
);

  localparam int LAST = NCH - 1;

  covergroup cg_fft_size with function sample (logic [1:0] client, logic [3:0] log2n);
    cp_client: coverpoint client {
      bins fll = {2'd1};
      bins weak_search = {2'd2};
    }
    cp_size: coverpoint log2n {
      bins points_128 = {4'd7};
      bins points_16384 = {4'd14};
    }
  endgroup

  // requests high in the same cycle, as pairs of requesters
  covergroup cg_fft_meet with function sample (logic fll0, logic fll1, logic weak_client);
    cp_fll0_fll1: coverpoint fll0 && fll1 {bins meet = {1'b1};}
    cp_fll0_weak: coverpoint fll0 && weak_client {bins meet = {1'b1};}
    cp_fll1_weak: coverpoint fll1 && weak_client {bins meet = {1'b1};}
  endgroup

  cg_fft_size cover_size = new();
  cg_fft_meet cover_meet = new();

  always @(posedge clk) begin
    if (rst_n) begin
      if (fqa_start) cover_size.sample(2'd1, fqa_log2n);
      if (weak_start) cover_size.sample(2'd2, weak_log2n);
      cover_meet.sample(seq_fll_req[0], seq_fll_req[LAST] && (NCH > 1), weak_req);
    end
  end

endmodule

bind gb_fft gb_fft_cov #(
    .NCH(NCH)
) u_fft_cov (
    .clk(clk),
    .rst_n(rst_n),
    .seq_fll_req(seq_fll_req),
    .weak_req(weak_req),
    .fqa_start(fqa_start),
    .fqa_log2n(fqa_log2n),
    .weak_start(weak_start),
    .weak_log2n(weak_log2n)
);
