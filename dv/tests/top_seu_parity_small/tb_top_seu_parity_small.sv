// Top level, small build: register word flips, their parity status and repair, and ring halts
`timescale 1ns / 1ps
`define GB_WATCHDOG 14000000
`define GB_MEM_SEED 19
`define GB_SEU_SEED 19
module tb_top_seu_parity_small;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"

  localparam int FRAME_LEN = 16;
  localparam logic [31:0] RING_BASE = 32'h8000_0000;
  localparam logic [31:0] RING_SIZE = 32'h0000_0400;
  localparam logic [31:0] MEAS_PERIOD = 32'h0002_0000;

  // word numbers within their groups
  localparam int WORD_MEAS_PERIOD = 5;
  localparam int WORD_SHADOW_THETA = 3;
  localparam int WORD_ACTIVE_THETA = 14;
  localparam int WORD_LIMITS = 26;
  localparam int WORD_RING_BASE = 0;
  localparam int WORD_RING_SIZE = 1;
  localparam int WORD_RING_RPTR = 2;

  `define GB_REGS dut.u_core.u_regs
  `define GB_REGS_CH0 dut.u_core.u_regs.g_ch[0].u_ch

  int link;

  // The scrub samples word w of a channel group in the cycle whose position
  // is w and checks the sample in the next cycle, so an upset in a cycle at
  // position p sets the error on edge (w - p) mod 34 + 2 after it. Other
  // words are checked in every cycle.
  localparam int SCRUB_WORDS = 34;

  function automatic int scrub_delay(int word);
    return (word - int'(`GB_REGS.scrub_q) + SCRUB_WORDS) % SCRUB_WORDS + 1;
  endfunction

  // the parity event on exactly the edge the rule gives, and on no other
  task automatic expect_event(int delay, string what);
    for (int k = 1; k <= delay + 2; k++) begin
      @(posedge clk);
      #1;
      if (`GB_REGS.reg_evt_parity !== (k == delay + 1))
        fail($sformatf("%s: parity event %b on edge %0d after the upset, expected on edge %0d only", what,
                       `GB_REGS.reg_evt_parity, k, delay + 1));
    end
  endtask

  function automatic logic [31:0] parity_value(int groups, int first_group, int first_word);
    return 32'(groups) | (32'(first_word) << SEU_PARITY_WORD_LSB) | (32'(first_group) << SEU_PARITY_FIRST_GROUP_LSB) |
        (32'h1 << SEU_PARITY_FIRST_VALID);
  endfunction

  task automatic expect_parity(logic [31:0] expected, string when);
    logic [31:0] data;
    apb.read(REG_SEU_PARITY, data);
    if (data !== expected) fail($sformatf("%s: SEU_PARITY 0x%08h, expected 0x%08h", when, data, expected));
  endtask

  // the PARITY interrupt is set and irq follows it; then it is cleared
  task automatic take_parity_irq(string when);
    logic [31:0] data;
    apb.read(REG_IRQ_STATUS, data);
    if (!data[IRQ_PARITY]) fail($sformatf("%s: no PARITY interrupt", when));
    if (!irq) fail($sformatf("%s: irq low with PARITY enabled", when));
    apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_PARITY);
    repeat (4) @(posedge clk);
    apb.read(REG_IRQ_STATUS, data);
    if (data[IRQ_PARITY]) fail($sformatf("%s: PARITY interrupt set again after its clear", when));
  endtask

  task automatic settle();
    repeat (2000 + seu_rand(20000)) @(posedge clk);
    seu_drain_all();
    @(negedge clk);
  endtask

  // one flip of a ring word: the ring halts, writes nothing and reports it;
  // the rewrite clears the word and an init restarts the ring
  task automatic ring_case(int word, int bit_index);
    logic [31:0] data;
    logic [31:0] wptr_before;
    logic [31:0] drops_before;
    seu_status_t status;

    settle();
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), wptr_before);
    apb.read(REG_RING_DROP0, drops_before);
    @(negedge clk);
    case (word)
      WORD_RING_BASE: `SEU_FLIP(`GB_REGS.g_ring[0].g_on.base_q, bit_index);
      WORD_RING_SIZE: `SEU_FLIP(`GB_REGS.g_ring[0].g_on.size_q, bit_index);
      default: `SEU_FLIP(`GB_REGS.g_ring[0].g_on.rptr_q, bit_index);
    endcase
    $display("cycle %0d: bit %0d of ring 0 word %0d flipped", cycle, bit_index, word);
    expect_event(0, $sformatf("ring word %0d", word));
    repeat (8) @(posedge clk);
    expect_parity(parity_value(1 << PAR_GROUP_RINGS, PAR_GROUP_RINGS, word), $sformatf("ring word %0d", word));
    take_parity_irq($sformatf("ring word %0d", word));
    seu_read(status);
    if (!status.dma_status[DMA_STATUS_HALT_LSB+RING_CH0] || !status.dma_status[DMA_STATUS_PARITY_LSB+RING_CH0])
      fail($sformatf("ring word %0d: ring 0 not halted by parity, %s", word, seu_text(status)));
    if (status.dma_status[DMA_STATUS_RANGE_LSB+:3] !== 3'b000)
      fail($sformatf("ring word %0d: range halt set, %s", word, seu_text(status)));
    if (!status.irq_status[IRQ_RING_ERROR]) fail($sformatf("ring word %0d: no RING_ERROR interrupt", word));
    apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_RING_ERROR);

    // records meanwhile are dropped and none is written
    do begin
      repeat (20000) @(posedge clk);
      apb.read(REG_RING_DROP0, data);
    end while (data == drops_before && cycle < `GB_WATCHDOG - 3000000);
    if (data == drops_before) fail($sformatf("ring word %0d: no record dropped while halted", word));
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), data);
    if (data !== wptr_before)
      fail($sformatf("ring word %0d: write pointer moved from 0x%08h to 0x%08h while halted", word, wptr_before, data));

    // repair: the rewrite clears the error, the init clears the halt
    ring_drain(RING_CH0, 0);
    if (word == WORD_RING_RPTR) apb.write(ring_reg(RING_CH0, REG_RING_RPTR), ring_rptr[RING_CH0]);
    else if (word == WORD_RING_SIZE) apb.write(ring_reg(RING_CH0, REG_RING_SIZE), RING_SIZE);
    else apb.write(ring_reg(RING_CH0, REG_RING_BASE), RING_BASE);
    expect_parity(32'h0, $sformatf("ring word %0d rewritten", word));
    seu_ring_setup(RING_CH0, RING_BASE, RING_SIZE, link);
    seu_read(status);
    if ((status.dma_status & SEU_DMA_HALT_MASK) !== 32'h0)
      fail($sformatf("ring word %0d: halt bits after the init, %s", word, seu_text(status)));
    collect(1, gbm_sb_matched(link) + 2, 1000000);
    apb.read(REG_RING_DROP0, data);
    $display("ring word %0d: %0d records dropped in all, %0d frames delivered, %0d missing", word, data,
             gbm_sb_matched(link), gbm_sb_missing(link));
    check_gaps(0);
  endtask

  initial begin
    logic [31:0] data;
    int index;
    int delay;

    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 9, 191, 0);
    gbm_link_frames(link, 110);
    source[0] = make_source(link, 192, 3.0, -2100.0, 705.0, 12, 9);
    source_on[0] = 1'b1;
    mem.aw_stall = 15;
    mem.w_stall = 15;
    mem.b_delay_max = 4;

    hard_reset();
    seu_ring_setup(RING_CH0, RING_BASE, RING_SIZE, link);
    channel_config(0, 12, FRAME_LEN, 9);
    apb.write(REG_MEAS_PERIOD, MEAS_PERIOD);
    apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_PARITY);
    dma_start();
    channel_start(0);
    collect(1, 2, 5000000);
    seu_expect_clean("channel delivering");
    if (irq) fail("irq high before any upset");
    seu_parity_allowed = 1'b1;

    // the ring words
    ring_case(WORD_RING_BASE, 12 + int'(seu_rand(16)));
    ring_case(WORD_RING_SIZE, 10 + int'(seu_rand(6)));
    ring_case(WORD_RING_RPTR, 2 + int'(seu_rand(8)));

    // shadow copy of CH_THETA, upset just after the scrub sampled it, so
    // that the error takes the whole scrub period, and repaired by a rewrite
    settle();
    while (scrub_delay(WORD_SHADOW_THETA) != SCRUB_WORDS) @(negedge clk);
    index = 32 * (WORD_SHADOW_THETA - 1) + int'(seu_rand(16));
    `SEU_FLIP(`GB_REGS_CH0.shadow_q, index);
    expect_event(SCRUB_WORDS, "shadow CH_THETA");
    repeat (2) @(posedge clk);
    expect_parity(parity_value(1 << PAR_GROUP_CH0, PAR_GROUP_CH0, WORD_SHADOW_THETA), "shadow CH_THETA");
    take_parity_irq("shadow CH_THETA");
    apb.write(ch_reg(0, REG_CH_THETA), REG_CH_THETA_RST);
    expect_parity(32'h0, "shadow CH_THETA rewritten");

    // two groups at once: the first word stays until both are repaired
    settle();
    index = int'(seu_rand(32));
    `SEU_FLIP(`GB_REGS.meas_period_q, index);
    expect_event(0, "MEAS_PERIOD");
    repeat (2000) @(posedge clk);
    @(negedge clk);
    index = 32 * (WORD_LIMITS - 23) + 24 + int'(seu_rand(8));
    delay = scrub_delay(WORD_LIMITS);
    `SEU_FLIP(`GB_REGS_CH0.direct_q, index);
    expect_event(delay, "CH_LIMITS");
    repeat (2) @(posedge clk);
    expect_parity(parity_value((1 << PAR_GROUP_GLOBAL) | (1 << PAR_GROUP_CH0), PAR_GROUP_GLOBAL, WORD_MEAS_PERIOD),
                  "MEAS_PERIOD and CH_LIMITS");
    take_parity_irq("MEAS_PERIOD and CH_LIMITS");
    apb.write(REG_MEAS_PERIOD, MEAS_PERIOD);
    expect_parity(parity_value(1 << PAR_GROUP_CH0, PAR_GROUP_GLOBAL, WORD_MEAS_PERIOD), "MEAS_PERIOD rewritten");
    apb.write(ch_reg(0, REG_CH_LIMITS), REG_CH_LIMITS_RST);
    expect_parity(32'h0, "CH_LIMITS rewritten");
    apb.read(REG_IRQ_STATUS, data);
    if (data[IRQ_PARITY]) fail("PARITY interrupt raised by a rewrite");
    collect(1, gbm_sb_matched(link) + 1, 1000000);
    check_gaps(0);

    // active copy of CH_THETA, repaired by a commit of the intact shadow. The
    // commit restarts symbol and frame sync, so frames are lost without a
    // drop count from here on, and only repeats are checked.
    settle();
    index = 32 * (WORD_ACTIVE_THETA - 12) + int'(seu_rand(16));
    delay = scrub_delay(WORD_ACTIVE_THETA);
    `SEU_FLIP(`GB_REGS_CH0.active_q, index);
    expect_event(delay, "active CH_THETA");
    repeat (2) @(posedge clk);
    expect_parity(parity_value(1 << PAR_GROUP_CH0, PAR_GROUP_CH0, WORD_ACTIVE_THETA), "active CH_THETA");
    take_parity_irq("active CH_THETA");
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    do begin
      repeat (200) @(posedge clk);
      apb.read(ch_reg(0, REG_CH_STATUS), data);
    end while (data[CH_STATUS_COMMIT_PENDING] && cycle < `GB_WATCHDOG - 3000000);
    expect_parity(32'h0, "active CH_THETA after the commit");

    seu_check_no_repeat(0);
    seu_expect_clean("after the repairs");
    finish_test();
  end
endmodule
