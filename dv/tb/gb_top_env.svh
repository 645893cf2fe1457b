// Shared body of the top-level testbenches

import gb_regs_pkg::*;
import gb_model_pkg::*;

// A test defines GB_LARGE for the two-channel build, and may set GB_WATCHDOG
// (cycles) and GB_MEM_SEED before the include.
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
  // A random start state is loaded at time 0, so the reset must fall after it
  // for the asynchronous reset to see an edge.
  if ($time == 0) #1;
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  rst_n <= 1'b1;
endtask

// signal from a link's symbols, with symbol 0 before m0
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

// Channel set-up. One in-bound update is enough for frequency lock, to keep
// the tests short, and the loop fields take their documented defaults.
localparam logic [31:0] LOOP0_DEFAULT = REG_CH_LOOP0_RST;
localparam logic [31:0] LOOP1_DEFAULT = REG_CH_LOOP1_RST;
localparam logic [31:0] LOOP2_DEFAULT = REG_CH_LOOP2_RST;
localparam int TEST_TFVN = 1;
localparam int TEST_SCID = 8'hA5;

// CH_SF word of an SF, with SYM_PASSES at its reset value unless given
function automatic logic [31:0] sf_word(int sf, int sym_passes = -1);
  logic [31:0] passes;
  passes = sym_passes < 0 ? REG_CH_SF_RST & ~32'h7FFF : 32'(sym_passes) << SF_SYM_PASSES_LSB;
  return passes | 32'(sf);
endfunction

