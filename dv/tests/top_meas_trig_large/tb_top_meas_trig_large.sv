// Top level, large build: measurement triggers at the pins and registers
`timescale 1ns / 1ps
`define GB_WATCHDOG 12000000
module tb_top_meas_trig_large;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  `include "gb_meas_top.svh"

  localparam int SYMBOLS = 512;
  localparam real CLOCK_PERIOD_NS = 12.207;
  localparam logic [31:0] CH1_INIT = 32'h03FF_0155;
  localparam real PIN_BEFORE_NS[9] = '{0.01, 1.0, 3.0, 5.0, 6.0, 7.0, 9.0, 11.0, 12.19};

  // every record taken, by sample, from the ring
  function automatic int find_record(longint unsigned t, output logic [31:0] w[MEAS_WORDS]);
    for (int r = 0; r + MEAS_WORDS <= meas_words.size(); r += MEAS_WORDS) begin
      if ({meas_words[r+1][15:0], meas_words[r]} == t) begin
        for (int i = 0; i < MEAS_WORDS; i++) w[i] = meas_words[r+i];
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic setup_after_reset();
    meas_after_reset();
    apb.write(ch_reg(1, REG_CH_CODE_INIT), CH1_INIT);
    meas_ring_setup(32'h3000_0000, 32'h0000_2000);
    dma_start();
  endtask

  initial begin
    bit reached;
    logic [31:0] data;
    logic [31:0] w[MEAS_WORDS];
    longint unsigned access;
    longint unsigned start;
    longint unsigned m;
    int seq_before;
    int drops_before;
    int srst_records;

    source[0] = make_track_source(391, 3.0, 2500.0, 0.0, 211.5, 12, 3, SYMBOLS, 3910);
    source[1] = make_track_source(392, 3.0, -1800.0, 0.0, 777.2, 12, 8, SYMBOLS, 3920, CH1_INIT);
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;
    chan_dop_hz[0] = 2500.0;
    chan_dop_hz[1] = -1800.0;
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = source[0];
    truth_stim[CH1_INIT & 32'h3FF] = source[1];

    // the first access after reset
    hard_reset();
    apb.expect_read(REG_MEAS_SEQ, 32'h0);
    apb.expect_read(REG_MEAS_SNAP0 + 12'd4, 32'h0);
    setup_after_reset();

    // a register trigger latches sample a + 2
    write_at_next_edge(REG_MEAS_TRIG, 32'h1, access);
    repeat (200) @(posedge clk);
    meas_snapshot(w);
    if ({w[1][15:0], w[0]} != access + 2 || w[1][18:16] != 3'b100)
      fail($sformatf("MEAS_TRIG with access cycle %0d: snapshot of sample %0d, sources %03b", access,
                     {w[1][15:0], w[0]}, w[1][18:16]));
    meas_drain();

    // both channels to TRACK
    for (int c = 0; c < 2; c++) begin
      track_config(c, 12);
      channel_start(c);
    end
    meas_wait_state(0, ST_TRACK, 6000000, reached);
    if (!reached) fail("channel 0 did not reach TRACK");
    meas_wait_state(1, ST_TRACK, 3000000, reached);
    if (!reached) fail("channel 1 did not reach TRACK");
    meas_drain();

    // the pin at several phases before the clock edge that first sees it:
    // that edge ends cycle m, and the record latches sample m + 3
    apb.write(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_EXTERNAL);
    foreach (PIN_BEFORE_NS[i]) begin
      @(posedge clk);
      #(CLOCK_PERIOD_NS - PIN_BEFORE_NS[i]);
      m = core_cycle;
      meas_trig = 1'b1;
      repeat (3) @(posedge clk);
      meas_trig = 1'b0;
      repeat (300) @(posedge clk);
      meas_drain();
      if (!find_record(m + 3, w))
        fail($sformatf("pin %0.2f ns before the edge ending cycle %0d: no record of sample %0d", PIN_BEFORE_NS[i], m,
                       m + 3));
      else if (w[1][18:16] != 3'b010)
        fail($sformatf("pin record of sample %0d with sources %03b", m + 3, w[1][18:16]));
    end

    // periodic epochs, and in one of them the register and the pin as well
    apb.write(REG_MEAS_PERIOD, 32'd1000);
    write_at_next_edge(REG_MEAS_CTRL, (32'h1 << MEAS_CTRL_PERIODIC) | (32'h1 << MEAS_CTRL_EXTERNAL), access);
    meas_period_expected = 1000;
    begin
      longint unsigned epoch_sample;
      epoch_sample = access + 1 + 3 * 1000;
      // register: issued at negedge x, latches x + 4
      while (core_cycle < epoch_sample - 4) @(negedge clk);
      fork
        apb.write(REG_MEAS_TRIG, 32'h1);
        begin
          // pin: high before the edge ending cycle epoch_sample - 3
          while (core_cycle < epoch_sample - 3) @(negedge clk);
          meas_trig = 1'b1;
          repeat (3) @(posedge clk);
          meas_trig = 1'b0;
        end
      join
      repeat (1500) @(posedge clk);
      meas_drain();
      if (!find_record(epoch_sample, w)) fail($sformatf("no record of sample %0d", epoch_sample));
      else if (w[1][18:16] != 3'b111)
        fail($sformatf("record of sample %0d with sources %03b, all three expected", epoch_sample, w[1][18:16]));
      if (find_record(epoch_sample - 1, w) || find_record(epoch_sample + 1, w))
        fail("the triggers of one cycle made more than one record");
    end
    meas_run(20000, 5000);

    // queue full: a period of one sample for 400 cycles, every trigger
    // either taken or counted as dropped
    apb.write(REG_MEAS_CTRL, 32'h0);
    meas_drain();
    meas_period_expected = 0;
    apb.read(REG_MEAS_SEQ, data);
    seq_before = int'(data);
    apb.read(REG_MEAS_DROP_CNT, data);
    drops_before = int'(data);
    apb.write(REG_MEAS_PERIOD, 32'd1);
    begin
      longint unsigned on_access;
      longint unsigned off_access;
      write_at_next_edge(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC, on_access);
      repeat (400) @(posedge clk);
      write_at_next_edge(REG_MEAS_CTRL, 32'h0, off_access);
      repeat (2000) @(posedge clk);
      apb.read(REG_MEAS_SEQ, data);
      seq_before = int'(data) - seq_before;
      apb.read(REG_MEAS_DROP_CNT, data);
      drops_before = int'(data) - drops_before;
      $display("period of one sample for %0d cycles: %0d records, %0d dropped", off_access - on_access, seq_before,
               drops_before);
      if (longint'(seq_before + drops_before) != longint'(off_access - on_access))
        fail($sformatf("%0d records and %0d drops for %0d triggers", seq_before, drops_before,
                       off_access - on_access));
      if (drops_before < 300) fail("the queue never filled");
      apb.read(REG_IRQ_STATUS, data);
      if (!data[IRQ_MEAS_DROP]) fail("no MEAS_DROP interrupt after drops");
    end
    meas_drain();

    // soft reset of channel 1 while records are taken every 1,000 samples
    apb.write(REG_MEAS_PERIOD, 32'd1000);
    apb.write(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC);
    meas_have_prev = 1'b0;
    meas_period_expected = 1000;
    meas_run(10000, 5000);
    apb.write(ch_reg(1, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_SRST));
    meas_run(20000, 5000);
    apb.write(ch_reg(1, REG_CH_CTRL), 32'h1 << CH_CTRL_ENABLE);
    // the first access to the channel after its soft reset
    apb.read(ch_reg(1, REG_CH_STATUS), data);
    meas_run(10000, 5000);
    srst_records = 0;
    for (int r = 0; r + MEAS_WORDS <= meas_words.size(); r += MEAS_WORDS) begin
      if (meas_words[r+MREC_CH0+MREC_CH_WORDS+1][30]) begin
        srst_records++;
        if (meas_words[r+MREC_CH0+1][26:24] != 3'(ST_TRACK) || meas_words[r+MREC_CH0+1][30])
          fail("channel 0 not in TRACK in a record taken during channel 1's soft reset");
      end
    end
    if (srst_records < 10) fail($sformatf("%0d records with channel 1 in soft reset", srst_records));

    // hard reset with records waiting; the queue and counts start again
    apb.write(REG_MEAS_PERIOD, 32'd2);
    repeat (50) @(posedge clk);
    hard_reset();
    apb.expect_read(REG_MEAS_SEQ, 32'h0);
    apb.expect_read(REG_MEAS_DROP_CNT, 32'h0);
    apb.expect_read(REG_MEAS_CTRL, 32'h0);
    setup_after_reset();
    meas_period_expected = 0;
    write_at_next_edge(REG_MEAS_TRIG, 32'h1, access);
    repeat (300) @(posedge clk);
    meas_drain();
    meas_snapshot(w);
    if ({w[1][15:0], w[0]} != access + 2 || w[MREC_SEQ] != 1)
      fail($sformatf("first record after the hard reset: sample %0d sequence %0d, sample %0d sequence 1 expected",
                     {w[1][15:0], w[0]}, w[MREC_SEQ], access + 2));

    meas_report();
    check_probes();
    finish_test();
  end
endmodule
