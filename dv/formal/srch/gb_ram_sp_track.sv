// Single-port RAM for proofs that keeps two neighbouring words, at a free
// address and the one below it, and returns free values for every other read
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

  // The words start free and the address is free but held, so the proof
  // covers every pair of neighbouring words with any contents.
  reg [ADDR_W-1:0] track_addr;
  reg [WIDTH-1:0] word_upper;
  reg [WIDTH-1:0] word_lower;
  reg [WIDTH-1:0] read_q;
  (* anyseq *) reg [WIDTH-1:0] other_value;

  wire [ADDR_W-1:0] lower_addr = track_addr - 1'b1;

  always @(posedge clk) begin
    track_addr <= track_addr;
    if (ram_cs && ram_we) begin
      if (ram_addr == track_addr) word_upper <= (word_upper & ~ram_wmask) | (ram_wdata & ram_wmask);
      if (ram_addr == lower_addr) word_lower <= (word_lower & ~ram_wmask) | (ram_wdata & ram_wmask);
    end else if (ram_cs) begin
      read_q <= (ram_addr == track_addr) ? word_upper : (ram_addr == lower_addr) ? word_lower : other_value;
    end
  end

  assign ram_rdata = read_q;

endmodule
