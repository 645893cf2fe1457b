// Mirror of the weak search's accumulator
module gb_weak_acc_mon #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_W = 8
) (
    input logic clk,
    input logic ram_cs,
    input logic ram_we,
    input logic [ADDR_W-1:0] ram_addr,
    input logic [WIDTH-1:0] ram_wdata,
    input logic [WIDTH-1:0] ram_wmask
);
  import gb_weak_tb_pkg::*;

  longint cyc = 0;

  if (DEPTH == 4096 && WIDTH == 16) begin : g_acc
    initial acc_instances++;
    always @(posedge clk) begin
      cyc <= cyc + 1;
      if (ram_cs && ram_we) begin
        for (int k = 0; k < 16; k++)
          if (ram_wmask[k]) acc_mirror[int'(ram_addr) % 4096][k] = ram_wdata[k];
        acc_writes++;
        acc_last_write_cycle = cyc;
      end
    end
  end
endmodule

bind gb_ram_sp gb_weak_acc_mon #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .ADDR_W(ADDR_W)
) u_weak_acc_mon (
    .clk(clk),
    .ram_cs(ram_cs),
    .ram_we(ram_we),
    .ram_addr(ram_addr),
    .ram_wdata(ram_wdata),
    .ram_wmask(ram_wmask)
);
