// Register test of either build

// This body is included after gb_top_env.svh and gb_trk_common.svh.

localparam int K_RW = 0;
localparam int K_RO = 1;
localparam int K_W1C = 2;
localparam int K_CTRL = 3;
localparam int K_ENABLE = 4;
localparam int K_COH = 5;

// expected values, all from the register package
localparam logic [31:0] LOOP0_RST = REG_CH_LOOP0_RST;
localparam logic [31:0] LOOP1_RST = REG_CH_LOOP1_RST;
localparam logic [31:0] LOOP2_RST = REG_CH_LOOP2_RST;
localparam logic [31:0] LOOP1_MASK = REG_CH_LOOP1_MASK;
localparam logic [31:0] IRQ_MASK = REG_IRQ_ENABLE_MASK;
localparam logic [31:0] RING_MASK = 32'hFFFF_FFFC;
localparam logic [31:0] BUILD_VALUE = NCH == 2 ? REG_BUILD_LARGE : REG_BUILD_SMALL;
localparam logic [31:0] CTRL_MASK = REG_CH_CTRL_MASK;
localparam logic [31:0] CTRL_ENABLE = 32'h1 << CH_CTRL_ENABLE;
localparam logic [31:0] CTRL_SRST = 32'h1 << CH_CTRL_SRST;
localparam logic [31:0] CTRL_COMMIT = 32'h1 << CH_CTRL_COMMIT;
localparam logic [31:0] PENDING = 32'h1 << CH_STATUS_COMMIT_PENDING;
localparam logic [31:0] SRST_ACK = 32'h1 << CH_STATUS_SRST_ACK;
localparam logic [31:0] SYM_LOCK = 32'h1 << CH_STATUS_SYM_LOCK;
localparam logic [31:0] ENABLE_ALL = NCH == 2 ? 32'h3 : 32'h1;

// One symbol at SF 12 and the nominal code rate, plus room for the reads.
localparam int SYMBOL_CYCLES = 321;

typedef struct {
  logic [11:0] addr;
  string name;
  int kind;
  logic [31:0] reset;
  logic [31:0] mask;   // bits that hold state
  logic [31:0] known;  // bits whose reset value is given
} reg_t;

reg_t regs[$];
bit mapped[1024];

function automatic void add(logic [11:0] addr, string name, int kind, logic [31:0] reset, logic [31:0] mask,
                            logic [31:0] known);
  reg_t r;
  r.addr = addr;
  r.name = name;
  r.kind = kind;
  r.reset = reset;
  r.mask = mask;
  r.known = known;
  regs.push_back(r);
  mapped[addr[11:2]] = 1'b1;
endfunction

function automatic bit has_ring(int ring);
  return ring != 1 || NCH == 2;
endfunction

