// Single-port RAM for proofs: writes are kept nowhere and every read returns
// a free value, so a proof holds whatever the memory holds.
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

  assign ram_rdata = read_value;

endmodule
