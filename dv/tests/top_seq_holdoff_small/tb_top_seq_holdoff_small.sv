// Top level, small build: noise from power-up runs into the FLL update limit and HOLDOFF
`timescale 1ns / 1ps
`define GB_WATCHDOG 4500000
module tb_top_seq_holdoff_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  // One FLL update is a 16,384-sample capture at 5.12 Msps (262,144 cycles)
  // and a transform of at most 229,376 cycles, plus the peak search.
  localparam int UPDATE_LIMIT = 2;
  localparam int LOCK_COUNT = 3;
  localparam longint CAPTURE_CYCLES = 262144;
  localparam longint UPDATE_MAX_CYCLES = 262144 + 229376 + 20000;
  localparam longint HOLDOFF_CYCLES = 1 << 20;

  longint unsigned irq_rise[$];
  logic irq_before = 1'b0;
  always @(posedge clk) begin
    if (irq === 1'b1 && irq_before !== 1'b1) irq_rise.push_back(cycle);
    irq_before <= irq;
  end

  // state polled every access until it differs from the given one
  task automatic wait_leave(int ch, int state, output int next_state, output longint unsigned at);
    logic [31:0] status;
    do read_status(ch, status); while (int'(status[2:0]) == state);
    next_state = int'(status[2:0]);
    at = cycle;
  endtask

  initial begin
    logic [31:0] status;
    logic [31:0] irq_seen;
    longint unsigned started;
    longint unsigned entered;
    longint unsigned left;
    int next_state;

    source[0] = make_noise_source(501);
    source_on[0] = 1'b1;

    hard_reset();
    apb.write(REG_IRQ_ENABLE, 32'(irq_bit(0, IRQ_HOLDOFF)));
    track_config(0, 12, 0, UPDATE_LIMIT, LOCK_COUNT,
                 (REG_CH_LIMITS_RST & ~(32'hFF << LIMIT_HOLDOFF_LSB)) | (32'd1 << LIMIT_HOLDOFF_LSB));

    for (int round = 0; round < 2; round++) begin
      if (round == 0) begin
        channel_start(0);
        started = cycle;
      end
      irq_rise.delete();
      while (irq_rise.size() == 0 && cycle - started < 3 * UPDATE_MAX_CYCLES) repeat (100) @(posedge clk);
      if (irq_rise.size() == 0) begin
        fail($sformatf("round %0d: no HOLDOFF interrupt within %0d cycles of starting FREQ_ACQ", round,
                       3 * UPDATE_MAX_CYCLES));
        break;
      end
      entered = irq_rise[0];
      $display("round %0d: HOLDOFF interrupt %0d cycles after FREQ_ACQ began", round, entered - started);
      if (entered - started < UPDATE_LIMIT * CAPTURE_CYCLES || entered - started > UPDATE_LIMIT * UPDATE_MAX_CYCLES)
        fail($sformatf("round %0d: HOLDOFF after %0d cycles, %0d updates take %0d to %0d", round, entered - started,
                       UPDATE_LIMIT, UPDATE_LIMIT * CAPTURE_CYCLES, UPDATE_LIMIT * UPDATE_MAX_CYCLES));

      read_status(0, status);
      if (int'(status[2:0]) != ST_HOLDOFF) fail($sformatf("round %0d: state %0d with the HOLDOFF interrupt", round,
                                                           status[2:0]));
      if (status[CH_STATUS_FREQ_LOCK]) fail("frequency lock flagged on noise");
      read_irq(irq_seen);
      if (irq_seen[23:0] != 24'(irq_bit(0, IRQ_HOLDOFF)))
        fail($sformatf("round %0d: interrupt status 0x%06h, only HOLDOFF expected", round, irq_seen[23:0]));
      apb.write(REG_IRQ_STATUS, 32'(irq_bit(0, IRQ_HOLDOFF)));
      @(posedge clk);
      if (irq !== 1'b0) fail("irq still high after the HOLDOFF bit was cleared");

      // HOLDOFF times out after LIMIT_HOLDOFF ticks of 2^20 cycles, then FREQ_ACQ again
      while (cycle < entered + HOLDOFF_CYCLES - 2000) repeat (1000) @(posedge clk);
      wait_leave(0, ST_HOLDOFF, next_state, left);
      $display("round %0d: HOLDOFF left for state %0d after %0d cycles", round, next_state, left - entered);
      if (next_state != ST_FREQ_ACQ) fail($sformatf("HOLDOFF left for state %0d, not FREQ_ACQ", next_state));
      if (left - entered < HOLDOFF_CYCLES - 8 || left - entered > HOLDOFF_CYCLES + 40)
        fail($sformatf("HOLDOFF lasted %0d cycles, limit %0d", left - entered, HOLDOFF_CYCLES));
      started = left;
    end

    read_irq(irq_seen);
    if (irq_seen[IRQ_TRACK] || irq_seen[IRQ_SEARCH_FAIL] || irq_seen[IRQ_LOCK_LOSS])
      fail($sformatf("interrupt status 0x%06h on noise alone", irq_seen[23:0]));
    check_probes();
    finish_test();
  end
endmodule
