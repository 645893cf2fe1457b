// Top level, small build: wrap of the sample counter and sequence number
`timescale 1ns / 1ps
`define GB_WATCHDOG 8000000
`define GB_MEM_SEED 31
module tb_top_meas_wrap_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"
  `include "gb_meas_top.svh"

  import "DPI-C" function void gb_meas_ref_set_time(int model, int hi, int lo);

  `define GB_MEAS dut.u_core.u_meas

  localparam int PERIOD = 40;
  localparam longint unsigned TIME_MODULUS = 64'h1_0000_0000_0000;
  localparam longint unsigned BEFORE_BIT32 = 64'h0000_FFFF_F000;
  localparam longint unsigned BEFORE_WRAP = 64'hFFFF_FFFF_E000;

  // the counter's offset from the core cycle count, modulo 2^48
  longint unsigned time_offset = 0;
  longint unsigned last_time = 0;
  int last_drops = 0;
  bit have_last = 1'b0;
  int records = 0;
  int records_above_32 = 0;
  int records_after_wrap = 0;
  bit near_wrap = 1'b0;
  int seq_wraps = 0;
  int drop_wraps = 0;
  int expect_seq = 1;
  int time_errors = 0;

  // Every copy and the model at one falling edge, so the next take latches
  // the value. The checker's step assertion is off across the deposit edge,
  // because the jump is the testbench's.
  task automatic deposit_time(longint unsigned value);
    $assertoff(0, `GB_MEAS.u_meas_chk.a_time_step);
    @(negedge clk);
    `GB_MEAS.u_meas_time.copy0 = 48'(value);
    `GB_MEAS.u_meas_time.copy1 = 48'(value);
    `GB_MEAS.u_meas_time.copy2 = 48'(value);
    gb_meas_ref_set_time(`GB_MEAS.u_meas_ref_probe.model, int'(value >> 32), int'(value[31:0]));
    time_offset = (value - core_cycle) % TIME_MODULUS;
    $display("cycle %0d: sample counter deposited as 0x%012h", core_cycle, value);
    @(negedge clk);
    $asserton(0, `GB_MEAS.u_meas_chk.a_time_step);
  endtask

  // sample counter, trigger bits, drop count and sequence number of one record
  function automatic void check_wrap_record(logic [31:0] w[MEAS_WORDS]);
    longint unsigned t = {w[1][15:0], w[0]};
    int drops = int'(w[MREC_DROPS][15:0]);
    if (w[1][31:16] !== 16'h1) begin
      time_errors++;
      fail($sformatf("record %0d: word 1 0x%08h, a periodic trigger alone expected", records, w[1]));
    end
    if (int'(w[MREC_SEQ][31:16]) != 0 || int'(w[MREC_SEQ][15:0]) != (expect_seq & 16'hFFFF))
      fail($sformatf("record %0d: sequence word 0x%08h, %0d expected", records, w[MREC_SEQ], expect_seq & 16'hFFFF));
    if (int'(w[MREC_SEQ][15:0]) == 0) seq_wraps++;
    expect_seq = int'(w[MREC_SEQ][15:0]) + 1;
    if (w[MREC_DROPS][31:16] != 0) fail($sformatf("record %0d: drop word 0x%08h", records, w[MREC_DROPS]));
    if (have_last) begin
      // triggers dropped in between were periodic epochs too
      int dropped = (drops - last_drops) & 16'hFFFF;
      longint unsigned step = longint'(PERIOD) * longint'(dropped + 1);
      if (drops < last_drops) drop_wraps++;
      if (t != (last_time + step) % TIME_MODULUS && time_errors < 10) begin
        time_errors++;
        fail($sformatf("record %0d: sample counter 0x%012h after 0x%012h and %0d drops, expected 0x%012h", records, t,
                       last_time, dropped, (last_time + step) % TIME_MODULUS));
      end
    end
    if (t >= 64'h1_0000_0000) records_above_32++;
    if (near_wrap && t < 64'h1_0000_0000) records_after_wrap++;
    last_time = t;
    last_drops = drops;
    have_last = 1'b1;
    records++;
  endfunction

  task automatic drain_wrap();
    logic [31:0] wptr;
    apb.read(ring_reg(RING_MEAS, REG_RING_WPTR), wptr);
    while (meas_rptr != wptr) begin
      logic [31:0] word0 = ring_word(RING_MEAS, meas_rptr);
      logic [31:0] w[MEAS_WORDS];
      if (word0 !== 32'(gbm_rec_header(MEAS_RING_PAYLOAD, RING_MEAS, meas_ring_seq)))
        fail($sformatf("measurement record at offset 0x%0h: header 0x%08h", meas_rptr, word0));
      for (int i = 0; i < MEAS_WORDS; i++) w[i] = ring_word(RING_MEAS, meas_rptr + 8 + 4 * i);
      check_wrap_record(w);
      meas_ring_seq++;
      meas_rptr = (meas_rptr + MEAS_RECORD_BYTES) % ring_size[RING_MEAS];
    end
    apb.write(ring_reg(RING_MEAS, REG_RING_RPTR), meas_rptr);
  endtask

  task automatic run_wrap(longint unsigned cycles);
    longint unsigned start = cycle;
    while (cycle - start < cycles) begin
      repeat (10000) @(posedge clk);
      drain_wrap();
    end
  endtask

  initial begin
    logic [31:0] data;
    logic [31:0] w[MEAS_WORDS];
    int model;

    source[0] = make_track_source(311, 3.0, 900.0, 0.0, 201.3, 12, 3, 256, 3111);
    source_on[0] = 1'b1;

    hard_reset();
    meas_after_reset();
    meas_ring_setup(32'h3000_0000, 32'h0001_0000);
    track_config(0, 12);
    dma_start();
    channel_start(0);

    // the counter just below 2^32, then records every PERIOD samples
    deposit_time(BEFORE_BIT32);
    apb.write(REG_MEAS_PERIOD, 32'(PERIOD));
    apb.write(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC);
    run_wrap(200000);
    if (records_above_32 == 0 || records_above_32 == records)
      fail($sformatf("%0d of %0d records above 2^32, the carry into bit 32 was not crossed", records_above_32,
                     records));

    // just below 2^48, with the queue and ring empty; the counter wraps to 0
    apb.write(REG_MEAS_CTRL, 32'h0);
    repeat (2000) @(posedge clk);
    drain_wrap();
    deposit_time(BEFORE_WRAP);
    have_last = 1'b0;
    near_wrap = 1'b1;
    apb.write(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC);
    run_wrap(200000);
    if (records_after_wrap < 2) fail("no records after the wrap of the sample counter at 2^48");

    // the sequence number past 65,536 records
    while (seq_wraps == 0 && core_cycle < 7000000) run_wrap(200000);
    run_wrap(50000);
    if (seq_wraps == 0) fail($sformatf("sequence number never wrapped in %0d records", records));

    // the snapshot, MEAS_SEQ and MEAS_DROP_CNT against the model and the ring
    apb.write(REG_MEAS_CTRL, 32'h0);
    repeat (2000) @(posedge clk);
    drain_wrap();
    model = `GB_MEAS.u_meas_ref_probe.model;
    meas_snapshot(w);
    if (w[MREC_SEQ][15:0] !== 16'(expect_seq - 1))
      fail($sformatf("MEAS_SEQ %0d, the last record in the ring %0d", w[MREC_SEQ][15:0], expect_seq - 1));
    if ({w[1][15:0], w[0]} != last_time)
      fail($sformatf("snapshot sample 0x%012h, last record 0x%012h", {w[1][15:0], w[0]}, last_time));
    apb.read(REG_MEAS_DROP_CNT, data);
    if (data !== 32'(gb_meas_ref_drops(model)))
      fail($sformatf("MEAS_DROP_CNT %0d, model %0d", data, gb_meas_ref_drops(model)));
    if (data[15:0] !== 16'(last_drops)) fail($sformatf("MEAS_DROP_CNT %0d, word 14 of the last record %0d", data,
                                                      last_drops));
    $display("%0d records, %0d above 2^32, %0d after the 2^48 wrap, %0d sequence wraps, %0d drops (%0d wraps of word 14)",
             records, records_above_32, records_after_wrap, seq_wraps, data, drop_wraps);
    meas_report();
    finish_test();
  end
endmodule
