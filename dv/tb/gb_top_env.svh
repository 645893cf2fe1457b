// Shared body of the top-level testbenches, included inside each tb module.
// A test defines GB_LARGE for the two-channel build, and may set
// GB_WATCHDOG (cycles) and GB_MEM_SEED before the include.

import gb_regs_pkg::*;
import gb_model_pkg::*;

`ifdef GB_LARGE
localparam int NCH = 2;
`else
localparam int NCH = 1;
`endif
`ifndef GB_WATCHDOG
`define GB_WATCHDOG 4000000
`endif
`ifndef GB_MEM_SEED
`define GB_MEM_SEED 1
`endif

// clock, reset and pins
logic clk = 1'b0;
logic rst_n = 1'b1;
logic [9:0] adc_data[2];
logic meas_trig = 1'b0;
wire [11:0] dac_i;
wire [11:0] dac_q;
wire irq;
wire [3:0] awid;
wire [31:0] awaddr;
wire [7:0] awlen;
wire [2:0] awsize;
wire [1:0] awburst;
wire awlock;
wire [3:0] awcache;
wire [2:0] awprot;
wire awvalid;
wire awready;
wire [31:0] wdata;
wire [3:0] wstrb;
wire wlast;
wire wvalid;
wire wready;
wire [3:0] bid;
wire [1:0] bresp;
wire bvalid;
wire bready;
longint unsigned cycle = 0;

always #6.1035 clk = ~clk;
always @(posedge clk) cycle <= cycle + 1;

gb_apb_if apb (.clk(clk));

// the memory shares the design's reset, as the interconnect must
gb_axi_mem #(
    .SEED(`GB_MEM_SEED)
) mem (
    .clk(clk),
    .rst_n(rst_n),
    .awid(awid),
    .awaddr(awaddr),
    .awlen(awlen),
    .awsize(awsize),
    .awburst(awburst),
    .awlock(awlock),
    .awcache(awcache),
    .awprot(awprot),
    .awvalid(awvalid),
    .awready(awready),
    .wdata(wdata),
    .wstrb(wstrb),
    .wlast(wlast),
    .wvalid(wvalid),
    .wready(wready),
    .bid(bid),
    .bresp(bresp),
    .bvalid(bvalid),
    .bready(bready)
);

`ifdef GB_LARGE
gb_ttc_large dut (
    .clk(clk),
    .rst_n(rst_n),
    .adc0_data(adc_data[0]),
    .adc1_data(adc_data[1]),
`else
gb_ttc_small dut (
    .clk(clk),
    .rst_n(rst_n),
    .adc0_data(adc_data[0]),
`endif
    .dac_i(dac_i),
    .dac_q(dac_q),
    .meas_trig(meas_trig),
    .irq(irq),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .paddr(apb.paddr),
    .pwdata(apb.pwdata),
    .pstrb(apb.pstrb),
    .pprot(apb.pprot),
    .prdata(apb.prdata),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .awid(awid),
    .awaddr(awaddr),
    .awlen(awlen),
    .awsize(awsize),
    .awburst(awburst),
    .awlock(awlock),
    .awcache(awcache),
    .awprot(awprot),
    .awvalid(awvalid),
    .awready(awready),
    .wdata(wdata),
    .wstrb(wstrb),
    .wlast(wlast),
    .wvalid(wvalid),
    .wready(wready),
    .bid(bid),
    .bresp(bresp),
    .bvalid(bvalid),
    .bready(bready)
);

// protocol checkers on the pins
gb_axi_chk axi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awid(awid),
    .awaddr(awaddr),
    .awlen(awlen),
    .awsize(awsize),
    .awburst(awburst),
    .awlock(awlock),
    .awcache(awcache),
    .awprot(awprot),
    .awvalid(awvalid),
    .awready(awready),
    .wdata(wdata),
    .wstrb(wstrb),
    .wlast(wlast),
    .wvalid(wvalid),
    .wready(wready),
    .bid(bid),
    .bresp(bresp),
    .bvalid(bvalid),
    .bready(bready)
);

gb_apb_chk apb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .paddr(apb.paddr),
    .pwdata(apb.pwdata),
    .pstrb(apb.pstrb),
    .pprot(apb.pprot),
    .prdata(apb.prdata),
    .pready(apb.pready),
    .pslverr(apb.pslverr)
);

// ADC sources, one stimulus generator per channel or none
chandle source[2];
bit source_on[2] = '{1'b0, 1'b0};

always @(posedge clk) begin
  for (int c = 0; c < 2; c++) adc_data[c] <= source_on[c] ? 10'(gb_stim_next_sample(source[c])) : 10'd0;
end

// watchdog
initial begin
  repeat (`GB_WATCHDOG) @(posedge clk);
  $fatal(1, "watchdog: test still running after %0d cycles", `GB_WATCHDOG);
end

int unsigned test_errors = 0;

function automatic void fail(string text);
  test_errors++;
  $error("%s", text);
endfunction

// reset
task automatic hard_reset(int unsigned cycles = 20);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  rst_n <= 1'b1;
endtask

// signal from a link's symbols; symbol 0 pads the chips before m0
function automatic chandle make_source(int link, int seed, real chip_snr_db, real doppler_hz, real code_phase,
                                       int sf, int m0);
  chandle h;
  h = gb_stim_new(seed, chip_snr_db, doppler_hz, 0.0, 0.25, code_phase, sf, m0, REG_CH_CODE_TAPS_RST,
                  REG_CH_CODE_INIT_RST);
  if (link < 0) begin
    gb_stim_signal_off(h, 1);
    return h;
  end
  gb_stim_push_symbol(h, 1);
  for (int i = 0; i < gbm_link_symbol_count(link); i++) gb_stim_push_symbol(h, gbm_link_symbol(link, i));
  return h;
endfunction

function automatic logic [11:0] ch_reg(int ch, logic [7:0] offset);
  return REG_CH_BASE0 + 12'(ch) * REG_CH_STRIDE + 12'(offset);
endfunction

function automatic logic [11:0] ring_reg(int ring, logic [3:0] offset);
  return REG_RING_BASE0 + 12'(ring) * REG_RING_STRIDE + 12'(offset);
endfunction