task automatic channel_config(int ch, int sf, int frame_len, int vcid = 0, int sym_passes = -1);
  apb.write(ch_reg(ch, REG_CH_SF), sf_word(sf, sym_passes));
  apb.write(ch_reg(ch, REG_CH_FRAME), (REG_CH_FRAME_RST & ~32'h7FF) | 32'(frame_len));
  apb.write(ch_reg(ch, REG_CH_AOS), 32'(TEST_TFVN) | (32'(TEST_SCID) << AOS_SCID_LSB) | (32'h1 << AOS_CHECK_EN));
  apb.write(ch_reg(ch, REG_CH_FLL), (REG_CH_FLL_RST & ~32'h0000_F000) | (32'd1 << FLL_LOCK_COUNT_LSB));
  apb.write(ch_reg(ch, REG_CH_LOOP0), LOOP0_DEFAULT);
  apb.write(ch_reg(ch, REG_CH_LOOP1), LOOP1_DEFAULT);
  apb.write(ch_reg(ch, REG_CH_LOOP2), LOOP2_DEFAULT);
endtask

task automatic channel_start(int ch);
  apb.write(ch_reg(ch, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
endtask

task automatic channel_state(int ch, output int state);
  logic [31:0] data;
  apb.read(ch_reg(ch, REG_CH_STATUS), data);
  state = int'(data[2:0]);
endtask

// rings as the testbench keeps track of them
logic [31:0] ring_base[3];
logic [31:0] ring_size[3];
logic [31:0] ring_rptr[3];
int ring_seq[3];
int ring_link[3] = '{-1, -1, -1};
int ring_records[3];
int ring_log_pos[3];
int ring_burst_errors = 0;

task automatic ring_setup(int ring, logic [31:0] base, logic [31:0] size, int link);
  apb.write(ring_reg(ring, REG_RING_BASE), base);
  apb.write(ring_reg(ring, REG_RING_SIZE), size);
  apb.write(ring_reg(ring, REG_RING_RPTR), 32'h0);
  ring_base[ring] = base;
  ring_size[ring] = size;
  ring_rptr[ring] = 0;
  ring_seq[ring] = 0;
  ring_link[ring] = link;
  ring_records[ring] = 0;
  ring_log_pos[ring] = mem.log_addr.size();
  mem.fill(base, int'(size), 8'hEE);
endtask

task automatic dma_start();
  apb.write(REG_DMA_CTRL, 32'h1 << DMA_CTRL_ENABLE);
endtask

function automatic logic [7:0] ring_byte(int ring, logic [31:0] offset);
  return mem.peek(ring_base[ring] + (offset % ring_size[ring]));
endfunction

function automatic logic [31:0] ring_word(int ring, logic [31:0] offset);
  return {ring_byte(ring, offset + 3), ring_byte(ring, offset + 2), ring_byte(ring, offset + 1), ring_byte(ring, offset)};
endfunction

// the next logged burst that falls in the ring
function automatic int next_ring_burst(int ring);
  for (int i = ring_log_pos[ring]; i < mem.log_addr.size(); i++) begin
    if (mem.log_addr[i] >= ring_base[ring] && mem.log_addr[i] < ring_base[ring] + ring_size[ring]) begin
      ring_log_pos[ring] = i + 1;
      return i;
    end
  end
  return -1;
endfunction

// the bursts of one record: the payload from 8 bytes into the record first, the two header words last
function automatic void check_record_bursts(int ring, logic [31:0] offset, int bytes);
  int count;
  for (int part = 0; part < 2; part++) begin
    if (part == 0)
      count = gbm_bursts(int'(ring_base[ring]), int'(ring_size[ring]), int'((offset + 8) % ring_size[ring]),
                         bytes - 8);
    else count = gbm_bursts(int'(ring_base[ring]), int'(ring_size[ring]), int'(offset), 8);
    for (int b = 0; b < count; b++) begin
      int i = next_ring_burst(ring);
      if (i < 0) begin
        ring_burst_errors++;
        fail($sformatf("ring %0d record %0d: burst %0d not seen", ring, ring_records[ring], b));
      end else if (mem.log_addr[i] !== 32'(gbm_burst_addr(b)) || mem.log_beats[i] != gbm_burst_beats(b)) begin
        ring_burst_errors++;
        fail($sformatf("ring %0d record %0d: burst at 0x%08h of %0d beats, expected 0x%08h of %0d", ring,
                       ring_records[ring], mem.log_addr[i], mem.log_beats[i], gbm_burst_addr(b),
                       gbm_burst_beats(b)));
      end
    end
  end
endfunction

// check one record against the model: header, status, payload and bursts
function automatic void check_record(int ring, logic [31:0] offset, int chan);
  logic [31:0] word0 = ring_word(ring, offset);
  logic [31:0] status = ring_word(ring, offset + 4);
  int len = int'(word0[15:0]);
  int bytes;
  int index;

  if (word0 !== 32'(gbm_rec_header(len, ring, ring_seq[ring])))
    fail($sformatf("ring %0d record %0d: header 0x%08h, expected length %0d ring %0d sequence %0d", ring,
                   ring_records[ring], word0, len, ring, ring_seq[ring] & 255));
  if (len < 8 || len > 1024) begin
    fail($sformatf("ring %0d: record length %0d", ring, len));
    return;
  end
  bytes = gbm_rec_size(len);

  for (int k = 0; k < len; k++) gbm_rec_byte(k, int'(ring_byte(ring, offset + 8 + k)));
  for (int k = len; k < bytes - 8; k++)
    if (ring_byte(ring, offset + 8 + k) !== 8'h00) fail($sformatf("ring %0d: padding byte %0d not zero", ring, k));
  index = gbm_rec_check(ring_link[ring], len);
  if (index < 0)
    fail($sformatf("ring %0d record %0d: payload is no frame sent, or a repeat (%0d)", ring, ring_records[ring],
                   index));
  else if (gbm_rec_status_check(ring_link[ring], index, chan, int'(status)) != 0)
    fail($sformatf("ring %0d record %0d: status 0x%08h does not match frame %0d", ring, ring_records[ring], status,
                   index));

  check_record_bursts(ring, offset, bytes);
  ring_seq[ring]++;
  ring_records[ring]++;
endfunction

// take every record up to the write pointer and hand the room back
task automatic ring_drain(int ring, int chan);
  logic [31:0] wptr;
  apb.read(ring_reg(ring, REG_RING_WPTR), wptr);
  while (ring_rptr[ring] != wptr) begin
    int len = int'(ring_word(ring, ring_rptr[ring]) & 32'hFFFF);
    check_record(ring, ring_rptr[ring], chan);
    if (len < 8 || len > 1024) begin
      ring_rptr[ring] = wptr;
      break;
    end
    ring_rptr[ring] = (ring_rptr[ring] + 32'(gbm_rec_size(len))) % ring_size[ring];
  end
  apb.write(ring_reg(ring, REG_RING_RPTR), ring_rptr[ring]);
endtask

// drop counters of a channel, as the reason for a gap
localparam logic [7:0] drop_regs[5] = '{
    REG_CH_CNT_CRC_FAIL, REG_CH_CNT_HDR_FAIL, REG_CH_CNT_DROP_SLOT, REG_CH_CNT_DROP_LOCK, REG_CH_CNT_DROP_FAIL
};

task automatic drop_count(int ch, output int drops);
  logic [31:0] data;
  drops = 0;
  foreach (drop_regs[i]) begin
    apb.read(ch_reg(ch, drop_regs[i]), data);
    drops += int'(data);
  end
  apb.read(REG_RING_DROP0 + 12'(4 * ch), data);
  drops += int'(data);
endtask

logic [31:0] last_status[2] = '{32'hFFFF_FFFF, 32'hFFFF_FFFF};

// wait until every listed channel has delivered its frames
task automatic collect(int unsigned mask, int frames, longint unsigned limit_cycles, int unsigned poll = 20000);
  longint unsigned start = cycle;
  bit done;
  do begin
    repeat (poll) @(posedge clk);
    done = 1'b1;
    for (int c = 0; c < NCH; c++) begin
      logic [31:0] status;
      apb.read(ch_reg(c, REG_CH_STATUS), status);
      if (status[13:0] !== last_status[c][13:0]) begin
        $display("cycle %0d: channel %0d status 0x%04h, state %0d", cycle, c, status[13:0], status[2:0]);
        last_status[c] = status;
      end
      if (ring_link[c] >= 0) ring_drain(c, c);
      if (mask[c] && gbm_sb_matched(ring_link[c]) < frames) done = 1'b0;
    end
  end while (!done && cycle - start < limit_cycles);
  for (int c = 0; c < NCH; c++)
    if (mask[c] && gbm_sb_matched(ring_link[c]) < frames)
      fail($sformatf("channel %0d delivered %0d of %0d frames within %0d cycles", c,
                     gbm_sb_matched(ring_link[c]), frames, limit_cycles));
endtask

// the frame invariant: every gap inside the delivered run is explained by a drop counter
task automatic check_gaps(int ch);
  int drops;
  drop_count(ch, drops);
  if (gbm_sb_errors(ring_link[ch]) != 0)
    fail($sformatf("channel %0d: %0d records that were never sent or repeated", ch, gbm_sb_errors(ring_link[ch])));
  if (gbm_sb_missing(ring_link[ch]) > drops)
    fail($sformatf("channel %0d: %0d frames missing inside the run, drop counters say %0d", ch,
                   gbm_sb_missing(ring_link[ch]), drops));
endtask

task automatic finish_test();
  int total;
  repeat (10) @(posedge clk);
  total = int'(apb.errors + mem.errors + axi_chk.errors + apb_chk.errors + test_errors);
  if (total == 0) $display("TEST PASSED");
  else $error("test failed with %0d errors", total);
  $finish;
endtask
