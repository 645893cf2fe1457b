// Top level, small build: the soft resets of the return link and the channel in mid-traffic, and a transfer in the first cycle after each reset ends
`timescale 1ns / 1ps
`define GB_WATCHDOG 16000000
`define GB_MEM_SEED 12
module tb_top_srst_first_small;
  `include "gb_top_env.svh"

  localparam int FRAME_LEN = 16;
  localparam int TX_LEN = 16;
  localparam logic [31:0] TX_RUN = 32'h1 << TX_CTRL_ENABLE;
  localparam logic [31:0] TX_SRST = 32'h1 << TX_CTRL_SRST;
  localparam logic [31:0] CH_ON = 32'h1 << CH_CTRL_ENABLE;
  localparam logic [31:0] CH_SRST = (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_SRST);

  // APB phases driven here, so that two transfers can follow each other
  // without an idle cycle and the wait states of each can be counted
  task automatic drive_setup(bit write, logic [11:0] addr, logic [31:0] wdata);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= write;
    apb.paddr <= addr;
    apb.pwdata <= write ? wdata : 32'h0;
    apb.pstrb <= write ? 4'hF : 4'h0;
    apb.pprot <= 3'b000;
  endtask

  task automatic access_phase(output logic [31:0] rdata, output bit slverr, output int waits);
    apb.penable <= 1'b1;
    waits = 0;
    @(posedge clk);
    while (apb.pready !== 1'b1 && waits < 100) begin
      waits++;
      @(posedge clk);
    end
    if (apb.pready !== 1'b1) fail($sformatf("no PREADY within 100 cycles at 0x%03h", apb.paddr));
    rdata = apb.prdata;
    slverr = apb.pslverr === 1'b1;
    apb.psel <= 1'b0;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b0;
  endtask

  // one transfer whose setup cycle starts at the next rising edge
  task automatic timed_transfer(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                                output bit slverr, output int waits);
    @(posedge clk);
    drive_setup(write, addr, wdata);
    @(posedge clk);
    access_phase(rdata, slverr, waits);
  endtask

  // A write that ends a reset, then a transfer whose setup cycle is the first
  // cycle after the write's access cycle. Both are checked for wait states.
  task automatic write_then_transfer(logic [11:0] first_addr, logic [31:0] first_data, bit write,
                                     logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                                     output bit slverr, output int waits);
    logic [31:0] unused;
    bit first_error;
    int first_waits;
    timed_transfer(1'b1, first_addr, first_data, unused, first_error, first_waits);
    if (first_error || first_waits != 0)
      fail($sformatf("write of 0x%03h: PSLVERR %0b, %0d wait states", first_addr, first_error, first_waits));
    drive_setup(write, addr, wdata);
    @(posedge clk);
    access_phase(rdata, slverr, waits);
  endtask

  // Slow the memory and wait for a burst of ring 0 with some of its beats
  // taken, so that the burst outlasts the next APB write.
  task automatic catch_burst();
    int waited = 0;
    mem.w_stall = 95;
    while (!(mem.aw_q.size() != 0 && mem.aw_q[0].beat >= 1 && mem.aw_q[0].beat <= int'(mem.aw_q[0].len) &&
             mem.aw_q[0].addr >= ring_base[RING_CH0] && mem.aw_q[0].addr < ring_base[RING_CH0] + ring_size[RING_CH0]) &&
           waited < 1000000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 1000000) fail("no burst of ring 0 caught in flight");
  endtask

  function automatic logic [31:0] tx_word(int frame, int index);
    return 32'hA500_0000 | (32'(frame) << 16) | 32'(index);
  endfunction

  task automatic tx_write(logic [31:0] word);
    logic [31:0] unused;
    bit slverr;
    apb.transfer(1'b1, REG_TX_FIFO_DATA, word, 4'hF, unused, slverr);
    if (slverr) fail($sformatf("TX_FIFO_DATA write 0x%08h refused", word));
  endtask

  task automatic tx_expect(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    apb.read(addr, data);
    if (data !== expected) fail($sformatf("%s: 0x%03h reads 0x%08h, 0x%08h expected", what, addr, data, expected));
  endtask

  // dac_i must stay 0 while the return link is held in soft reset
  bit tx_held = 1'b0;
  int dac_in_reset = 0;
  always @(posedge clk) if (tx_held && dac_i !== 12'd0) dac_in_reset++;

  initial begin
    int link;
    logic [31:0] data;
    logic [31:0] wptr_before;
    logic [31:0] drop_before;
    logic [31:0] frames_before;
    logic [31:0] idle_before;
    bit slverr;
    int waits;
    int waited;
    longint unsigned start;

    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 5, 121, 0);
    gbm_link_frames(link, 140);
    source[0] = make_source(link, 122, 3.0, 1700.0, 40.0, 12, 5);
    source_on[0] = 1'b1;
    mem.aw_stall = 20;
    mem.w_stall = 30;
    mem.b_delay_max = 6;

    // return-link soft reset alone, transmitter stopped and FIFO empty: a
    // FIFO write in the first cycle of the reset is refused, and one in the
    // first cycle after it is taken
    hard_reset();
    repeat (4) @(posedge clk);
    write_then_transfer(REG_TX_CTRL, TX_SRST, 1'b1, REG_TX_FIFO_DATA, tx_word(0, 0), data, slverr, waits);
    if (!slverr || waits != 0) fail($sformatf("FIFO write as the soft reset starts: PSLVERR %0b, %0d waits", slverr, waits));
    tx_expect(REG_TX_STATUS, 32'h1 << TX_STATUS_IN_RESET, "return link in soft reset");
    tx_expect(REG_TX_CNT_REFUSED, 32'd1, "one write refused");
    write_then_transfer(REG_TX_CTRL, 32'h0, 1'b1, REG_TX_FIFO_DATA, tx_word(0, 1), data, slverr, waits);
    if (slverr || waits != 0)
      fail($sformatf("FIFO write in the first cycle after the soft reset: PSLVERR %0b, %0d waits", slverr, waits));
    tx_expect(REG_TX_STATUS, 32'h1 << TX_STATUS_WORDS_LSB, "one word after the soft reset");
    tx_expect(REG_TX_CNT_REFUSED, 32'd1, "no refusal after the soft reset");

    // the partial frame goes with the next soft reset, and a read is the
    // first access after it
    write_then_transfer(REG_TX_CTRL, TX_SRST, 1'b0, REG_TX_STATUS, 32'h0, data, slverr, waits);
    write_then_transfer(REG_TX_CTRL, 32'h0, 1'b0, REG_TX_STATUS, 32'h0, data, slverr, waits);
    if (slverr || waits != 0 || data !== 32'h0)
      fail($sformatf("TX_STATUS read in the first cycle after the soft reset: 0x%08h, PSLVERR %0b, %0d waits", data,
                     slverr, waits));

    // receive channel and return link both running
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0400, link);
    channel_config(0, 12, FRAME_LEN, 5);
    dma_start();
    channel_start(0);
    apb.write(REG_TX_SF, 32'd12);
    apb.write(REG_TX_FRAME, 32'(TX_LEN));
    apb.write(REG_TX_CTRL, 32'h1 << TX_CTRL_COMMIT);
    apb.write(REG_TX_CTRL, TX_RUN);
    collect(1, 2, 6000000);
    for (int i = 0; i < TX_LEN / 4; i++) tx_write(tx_word(1, i));
    for (int i = 0; i < 2; i++) tx_write(tx_word(2, i));

    // return-link soft reset while a data frame is on air and a second one
    // is half written
    start = cycle;
    do begin
      repeat (1000) @(posedge clk);
      apb.read(REG_TX_STATUS, data);
    end while (!(data[TX_STATUS_FRAMES_LSB+:2] == 2'd1 && !data[TX_STATUS_IDLE_FRAME] && dac_i !== 12'd0) &&
               cycle - start < 400000);
    if (data[TX_STATUS_FRAMES_LSB+:2] != 2'd1 || data[TX_STATUS_WORDS_LSB+:9] != 9'd2)
      fail($sformatf("TX_STATUS 0x%08h before the soft reset, one frame on air and two words expected", data));
    apb.read(REG_TX_CNT_FRAMES, frames_before);
    apb.read(REG_TX_CNT_IDLE, idle_before);
    write_then_transfer(REG_TX_CTRL, TX_RUN | TX_SRST, 1'b1, REG_TX_FIFO_DATA, tx_word(3, 0), data, slverr, waits);
    if (!slverr) fail("FIFO write taken in the first cycle of a soft reset in mid-frame");
    tx_held = 1'b1;
    tx_expect(REG_TX_STATUS, 32'h1 << TX_STATUS_IN_RESET, "soft reset in mid-frame");
    repeat (5000) @(posedge clk);
    tx_expect(REG_TX_CNT_FRAMES, frames_before, "no event for the cut frame");
    tx_expect(REG_TX_CNT_IDLE, idle_before, "no idle frame in soft reset");
    tx_expect(REG_TX_CNT_REFUSED, 32'd2, "second refusal");
    @(negedge clk);
    tx_held = 1'b0;
    if (dac_in_reset != 0) fail($sformatf("dac_i not 0 in %0d cycles of the soft reset", dac_in_reset));
    write_then_transfer(REG_TX_CTRL, TX_RUN, 1'b1, REG_TX_FIFO_DATA, tx_word(3, 0), data, slverr, waits);
    if (slverr || waits != 0)
      fail($sformatf("FIFO write in the first cycle after a mid-frame soft reset: PSLVERR %0b, %0d waits", slverr,
                     waits));
    for (int i = 1; i < TX_LEN / 4; i++) tx_write(tx_word(3, i));
    tx_expect(REG_TX_STATUS, 32'h1 << TX_STATUS_FRAMES_LSB, "one frame after the soft reset");
    start = cycle;
    do begin
      repeat (2000) @(posedge clk);
      apb.read(REG_TX_CNT_FRAMES, data);
    end while (data == frames_before && cycle - start < 400000);
    if (data != frames_before + 1) fail($sformatf("TX_CNT_FRAMES %0d after the soft reset, %0d expected", data,
                                                  frames_before + 1));
    tx_expect(REG_TX_CNT_IDLE, idle_before, "the new frame goes first after the soft reset");
    apb.write(REG_TX_CTRL, 32'h0);

    // channel soft reset in the middle of a burst of its ring, with the
    // memory slowed so that the burst outlasts the write
    collect(1, gbm_sb_matched(link) + 1, 1000000);
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), wptr_before);
    apb.read(REG_RING_DROP0, drop_before);
    catch_burst();
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), wptr_before);
    apb.write(ch_reg(0, REG_CH_CTRL), CH_SRST);
    if (mem.aw_q.size() == 0) fail("the burst ended before the soft reset was written");
    mem.w_stall = 30;
    waited = 0;
    do begin
      apb.read(ch_reg(0, REG_CH_STATUS), data);
      waited++;
    end while (!data[CH_STATUS_SRST_ACK] && waited < 1000);
    if (!data[CH_STATUS_SRST_ACK] || data[2:0] != 3'd0)
      fail($sformatf("CH_STATUS 0x%04h in soft reset, SRST_ACK and IDLE expected", data[13:0]));
    repeat (20000) @(posedge clk);
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), data);
    if (data == wptr_before) fail("the record in flight at the soft reset was not completed");
    apb.expect_read(REG_RING_DROP0, drop_before);
    ring_drain(RING_CH0, 0);
    check_gaps(0);

    // The first access in the cycle after the release takes no wait state.
    // It reads the channel in IDLE with SRST_ACK still set, because the clear
    // and the acknowledge fall at the end of that cycle.
    write_then_transfer(ch_reg(0, REG_CH_CTRL), CH_ON, 1'b0, ch_reg(0, REG_CH_STATUS), 32'h0, data, slverr, waits);
    if (slverr || waits != 0 || data[2:0] != 3'd0 || !data[CH_STATUS_SRST_ACK])
      fail($sformatf("CH_STATUS read in the first cycle after the soft reset: 0x%04h, PSLVERR %0b, %0d waits",
                     data[13:0], slverr, waits));
    $display("cycle %0d: CH_STATUS 0x%04h in the first cycle after the soft reset", cycle, data[13:0]);
    apb.read(ch_reg(0, REG_CH_STATUS), data);
    if (data[CH_STATUS_SRST_ACK]) fail("SRST_ACK still set after the release");

    // reacquisition, with a fresh scoreboard since frames went past in reset
    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 5, 121, 0);
    gbm_link_frames(link, 140);
    ring_link[RING_CH0] = link;
    collect(1, 3, 6000000);
    check_gaps(0);

    // DMA enable cleared in the middle of a burst: the record finishes, and
    // no record starts until the enable is set again
    catch_burst();
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), wptr_before);
    apb.write(REG_DMA_CTRL, 32'h0);
    if (mem.aw_q.size() == 0) fail("the burst ended before the DMA enable was cleared");
    mem.w_stall = 30;
    repeat (20000) @(posedge clk);
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), data);
    if (data == wptr_before) fail("the record in flight when the DMA enable was cleared was not completed");
    apb.read(REG_DMA_STATUS, data);
    if (!data[DMA_STATUS_IDLE]) fail($sformatf("DMA_STATUS 0x%08h with the DMA disabled, IDLE expected", data));
    begin
      int unsigned bursts;
      bursts = mem.burst_count;
      repeat (300000) @(posedge clk);
      if (mem.burst_count != bursts)
        fail($sformatf("%0d bursts with the DMA disabled", mem.burst_count - bursts));
    end
    dma_start();
    collect(1, gbm_sb_matched(link) + 2, 1500000);
    check_gaps(0);

    // A soft reset released by the transfer right after the one that sets
    // it, so that the release can meet the abort handshake. The channel
    // stays clear until the handshake is over and then acquires again.
    // Whether SRST_DONE rises then is not stated, so it is only logged.
    apb.write(REG_IRQ_STATUS, 32'hFF_FFFF);
    write_then_transfer(ch_reg(0, REG_CH_CTRL), CH_SRST, 1'b1, ch_reg(0, REG_CH_CTRL), CH_ON, data, slverr, waits);
    if (slverr || waits != 0) fail($sformatf("release right after the soft reset: PSLVERR %0b, %0d waits", slverr, waits));
    start = cycle;
    do apb.read(ch_reg(0, REG_CH_STATUS), data); while (data[2:0] == 3'd0 && cycle - start < 100000);
    $display("cycle %0d: CH_STATUS 0x%04h %0d cycles after a soft reset of two cycles", cycle, data[13:0],
             cycle - start);
    if (data[2:0] != 3'd1 || data[CH_STATUS_SRST_ACK])
      fail($sformatf("CH_STATUS 0x%04h after a soft reset of two cycles, FREQ_ACQ expected", data[13:0]));
    apb.read(REG_IRQ_STATUS, data);
    $display("SRST_DONE %0b after a soft reset released before its acknowledgement", data[IRQ_SRST_DONE]);
    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 5, 121, 0);
    gbm_link_frames(link, 140);
    ring_link[RING_CH0] = link;
    collect(1, 2, 6000000);
    check_gaps(0);

    // hard reset in mid-traffic, with a return-link frame on air, and a FIFO
    // write whose setup cycle is the first one after rst_n rises
    apb.write(REG_TX_CTRL, TX_RUN);
    for (int i = 0; i < TX_LEN / 4; i++) tx_write(tx_word(4, i));
    start = cycle;
    do begin
      repeat (1000) @(posedge clk);
      apb.read(REG_TX_STATUS, data);
    end while (!(!data[TX_STATUS_IDLE_FRAME] && dac_i !== 12'd0) && cycle - start < 400000);
    repeat (500) @(posedge clk);
    hard_reset(10);
    timed_transfer(1'b1, REG_TX_FIFO_DATA, tx_word(5, 0), data, slverr, waits);
    if (slverr || waits != 1)
      fail($sformatf("FIFO write in the first cycle after the hard reset: PSLVERR %0b, %0d waits, 1 expected", slverr,
                     waits));
    tx_expect(REG_TX_STATUS, 32'h1 << TX_STATUS_WORDS_LSB, "one word after the hard reset");
    tx_expect(REG_TX_CNT_REFUSED, 32'd0, "refusals after the hard reset");
    tx_expect(REG_TX_CNT_FRAMES, 32'd0, "frames after the hard reset");
    finish_test();
  end
endmodule
