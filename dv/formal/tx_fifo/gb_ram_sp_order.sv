// TX FIFO memory for proofs: reads return free values, and one free address
// is followed to show that every word written is read once, in write order,
// and never overwritten before its read.
module gb_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ram_cs,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    input  wire [ WIDTH-1:0] ram_wmask,
    output wire [ WIDTH-1:0] ram_rdata
);

  (* anyseq *) reg [WIDTH-1:0] read_value;
  // free start value, held for the whole trace
  reg [ADDR_W-1:0] watched;

  assign ram_rdata = read_value;

  reg [7:0] writes = 8'd0;
  reg [7:0] reads = 8'd0;
  reg unread = 1'b0;
  reg [7:0] serial = 8'd0;
  wire write = ram_cs && ram_we;
  wire read = ram_cs && !ram_we;

  always @(posedge clk) begin
    watched <= watched;
    writes <= writes + {7'd0, write};
    reads <= reads + {7'd0, read};
    if (write && ram_addr == watched) begin
      unread <= 1'b1;
      serial <= writes;
    end
    if (read && ram_addr == watched) unread <= 1'b0;
  end

  always @(*) begin
    if (write && ram_addr == watched) assert (!unread);
    if (read && ram_addr == watched) assert (unread && serial == reads);
    assert (reads <= writes || writes - reads < 8'd128);
  end

endmodule
