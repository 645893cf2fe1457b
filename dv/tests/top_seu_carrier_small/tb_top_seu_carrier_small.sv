// Top level, small build: upsets of the return-link carrier while it follows its one channel and while it holds
`timescale 1ns / 1ps
`define GB_WATCHDOG 12000000
`define GB_MEM_SEED 32
`define GB_SEU_SEED 32
module tb_top_seu_carrier_small;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"

  `define GB_CAR dut.u_core.u_tx_carrier
  `define GB_CHK dut.u_core.u_tx_carrier.u_tx_carrier_chk

  localparam int FRAME_LEN = 16;
  localparam int JOB_CYCLES = 54;
  localparam int WORD_BOUND = 2 * JOB_CYCLES;
  localparam int REFRESH_BOUND = 65536 + JOB_CYCLES;
  localparam int QUIET_CYCLES = 3000;

  // S-band words: 240/221, spectrum inverted, C and K of the frequency plan
  localparam logic [31:0] COH_CTRL = (32'h1 << TX_COH_CTRL_EN) | (32'h1 << TX_COH_CTRL_SIGN);
  localparam int COH_M = 240;
  localparam int COH_N = 221;
  localparam int COH_SIGMA = -1;
  localparam logic [31:0] COH_C = 32'h1BB7_05CA;
  localparam int COH_K = 158;
  localparam longint MODULUS = longint'(COH_N) << 32;

  function automatic longint wrap(longint x);
    x = x % MODULUS;
    return x < 0 ? x + MODULUS : x;
  endfunction

  // N·P + r + σ·M·S of a cycle, which grows by N·C + K + σ·M·D_src in every
  // cycle whatever the engine does
  function automatic longint carrier_sum();
    longint s = longint'($signed(`GB_CAR.car_sum_q));
    return wrap(longint'(COH_N) * longint'(`GB_CAR.car_phase) + longint'(`GB_CAR.car_residue) +
                longint'(COH_SIGMA * COH_M) * s);
  endfunction

  // Cycles that break the relation must fall inside the repair time of the
  // last upset; the relation is left alone around commits and resets.
  bit sum_on = 1'b0;
  bit sum_valid = 1'b0;
  longint sum_expected;
  longint unsigned upset_cycle = 0;
  longint unsigned upset_bound = 0;
  int upset_breaks = 0;
  int late_breaks = 0;
  string upset_name = "none";

  always @(posedge clk) begin
    if (!rst_n || !sum_on) begin
      sum_valid <= 1'b0;
    end else begin
      longint now;
      now = carrier_sum();
      if (sum_valid && now != sum_expected) begin
        if (cycle >= upset_cycle && cycle - upset_cycle <= upset_bound) begin
          upset_breaks++;
        end else begin
          late_breaks++;
          if (late_breaks <= 5)
            fail($sformatf("cycle %0d: carrier phase off its relation %0d cycles after the %s upset", cycle,
                           cycle - upset_cycle, upset_name));
        end
      end
      sum_expected <= wrap(now + longint'(COH_N) * longint'(COH_C) + COH_K +
                           longint'(COH_SIGMA * COH_M) * longint'($signed(`GB_CAR.car_src_word)));
      sum_valid <= 1'b1;
    end
  end

  task automatic wait_coh_idle();
    logic [31:0] status;
    longint unsigned start = cycle;
    do apb.read(REG_TX_STATUS, status); while (status[TX_STATUS_COH_PENDING] && cycle - start < 1000);
    if (status[TX_STATUS_COH_PENDING]) fail("COH_PENDING still set 1,000 cycles after the commit");
  endtask

  // checker properties that an upset breaks until it is repaired
  function automatic void checks_off(bit relation, bit division, bit word);
    `GB_CHK.relation_check = !relation;
    `GB_CHK.division_check = !division;
    `GB_CHK.word_check = !word;
  endfunction

  function automatic void checks_on();
    checks_off(1'b0, 1'b0, 1'b0);
  endfunction

  // Arm the check for one upset; the caller flips the bit at the falling
  // edge that follows. The properties it breaks stay off for off_cycles,
  // the repair time unless given.
  int checks_back = 0;

  task automatic arm(string name, int bound, bit relation = 1'b0, bit division = 1'b0, int off_cycles = -1);
    @(negedge clk);
    upset_name = name;
    upset_cycle = cycle;
    upset_bound = bound;
    upset_breaks = 0;
    checks_back = (off_cycles < 0 ? bound : off_cycles) + 2;
    checks_off(relation, division, 1'b0);
  endtask

  // let the repair time pass and a quiet stretch follow, then judge
  task automatic settle(bit must_break);
    repeat (checks_back) @(posedge clk);
    checks_on();
    repeat (upset_bound + QUIET_CYCLES - checks_back) @(posedge clk);
    if (must_break && upset_breaks == 0)
      fail($sformatf("the %s upset never showed in the carrier phase", upset_name));
    if (!must_break && upset_breaks != 0)
      fail($sformatf("the %s upset moved the carrier phase in %0d cycles", upset_name, upset_breaks));
    $display("cycle %0d: %s upset, %0d cycles off the relation", cycle, upset_name, upset_breaks);
  endtask

  // one copy of the held word: outvoted at once, nothing changes
  task automatic upset_src_copies(string mode);
    for (int copy = 0; copy < 3; copy++) begin
      int index = int'(seu_rand(32));
      logic [31:0] word;
      arm($sformatf("%s D_src copy %0d bit %0d", mode, copy, index), 0);
      word = `GB_CAR.car_src_word;
      `SEU_FLIP_COPY(`GB_CAR.u_car_src, copy, index);
      @(posedge clk);
      #1;
      if (`GB_CAR.car_src_word !== word && mode == "holding")
        fail($sformatf("held word 0x%08h became 0x%08h after one copy was upset", word, `GB_CAR.car_src_word));
      if (`GB_CAR.u_car_src.copy0 !== `GB_CAR.u_car_src.copy1 || `GB_CAR.u_car_src.copy1 !== `GB_CAR.u_car_src.copy2)
        fail("copies of the held word still differ one cycle after the upset");
      settle(1'b0);
    end
  endtask

  // D_div and S within two jobs, q and s within a refresh period
  task automatic upset_engine_words(string mode);
    int index;
    logic [11:0] rem;

    index = int'(seu_rand(32));
    arm($sformatf("%s D_div bit %0d", mode, index), WORD_BOUND, 1'b1, 1'b1);
    `SEU_FLIP(`GB_CAR.car_div_q, index);
    settle(1'b1);

    index = int'(seu_rand(36));
    // the sum jumps in one cycle only, and the repayment keeps the relation
    arm($sformatf("%s S bit %0d", mode, index), WORD_BOUND, 1'b1, 1'b0, 2);
    `SEU_FLIP(`GB_CAR.car_sum_q, index);
    settle(1'b1);
    if (mode == "holding" && `GB_CAR.car_pending !== 1'b0) fail("S not repaid after its upset while holding");

    index = int'(seu_rand(32));
    arm($sformatf("%s q bit %0d", mode, index), REFRESH_BOUND, 1'b1, 1'b1);
    `SEU_FLIP(`GB_CAR.car_quot_q, index);
    settle(1'b1);

    // a remainder kept below N, so the residue never runs past its width
    rem = `GB_CAR.car_rem_q;
    do index = int'(seu_rand(8)); while ((rem ^ (12'h1 << index)) >= 12'(COH_N));
    arm($sformatf("%s s bit %0d", mode, index), REFRESH_BOUND, 1'b1, 1'b1);
    `SEU_FLIP(`GB_CAR.car_rem_q, index);
    settle(1'b1);
  endtask

  // Illegal engine states in a running job: a job count past 53, and a
  // second job kind bit. Each gives one pulse of unit 13. The aborted job
  // loads nothing, so a changed word may wait one job longer than the
  // checker's bound.
  int illegal_count = 0;

  task automatic upset_engine_state();
    longint unsigned start;
    for (int which = 0; which < 2; which++) begin
      bit found = 1'b0;
      seu_allowed_units[SEU_UNIT_CARRIER] = 1'b1;
      start = cycle;
      while (!found && cycle - start < 2 * REFRESH_BOUND) begin
        @(negedge clk);
        if (which == 0 && `GB_CAR.car_kind_q != 0 && `GB_CAR.car_count_q >= 6'd48 && `GB_CAR.car_count_q <= 6'd53) begin
          checks_off(1'b0, 1'b0, 1'b1);
          `GB_CAR.car_count_q[3] = ~`GB_CAR.car_count_q[3];
          found = 1'b1;
        end else if (which == 1 && $onehot(`GB_CAR.car_kind_q) && `GB_CAR.car_count_q < 6'd40) begin
          int index = int'(seu_rand(4));
          while (`GB_CAR.car_kind_q[index]) index = (index + 1) % 4;
          checks_off(1'b0, 1'b0, 1'b1);
          `GB_CAR.car_kind_q[index] = 1'b1;
          found = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf("no running carrier job to upset in %0d cycles", 2 * REFRESH_BOUND));
        continue;
      end
      $display("cycle %0d: carrier engine %s upset", cycle, which == 0 ? "job count" : "job kind");
      illegal_count++;
      repeat (2 * JOB_CYCLES + 2) @(posedge clk);
      checks_on();
      seu_expect_illegal(SEU_UNIT_CARRIER, illegal_count, which == 0 ? "job count past 53" : "two job kinds");
      seu_unit_pulses[SEU_UNIT_CARRIER] = 0;
      seu_clear_illegal(which == 0 ? "job count past 53" : "two job kinds");
    end
  endtask

  initial begin
    int link;
    int state;
    logic [31:0] status;
    longint unsigned start;

    // Doppler of -1,900 Hz, so the followed word is positive
    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 1, 131, 0);
    gbm_link_frames(link, 120);
    source[0] = make_source(link, 134, 3.0, -1900.0, 702.25, 12, 6);
    source_on[0] = 1'b1;

    hard_reset();
    apb.write(REG_TX_COH_CTRL, COH_CTRL);
    apb.write(REG_TX_COH_RATIO, (32'(COH_N) << TX_COH_RATIO_N_LSB) | 32'(COH_M));
    apb.write(REG_TX_COH_CWORD, COH_C);
    apb.write(REG_TX_COH_CNUM, 32'(COH_K));
    apb.write(REG_TX_CTRL, 32'h1 << TX_CTRL_COMMIT);
    wait_coh_idle();
    repeat (4) @(posedge clk);
    sum_on = 1'b1;

    channel_config(0, 12, FRAME_LEN, 1);
    channel_start(0);
    start = cycle;
    do begin
      repeat (20000) @(posedge clk);
      apb.read(REG_TX_STATUS, status);
    end while (!status[TX_STATUS_COH_FOLLOW] && cycle - start < 8000000);
    if (!status[TX_STATUS_COH_FOLLOW]) begin
      fail("the carrier never followed channel 0");
      finish_test();
    end
    $display("cycle %0d: carrier follows channel 0, word 0x%08h", cycle, `GB_CAR.car_src_word);
    repeat (QUIET_CYCLES) @(posedge clk);

    upset_src_copies("following");
    upset_engine_words("following");
    upset_engine_state();
    apb.read(REG_TX_STATUS, status);
    if (!status[TX_STATUS_COH_FOLLOW]) fail("the carrier stopped following during the upsets");

    // a channel soft reset takes it out of TRACK, and the carrier holds
    apb.write(ch_reg(0, REG_CH_CTRL), 32'h1 << CH_CTRL_SRST);
    repeat (QUIET_CYCLES) @(posedge clk);
    apb.read(REG_TX_STATUS, status);
    if (!status[TX_STATUS_COH_HOLD] || status[TX_STATUS_COH_FOLLOW])
      fail($sformatf("TX_STATUS 0x%08h with channel 0 in soft reset, COH_HOLD expected", status));
    if (`GB_CAR.car_src_word == 0) fail("the carrier holds a word of 0");
    upset_src_copies("holding");
    upset_engine_words("holding");

    sum_on = 1'b0;
    seu_expect_clean("after the carrier upsets", illegal_count);
    finish_test();
  end
endmodule
