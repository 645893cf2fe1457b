// FLL grants of the FFT arbiter, numbered by core cycle as the phase history is
package gb_fft_grant_pkg;
  longint unsigned grant_cycle[$];
  int grant_chan[$];
endpackage

module gb_fft_grant_probe (
    input logic clk,
    input logic rst_n,
    input logic fft_fll_grant,
    input logic [0:0] fft_grant_chan
);
  import gb_fft_grant_pkg::*;

  longint unsigned count = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count = 0;
      grant_cycle.delete();
      grant_chan.delete();
    end else begin
      if (fft_fll_grant === 1'b1) begin
        grant_cycle.push_back(count);
        grant_chan.push_back(int'(fft_grant_chan));
      end
      count++;
    end
  end
endmodule

bind gb_fft gb_fft_grant_probe u_fft_grant_probe (
    .clk(clk),
    .rst_n(rst_n),
    .fft_fll_grant(fft_fll_grant),
    .fft_grant_chan(fft_grant_chan)
);
