// Top level, small build: the code rate cancelled to 0 in TRACK, with a commit waiting for a boundary
`timescale 1ns / 1ps
`define GB_WATCHDOG 12000000
`define GB_MEM_SEED 41
module tb_top_track_stall_small;
  `include "gb_top_env.svh"

  localparam int FRAME_LEN = 16;
  localparam longint unsigned STALL_LIMIT = 1 << 20;
  localparam int STATE_TRACK = 5;

  // cycles since the prompt code phase last moved
  longint unsigned still_cycles = 0;
  logic [9:0] chip_seen = '0;

  always @(posedge clk) begin
    chip_seen <= dut.u_core.g_ch[0].u_rx.trk_code_chip;
    if (dut.u_core.g_ch[0].u_rx.trk_code_chip != chip_seen) still_cycles <= 0;
    else still_cycles <= still_cycles + 1;
  end

  initial begin
    int link;
    int state;
    int matched;
    logic [31:0] offset;
    logic [31:0] status;
    logic [31:0] data;
    longint unsigned t0;

    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 3, 411, 0);
    gbm_link_frames(link, 120);
    source[0] = make_source(link, 412, 3.0, 1500.0, 275.5, 12, 4);
    source_on[0] = 1'b1;
    mem.aw_stall = 10;
    mem.w_stall = 10;
    mem.b_delay_max = 4;

    hard_reset();
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0400, link);
    channel_config(0, 12, FRAME_LEN, 3);
    apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_LOCK_LOSS);
    dma_start();
    channel_start(0);
    collect(1, 3, 6000000);
    check_gaps(0);
    channel_state(0, state);
    if (state != STATE_TRACK) fail($sformatf("channel 0 in state %0d before the rate is cancelled", state));
    apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // CODE_FCW set to minus the loop's offset, twice, because the offset
    // may move once more before the chips stop
    repeat (2) begin
      apb.read(ch_reg(0, REG_CH_CODE_RATE), offset);
      apb.write(REG_CODE_FCW, -offset);
      repeat (200000) @(posedge clk);
    end
    apb.read(ch_reg(0, REG_CH_CODE_RATE), data);
    if (data !== offset) fail($sformatf("code offset moved from 0x%08h to 0x%08h with the chips stopped", offset, data));
    t0 = cycle - still_cycles;
    $display("cycle %0d: code rate 0, the code phase still for %0d cycles", cycle, still_cycles);

    // a commit in TRACK waits for a symbol boundary that never comes
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    apb.read(ch_reg(0, REG_CH_STATUS), status);
    if (!status[CH_STATUS_COMMIT_PENDING]) fail("COMMIT_PENDING clear right after the commit in TRACK");

    // the stalled code phase ends TRACK as a loss of lock, and the commit applies
    while (dut.u_core.g_ch[0].u_rx.seq_state == 3'(STATE_TRACK) && cycle - t0 < 2 * STALL_LIMIT) @(posedge clk);
    if (dut.u_core.g_ch[0].u_rx.seq_state == 3'(STATE_TRACK)) fail("channel 0 still in TRACK with the code rate at 0");
    else $display("cycle %0d: channel 0 left TRACK %0d cycles after the code phase stopped", cycle, cycle - t0);
    if (dut.u_core.g_ch[0].u_rx.seq_state != 3'(STATE_TRACK) &&
        (cycle - t0 < STALL_LIMIT || cycle - t0 > STALL_LIMIT + 10))
      fail($sformatf("TRACK left %0d cycles after the code phase stopped, %0d expected", cycle - t0, STALL_LIMIT));
    repeat (20) @(posedge clk);
    apb.read(ch_reg(0, REG_CH_STATUS), status);
    if (status[CH_STATUS_COMMIT_PENDING]) fail("COMMIT_PENDING still set after the channel left TRACK");
    apb.read(REG_IRQ_STATUS, data);
    if (!data[IRQ_LOCK_LOSS]) fail($sformatf("no LOCK_LOSS interrupt, IRQ_STATUS 0x%06h", data));

    // the nominal rate again: the channel reacquires and delivers
    apb.write(REG_CODE_FCW, REG_CODE_FCW_RST);
    matched = gbm_sb_matched(link);
    collect(1, matched + 2, 6000000);
    if (gbm_sb_errors(link) != 0) fail($sformatf("%0d records never sent or repeated", gbm_sb_errors(link)));
    finish_test();
  end
endmodule