function automatic void build_map();
  add(REG_ID, "ID", K_RO, REG_ID_VALUE, '1, '1);
  add(REG_BUILD, "BUILD", K_RO, BUILD_VALUE, '1, '1);
  add(REG_IF_FCW, "IF_FCW", K_RW, REG_IF_FCW_RST, '1, '1);
  add(REG_CODE_FCW, "CODE_FCW", K_RW, REG_CODE_FCW_RST, '1, '1);
  add(REG_IRQ_STATUS, "IRQ_STATUS", K_W1C, 0, IRQ_MASK, '1);
  add(REG_IRQ_ENABLE, "IRQ_ENABLE", K_RW, 0, IRQ_MASK, '1);
  add(REG_CH_ENABLE, "CH_ENABLE", K_ENABLE, 0, ENABLE_ALL, '1);
  add(REG_VERSION, "VERSION", K_RO, REG_VERSION_VALUE, '1, '1);
  add(REG_DMA_CTRL, "DMA_CTRL", K_RW, 0, 32'h3, '1);
  add(REG_DMA_STATUS, "DMA_STATUS", K_RO, 0, 32'h7771, 32'h7770);
  add(REG_SEU_PARITY, "SEU_PARITY", K_RO, 0, '1, '1);
  add(REG_SEU_ILLEGAL, "SEU_ILLEGAL", K_W1C, 0, (32'h1 << SEU_UNIT_W) - 1, '1);
  add(REG_SEU_ILLEGAL_CNT, "SEU_ILLEGAL_CNT", K_RO, 0, '1, '1);
  add(REG_SEU_BUF_ERR_CNT, "SEU_BUF_ERR_CNT", K_RO, 0, '1, '1);
  add(REG_MEAS_CTRL, "MEAS_CTRL", K_RW, REG_MEAS_CTRL_RST, REG_MEAS_CTRL_MASK, '1);
  add(REG_MEAS_PERIOD, "MEAS_PERIOD", K_RW, REG_MEAS_PERIOD_RST, REG_MEAS_PERIOD_MASK, '1);
  add(REG_MEAS_DROP_CNT, "MEAS_DROP_CNT", K_RO, 0, '1, 0);
  add(REG_MEAS_SEQ, "MEAS_SEQ", K_RO, 0, '1, 0);
  for (int i = 0; i < 16; i++)
    add(REG_MEAS_SNAP0 + 12'(4 * i), $sformatf("MEAS_SNAP%0d", i), K_RO, 0, '1, 0);
  for (int i = 16; i < MEAS_WORDS; i++)
    add(REG_MEAS_SNAP16 + 12'(4 * (i - 16)), $sformatf("MEAS_SNAP%0d", i), K_RO, 0, '1, 0);
  add(REG_TX_CTRL, "TX_CTRL", K_RW, REG_TX_CTRL_RST, REG_TX_CTRL_MASK, '1);
  add(REG_TX_STATUS, "TX_STATUS", K_RO, 0, '1, 0);
  add(REG_TX_SF, "TX_SF", K_RW, REG_TX_SF_RST, REG_TX_SF_MASK, '1);
  add(REG_TX_FRAME, "TX_FRAME", K_RW, REG_TX_FRAME_RST, REG_TX_FRAME_MASK, '1);
  add(REG_TX_CODE_TAPS, "TX_CODE_TAPS", K_RW, REG_TX_CODE_TAPS_RST, REG_TX_CODE_TAPS_MASK, '1);
  add(REG_TX_CODE_INIT, "TX_CODE_INIT", K_RW, REG_TX_CODE_INIT_RST, REG_TX_CODE_INIT_MASK, '1);
  add(REG_TX_AMP, "TX_AMP", K_RW, REG_TX_AMP_RST, REG_TX_AMP_MASK, '1);
  add(REG_TX_CNT_FRAMES, "TX_CNT_FRAMES", K_RO, 0, '1, 0);
  add(REG_TX_CNT_IDLE, "TX_CNT_IDLE", K_RO, 0, '1, 0);
  add(REG_TX_CNT_REFUSED, "TX_CNT_REFUSED", K_RO, 0, '1, 0);
  add(REG_TX_CODE_PHASE, "TX_CODE_PHASE", K_RO, 0, '1, 0);
  add(REG_TX_EPOCH, "TX_EPOCH", K_RO, 0, '1, 0);
  add(REG_TX_COH_CTRL, "TX_COH_CTRL", K_COH, REG_TX_COH_CTRL_RST, REG_TX_COH_CTRL_MASK, '1);
  add(REG_TX_COH_RATIO, "TX_COH_RATIO", K_COH, REG_TX_COH_RATIO_RST, REG_TX_COH_RATIO_MASK, '1);
  add(REG_TX_COH_CWORD, "TX_COH_CWORD", K_COH, REG_TX_COH_CWORD_RST, REG_TX_COH_CWORD_MASK, '1);
  add(REG_TX_COH_CNUM, "TX_COH_CNUM", K_COH, REG_TX_COH_CNUM_RST, REG_TX_COH_CNUM_MASK, '1);
  add(REG_TX_CARR_PHASE, "TX_CARR_PHASE", K_RO, 0, '1, 0);
  // A trigger or FIFO write reaches another unit, so these words are only decoded here.
  mapped[REG_MEAS_TRIG[11:2]] = 1'b1;
  mapped[REG_TX_FIFO_DATA[11:2]] = 1'b1;
  for (int r = 0; r < 3; r++) begin
    if (!has_ring(r)) continue;
    add(ring_reg(r, REG_RING_BASE), $sformatf("RING_BASE%0d", r), K_RW, 0, RING_MASK, RING_MASK);
    add(ring_reg(r, REG_RING_SIZE), $sformatf("RING_SIZE%0d", r), K_RW, 0, RING_MASK, RING_MASK);
    add(ring_reg(r, REG_RING_WPTR), $sformatf("RING_WPTR%0d", r), K_RO, 0, '1, '1);
    add(ring_reg(r, REG_RING_RPTR), $sformatf("RING_RPTR%0d", r), K_RW, 0, RING_MASK, RING_MASK);
    add(REG_RING_DROP0 + 12'(4 * r), $sformatf("RING_DROP%0d", r), K_RO, 0, '1, '1);
  end
  for (int c = 0; c < NCH; c++) begin
    add(ch_reg(c, REG_CH_CTRL), $sformatf("CH%0d_CTRL", c), K_CTRL, 0, CTRL_MASK, '1);
    add(ch_reg(c, REG_CH_STATUS), $sformatf("CH%0d_STATUS", c), K_RO, 0, '1, 32'h107);
    add(ch_reg(c, REG_CH_SF), $sformatf("CH%0d_SF", c), K_RW, REG_CH_SF_RST, REG_CH_SF_MASK, '1);
    add(ch_reg(c, REG_CH_SRCH), $sformatf("CH%0d_SRCH", c), K_RW, REG_CH_SRCH_RST, REG_CH_SRCH_MASK, '1);
    add(ch_reg(c, REG_CH_THETA), $sformatf("CH%0d_THETA", c), K_RW, REG_CH_THETA_RST, REG_CH_THETA_MASK, '1);
    add(ch_reg(c, REG_CH_SRCH_CODE), $sformatf("CH%0d_SRCH_CODE", c), K_RW, REG_CH_SRCH_CODE_RST,
        REG_CH_SRCH_CODE_MASK, '1);
    add(ch_reg(c, REG_CH_CODE_TAPS), $sformatf("CH%0d_CODE_TAPS", c), K_RW, REG_CH_CODE_TAPS_RST,
        REG_CH_CODE_TAPS_MASK, '1);
    add(ch_reg(c, REG_CH_CODE_INIT), $sformatf("CH%0d_CODE_INIT", c), K_RW, REG_CH_CODE_INIT_RST,
        REG_CH_CODE_INIT_MASK, '1);
    add(ch_reg(c, REG_CH_FLL), $sformatf("CH%0d_FLL", c), K_RW, REG_CH_FLL_RST, REG_CH_FLL_MASK, '1);
    add(ch_reg(c, REG_CH_LOOP0), $sformatf("CH%0d_LOOP0", c), K_RW, LOOP0_RST, '1, '1);
    add(ch_reg(c, REG_CH_LOOP1), $sformatf("CH%0d_LOOP1", c), K_RW, LOOP1_RST, LOOP1_MASK, '1);
    add(ch_reg(c, REG_CH_LOOP2), $sformatf("CH%0d_LOOP2", c), K_RW, LOOP2_RST, '1, '1);
    add(ch_reg(c, REG_CH_AGC), $sformatf("CH%0d_AGC", c), K_RW, REG_CH_AGC_RST, REG_CH_AGC_MASK, '1);
    add(ch_reg(c, REG_CH_TRK), $sformatf("CH%0d_TRK", c), K_RW, REG_CH_TRK_RST, REG_CH_TRK_MASK, '1);
    add(ch_reg(c, REG_CH_LIMITS), $sformatf("CH%0d_LIMITS", c), K_RW, REG_CH_LIMITS_RST, REG_CH_LIMITS_MASK, '1);
    add(ch_reg(c, REG_CH_FRAME), $sformatf("CH%0d_FRAME", c), K_RW, REG_CH_FRAME_RST, REG_CH_FRAME_MASK, '1);
    add(ch_reg(c, REG_CH_AOS), $sformatf("CH%0d_AOS", c), K_RW, REG_CH_AOS_RST, REG_CH_AOS_MASK, '1);
    add(ch_reg(c, REG_CH_DOPPLER), $sformatf("CH%0d_DOPPLER", c), K_RO, 0, '1, 0);
    add(ch_reg(c, REG_CH_CODE_RATE), $sformatf("CH%0d_CODE_RATE", c), K_RO, 0, '1, 0);
    add(ch_reg(c, REG_CH_CODE_PHASE), $sformatf("CH%0d_CODE_PHASE", c), K_RO, 0, '1, 0);
    add(ch_reg(c, REG_CH_SRCH_RESULT), $sformatf("CH%0d_SRCH_RESULT", c), K_RO, 0, '1, 0);
    add(ch_reg(c, REG_CH_DOP_CENTRE), $sformatf("CH%0d_DOP_CENTRE", c), K_RW, REG_CH_DOP_CENTRE_RST,
        REG_CH_DOP_CENTRE_MASK, '1);
    add(ch_reg(c, REG_CH_AGC_GAIN), $sformatf("CH%0d_AGC_GAIN", c), K_RO, 0, '1, 0);
    add(ch_reg(c, REG_CH_CNT_FRAMES), $sformatf("CH%0d_CNT_FRAMES", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_CRC_FAIL), $sformatf("CH%0d_CNT_CRC_FAIL", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_HDR_FAIL), $sformatf("CH%0d_CNT_HDR_FAIL", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_DROP_SLOT), $sformatf("CH%0d_CNT_DROP_SLOT", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_DROP_LOCK), $sformatf("CH%0d_CNT_DROP_LOCK", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_DROP_FAIL), $sformatf("CH%0d_CNT_DROP_FAIL", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_RESYNC), $sformatf("CH%0d_CNT_RESYNC", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_TC_CLTU), $sformatf("CH%0d_CNT_TC_CLTU", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_TC_CB_OK), $sformatf("CH%0d_CNT_TC_CB_OK", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_TC_CB_CORR), $sformatf("CH%0d_CNT_TC_CB_CORR", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_TC_CB_REJ), $sformatf("CH%0d_CNT_TC_CB_REJ", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_TC_ABANDON), $sformatf("CH%0d_CNT_TC_ABANDON", c), K_RO, 0, '1, '1);
    add(ch_reg(c, REG_CH_CNT_TC_EMPTY), $sformatf("CH%0d_CNT_TC_EMPTY", c), K_RO, 0, '1, '1);
    if (NCH == 2) begin
      add(ch_reg(c, REG_CH_WEAK0), $sformatf("CH%0d_WEAK0", c), K_RW, REG_CH_WEAK0_RST, REG_CH_WEAK0_MASK, '1);
      add(ch_reg(c, REG_CH_WEAK1), $sformatf("CH%0d_WEAK1", c), K_RW, REG_CH_WEAK1_RST, REG_CH_WEAK1_MASK, '1);
      add(ch_reg(c, REG_CH_WEAK2), $sformatf("CH%0d_WEAK2", c), K_RW, REG_CH_WEAK2_RST, REG_CH_WEAK2_MASK, '1);
      add(ch_reg(c, REG_CH_WEAK_RESULT), $sformatf("CH%0d_WEAK_RESULT", c), K_RO, 0, '1, 0);
      add(ch_reg(c, REG_CH_WEAK_PEAK), $sformatf("CH%0d_WEAK_PEAK", c), K_RO, 0, '1, 0);
      add(ch_reg(c, REG_CH_WEAK_MEAN), $sformatf("CH%0d_WEAK_MEAN", c), K_RO, 0, '1, 0);
      add(ch_reg(c, REG_CH_WEAK_SPREAD), $sformatf("CH%0d_WEAK_SPREAD", c), K_RO, 0, '1, 0);
    end
  end
endfunction

// PREADY stays low in reset and in the first cycle after the synchronizer lets go
bit reset_seen = 1'b0;
int unsigned since_release = 0;

always @(posedge clk) begin
  if (rst_n === 1'b0) reset_seen <= 1'b1;
  if (reset_seen && (rst_n !== 1'b1 || since_release < 3) && apb.pready !== 1'b0)
    fail($sformatf("PREADY %b %0d cycles after the reset release (rst_n %b)", apb.pready, since_release, rst_n));
  if (rst_n !== 1'b1) since_release <= 0;
  else if (since_release < 1000) since_release <= since_release + 1;
end

// one transfer starting at the next rising edge, with its wait states counted
task automatic bus(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb, output logic [31:0] rdata,
                   output bit slverr, output int waits, input logic [2:0] prot = 3'b000);
  @(posedge clk);
  apb.psel <= 1'b1;
  apb.penable <= 1'b0;
  apb.pwrite <= write;
  apb.paddr <= addr;
  apb.pwdata <= write ? wdata : 32'h0;
  apb.pstrb <= write ? strb : 4'h0;
  apb.pprot <= prot;
  @(posedge clk);
  apb.penable <= 1'b1;
  waits = -1;
  do begin
    @(posedge clk);
    waits++;
  end while (apb.pready !== 1'b1 && waits < 2000);
  if (waits >= 2000) fail($sformatf("no PREADY at 0x%03h", addr));
  rdata = apb.prdata;
  slverr = apb.pslverr === 1'b1;
  apb.psel <= 1'b0;
  apb.penable <= 1'b0;
  apb.pwrite <= 1'b0;
  apb.pprot <= 3'b000;
endtask

task automatic rd(logic [11:0] addr, output logic [31:0] data);
  bit slverr;
  int waits;
  bus(1'b0, addr, 0, 0, data, slverr, waits);
  if (slverr) fail($sformatf("PSLVERR on a read of 0x%03h", addr));
  if (waits != 0) fail($sformatf("%0d wait states on a read of 0x%03h", waits, addr));
endtask

task automatic wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  logic [31:0] unused;
  bit slverr;
  int waits;
  bus(1'b1, addr, data, strb, unused, slverr, waits);
  if (slverr) fail($sformatf("PSLVERR on a write of 0x%03h", addr));
  if (waits != 0) fail($sformatf("%0d wait states on a write of 0x%03h", waits, addr));
endtask

task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask, string what);
  logic [31:0] data;
  rd(addr, data);
  if ((data & mask) !== (expected & mask))
    fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h under 0x%08h", what, addr, data, expected, mask));
endtask

function automatic int find_reg(logic [11:0] addr);
  foreach (regs[i]) if (regs[i].addr == addr) return i;
  return -1;
endfunction

// every register at its reset value, apart from the listed addresses
task automatic check_reset_values(string when, logic [11:0] skip = 12'hFFF);
  foreach (regs[i]) begin
    if (regs[i].addr == skip) continue;
    expect_reg(regs[i].addr, regs[i].reset, regs[i].known, $sformatf("%s, %s", when, regs[i].name));
  end
endtask

task automatic wait_srst_ack(int ch, bit level, int unsigned limit = 20000);
  logic [31:0] status;
  longint unsigned start = cycle;
  do rd(ch_reg(ch, REG_CH_STATUS), status); while (status[CH_STATUS_SRST_ACK] !== level && cycle - start < limit);
  if (status[CH_STATUS_SRST_ACK] !== level)
    fail($sformatf("channel %0d: SRST_ACK not %0d within %0d cycles", ch, level, limit));
endtask

// reset values, access types and masks
task automatic check_access();
  logic [31:0] data;
  foreach (regs[i]) begin
    reg_t r = regs[i];
    // The TX_CTRL writes above commit the carrier too, and its words
    // refuse writes until that commit is in.
    if (r.kind == K_COH) wait_coh_idle();
    case (r.kind)
      K_RW, K_COH: begin
        wr(r.addr, 32'hFFFF_FFFF);
        expect_reg(r.addr, r.mask, r.known, {r.name, " after all ones"});
        wr(r.addr, 32'h0);
        expect_reg(r.addr, 32'h0, r.known, {r.name, " after all zeros"});
        wr(r.addr, r.reset);
        expect_reg(r.addr, r.reset, '1, {r.name, " restored"});
      end
      K_RO: begin
        rd(r.addr, data);
        wr(r.addr, 32'hFFFF_FFFF);
        if (r.known != 0) expect_reg(r.addr, r.reset, r.known, {r.name, " after a write of all ones"});
        wr(r.addr, 32'h0);
        if (r.known != 0) expect_reg(r.addr, r.reset, r.known, {r.name, " after a write of all zeros"});
      end
      K_W1C: begin
        wr(r.addr, 32'hFFFF_FFFF);
        expect_reg(r.addr, 32'h0, '1, {r.name, " after all ones"});
        wr(r.addr, 32'h0);
        expect_reg(r.addr, 32'h0, '1, {r.name, " after all zeros"});
      end
      K_CTRL: begin
        wr(r.addr, 32'hFFFF_FFFF);
        expect_reg(r.addr, r.mask, '1, {r.name, " after all ones (COMMIT reads 0)"});
        wr(r.addr, 32'h0);
        expect_reg(r.addr, 32'h0, '1, {r.name, " after all zeros"});
        wait_srst_ack(int'((r.addr - REG_CH_BASE0) / REG_CH_STRIDE), 1'b0);
      end
    endcase
  end
  wr(REG_IRQ_STATUS, IRQ_MASK);
  check_reset_values("after the access sweep");
endtask

// carrier commit flag, as TX_STATUS shows it
localparam int COH_COMMIT_CYCLES = 108;

task automatic wait_coh_idle();
  logic [31:0] status;
  longint unsigned start = cycle;
  do rd(REG_TX_STATUS, status); while (status[TX_STATUS_COH_PENDING] && cycle - start < 1000);
  if (status[TX_STATUS_COH_PENDING]) fail("COH_PENDING still set 1,000 cycles on");
endtask

// A COMMIT write, then TX_STATUS read back to back until COH_PENDING
// clears. The flag must be up at the first read and down at every read
// 108 cycles or more after the write.
task automatic coh_commit(string what);
  logic [31:0] status;
  longint unsigned written;
  longint unsigned since;
  wr(REG_TX_CTRL, 32'h1 << TX_CTRL_COMMIT);
  written = cycle;
  rd(REG_TX_STATUS, status);
  if (!status[TX_STATUS_COH_PENDING] || !status[TX_STATUS_COMMIT_PENDING])
    fail($sformatf("%s: TX_STATUS 0x%08h right after COMMIT, COH_PENDING and COMMIT_PENDING expected", what,
                   status));
  do begin
    rd(REG_TX_STATUS, status);
    since = cycle - written;
    if (status[TX_STATUS_COH_PENDING] && since >= COH_COMMIT_CYCLES)
      fail($sformatf("%s: COH_PENDING still set %0d cycles after COMMIT", what, since));
  end while (status[TX_STATUS_COH_PENDING] && since < 1000);
  $display("%s: COH_PENDING clear %0d cycles after COMMIT", what, since);
endtask

// Two reads of TX_CARR_PHASE and the cycles between their access cycles.
task automatic carrier_step(output logic [31:0] step, output longint unsigned cycles, input int gap = 0);
  logic [31:0] first;
  logic [31:0] second;
  longint unsigned start;
  rd(REG_TX_CARR_PHASE, first);
  start = cycle;
  repeat (gap) @(posedge clk);
  rd(REG_TX_CARR_PHASE, second);
  cycles = cycle - start;
  step = second - first;
endtask

task automatic check_carrier();
  localparam logic [31:0] COH_EN = 32'h1 << TX_COH_CTRL_EN;
  localparam logic [31:0] COH_BITS = 32'hF << TX_STATUS_COH_FOLLOW;
  logic [31:0] step;
  logic [31:0] data;
  logic [31:0] held[4];
  longint unsigned cycles;
  bit slverr;
  int waits;
  logic [11:0] words[4] = '{REG_TX_COH_CTRL, REG_TX_COH_RATIO, REG_TX_COH_CWORD, REG_TX_COH_CNUM};

  // reset words: no coherent term, no constant, the phase stands at 0
  expect_reg(REG_TX_STATUS, 0, COH_BITS, "TX_STATUS carrier bits after reset");
  carrier_step(step, cycles, 50);
  expect_reg(REG_TX_CARR_PHASE, 0, '1, "TX_CARR_PHASE with the reset words");
  if (step != 0) fail($sformatf("TX_CARR_PHASE moved by 0x%08h with the reset words", step));

  // N = 0: the phase steps by C alone, and the channel is not followed
  held = '{COH_EN, 32'h0000_0123, 32'h0123_4567, 32'h0000_0005};
  foreach (words[i]) wr(words[i], held[i]);
  wr(REG_TX_CTRL, 32'h1 << TX_CTRL_COMMIT);

  // every carrier word refuses a write while the commit is pending
  foreach (words[i]) begin
    bus(1'b1, words[i], ~held[i], 4'hF, data, slverr, waits);
    if (!slverr) fail($sformatf("write of 0x%03h with COH_PENDING set completed without PSLVERR", words[i]));
  end
  rd(REG_TX_STATUS, data);
  if (!data[TX_STATUS_COH_PENDING]) fail("COH_PENDING already clear after the refused writes");
  foreach (words[i]) expect_reg(words[i], held[i], '1, "carrier word after a refused write");
  wait_coh_idle();
  foreach (words[i]) expect_reg(words[i], held[i], '1, "carrier word after its commit");
  expect_reg(REG_TX_STATUS, (32'h1 << TX_STATUS_COH_HOLD) | (32'h1 << TX_STATUS_COH_N_ZERO), COH_BITS,
             "TX_STATUS carrier bits with EN and N = 0, no channel locked");
  carrier_step(step, cycles);
  if (step != held[2] * 32'(cycles))
    fail($sformatf("TX_CARR_PHASE step 0x%08h over %0d cycles with N = 0, C = 0x%08h", step, cycles, held[2]));

  // N = 221, K = 158: the phase gains C plus K/N per cycle, the fraction
  // carried in the residue
  held = '{COH_EN, REG_TX_COH_RATIO_RST, 32'h1BB7_05CA, 32'd158};
  foreach (words[i]) wr(words[i], held[i]);
  coh_commit("commit of the S-band words");
  expect_reg(REG_TX_STATUS, 32'h1 << TX_STATUS_COH_HOLD, COH_BITS, "TX_STATUS carrier bits with EN, no channel locked");
  for (int gap = 0; gap < 3000; gap += 997) begin
    longint unsigned carries;
    carrier_step(step, cycles, gap);
    carries = 158 * cycles / 221;
    if (step - held[2] * 32'(cycles) != 32'(carries) && step - held[2] * 32'(cycles) != 32'(carries + 1))
      fail($sformatf("TX_CARR_PHASE step 0x%08h over %0d cycles, C = 0x%08h and %0d or %0d carries expected", step,
                     cycles, held[2], carries, carries + 1));
  end

  // the record's carrier words: coherence on, holding the word 0 it never followed
  wr(REG_MEAS_TRIG, 32'h1);
  repeat (4) @(posedge clk);
  expect_reg(REG_MEAS_SNAP16 + 12'd4, 32'h0, '1, "record word 17 while holding");
  rd(REG_MEAS_SNAP16 + 12'd8, data);
  if (data[31:28] != 4'b1000 || data[27:12] != 0 || data[11:0] >= 221)
    fail($sformatf("record word 18 0x%08h while holding with N = 221", data));

  // back to the reset words; a commit moves the frequency, never the phase
  foreach (words[i]) wr(words[i], regs[find_reg(words[i])].reset);
  coh_commit("commit of the reset words");
  expect_reg(REG_TX_STATUS, 0, COH_BITS, "TX_STATUS carrier bits with the reset words");
  carrier_step(step, cycles, 100);
  if (step != 0) fail($sformatf("TX_CARR_PHASE moved by 0x%08h with the reset words", step));
endtask

// byte lanes on a plain register, a masked one, a shadowed one and CH_CTRL
task automatic check_lanes();
  logic [11:0] addrs[4] = '{REG_IF_FCW, ch_reg(0, REG_CH_AGC), ch_reg(0, REG_CH_FRAME), ch_reg(0, REG_CH_LIMITS)};
  logic [31:0] masks[4] = '{32'hFFFF_FFFF, REG_CH_AGC_MASK, REG_CH_FRAME_MASK, REG_CH_LIMITS_MASK};
  logic [31:0] expected;
  for (int i = 0; i < 4; i++) begin
    wr(addrs[i], 32'h0);
    expected = 0;
    for (int lane = 0; lane < 4; lane++) begin
      wr(addrs[i], 32'hFFFF_FFFF, 4'(1 << lane));
      expected |= masks[i] & (32'hFF << (8 * lane));
      expect_reg(addrs[i], expected, '1, $sformatf("lane %0d write", lane));
    end
    wr(addrs[i], 32'h0, 4'h0);
    expect_reg(addrs[i], masks[i], '1, "write with no strobes");
    wr(addrs[i], 32'h0, 4'b0101);
    expect_reg(addrs[i], masks[i] & 32'hFF00_FF00, '1, "lanes 0 and 2 cleared");
    wr(addrs[i], regs[find_reg(addrs[i])].reset);
  end
  wr(ch_reg(0, REG_CH_CTRL), 32'hFFFF_FFFF, 4'b1110);
  expect_reg(ch_reg(0, REG_CH_CTRL), CTRL_MASK & 32'hFFFF_FF00, '1, "CH_CTRL with lane 0 off");
  wr(ch_reg(0, REG_CH_CTRL), 32'h0);
endtask

// the whole 4 KB window: PSLVERR and zero data exactly where no register is
task automatic check_decode();
  logic [31:0] data;
  bit slverr;
  int waits;
  for (int w = 0; w < 1024; w++) begin
    bus(1'b0, 12'(4 * w), 0, 0, data, slverr, waits);
    if (slverr !== !mapped[w]) fail($sformatf("read of 0x%03h: PSLVERR %0d, register %s", 4 * w, slverr,
                                              mapped[w] ? "present" : "absent"));
    if (!mapped[w] && data !== 32'h0) fail($sformatf("read of unmapped 0x%03h returned 0x%08h", 4 * w, data));
  end
  for (int w = 0; w < 1024; w++) begin
    if (mapped[w]) continue;
    bus(1'b1, 12'(4 * w), 32'hFFFF_FFFF, 4'hF, data, slverr, waits);
    if (!slverr) fail($sformatf("write of unmapped 0x%03h completed without PSLVERR", 4 * w));
    if (waits != 0) fail($sformatf("%0d wait states on a write of unmapped 0x%03h", waits, 4 * w));
  end
  check_reset_values("after writes to every unmapped address");

  // low address bits and PPROT play no part
  for (int b = 1; b < 4; b++) expect_reg(REG_ID | 12'(b), REG_ID_VALUE, '1, "ID with low address bits set");
  bus(1'b1, REG_IF_FCW | 12'h3, 32'h1234_5678, 4'hF, data, slverr, waits, 3'b111);
  if (slverr) fail("PSLVERR on a write with PPROT 7 and address bits 1:0 set");
  bus(1'b0, REG_IF_FCW, 0, 0, data, slverr, waits, 3'b111);
  if (slverr || data !== 32'h1234_5678) fail($sformatf("IF_FCW read 0x%08h with PPROT 7", data));
  wr(REG_IF_FCW, REG_IF_FCW_RST);
endtask

// interrupt status, enable mask and the irq level
task automatic check_irq_level(bit expected, string what);
  @(negedge clk);
  if (irq !== expected) fail($sformatf("irq %b, expected %b, %s", irq, expected, what));
endtask

task automatic check_interrupts();
  logic [31:0] done0 = 32'(irq_bit(0, IRQ_SRST_DONE));
  logic [31:0] dma_idle = 32'h1 << IRQ_DMA_IDLE;
  logic [31:0] data;

  // enable mask and level on channel 0's SRST_DONE, while SRST is held
  wr(REG_IRQ_ENABLE, 32'h0);
  wr(ch_reg(0, REG_CH_CTRL), CTRL_SRST);
  wait_srst_ack(0, 1'b1);
  expect_reg(REG_IRQ_STATUS, done0, '1, "SRST_DONE of channel 0");
  check_irq_level(1'b0, "SRST_DONE set but not enabled");
  wr(REG_IRQ_ENABLE, done0);
  check_irq_level(1'b1, "SRST_DONE set and enabled");
  wr(REG_IRQ_ENABLE, IRQ_MASK & ~done0);
  check_irq_level(1'b0, "every source but SRST_DONE enabled");
  wr(REG_IRQ_ENABLE, IRQ_MASK);
  check_irq_level(1'b1, "every source enabled");
  wr(REG_IRQ_STATUS, IRQ_MASK & ~done0);
  expect_reg(REG_IRQ_STATUS, done0, '1, "W1C of the other bits");
  wr(REG_IRQ_STATUS, 32'h0);
  expect_reg(REG_IRQ_STATUS, done0, '1, "write of zero");
  wr(REG_IRQ_STATUS, done0, 4'b1110);
  expect_reg(REG_IRQ_STATUS, done0, '1, "W1C with its lane off");
  check_irq_level(1'b1, "after the W1C with its lane off");
  wr(REG_IRQ_STATUS, done0, 4'b0001);
  check_irq_level(1'b0, "SRST_DONE cleared");
  expect_reg(REG_IRQ_STATUS, 0, '1, "SRST_DONE cleared");
  repeat (50) @(posedge clk);
  expect_reg(REG_IRQ_STATUS, 0, '1, "SRST_DONE cleared while SRST is still held");
  wr(ch_reg(0, REG_CH_CTRL), 32'h0);
  wait_srst_ack(0, 1'b0);
  expect_reg(REG_IRQ_STATUS, 0, '1, "after the release of SRST");

  // SRST_DONE of every channel lands on its own bit
  for (int c = 0; c < NCH; c++) begin
    wr(ch_reg(c, REG_CH_CTRL), CTRL_SRST);
    wait_srst_ack(c, 1'b1);
    expect_reg(REG_IRQ_STATUS, 32'(irq_bit(c, IRQ_SRST_DONE)), '1, $sformatf("SRST_DONE of channel %0d", c));
    wr(ch_reg(c, REG_CH_CTRL), 32'h0);
    wait_srst_ack(c, 1'b0);
    wr(REG_IRQ_STATUS, IRQ_MASK);
  end

  // a stop of an idle DMA raises no DMA_IDLE
  wr(REG_DMA_CTRL, 32'h1 << DMA_CTRL_ENABLE);
  wr(REG_DMA_CTRL, 32'h3);
  repeat (20) @(posedge clk);
  expect_reg(REG_DMA_STATUS, 32'h1, 32'h1, "DMA_STATUS.IDLE after a stop");
  expect_reg(REG_IRQ_STATUS, 0, dma_idle, "DMA_IDLE after a stop of the idle DMA");
  wr(REG_DMA_CTRL, 32'h0);
  wr(REG_IRQ_STATUS, IRQ_MASK);
  wr(REG_IRQ_ENABLE, 32'h0);
endtask

// stop the DMA while it is busy, then wait for DMA_IDLE
task automatic check_dma_stop();
  logic [31:0] status;
  logic [31:0] data;
  longint unsigned start = cycle;
  wr(REG_IRQ_STATUS, 32'h1 << IRQ_DMA_IDLE);
  do rd(REG_DMA_STATUS, status); while (status[DMA_STATUS_IDLE] && cycle - start < 1500000);
  if (status[DMA_STATUS_IDLE]) begin
    fail("DMA never seen busy in 1,500,000 cycles of TRACK, so DMA_IDLE after a stop is untested");
    return;
  end
  wr(REG_DMA_CTRL, 32'h3);
  start = cycle;
  do rd(REG_DMA_STATUS, status); while (!status[DMA_STATUS_IDLE] && cycle - start < 20000);
  if (!status[DMA_STATUS_IDLE]) fail("DMA_STATUS.IDLE not set within 20,000 cycles of a stop");
  rd(REG_IRQ_STATUS, data);
  if (!data[IRQ_DMA_IDLE]) fail("no DMA_IDLE interrupt after a stop of the busy DMA");
  wr(REG_IRQ_STATUS, 32'h1 << IRQ_DMA_IDLE);
  dma_start();
endtask

// One soft reset of idle channel 0 with a single transfer k cycles after the
// SRST write, so its access cycle ends on edge k + 3. The bit as the transfer
// read it and as read afterwards is returned.
task automatic srst_trial(int k, bit write, output bit seen, output bit after);
  logic [31:0] data;
  bit slverr;
  int waits;
  logic [31:0] done = 32'(irq_bit(0, IRQ_SRST_DONE));
  wr(REG_IRQ_STATUS, IRQ_MASK);
  wr(ch_reg(0, REG_CH_CTRL), CTRL_SRST);
  repeat (k) @(posedge clk);
  bus(write, REG_IRQ_STATUS, done, 4'hF, data, slverr, waits);
  seen = data[IRQ_SRST_DONE];
  wait_srst_ack(0, 1'b1);
  rd(REG_IRQ_STATUS, data);
  after = data[IRQ_SRST_DONE];
  wr(ch_reg(0, REG_CH_CTRL), 32'h0);
  wait_srst_ack(0, 1'b0);
endtask

// Edges from the SRST write's last edge until irq shows SRST_DONE, with only
// that source enabled. irq follows the status bit, so the bit was set on
// this edge and the event pulse was high in the cycle that ends on it.
task automatic srst_irq_edge(output int edges);
  logic [31:0] done = 32'(irq_bit(0, IRQ_SRST_DONE));
  wr(REG_IRQ_STATUS, IRQ_MASK);
  wr(REG_IRQ_ENABLE, done);
  wr(ch_reg(0, REG_CH_CTRL), CTRL_SRST);
  edges = 0;
  do begin
    @(negedge clk);
    if (irq === 1'b1) break;
    edges++;
  end while (edges < 2000);
  wait_srst_ack(0, 1'b1);
  wr(ch_reg(0, REG_CH_CTRL), 32'h0);
  wait_srst_ack(0, 1'b0);
  wr(REG_IRQ_ENABLE, 32'h0);
endtask

// A W1C write whose access cycle is the event cycle must leave the bit set.
// srst_trial(k) ends its access cycle on edge k + 3 after the SRST write, so
// the event on edge n meets the write at k = n - 3.
task automatic check_w1c_collision();
  int event_edge;
  int again;
  int k;
  bit seen;
  bit after;
  srst_irq_edge(event_edge);
  srst_irq_edge(again);
  if (event_edge >= 2000 || event_edge < 4) begin
    fail($sformatf("irq never showed SRST_DONE at a usable edge (%0d), so the W1C collision is untested", event_edge));
    return;
  end
  if (again != event_edge) begin
    fail($sformatf("SRST_DONE set on edge %0d and then %0d, so the W1C collision could not be placed", event_edge, again));
    return;
  end
  $display("SRST_DONE set on edge %0d after the SRST write", event_edge);
  k = event_edge - 3;

  // reads see the state of their setup cycle
  srst_trial(k + 1, 1'b0, seen, after);
  if (seen) fail("a read whose setup cycle is the SRST_DONE event cycle already saw the bit");
  srst_trial(k + 2, 1'b0, seen, after);
  if (!seen) fail("a read whose setup cycle follows the SRST_DONE event did not see the bit");

  srst_trial(k - 1, 1'b1, seen, after);
  if (!after) fail("W1C one cycle before the SRST_DONE event left the bit clear");
  srst_trial(k, 1'b1, seen, after);
  if (!after) fail("W1C in the cycle of the SRST_DONE event cleared the bit, the event must win");
  srst_trial(k + 1, 1'b1, seen, after);
  if (after) fail("W1C one cycle after the SRST_DONE event left the bit set");
  wr(REG_IRQ_STATUS, IRQ_MASK);
endtask

// commit outside TRACK applies at once, so the flag is never seen set
task automatic check_commit_idle();
  wr(ch_reg(0, REG_CH_SF), 32'd24);
  expect_reg(ch_reg(0, REG_CH_SF), 32'd24, '1, "shadow SF read back");
  expect_reg(ch_reg(0, REG_CH_STATUS), 0, PENDING, "COMMIT_PENDING before any commit");
  wr(ch_reg(0, REG_CH_CTRL), CTRL_COMMIT);
  expect_reg(ch_reg(0, REG_CH_STATUS), 0, PENDING, "COMMIT_PENDING just after a commit outside TRACK");
  expect_reg(ch_reg(0, REG_CH_CTRL), 0, '1, "CH_CTRL after a COMMIT write");
  expect_reg(ch_reg(0, REG_CH_SF), 32'd24, '1, "shadow SF after the commit");
  wr(ch_reg(0, REG_CH_SF), REG_CH_SF_RST);
  wr(ch_reg(0, REG_CH_CTRL), CTRL_COMMIT);
endtask

// In TRACK the flag is set until the next symbol boundary. A read three
// cycles after the COMMIT write can miss it when a boundary falls in between,
// so a few tries are allowed.
task automatic check_commit_track(int ch);
  logic [31:0] status;
  longint unsigned start;
  int set_seen = 0;
  for (int t = 0; t < 6; t++) begin
    repeat (37 * t) @(posedge clk);
    rd(ch_reg(ch, REG_CH_STATUS), status);
    $display("cycle %0d: channel %0d status 0x%04h before commit %0d", cycle, ch, status[13:0], t);
    wr(ch_reg(ch, REG_CH_CTRL), CTRL_ENABLE | CTRL_COMMIT);
    start = cycle;
    rd(ch_reg(ch, REG_CH_STATUS), status);
    if (status[CH_STATUS_COMMIT_PENDING]) set_seen++;
    while (status[CH_STATUS_COMMIT_PENDING] && cycle - start < 4 * SYMBOL_CYCLES) rd(ch_reg(ch, REG_CH_STATUS), status);
    if (status[CH_STATUS_COMMIT_PENDING])
      fail($sformatf("channel %0d: COMMIT_PENDING still set %0d cycles after a commit in TRACK", ch, cycle - start));
    else if (cycle - start > SYMBOL_CYCLES + 8)
      fail($sformatf("channel %0d: COMMIT_PENDING cleared %0d cycles after a commit, more than a symbol", ch,
                     cycle - start));
    if (int'(status[2:0]) != ST_TRACK)
      fail($sformatf("channel %0d status 0x%04h after commit %0d of unchanged values, TRACK left", ch, status[13:0], t));
  end
  if (set_seen < 4) fail($sformatf("channel %0d: COMMIT_PENDING seen set after %0d of 6 commits in TRACK", ch, set_seen));

  // COMMIT needs strobe 0
  wr(ch_reg(ch, REG_CH_CTRL), CTRL_COMMIT, 4'b1110);
  for (int i = 0; i < 4; i++) expect_reg(ch_reg(ch, REG_CH_STATUS), 0, PENDING, "COMMIT written with lane 0 off");
  expect_reg(ch_reg(ch, REG_CH_CTRL), CTRL_ENABLE, '1, "CH_CTRL after a write with lane 0 off");
endtask

// a shadow write alone must not reach the running channel
task automatic check_shadow_track(int ch);
  logic [31:0] status;
  logic [31:0] irq_seen;
  wr(REG_IRQ_STATUS, IRQ_MASK);
  // Symbol sync starts its edge search at carrier lock and needs 64 symbols,
  // more after a restart, so TRACK can come well before symbol lock.
  for (int symbol = 0; symbol < 300; symbol++) begin
    rd(ch_reg(ch, REG_CH_STATUS), status);
    if (status[CH_STATUS_SYM_LOCK]) break;
    repeat (SYMBOL_CYCLES) @(posedge clk);
  end
  if (!status[CH_STATUS_SYM_LOCK]) fail($sformatf("channel %0d in TRACK without symbol lock for 300 symbols", ch));
  wr(ch_reg(ch, REG_CH_SF), 32'd37);
  wr(ch_reg(ch, REG_CH_TRK), REG_CH_TRK_RST | (32'd5 << TRK_DUMP_LEN_LSB));
  repeat (60 * SYMBOL_CYCLES) @(posedge clk);
  rd(ch_reg(ch, REG_CH_STATUS), status);
  if (int'(status[2:0]) != ST_TRACK || !status[CH_STATUS_SYM_LOCK] || status[CH_STATUS_COMMIT_PENDING])
    fail($sformatf("channel %0d status 0x%04h after uncommitted shadow writes of SF 37", ch, status[13:0]));
  rd(REG_IRQ_STATUS, irq_seen);
  if (irq_seen[8*ch+IRQ_LOCK_LOSS]) fail($sformatf("channel %0d lost lock after uncommitted shadow writes", ch));
  expect_reg(ch_reg(ch, REG_CH_SF), 32'd37, '1, "shadow SF in TRACK");
  wr(ch_reg(ch, REG_CH_SF), 32'd12);
  wr(ch_reg(ch, REG_CH_TRK), REG_CH_TRK_RST);
endtask

// Release SRST and start the next transfer in the very next cycle, a
// CH_THETA write of the same channel, which must take no wait state.
task automatic release_then_access(int ch, logic [31:0] ctrl, logic [31:0] theta);
  int waits = 0;
  @(posedge clk);
  apb.psel <= 1'b1;
  apb.penable <= 1'b0;
  apb.pwrite <= 1'b1;
  apb.paddr <= ch_reg(ch, REG_CH_CTRL);
  apb.pwdata <= ctrl;
  apb.pstrb <= 4'hF;
  @(posedge clk);
  apb.penable <= 1'b1;
  do @(posedge clk); while (apb.pready !== 1'b1);
  apb.penable <= 1'b0;
  apb.paddr <= ch_reg(ch, REG_CH_THETA);
  apb.pwdata <= theta;
  @(posedge clk);
  apb.penable <= 1'b1;
  @(posedge clk);
  while (apb.pready !== 1'b1 && waits < 100) begin
    waits++;
    @(posedge clk);
  end
  if (apb.pslverr === 1'b1) fail("PSLVERR on the access right after the soft reset");
  if (waits != 0) fail($sformatf("%0d wait states on the access right after the soft reset", waits));
  apb.psel <= 1'b0;
  apb.penable <= 1'b0;
  apb.pwrite <= 1'b0;
  expect_reg(ch_reg(ch, REG_CH_THETA), theta, '1, "CH_THETA written right after the soft reset");
endtask

// soft reset of one channel while the other keeps running
localparam logic [7:0] KEPT_REGS[6] = '{REG_CH_SF, REG_CH_THETA, REG_CH_FLL, REG_CH_LIMITS, REG_CH_TRK, REG_CH_AGC};

task automatic soft_reset_alone(int ch);
  logic [31:0] kept[6];
  logic [31:0] counts_before[6];
  logic [31:0] data;
  logic [31:0] status;
  logic [31:0] other_before;
  logic [31:0] irq_seen;
  int other = 1 - ch;

  wr(ch_reg(ch, REG_CH_THETA), REG_CH_THETA_RST + 32'(ch + 3));
  foreach (KEPT_REGS[i]) rd(ch_reg(ch, KEPT_REGS[i]), kept[i]);
  for (int i = 0; i < 6; i++) rd(ch_reg(ch, REG_CH_CNT_FRAMES + 8'(4 * i)), counts_before[i]);
  if (NCH == 2) rd(ch_reg(other, REG_CH_STATUS), other_before);
  rd(ch_reg(ch, REG_CH_STATUS), status);
  $display("cycle %0d: soft reset of channel %0d in state %0d", cycle, ch, status[2:0]);
  if (int'(status[2:0]) == ST_IDLE) fail($sformatf("channel %0d idle before its soft reset", ch));
  wr(REG_IRQ_STATUS, IRQ_MASK);

  wr(ch_reg(ch, REG_CH_CTRL), CTRL_ENABLE | CTRL_SRST);
  wait_srst_ack(ch, 1'b1, 600000);
  rd(ch_reg(ch, REG_CH_STATUS), status);
  if (int'(status[2:0]) != ST_IDLE) fail($sformatf("channel %0d in state %0d during its soft reset", ch, status[2:0]));
  rd(REG_IRQ_STATUS, irq_seen);
  if (!irq_seen[8*ch+IRQ_SRST_DONE]) fail($sformatf("no SRST_DONE of channel %0d", ch));
  if (NCH == 2 && irq_seen[8*other+IRQ_SRST_DONE]) fail($sformatf("SRST_DONE of channel %0d as well", other));
  repeat (3000) @(posedge clk);

  foreach (KEPT_REGS[i])
    expect_reg(ch_reg(ch, KEPT_REGS[i]), kept[i], '1, $sformatf("channel %0d register kept in soft reset", ch));
  for (int i = 0; i < 6; i++) begin
    rd(ch_reg(ch, REG_CH_CNT_FRAMES + 8'(4 * i)), data);
    if (data < counts_before[i]) fail($sformatf("channel %0d counter 0x%02h went from %0d to %0d in soft reset", ch,
                                                REG_CH_CNT_FRAMES + 4 * i, counts_before[i], data));
  end
  if (NCH == 2) begin
    rd(ch_reg(other, REG_CH_STATUS), status);
    if (int'(status[2:0]) == ST_IDLE || status[CH_STATUS_SRST_ACK])
      fail($sformatf("channel %0d status 0x%04h during the other's soft reset", other, status[13:0]));
    if (int'(other_before[2:0]) == ST_TRACK && int'(status[2:0]) != ST_TRACK)
      fail($sformatf("channel %0d left TRACK during the other's soft reset", other));
  end

  release_then_access(ch, CTRL_ENABLE, REG_CH_THETA_RST + 32'(ch + 5));
  rd(ch_reg(ch, REG_CH_STATUS), status);
  if (status[CH_STATUS_SRST_ACK]) fail($sformatf("channel %0d: SRST_ACK still set after the release", ch));
  repeat (20000) @(posedge clk);
  rd(ch_reg(ch, REG_CH_STATUS), status);
  if (int'(status[2:0]) == ST_IDLE) fail($sformatf("channel %0d did not restart after its soft reset", ch));
endtask

// Hard reset in the access phase of a write: the transfer is held through
// the reset and must complete one cycle after the first cycle after release.
task automatic hard_reset_in_transfer(logic [31:0] value);
  int edges = 0;
  @(posedge clk);
  apb.psel <= 1'b1;
  apb.penable <= 1'b0;
  apb.pwrite <= 1'b1;
  apb.paddr <= REG_IF_FCW;
  apb.pwdata <= value;
  apb.pstrb <= 4'hF;
  @(posedge clk);
  apb.penable <= 1'b1;
  #3 rst_n = 1'b0;
  repeat (12) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  do begin
    @(posedge clk);
    edges++;
  end while (apb.pready !== 1'b1 && edges < 100);
  if (edges != 4) fail($sformatf("held write completed on edge %0d after the reset release, edge 4 expected", edges));
  if (apb.pslverr === 1'b1) fail("PSLVERR on the write held through reset");
  apb.psel <= 1'b0;
  apb.penable <= 1'b0;
  apb.pwrite <= 1'b0;
endtask

// The channel granted the FFT engine last since the hard reset, -1 for none
int last_fll_grant = -1;

always @(posedge clk) begin
  if (rst_n !== 1'b1) last_fll_grant <= -1;
  else if (dut.u_core.u_fft.u_arb.arb_fll_grant === 1'b1) last_fll_grant <= int'(dut.u_core.u_fft.u_arb.arb_grant_chan);
end

task automatic wait_all_idle();
  logic [31:0] status;
  for (int c = 0; c < NCH; c++) begin
    longint unsigned start = cycle;
    do rd(ch_reg(c, REG_CH_STATUS), status); while (int'(status[2:0]) != ST_IDLE && cycle - start < 200000);
    if (int'(status[2:0]) != ST_IDLE) fail($sformatf("channel %0d not back in IDLE after its enable was cleared", c));
  end
  // the abort handshakes of the channels end within a few hundred cycles
  repeat (2000) @(posedge clk);
endtask

// CH_ENABLE and VERSION: values, the small build's missing bit 1, every
// channel leaving IDLE in one cycle, and the parity of CH_CTRL
task automatic check_channel_enable();
  int leave[2];
  int request[2];
  int grant_edge;
  int grant_chan;
  int expected_chan;
  logic [31:0] parity_ch0;

  expect_reg(REG_VERSION, REG_VERSION_VALUE, '1, "VERSION");
  wr(REG_CH_ENABLE, 32'h2);
  expect_reg(REG_CH_ENABLE, NCH == 2 ? 32'h2 : 32'h0, '1, "CH_ENABLE after a write of bit 1");
  expect_reg(ch_reg(0, REG_CH_CTRL), 0, '1, "channel 0 CH_CTRL after a CH_ENABLE write of bit 1");
  wr(REG_CH_ENABLE, 32'hFFFF_FFFF, 4'hE);
  expect_reg(REG_CH_ENABLE, NCH == 2 ? 32'h2 : 32'h0, '1, "CH_ENABLE after a write without strobe 0");
  wr(REG_CH_ENABLE, 32'h0);
  wait_all_idle();

  // One write sets every ENABLE. The write's access cycle ends on edge 3 of
  // wr(), so the sequencers leave IDLE and request the FFT engine on edge 4,
  // and the arbiter grants on edge 5.
  for (int c = 0; c < 2; c++) begin
    leave[c] = -1;
    request[c] = -1;
  end
  grant_edge = -1;
  grant_chan = -1;
  expected_chan = (last_fll_grant + 1) % NCH;
  fork
    wr(REG_CH_ENABLE, ENABLE_ALL | 32'hFFFF_FFFC);
    for (int edge_count = 1; edge_count <= 12; edge_count++) begin
      @(posedge clk);
      #1;
      for (int c = 0; c < NCH; c++) begin
        if (leave[c] < 0 && dut.u_core.seq_state[c*3+:3] !== 3'(ST_IDLE)) leave[c] = edge_count;
        if (request[c] < 0 && dut.u_core.seq_fll_req[c] === 1'b1) request[c] = edge_count;
      end
      if (grant_edge < 0 && dut.u_core.u_fft.u_arb.arb_fll_grant === 1'b1) begin
        grant_edge = edge_count;
        grant_chan = int'(dut.u_core.u_fft.u_arb.arb_grant_chan);
      end
    end
  join
  $display("CH_ENABLE write: IDLE left on edges %0d/%0d, FFT requests on %0d/%0d, grant of channel %0d on %0d",
           leave[0], leave[1], request[0], request[1], grant_chan, grant_edge);
  for (int c = 0; c < NCH; c++) begin
    if (leave[c] != 4) fail($sformatf("channel %0d left IDLE on edge %0d of the CH_ENABLE write, 4 expected", c, leave[c]));
    if (request[c] != 4)
      fail($sformatf("channel %0d requested the FFT engine on edge %0d of the CH_ENABLE write, 4 expected", c, request[c]));
  end
  if (grant_edge != 5 || grant_chan != expected_chan)
    fail($sformatf("FFT grant of channel %0d on edge %0d, channel %0d on edge 5 expected", grant_chan, grant_edge,
                   expected_chan));
  expect_reg(REG_CH_ENABLE, ENABLE_ALL, '1, "CH_ENABLE after a write of all ones");
  for (int c = 0; c < NCH; c++) expect_reg(ch_reg(c, REG_CH_CTRL), CTRL_ENABLE, '1, "CH_CTRL after CH_ENABLE");

  // the parity bit follows ENABLE, so no error after a whole scrub period
  repeat (40) @(posedge clk);
  expect_reg(REG_SEU_PARITY, 0, '1, "SEU_PARITY after CH_ENABLE writes");

  // An upset CH_CTRL parity bit stays visible through a CH_ENABLE write, and
  // only a CH_CTRL write repairs it.
  parity_ch0 = (32'h1 << PAR_GROUP_CH0) | (32'(PAR_GROUP_CH0) << SEU_PARITY_FIRST_GROUP_LSB) |
      (32'h1 << SEU_PARITY_FIRST_VALID);
  wr(REG_IRQ_STATUS, IRQ_MASK);
  @(negedge clk);
  dut.u_core.u_regs.g_ch[0].u_ch.ctrl_par_q = ~dut.u_core.u_regs.g_ch[0].u_ch.ctrl_par_q;
  wr(REG_CH_ENABLE, 32'h0);
  repeat (40) @(posedge clk);
  expect_reg(REG_SEU_PARITY, parity_ch0, '1, "SEU_PARITY after a CH_CTRL parity upset and a CH_ENABLE write");
  expect_reg(REG_IRQ_STATUS, 32'h1 << IRQ_PARITY, 32'h1 << IRQ_PARITY, "PARITY after a CH_CTRL parity upset");
  wr(REG_CH_ENABLE, ENABLE_ALL);
  repeat (40) @(posedge clk);
  expect_reg(REG_SEU_PARITY, parity_ch0, '1, "SEU_PARITY after a second CH_ENABLE write");
  wr(ch_reg(0, REG_CH_CTRL), 32'h0);
  expect_reg(REG_SEU_PARITY, 0, '1, "SEU_PARITY after the CH_CTRL rewrite");
  wr(REG_CH_ENABLE, 32'h0);
  wait_all_idle();
  repeat (40) @(posedge clk);
  expect_reg(REG_SEU_PARITY, 0, '1, "SEU_PARITY at the end of the CH_ENABLE checks");
  wr(REG_IRQ_STATUS, IRQ_MASK);
endtask

// frames from the model on every channel, so the DMA has records to write
localparam int FRAME_LEN = 16;
int link[2];

task automatic start_traffic();
  for (int c = 0; c < NCH; c++) begin
    channel_config(c, 12, FRAME_LEN, c + 5);
    ring_setup(c, 32'h8000_0000 + 32'(c) * 32'h1000, 32'h0000_0400, link[c]);
  end
  dma_start();
  for (int c = 0; c < NCH; c++) channel_start(c);
endtask

task automatic run_register_test();
  logic [31:0] data;
  bit slverr;
  int waits;
  bit reached;

  build_map();
  for (int c = 0; c < 2; c++) begin
    link[c] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, c + 5, 11 + c, 100);
    gbm_link_frames(link[c], 60);
  end
  source[0] = make_source(link[0], 21, 3.0, 2500.0, 400.25, 12, 5);
  source[1] = make_source(link[1], 22, 3.0, -1800.0, 97.5, 12, 9);
  source_on[0] = 1'b1;
  source_on[1] = NCH == 2;

  // first access after a hard reset takes exactly one wait state
  hard_reset();
  bus(1'b0, REG_ID, 0, 0, data, slverr, waits);
  if (data !== REG_ID_VALUE || slverr || waits != 1)
    fail($sformatf("first read after reset: 0x%08h, PSLVERR %0d, %0d wait states (1 expected)", data, slverr, waits));
  check_reset_values("after reset");

  check_decode();
  check_access();
  check_lanes();
  check_interrupts();
  check_w1c_collision();
  check_commit_idle();
  check_carrier();
  check_reset_values("after the idle checks");
  check_channel_enable();

  // shadow and commit with channel 0 in TRACK
  start_traffic();
  wait_state(0, ST_TRACK, 6000000, reached);
  if (!reached) fail("channel 0 did not reach TRACK, so the commit in TRACK is untested");
  else begin
    check_shadow_track(0);
    check_commit_track(0);
    check_dma_stop();
  end

  // soft resets in mid-traffic, each channel alone
  soft_reset_alone(0);
  if (NCH == 2) soft_reset_alone(1);

  // hard reset in the middle of a write with the chain running
  wr(REG_IRQ_ENABLE, IRQ_MASK);
  repeat (5000) @(posedge clk);
  hard_reset_in_transfer(32'h5A5A_0001);
  expect_reg(REG_IF_FCW, 32'h5A5A_0001, '1, "IF_FCW written by the transfer held through reset");
  check_reset_values("after the hard reset in mid-traffic", REG_IF_FCW);
  wr(REG_IF_FCW, REG_IF_FCW_RST);

  // bits that never set
  rd(REG_IRQ_STATUS, data);
  if (data[31:20] != 0 || (NCH == 1 && data[15:8] != 0))
    fail($sformatf("IRQ_STATUS 0x%08h has a bit set that never sets in this build", data));
  finish_test();
endtask
