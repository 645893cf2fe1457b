// Top level, small build: return-link upsets while freewheeling, seen by a receiver of the DAC samples
`timescale 1ns / 1ps
`define GB_WATCHDOG 9000000
`define GB_MEM_SEED 18
`define GB_SEU_SEED 18
module tb_top_seu_tx_small;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"

  localparam int FRAME_LEN = 16;
  localparam int TX_SF = 1023;
  localparam logic [31:0] TX_TAPS = 32'h03A6_0204;
  localparam logic [31:0] TX_INIT = 32'h0155_03FF;

  `define GB_TX dut.u_core.u_tx_mod

  // The transmit Gold code, built from the taps and initial states alone
  bit gold[1023];

  function automatic void gold_table(logic [9:0] taps1, logic [9:0] taps2, logic [9:0] init1, logic [9:0] init2);
    logic [9:0] g1 = init1;
    logic [9:0] g2 = init2;
    for (int m = 0; m < 1023; m++) begin
      gold[m] = g1[9] ^ g2[9];
      g1 = {g1[8:0], ^(g1 & taps1)};
      g2 = {g2[8:0], ^(g2 & taps2)};
    end
  endfunction

  // Receiver of the DAC samples. The sample of cycle s + 1 carries the chip
  // of the code phase of cycle s. With SF 1,023 every symbol is one code
  // period from chip 0, so inside a period two neighbouring chips differ in
  // sign exactly where the code bits differ.
  int prev_chip = -1;
  int chip_now = -1;
  bit chip_sign;
  int chips_checked = 0;
  int chip_errors = 0;
  int sign_errors = 0;

  always @(posedge clk) begin
    int chip_of_sample;
    bit sign;
    chip_of_sample = prev_chip;
    prev_chip = int'(`GB_TX.tx_code_chip);
    if (!rst_n || $signed(dac_i) == 0 || chip_of_sample < 0) begin
      chip_now = -1;
    end else begin
      sign = $signed(dac_i) < 0;
      if (chip_of_sample == chip_now) begin
        if (sign != chip_sign) begin
          sign_errors++;
          chip_sign = sign;
        end
      end else begin
        if (chip_now >= 0 && chip_of_sample == chip_now + 1) begin
          chips_checked++;
          if ((sign ^ chip_sign) != (gold[chip_of_sample] ^ gold[chip_now])) chip_errors++;
        end
        chip_now  = chip_of_sample;
        chip_sign = sign;
      end
    end
  end

  // The freewheel step, from the code phase outputs: constant from the first
  // cycle after the slave condition drops
  bit step_check = 1'b0;
  bit step_known = 1'b0;
  longint unsigned step_ref;
  longint unsigned phase_prev;
  int step_errors = 0;

  always @(posedge clk) begin
    longint unsigned phase_now;
    longint unsigned step;
    phase_now = longint'(`GB_TX.tx_code_chip) * 64'h1_0000_0000 + longint'(`GB_TX.tx_code_frac);
    step = (phase_now >= phase_prev) ? phase_now - phase_prev : phase_now + 64'd1023 * 64'h1_0000_0000 - phase_prev;
    if (step_check) begin
      if (!step_known) begin
        step_ref   = step;
        step_known = 1'b1;
      end else if (step != step_ref) begin
        step_errors++;
        if (step_errors <= 5) fail($sformatf("freewheel step 0x%0h, was 0x%0h", step, step_ref));
      end
    end
    phase_prev = phase_now;
  end

  // one LFSR flip in the middle of a code period: wrong chips before the
  // next epoch, and none in the two periods after it
  task automatic flip_lfsr(int lfsr);
    int index = int'(seu_rand(10));
    int wrong_before;
    int checked;
    int sign_before = sign_errors;
    do @(posedge clk); while (!(`GB_TX.tx_code_chip >= 10'd200 && `GB_TX.tx_code_chip <= 10'd700));
    @(negedge clk);
    chip_errors = 0;
    if (lfsr == 1) `SEU_FLIP(`GB_TX.u_code.tx_gen1, index);
    else `SEU_FLIP(`GB_TX.u_code.tx_gen2, index);
    $display("cycle %0d: bit %0d of transmit LFSR %0d flipped at chip %0d", cycle, index, lfsr, `GB_TX.tx_code_chip);
    do @(posedge clk); while (`GB_TX.tx_code_chip != 10'd0);
    repeat (3) @(posedge clk);
    // A flip of an output stage changes the chip being sent at once, which
    // the receiver sees as a sign change inside that chip.
    sign_errors = sign_before;
    wrong_before = chip_errors;
    chip_errors = 0;
    checked = chips_checked;
    repeat (2) begin
      do @(posedge clk); while (`GB_TX.tx_code_chip == 10'd0);
      do @(posedge clk); while (`GB_TX.tx_code_chip != 10'd0);
    end
    if (wrong_before == 0) fail($sformatf("transmit LFSR %0d: the flip changed no chip before the epoch", lfsr));
    if (chip_errors != 0)
      fail($sformatf("transmit LFSR %0d: %0d wrong chips in the two periods after the epoch", lfsr, chip_errors));
    if (chips_checked - checked < 2000)
      fail($sformatf("transmit LFSR %0d: only %0d chips checked", lfsr, chips_checked - checked));
  endtask

  task automatic flip_rate(int copy, int index);
    case (copy)
      0: `SEU_FLIP(`GB_TX.u_code.u_tx_hold_rate.copy0, index);
      1: `SEU_FLIP(`GB_TX.u_code.u_tx_hold_rate.copy1, index);
      2: `SEU_FLIP(`GB_TX.u_code.u_tx_hold_rate.copy2, index);
      3: `GB_TX.u_code.u_tx_hold_valid.copy0 = ~`GB_TX.u_code.u_tx_hold_valid.copy0;
      4: `GB_TX.u_code.u_tx_hold_valid.copy1 = ~`GB_TX.u_code.u_tx_hold_valid.copy1;
      default: `GB_TX.u_code.u_tx_hold_valid.copy2 = ~`GB_TX.u_code.u_tx_hold_valid.copy2;
    endcase
  endtask

  initial begin
    int link;
    bit reached;
    logic [31:0] data;
    longint unsigned start;

    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 8, 181, 0);
    gbm_link_frames(link, 90);
    source[0] = make_source(link, 182, 3.0, 1600.0, 90.0, 12, 8);
    source_on[0] = 1'b1;
    gold_table(TX_TAPS[9:0], TX_TAPS[25:16], TX_INIT[9:0], TX_INIT[25:16]);

    hard_reset();
    seu_ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0400, link);
    channel_config(0, 12, FRAME_LEN, 8);
    apb.write(REG_TX_SF, 32'(TX_SF));
    apb.write(REG_TX_FRAME, 32'd8);
    apb.write(REG_TX_CODE_TAPS, TX_TAPS);
    apb.write(REG_TX_CODE_INIT, TX_INIT);
    apb.write(REG_TX_CTRL, 32'h1 << 2);
    apb.write(REG_TX_CTRL, (32'h1 << 0) | (32'h1 << 3));
    dma_start();
    channel_start(0);
    collect(1, 2, 5000000);
    seu_expect_clean("channel delivering");

    // slaved until the held rate is written, then freewheel
    start = cycle;
    do begin
      repeat (1000) @(posedge clk);
      apb.read(REG_TX_STATUS, data);
    end while (data[1:0] == 2'b00 && cycle - start < 500000);
    if (data[1:0] == 2'b00) fail("return link never slaved to channel 0");
    repeat (2000) @(posedge clk);
    apb.write(REG_TX_CTRL, 32'h1 << 0);
    repeat (10) @(posedge clk);
    step_check  = 1'b1;
    chip_errors = 0;
    sign_errors = 0;
    repeat (60000) @(posedge clk);
    if (chip_errors != 0 || sign_errors != 0)
      fail($sformatf("%0d wrong chips and %0d sign changes inside a chip before any flip", chip_errors, sign_errors));
    if (chips_checked < 1000) fail($sformatf("only %0d chips checked before the flips", chips_checked));

    // each copy of the held rate and its valid flag: no chip and no step changes
    for (int round = 0; round < 3; round++) begin
      for (int copy = 0; copy < 6; copy++) begin
        automatic int index = (round == 0) ? 20 : int'(seu_rand(32));
        repeat (2000 + seu_rand(8000)) @(posedge clk);
        @(negedge clk);
        flip_rate(copy, index);
        $display("cycle %0d: flip bit %0d (modulo the width) of held rate copy %0d", cycle, index, copy);
      end
      seu_drain_all();
    end
    if (chip_errors != 0) fail($sformatf("%0d wrong chips after the held rate flips", chip_errors));

    // the LFSRs
    flip_lfsr(1);
    flip_lfsr(2);
    if (sign_errors != 0) fail($sformatf("%0d sign changes inside a chip", sign_errors));
    if (step_errors != 0) fail($sformatf("%0d freewheel steps changed", step_errors));

    // the frame state made illegal: counted, and the frames restart at the next epoch
    @(negedge clk);
    seu_allowed_units[SEU_UNIT_TX] = 1'b1;
    `GB_TX.tx_state = 3;
    repeat (10) @(posedge clk);
    seu_expect_illegal(SEU_UNIT_TX, 1, "return-link state 3");
    seu_clear_illegal("return link");
    chip_errors = 0;
    start = chips_checked;
    repeat (120000) @(posedge clk);
    if (chips_checked - start < 2000) fail("the return link did not restart after its illegal state");
    if (chip_errors != 0) fail($sformatf("%0d wrong chips after the restart", chip_errors));

    collect(1, gbm_sb_matched(link) + 1, 1500000);
    check_gaps(0);
    seu_expect_clean("after the flips", 1);
    finish_test();
  end
endmodule
