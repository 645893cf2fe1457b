// Upset injection and status checks of the top-level tests

// A test may set GB_SEU_SEED before the includes.

`ifndef GB_SEU_SEED
`define GB_SEU_SEED 1
`endif

// Flip one stored bit of a register. Called at a falling edge, so the design
// sees the flipped bit at the next rising edge and rewrites it from there on
// as its own logic does. The index is evaluated twice, so pass a variable.
`define SEU_FLIP(target, index) target[(index) % $bits(target)] = ~target[(index) % $bits(target)]

// one bit of one of the three copies of a voted register
`define SEU_FLIP_COPY(path, copy, index) \
  case (copy) \
    0: `SEU_FLIP(path.copy0, index); \
    1: `SEU_FLIP(path.copy1, index); \
    default: `SEU_FLIP(path.copy2, index); \
  endcase

// seeded injection times and bits
int unsigned seu_rng_state = `GB_SEU_SEED * 32'h2545_F491 + 32'd7;

// +seu_seed=N moves every injection time and bit
initial begin
  int unsigned seed;
  if ($value$plusargs("seu_seed=%d", seed)) seu_rng_state = seed * 32'h2545_F491 + 32'd7;
end

function automatic int unsigned seu_rand(int unsigned range);
  int unsigned x = seu_rng_state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  seu_rng_state = x;
  return (range == 0) ? 0 : x % range;
endfunction

// upset status
typedef struct {
  logic [31:0] parity;
  logic [31:0] illegal;
  logic [31:0] illegal_count;
  logic [31:0] buf_err_count;
  logic [31:0] dma_status;
  logic [31:0] irq_status;
} seu_status_t;

task automatic seu_read(output seu_status_t status);
  apb.read(REG_SEU_PARITY, status.parity);
  apb.read(REG_SEU_ILLEGAL, status.illegal);
  apb.read(REG_SEU_ILLEGAL_CNT, status.illegal_count);
  apb.read(REG_SEU_BUF_ERR_CNT, status.buf_err_count);
  apb.read(REG_DMA_STATUS, status.dma_status);
  apb.read(REG_IRQ_STATUS, status.irq_status);
endtask

function automatic string seu_text(seu_status_t status);
  return $sformatf(
      "SEU_PARITY 0x%08h SEU_ILLEGAL 0x%08h count %0d buffer errors %0d DMA_STATUS 0x%08h IRQ_STATUS 0x%06h",
      status.parity,
      status.illegal,
      status.illegal_count,
      status.buf_err_count,
      status.dma_status,
      status.irq_status
  );
endfunction

localparam logic [31:0] SEU_IRQ_MASK = (32'h1 << IRQ_PARITY) | (32'h1 << IRQ_ILLEGAL_STATE) | (32'h1 << IRQ_BUF_ERROR);
localparam logic [31:0] SEU_DMA_HALT_MASK = (32'h7 << DMA_STATUS_HALT_LSB) | (32'h7 << DMA_STATUS_RANGE_LSB) |
    (32'h7 << DMA_STATUS_PARITY_LSB);

// Upset events as the register block takes them, every cycle. A test allows
// the units and events it injects into; any other pulse fails at once.
logic [SEU_UNIT_W-1:0] seu_allowed_units = '0;
bit seu_parity_allowed = 1'b0;
bit seu_buf_err_allowed = 1'b0;
int unsigned seu_unit_pulses[SEU_UNIT_W];

always @(posedge clk) begin
  if (rst_n && dut.u_core.u_rst_sync.rst_n_sync) begin
    for (int u = 0; u < SEU_UNIT_W; u++) begin
      if (dut.u_core.u_regs.core_illegal[u] === 1'b1) begin
        seu_unit_pulses[u]++;
        if (!seu_allowed_units[u]) fail($sformatf("illegal-state pulse of unit %0d without an injection", u));
      end
    end
    if ($isunknown(dut.u_core.u_regs.core_illegal)) fail("unknown illegal-state pulses");
    if (dut.u_core.u_regs.reg_evt_parity === 1'b1 && !seu_parity_allowed) fail("parity event without an injection");
    if (dut.u_core.u_regs.dma_evt_buf_err === 1'b1 && !seu_buf_err_allowed) fail("buffer error without an injection");
  end
end

// no upset event of any kind since the last clear, and the given count of
// illegal states since reset
task automatic seu_expect_clean(string when, int illegal_count = 0);
  seu_status_t status;
  seu_read(status);
  if (status.parity !== 32'h0 || status.illegal !== 32'h0 || status.illegal_count !== 32'(illegal_count) ||
      status.buf_err_count !== 32'h0 || (status.dma_status & SEU_DMA_HALT_MASK) !== 32'h0 ||
      (status.irq_status & SEU_IRQ_MASK) !== 32'h0)
    fail($sformatf("%s: upset status not clean, %s", when, seu_text(status)));
endtask

// exactly one illegal state of one unit, with its interrupt
task automatic seu_expect_illegal(int unit, int count, string when);
  seu_status_t status;
  seu_read(status);
  if (status.illegal !== (32'h1 << unit))
    fail($sformatf("%s: SEU_ILLEGAL 0x%08h, expected bit %0d alone", when, status.illegal, unit));
  if (status.illegal_count !== 32'(count))
    fail($sformatf("%s: SEU_ILLEGAL_CNT %0d, expected %0d", when, status.illegal_count, count));
  if (!status.irq_status[IRQ_ILLEGAL_STATE]) fail($sformatf("%s: no ILLEGAL_STATE interrupt", when));
  if (seu_unit_pulses[unit] != 1)
    fail($sformatf("%s: %0d illegal-state pulses, expected one", when, seu_unit_pulses[unit]));
  if (status.parity !== 32'h0 || status.buf_err_count !== 32'h0 || status.irq_status[IRQ_PARITY] ||
      status.irq_status[IRQ_BUF_ERROR])
    fail($sformatf("%s: other upset events, %s", when, seu_text(status)));
endtask

// Clear the illegal-state bits and interrupt and check that they stay clear.
// From here on no unit may report an illegal state.
task automatic seu_clear_illegal(string when);
  logic [31:0] data;
  seu_allowed_units = '0;
  apb.write(REG_SEU_ILLEGAL, 32'hFFFF_FFFF);
  apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_ILLEGAL_STATE);
  apb.read(REG_SEU_ILLEGAL, data);
  if (data !== 32'h0) fail($sformatf("%s: SEU_ILLEGAL 0x%08h after the W1C write", when, data));
  apb.read(REG_IRQ_STATUS, data);
  if (data[IRQ_ILLEGAL_STATE]) fail($sformatf("%s: ILLEGAL_STATE interrupt stays set after its clear", when));
endtask

// Every burst must fall inside one ring that the testbench set up, so a ring
// register upset can never put a record outside the rings.
bit seu_ring_on[3] = '{1'b0, 1'b0, 1'b0};

task automatic seu_ring_setup(int ring, logic [31:0] base, logic [31:0] size, int link);
  ring_setup(ring, base, size, link);
  seu_ring_on[ring] = 1'b1;
endtask

always @(posedge clk) begin
  if (rst_n && awvalid && awready) begin
    logic [32:0] burst_end;
    bit in_ring;
    burst_end = {1'b0, awaddr} + 33'(4 * (int'(awlen) + 1));
    in_ring   = 1'b0;
    for (int r = 0; r < 3; r++) begin
      if (seu_ring_on[r] && awaddr >= ring_base[r] && burst_end <= {1'b0, ring_base[r]} + {1'b0, ring_size[r]})
        in_ring = 1'b1;
    end
    if (!in_ring) fail($sformatf("burst at 0x%08h of %0d beats lies outside every ring", awaddr, awlen + 1));
  end
end

// drain the frame rings of every channel without waiting for a count
task automatic seu_drain_all();
  for (int c = 0; c < NCH; c++) if (ring_link[c] >= 0) ring_drain(c, c);
endtask

// sequencer states as CH_STATUS shows them
localparam int SEU_SEQ_FREQ_ACQ = 1;
localparam int SEU_SEQ_CODE_SEARCH = 2;
localparam int SEU_SEQ_TRACK = 5;

// a channel that lost its frames for a while: nothing repeated, nothing foreign
task automatic seu_check_no_repeat(int ch);
  if (gbm_sb_errors(ring_link[ch]) != 0)
    fail($sformatf("channel %0d: %0d records that were never sent or repeated", ch, gbm_sb_errors(ring_link[ch])));
endtask
