// Top level, small build: flips in each copy of the voted counters, and in the tracking code generator
`timescale 1ns / 1ps
`define GB_WATCHDOG 12000000
`define GB_MEM_SEED 17
`define GB_SEU_SEED 17
module tb_top_seu_vote_small;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"

  localparam int FRAME_LEN = 16;
  localparam logic [31:0] MEAS_PERIOD = 32'h0000_6000;
  localparam int HISTORY = 1 << 17;
  localparam int FLIPS_PER_COPY = 3;

  // channel 0's phase outputs, as the measurement latch takes them
  `define GB_RX dut.u_core.g_ch[0].u_rx
  `define GB_CODE dut.u_core.g_ch[0].u_rx.u_trk.u_code

  // Phase outputs of every cycle, by sample number. Sample 0 is the first
  // cycle with the core's reset released, as the measurement counter counts.
  typedef struct {
    longint unsigned sample;
    logic [31:0] epoch;
    logic [9:0] chip;
    logic [31:0] frac;
    logic [63:0] dop_phase;
    logic [31:0] doppler;
  } phase_t;

  phase_t history[HISTORY];
  longint unsigned sample = 0;
  bit have_last = 1'b0;
  phase_t last;
  int recurrence_errors = 0;
  bit in_track_q = 1'b0;

  // The Doppler phase moves by the Doppler word of the cycle before, and in
  // TRACK the epoch count steps exactly when the chip index wraps.
  always @(posedge clk) begin
    if (!dut.u_core.u_rst_sync.rst_n_sync) begin
      sample <= 0;
      have_last = 1'b0;
    end else begin
      phase_t now;
      bit in_track;
      now.sample = sample;
      now.epoch = `GB_RX.trk_code_epoch;
      now.chip = `GB_RX.trk_code_chip;
      now.frac = `GB_RX.trk_code_frac;
      now.dop_phase = `GB_RX.ddc_dop_phase;
      now.doppler = `GB_RX.ddc_doppler_fcw;
      in_track = `GB_RX.seq_state == 3'(SEU_SEQ_TRACK);
      history[int'(sample%HISTORY)] = now;
      if (have_last) begin
        if (now.dop_phase !== last.dop_phase + {{32{last.doppler[31]}}, last.doppler}) begin
          recurrence_errors++;
          if (recurrence_errors <= 10)
            fail($sformatf(
                 "sample %0d: Doppler phase 0x%016h after 0x%016h and word 0x%08h",
                 sample,
                 now.dop_phase,
                 last.dop_phase,
                 last.doppler
                 ));
        end
        if (in_track && in_track_q && now.epoch !== last.epoch + ((now.chip < last.chip) ? 32'd1 : 32'd0)) begin
          recurrence_errors++;
          if (recurrence_errors <= 10)
            fail($sformatf(
                 "sample %0d: epoch %0d after %0d, chip %0d after %0d",
                 sample,
                 now.epoch,
                 last.epoch,
                 now.chip,
                 last.chip
                 ));
        end
      end
      last = now;
      have_last = 1'b1;
      in_track_q <= in_track;
      sample <= sample + 1;
    end
  end

  // CH_CODE_PHASE against the code phase of its setup cycle
  logic [31:0] code_phase_expected;
  int code_phase_reads = 0;

  always @(posedge clk) begin
    if (apb.psel && !apb.penable && !apb.pwrite && apb.paddr == ch_reg(0, REG_CH_CODE_PHASE))
      code_phase_expected <= {8'h0, `GB_RX.trk_code_frac[31:24], 6'h0, `GB_RX.trk_code_chip};
    if (apb.psel && apb.penable && apb.pready && !apb.pwrite && apb.paddr == ch_reg(0, REG_CH_CODE_PHASE)) begin
      code_phase_reads++;
      if ((apb.prdata & 32'h00FF_03FF) !== code_phase_expected)
        fail($sformatf("CH_CODE_PHASE 0x%08h, setup cycle 0x%08h", apb.prdata, code_phase_expected));
    end
  end

  // the measurement snapshot against the phase outputs of its sample
  int snapshots = 0;
  logic [15:0] last_seq = 16'hFFFF;
  longint unsigned last_time = 0;

  task automatic check_snapshot();
    logic [31:0] seq_first;
    logic [31:0] seq_second;
    logic [31:0] words[7];
    longint unsigned time_taken;
    phase_t expected;
    apb.read(REG_MEAS_SEQ, seq_first);
    for (int i = 0; i < 7; i++) apb.read(REG_MEAS_SNAP0 + 12'(4 * i), words[i]);
    apb.read(REG_MEAS_SEQ, seq_second);
    if (seq_first != seq_second || seq_first[15:0] == last_seq || seq_first[15:0] == 16'h0) return;
    time_taken = {words[1][15:0], words[0]};
    expected   = history[int'(time_taken%HISTORY)];
    if (expected.sample != time_taken || time_taken + HISTORY / 2 < sample) begin
      fail($sformatf("snapshot %0d: sample %0d is not in the history (now %0d)", seq_first[15:0], time_taken, sample));
      return;
    end
    if (snapshots > 0 && (time_taken - last_time) % longint'(MEAS_PERIOD) != 0)
      fail($sformatf("snapshot at sample %0d: not a whole number of periods after %0d", time_taken, last_time));
    if (words[2] !== expected.epoch || words[3][9:0] !== expected.chip || words[3][23:16] !== expected.frac[31:24] ||
        words[4] !== expected.dop_phase[63:32] || words[5] !== expected.dop_phase[31:0] || words[6] !== expected.doppler)
      fail($sformatf(
           "snapshot at sample %0d: %0d %0d %0d 0x%08h_%08h 0x%08h, the channel showed %0d %0d %0d 0x%016h 0x%08h",
           time_taken,
           words[2],
           words[3][9:0],
           words[3][23:16],
           words[4],
           words[5],
           words[6],
           expected.epoch,
           expected.chip,
           expected.frac[31:24],
           expected.dop_phase,
           expected.doppler
           ));
    last_seq  = seq_first[15:0];
    last_time = time_taken;
    snapshots++;
  endtask

  // tracking code bits against an independent Gold code
  bit gold[1023];
  int code_mismatches = 0;
  int prompt_chips = 0;
  bit log_mismatches = 1'b0;

  function automatic void gold_table(logic [9:0] taps1, logic [9:0] taps2, logic [9:0] init1, logic [9:0] init2);
    logic [9:0] g1 = init1;
    logic [9:0] g2 = init2;
    for (int m = 0; m < 1023; m++) begin
      gold[m] = g1[9] ^ g2[9];
      g1 = {g1[8:0], ^(g1 & taps1)};
      g2 = {g2[8:0], ^(g2 & taps2)};
    end
  endfunction

  always @(posedge clk) begin
    if (`GB_CODE.trk_prompt_stb && `GB_RX.seq_state == 3'(SEU_SEQ_TRACK)) begin
      prompt_chips++;
      if (`GB_CODE.trk_prompt_code !== gold[`GB_CODE.trk_prompt_chip]) begin
        if (log_mismatches)
          $display(
              "cycle %0d: prompt chip %0d has code bit %0b", cycle, `GB_CODE.trk_prompt_chip, `GB_CODE.trk_prompt_code
          );
        code_mismatches++;
      end
    end
  end

  // one flip of one copy of a voted counter
  task automatic flip_counter(int target, int copy, int index);
    case (target)
      0:
      case (copy)
        0: `SEU_FLIP(`GB_CODE.u_trk_epoch.copy0, index);
        1: `SEU_FLIP(`GB_CODE.u_trk_epoch.copy1, index);
        default: `SEU_FLIP(`GB_CODE.u_trk_epoch.copy2, index);
      endcase
      1:
      case (copy)
        0: `SEU_FLIP(`GB_RX.u_ddc.u_ddc_dop_cycles.copy0, index);
        1: `SEU_FLIP(`GB_RX.u_ddc.u_ddc_dop_cycles.copy1, index);
        default: `SEU_FLIP(`GB_RX.u_ddc.u_ddc_dop_cycles.copy2, index);
      endcase
      default:
      case (copy)
        0: `SEU_FLIP(dut.u_core.u_meas.u_meas_time.copy0, index);
        1: `SEU_FLIP(dut.u_core.u_meas.u_meas_time.copy1, index);
        default: `SEU_FLIP(dut.u_core.u_meas.u_meas_time.copy2, index);
      endcase
    endcase
  endtask

  // one flip of a tracking LFSR in the middle of a code period; the code must
  // be wrong before the next epoch and right for the two periods after it.
  // Periods are taken from the prompt strobes, which lag the NCO's chip index.
  task automatic wait_prompt_last();
    do @(posedge clk); while (!(`GB_CODE.trk_prompt_stb && `GB_CODE.trk_prompt_chip == 10'd1022));
    @(negedge clk);
  endtask

  task automatic flip_lfsr(int lfsr);
    int index = int'(seu_rand(10));
    int wrong_before;
    int chips_before;
    do @(posedge clk); while (!(`GB_RX.trk_code_chip >= 10'd200 && `GB_RX.trk_code_chip <= 10'd700));
    @(negedge clk);
    code_mismatches = 0;
    if (lfsr == 1) `SEU_FLIP(`GB_CODE.trk_gen1, index);
    else `SEU_FLIP(`GB_CODE.trk_gen2, index);
    $display("cycle %0d: bit %0d of tracking LFSR %0d flipped at chip %0d", cycle, index, lfsr, `GB_RX.trk_code_chip);
    wait_prompt_last();
    wrong_before = code_mismatches;
    chips_before = prompt_chips;
    code_mismatches = 0;
    log_mismatches = 1'b1;
    wait_prompt_last();
    wait_prompt_last();
    log_mismatches = 1'b0;
    if (wrong_before == 0) fail($sformatf("LFSR %0d: the flip changed no code bit before the epoch", lfsr));
    if (code_mismatches != 0)
      fail($sformatf("LFSR %0d: %0d wrong prompt code bits in the two periods after the epoch", lfsr, code_mismatches));
    if (prompt_chips - chips_before < 2000)
      fail($sformatf("LFSR %0d: only %0d prompt chips checked", lfsr, prompt_chips - chips_before));
  endtask

  initial begin
    int link;
    bit reached;
    int order[9];

    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 7, 171, 0);
    gbm_link_frames(link, 100);
    source[0] = make_source(link, 172, 3.0, 2700.0, 333.5, 12, 7);
    source_on[0] = 1'b1;
    mem.aw_stall = 10;
    mem.w_stall = 10;
    gold_table(REG_CH_CODE_TAPS_RST[9:0], REG_CH_CODE_TAPS_RST[25:16], REG_CH_CODE_INIT_RST[9:0],
               REG_CH_CODE_INIT_RST[25:16]);

    hard_reset();
    seu_ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0400, link);
    channel_config(0, 12, FRAME_LEN, 7);
    apb.write(REG_MEAS_PERIOD, MEAS_PERIOD);
    apb.write(REG_MEAS_CTRL, 32'h1);
    dma_start();
    channel_start(0);
    collect(1, 2, 5000000);
    seu_expect_clean("channel delivering");
    code_mismatches = 0;
    repeat (100000) @(posedge clk);
    if (code_mismatches != 0) fail($sformatf("%0d wrong prompt code bits before any flip", code_mismatches));
    if (prompt_chips == 0) fail("no prompt chip checked in TRACK");

    // every copy of every counter, in a seeded order
    for (int round = 0; round < FLIPS_PER_COPY; round++) begin
      foreach (order[i]) order[i] = i;
      for (int i = 8; i > 0; i--) begin
        automatic int j = int'(seu_rand(i + 1));
        automatic int keep = order[i];
        order[i] = order[j];
        order[j] = keep;
      end
      foreach (order[k]) begin
        automatic int index = int'(seu_rand(48));
        repeat (3000 + seu_rand(12000)) @(posedge clk);
        @(negedge clk);
        flip_counter(order[k] / 3, order[k] % 3, index);
        $display("cycle %0d: flip bit %0d (modulo the width) of copy %0d of counter %0d", cycle, index, order[k] % 3,
                 order[k] / 3);
        repeat (50) @(posedge clk);
        check_snapshot();
        begin
          logic [31:0] data;
          apb.read(ch_reg(0, REG_CH_CODE_PHASE), data);
        end
      end
      seu_drain_all();
    end
    // The flips span about ten measurement periods, and how many new
    // snapshots the reads catch depends on where the first period falls,
    // which moves with the symbol lock time.
    if (snapshots < 8) fail($sformatf("only %0d measurement snapshots checked", snapshots));
    if (code_phase_reads == 0) fail("CH_CODE_PHASE never read");

    // the tracking code generator
    flip_lfsr(1);
    flip_lfsr(2);

    collect(1, gbm_sb_matched(link) + 2, 1500000);
    check_gaps(0);
    seu_expect_clean("after the flips");
    finish_test();
  end
endmodule
