// APB4 requester for the top-level testbench
interface gb_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  int unsigned wait_limit = 2000;
  int unsigned errors = 0;
  bit          last_slverr;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // one transfer, starting on the next rising edge
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int unsigned waited;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? wdata : 32'h0;
    pstrb   <= write ? strb : 4'h0;
    pprot   <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > wait_limit) begin
        errors++;
        $error("apb: no PREADY within %0d cycles at 0x%03h", wait_limit, addr);
        break;
      end
    end while (pready !== 1'b1);
    rdata = prdata;
    slverr = (pslverr === 1'b1);
    last_slverr = slverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit slverr;
    transfer(1'b1, addr, data, 4'hF, unused, slverr);
    if (slverr) begin
      errors++;
      $error("apb: PSLVERR on write 0x%03h", addr);
    end
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr) begin
      errors++;
      $error("apb: PSLVERR on read 0x%03h", addr);
    end
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      errors++;
      $error("apb: 0x%03h read 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, expected, mask);
    end
  endtask

  // set or clear bits by read, modify and write
  task automatic modify(input logic [11:0] addr, input logic [31:0] set_bits, input logic [31:0] clear_bits);
    logic [31:0] data;
    read(addr, data);
    write(addr, (data & ~clear_bits) | set_bits);
  endtask
endinterface
