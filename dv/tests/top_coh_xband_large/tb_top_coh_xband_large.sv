// Top level, large build: coherent return-link carrier at X band, loss of signal, reacquisition and a channel switch
`timescale 1ns / 1ps
`define GB_WATCHDOG 24000000
module tb_top_coh_xband_large;
  `include "gb_top_env.svh"
  `include "gb_coh_top.svh"

  localparam real SNR_DB = 0.0;
  localparam real XBAND_HZ = 790.0e3;
  localparam real XBAND_RATE = 1000.0;
  localparam real REACQ_HZ = -640.0e3;
  localparam real SBAND_HZ = -400.0e3;
  localparam real SBAND_RATE = 300.0;
  localparam int AMP = 2047;
  localparam logic [31:0] TX_RUN = (32'h1 << TX_CTRL_ENABLE) | (32'h1 << TX_CTRL_SLAVE_EN);
  localparam logic [31:0] SLAVE_CH1 = 32'h1 << TX_CTRL_SLAVE_CH;

  initial begin
    coh_words_t xband;
    coh_words_t xband_plan;
    coh_words_t sband;
    bit reached;
    longint last_other;
    longint access;
    longint window_from;
    longint hold_from;
    longint hold_to;
    real hold_slope;
    logic [31:0] data;

    // the plan words of the specification's examples
    xband = coh_plan(1, 880, 749, 64'd7175000, 64'd8420000);
    sband = coh_plan(0, 240, 221, 64'd2034000, 64'd2200000);
    if (xband.c != 64'd519388112 || xband.k != 112 || sband.c != 64'd464979402 || sband.k != 158)
      fail($sformatf("plan words C %0d K %0d and C %0d K %0d differ from the specification's examples", xband.c,
                     xband.k, sband.c, sband.k));
    xband_plan = xband;
    xband_plan.en = 1'b0;

    hard_reset();
    coh_amp = AMP;
    coh_act = xband_plan;
    coh_act.n = 221;
    coh_act.m = 240;
    coh_act.c = 0;
    coh_act.k = 0;
    coh_act.ch = 0;
    coh_act.sign = 1'b0;
    coh_exact_start(COH_ZERO, coh_act, 0, "from reset");
    apb.expect_read(REG_TX_COH_RATIO, 32'h00DD_00F0);
    apb.expect_read(REG_TX_CARR_PHASE, 32'h0);

    coh_source(1, 8801, SNR_DB, XBAND_HZ, XBAND_RATE, 0.37, 612.25);
    coh_source(0, 2401, SNR_DB, SBAND_HZ, SBAND_RATE, 0.81, 100.5);
    coh_ring_setup();
    dma_start();
    apb.write(REG_MEAS_PERIOD, 32'd40960);
    apb.write(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC);

    // return link at SF 12 with short idle frames, slaved to channel 1
    apb.write(REG_TX_AMP, 32'(AMP));
    apb.write(REG_TX_SF, 32'd12);
    apb.write(REG_TX_FRAME, 32'd8);
    coh_commit(TX_RUN | SLAVE_CH1, access);
    repeat (40000) @(posedge clk);
    coh_exact_report(5000);

    // the plan's constant alone, before any channel tracks
    coh_write(xband_plan);
    coh_exact_start(COH_EXACT, xband_plan, longint'(cycle) + 3, "plan words");
    coh_commit(TX_RUN | SLAVE_CH1, access);
    coh_status(1'b0, 1'b0, "plan words, coherence off");

    coh_channel(0, SBAND_HZ);
    coh_channel(1, XBAND_HZ);
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    apb.write(ch_reg(1, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    coh_wait_state(1, ST_TRACK, 8000000, reached, last_other);
    if (!reached) begin
      fail("channel 1 did not reach TRACK with carrier lock within 8,000,000 cycles");
      coh_exact_report(0);
      finish_test();
    end
    coh_wait_state(0, ST_TRACK, 4000000, reached, last_other);
    if (!reached) fail("channel 0 did not reach TRACK with carrier lock");

    // coherence entered a while into TRACK, checked once the loop has settled
    repeat (250000) @(posedge clk);
    coh_switch(xband, TX_RUN | SLAVE_CH1, COH_FOLLOW, "X band, channel 1");
    coh_exact_report(100000);
    coh_status(1'b1, 1'b0, "X band following");
    window_from = longint'(cycle) + 1000;
    coh_run(4000000);
    coh_snap_check();
    coh_follow_report("X band, channel 1", 2500);
    coh_window(window_from, longint'(cycle), xband, "X band, channel 1");

    // loss of signal: the carrier holds its last frequency
    coh_mode = COH_IDLE;
    coh_noise(1, 8802);
    window_from = longint'(cycle);
    do begin
      repeat (2000) @(posedge clk);
      apb.read(REG_TX_STATUS, data);
    end while (!data[TX_STATUS_COH_HOLD] && cycle - window_from < 400000);
    if (!data[TX_STATUS_COH_HOLD]) fail("COH_HOLD not set within 400,000 cycles of the loss of signal");
    if (data[TX_STATUS_COH_FOLLOW]) fail("COH_FOLLOW still set with COH_HOLD");
    $display("cycle %0d: carrier holds, %0d cycles after the signal went", cycle, longint'(cycle) - window_from);
    hold_from = longint'(cycle) + 10;
    hold_u = 0.0;
    hold_cycle.delete();
    hold_phase.delete();
    hold_step.delete();
    hold_gaps = 0;
    coh_mode = COH_HOLD;
    coh_phase_name = "hold";
    coh_run(400000);
    coh_status(1'b0, 1'b1, "after the loss of signal");
    coh_ring_drain();

    // a new pass at another Doppler: software restarts the channel from its prediction
    apb.write(ch_reg(1, REG_CH_CTRL), 32'h0);
    apb.write(ch_reg(1, REG_CH_DOP_CENTRE), coh_doppler_word(REACQ_HZ));
    coh_source(1, 8803, SNR_DB, REACQ_HZ, -XBAND_RATE, 0.12, 300.75);
    apb.write(ch_reg(1, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    coh_wait_state(1, 4, 8000000, reached, last_other);
    hold_to = longint'(cycle);
    coh_hold_check(hold_from, hold_to, hold_slope, "hold");
    if (!reached) begin
      fail("channel 1 did not reach PULL_IN after the new signal came");
      finish_test();
    end

    // the first following step must be the only change of frequency
    trans_old = coh_act;
    trans_new = coh_act;
    trans_old_fixed = 1'b1;
    trans_old_step = fold_half(hold_slope);
    trans_effect = -1;
    trans_repay_ok = 1'b1;
    trans_repay = -1;
    trans_next_mode = COH_FOLLOW;
    trans_start = longint'(cycle);
    trans_on = 1'b1;
    coh_wait_state(1, ST_TRACK, 4000000, reached, last_other);
    repeat (4000) @(posedge clk);
    trans_on = 1'b0;
    if (!reached) begin
      fail("channel 1 did not reach TRACK again");
      finish_test();
    end
    if (trans_effect < 0) fail("the carrier did not leave its held frequency after reacquisition");
    else if (trans_effect < last_other - 10)
      fail($sformatf("the carrier left its held frequency in cycle %0d, before TRACK (polled at %0d)", trans_effect,
                     last_other));
    else $display("cycle %0d: the carrier follows again", trans_effect);
    coh_phase_name = "X band after reacquisition";
    coh_status(1'b1, 1'b0, "after reacquisition");
    coh_follow_restart(coh_settled(1, longint'(cycle)));
    window_from = longint'(cycle) + 1000;
    coh_run(2500000);
    coh_follow_report("X band after reacquisition", 1000);
    coh_window(window_from, longint'(cycle), xband, "X band after reacquisition");

    // channel 0 at 240/221 by one commit, code and carrier together
    coh_switch(sband, TX_RUN, COH_FOLLOW, "S band, channel 0");
    coh_status(1'b1, 1'b0, "S band following");
    window_from = longint'(cycle) + 1000;
    coh_run(1500000);
    coh_follow_report("S band, channel 0", 1200);
    coh_window(window_from, longint'(cycle), sband, "S band, channel 0");
    coh_snap_check();

    repeat (20000) @(posedge clk);
    coh_ring_drain();
    coh_check_records(60);
    if (coh_snap_checked == 0) fail("no MEAS_SNAP16 to MEAS_SNAP18 read matched a record");
    coh_summary();
    finish_test();
  end
endmodule
