// Top level, large build: both channels in telecommand mode at SF 12, then one in telecommand beside one delivering frames
`timescale 1ns / 1ps
`define GB_WATCHDOG 45000000
`define GB_MEM_SEED 16
module tb_top_tc_dual_large;
  `include "gb_top_env.svh"
  `include "gb_tc_env.svh"

  // cycles in which the AXI port wrote while both channels decoded
  int unsigned writes_while_decoding = 0;
  always @(posedge clk)
    if (wvalid && wready && gb_tc_deliver_pkg::both_decoding) writes_while_decoding++;

  localparam int ALIGN_TRIES = 4;
  localparam real CHIP_CYCLES = TC_SAMPLE_HZ / TC_CHIP_HZ;
  localparam real BIT_CYCLES = 12.0 * CHIP_CYCLES;

  // TRACK with symbol lock, without failing when it is not reached
  task automatic try_tc_lock(int ch, longint unsigned limit, output bit reached);
    longint unsigned stop = cycle + limit;
    logic [31:0] status;
    reached = 1'b0;
    while (cycle < stop && !reached) begin
      tc_run(5000, 5000);
      apb.read(ch_reg(ch, REG_CH_STATUS), status);
      reached = int'(status[2:0]) == TC_STATE_TRACK && status[CH_STATUS_SYM_LOCK];
    end
  endtask

  initial begin
    int stream[2];
    int link;
    bit locked[2];
    int first[2][4];
    int length;
    int frames_before;
    logic [31:0] data;
    int m0[2];
    int chips;
    int same_before;
    real offset;

    // Both uplinks have the same code phase and Doppler, so the prompt chips
    // of the two channels fall in the same cycles. Where symbol sync puts the
    // bits differs between the channels by whole chips and moves with changes
    // of the edge search, so we measure the bit offset once both are locked.
    // If it is a chip or more, channel 1's symbols are moved by that many
    // chips and both channels start again on new sources, which are created
    // together to keep their chips in step. Channel 1's symbols start one chip
    // before channel 0's, which put the bits in the same cycles on this RTL.
    m0 = '{4, 3};
    for (int attempt = 0;; attempt++) begin
      for (int c = 0; c < 2; c++) begin
        stream[c] = gbt_stream_new();
        source[c] = make_tc_source(c, stream[c], 51 + c, 5.0, 1200.0, 300.0, 12, m0[c]);
        source_on[c] = 1'b1;
      end
      if (attempt == 0) begin
        mem.aw_stall = 20;
        mem.w_stall = 20;
        mem.b_delay_max = 6;
        hard_reset();
        tc_ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0500);
        tc_ring_setup(RING_CH1, 32'h8000_1000, 32'h0000_0800);
        tc_config(0, 12, 1'b1, 1'b1, 1'b0);
        tc_config(1, 12, 1'b1, 1'b1, 1'b0);
        dma_start();
      end
      channel_start(0);
      channel_start(1);
      try_tc_lock(0, 6000000, locked[0]);
      try_tc_lock(1, 3000000, locked[1]);
      tc_run(20000);

      offset = real'(gb_tc_deliver_pkg::bit_offset);
      if (offset > BIT_CYCLES / 2.0) offset -= BIT_CYCLES;
      chips = int'($floor(offset / CHIP_CYCLES + 0.5));
      $display("attempt %0d: symbols of channel 1 from chip %0d, its bits %0.0f cycles after channel 0's", attempt,
               m0[1], offset);
      if ((locked[0] && locked[1] && chips == 0) || attempt == ALIGN_TRIES - 1) break;

      for (int c = 0; c < 2; c++) apb.write(ch_reg(c, REG_CH_CTRL), 32'h0);
      tc_run(20000);
      if (locked[0] && locked[1]) m0[1] -= chips;
    end
    if (!locked[0] || !locked[1]) fail("the channels did not both reach TRACK with symbol lock");
    if (chips != 0) fail($sformatf("channel 1's bits still %0d chips from channel 0's after %0d attempts", chips,
                                   ALIGN_TRIES));
    same_before = gb_tc_deliver_pkg::same_cycle_bits;

    // both channels at 255.75 kbit/s: a CLTU of two pieces, then short
    // CLTUs back to back, with a corrected codeblock on channel 1
    // the CLTUs start at the same stream bit on both channels
    length = extend_stream(0);
    if (extend_stream(1) > length) length = gbt_length(stream[1]);
    for (int c = 0; c < 2; c++) gbt_idle(stream[c], length - gbt_length(stream[c]));
    for (int c = 0; c < 2; c++) first[c][0] = send_cltu(c, 200 * 7, 301 + 10 * c, 1'b1);
    for (int c = 0; c < 2; c++) first[c][1] = send_cltu(c, 21, 302 + 10 * c, 1'b1);
    for (int c = 0; c < 2; c++) first[c][2] = send_cltu(c, 14, 303 + 10 * c, 1'b1, 1'b1);
    for (int c = 0; c < 2; c++) first[c][3] = send_cltu(c, 70, 304 + 10 * c, 1'b1);
    gbt_flip(stream[1], codeblock_bit(1, first[1][3] + 4, 22));
    for (int c = 0; c < 2; c++) gbt_idle(stream[c], 40);
    wait_sent(0);
    wait_sent(1);

    for (int c = 0; c < 2; c++) begin
      expect_cltu(c, 0, first[c][0], 200, TC_END_TAIL);
      expect_cltu(c, 1, first[c][1], 3, TC_END_TAIL);
      expect_cltu(c, 2, first[c][2], 2, TC_END_TAIL);
      expect_cltu(c, 3, first[c][3], 10, TC_END_TAIL, c);
    end
    expect_tc_counters(0, 4, 215, 0, 0, 0, 0);
    expect_tc_counters(1, 4, 215, 1, 0, 0, 0);
    $display("both channels: %0d bits in the same cycle, %0d codeblocks ending in the same cycle, %0d within 3 cycles",
             gb_tc_deliver_pkg::same_cycle_bits, gb_tc_deliver_pkg::same_cycle_b63, gb_tc_deliver_pkg::near_b63);
    $display("longest wait of a bit in its input register %0d cycles, %0d AXI beats while both channels decoded",
             gb_tc_deliver_pkg::longest_wait, writes_while_decoding);
    $display("channel 1's last bit came %0d cycles after channel 0's", gb_tc_deliver_pkg::bit_offset);
    if (gb_tc_deliver_pkg::same_cycle_bits == same_before) fail("no bits of both channels came in the same cycle");
    if (gb_tc_deliver_pkg::near_b63 == 0) fail("no two codeblocks of the channels ended within 3 cycles");
    if (gb_tc_deliver_pkg::longest_wait > 160)
      fail($sformatf("a bit waited %0d cycles in its input register", gb_tc_deliver_pkg::longest_wait));
    if (writes_while_decoding == 0) fail("the DMA never wrote while both channels decoded");

    // channel 1 goes back to frames on a new uplink
    apb.write(ch_reg(1, REG_CH_CTRL), 32'h0);
    tc_run(20000);
    link = gbm_link_new(16, TEST_TFVN, TEST_SCID, 2, 92, 0);
    gbm_link_frames(link, 140);
    source[1] = make_source(link, 94, 3.0, -1500.0, 700.0, 12, 4);
    ring_link[RING_CH1] = link;
    channel_config(1, 12, 16, 2);
    channel_start(1);

    // Ring 0 is left unread with 288 bytes in it, so a piece of 146
    // codeblocks (1,032 bytes) no longer fits. A 300-codeblock CLTU then
    // fills both slots and is abandoned at its 293rd codeblock, and three
    // short CLTUs after it find no slot at all.
    void'(extend_stream(0));
    first[0][0] = send_cltu(0, 14, 305, 1'b1);
    gbt_idle(stream[0], 40);
    wait_sent(0);
    ring_read_on[0] = 1'b0;
    void'(extend_stream(0));
    first[0][1] = send_cltu(0, 40 * 7, 306, 1'b1);
    gbt_idle(stream[0], 40);
    first[0][2] = send_cltu(0, 300 * 7, 307, 1'b1);
    for (int k = 0; k < 3; k++) begin
      gbt_idle(stream[0], 40);
      void'(send_cltu(0, 7, 308 + k, 1'b1));
    end
    gbt_idle(stream[0], 40);
    apb.write(REG_IRQ_STATUS, 32'hFF_FFFF);
    frames_before = gbm_sb_matched(link);
    wait_sent(0);
    apb.read(REG_IRQ_STATUS, data);
    if (!data[IRQ_DROP]) fail("no DROP interrupt of channel 0 for the abandoned CLTUs");
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), data);
    if (data != ring_rptr[RING_CH0] + 288) fail($sformatf("ring 0 write pointer 0x%0h with the ring full", data));
    if (gbm_sb_matched(link) < frames_before + 3)
      fail($sformatf("channel 1 delivered %0d frames while ring 0 was full", gbm_sb_matched(link) - frames_before));

    // software makes room: the waiting pieces follow, and then a new CLTU
    ring_read_on[0] = 1'b1;
    tc_run(100000);
    void'(extend_stream(0));
    first[0][3] = send_cltu(0, 21, 311, 1'b1);
    gbt_idle(stream[0], 40);
    wait_sent(0);
    expect_cltu(0, 4, first[0][0], 2, TC_END_TAIL);
    expect_cltu(0, 5, first[0][1], 40, TC_END_TAIL);
    expect_cltu(0, 6, first[0][2], 300, TC_END_TAIL, 0, 292, 1'b0);
    expect_cltu(0, 10, first[0][3], 3, TC_END_TAIL);
    expect_tc_counters(0, 11, 215 + 2 + 40 + 293 + 3 + 3, 0, 0, 4, 0);
    check_gaps(1);
    tc_finish();
  end
endmodule
