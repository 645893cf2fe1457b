// Top level, small build: upsets of the measurement latch's voted copies
`timescale 1ns / 1ps
`define GB_WATCHDOG 30000000
`define GB_MEM_SEED 29
`define GB_SEU_SEED 29
module tb_top_seu_meas_small;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"
  `include "gb_trk_common.svh"
  `include "gb_meas_top.svh"

  `define GB_MEAS dut.u_core.u_meas

  localparam int FRAME_LEN = 16;
  localparam int PERIOD = 3000;
  localparam int COPIES = 15;
  localparam int ROUNDS = 4;
  localparam string REG_NAMES[5] = '{"meas_seq_count", "meas_drop_total", "meas_queue_head", "meas_queue_tail",
                                     "meas_time"};

  int flips = 0;
  int flips_queue_busy = 0;
  int repair_errors = 0;
  int burst_triggers = 0;

  // copy k of register r, as a bit vector of its width
  function automatic logic [47:0] copy_value(int r, int k);
    case (r)
      0: return k == 0 ? 48'(`GB_MEAS.u_meas_seq_count.copy0) : k == 1 ? 48'(`GB_MEAS.u_meas_seq_count.copy1) :
             48'(`GB_MEAS.u_meas_seq_count.copy2);
      1: return k == 0 ? 48'(`GB_MEAS.u_meas_drop_total.copy0) : k == 1 ? 48'(`GB_MEAS.u_meas_drop_total.copy1) :
             48'(`GB_MEAS.u_meas_drop_total.copy2);
      2: return k == 0 ? 48'(`GB_MEAS.u_meas_queue_head.copy0) : k == 1 ? 48'(`GB_MEAS.u_meas_queue_head.copy1) :
             48'(`GB_MEAS.u_meas_queue_head.copy2);
      3: return k == 0 ? 48'(`GB_MEAS.u_meas_queue_tail.copy0) : k == 1 ? 48'(`GB_MEAS.u_meas_queue_tail.copy1) :
             48'(`GB_MEAS.u_meas_queue_tail.copy2);
      default: return k == 0 ? `GB_MEAS.u_meas_time.copy0 : k == 1 ? `GB_MEAS.u_meas_time.copy1 : `GB_MEAS.u_meas_time.copy2;
    endcase
  endfunction

  // one bit of copy k of register r, at a falling edge
  task automatic flip_copy(int r, int k, int index);
    case (r)
      0:
      case (k)
        0: `SEU_FLIP(`GB_MEAS.u_meas_seq_count.copy0, index);
        1: `SEU_FLIP(`GB_MEAS.u_meas_seq_count.copy1, index);
        default: `SEU_FLIP(`GB_MEAS.u_meas_seq_count.copy2, index);
      endcase
      1:
      case (k)
        0: `SEU_FLIP(`GB_MEAS.u_meas_drop_total.copy0, index);
        1: `SEU_FLIP(`GB_MEAS.u_meas_drop_total.copy1, index);
        default: `SEU_FLIP(`GB_MEAS.u_meas_drop_total.copy2, index);
      endcase
      2: `SEU_FLIP_COPY(`GB_MEAS.u_meas_queue_head, k, index)
      3: `SEU_FLIP_COPY(`GB_MEAS.u_meas_queue_tail, k, index)
      default:
      case (k)
        0: `SEU_FLIP(`GB_MEAS.u_meas_time.copy0, index);
        1: `SEU_FLIP(`GB_MEAS.u_meas_time.copy1, index);
        default: `SEU_FLIP(`GB_MEAS.u_meas_time.copy2, index);
      endcase
    endcase
  endtask

  // four register triggers a few cycles apart, more than the queue holds
  task automatic trigger_burst();
    for (int i = 0; i < 4; i++) begin
      apb.write(REG_MEAS_TRIG, 32'h1);
      burst_triggers++;
    end
  endtask

  // The flip falls at a seeded cycle inside a trigger burst, so it meets
  // takes, drops and DMA reads with records in the queue.
  task automatic flip_during_burst(int r, int k);
    int index = int'(seu_rand(48));
    int delay = int'(seu_rand(40));
    logic [47:0] old_value;
    fork
      trigger_burst();
      begin
        repeat (delay) @(posedge clk);
        @(negedge clk);
        old_value = copy_value(r, k);
        flip_copy(r, k, index);
        flips++;
        if (`GB_MEAS.meas_rec_valid === 1'b1) flips_queue_busy++;
        if (copy_value(r, k) === old_value) fail($sformatf("flip of %s copy %0d changed nothing", REG_NAMES[r], k));
        // the copies agree again after the next edge
        @(negedge clk);
        for (int j = 1; j < 3; j++)
          if (copy_value(r, j) !== copy_value(r, 0)) begin
            repair_errors++;
            fail($sformatf("cycle %0d: %s copies %0d and 0 differ one cycle after the flip", cycle, REG_NAMES[r], j));
          end
        $display("cycle %0d: bit %0d (modulo the width) of %s copy %0d flipped %0d cycles into a burst", cycle, index,
                 REG_NAMES[r], k, delay);
      end
    join
  endtask

  task automatic run_drained(longint unsigned cycles);
    longint unsigned start = cycle;
    while (cycle - start < cycles) begin
      repeat (5000) @(posedge clk);
      seu_drain_all();
      meas_drain();
    end
  endtask

  initial begin
    int link;
    int order[COPIES];
    logic [31:0] data;
    int model;

    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 7, 291, 0);
    gbm_link_frames(link, 200);
    source[0] = make_source(link, 292, 3.0, 1800.0, 455.5, 12, 7);
    source_on[0] = 1'b1;
    mem.aw_stall = 10;
    mem.w_stall = 10;

    hard_reset();
    meas_after_reset();
    seu_ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0400, link);
    meas_ring_setup(32'h3000_0000, 32'h0000_2000);
    seu_ring_on[RING_MEAS] = 1'b1;
    channel_config(0, 12, FRAME_LEN, 7);
    apb.write(REG_MEAS_PERIOD, 32'(PERIOD));
    apb.write(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC);
    dma_start();
    channel_start(0);

    // frames flowing before the first flip
    do run_drained(20000); while (gbm_sb_matched(link) < 2 && cycle < 8000000);
    if (gbm_sb_matched(link) < 2) fail("no frames within 8,000,000 cycles");
    seu_expect_clean("channel delivering");

    // every copy in a seeded order, in each round
    for (int round = 0; round < ROUNDS; round++) begin
      foreach (order[i]) order[i] = i;
      for (int i = COPIES - 1; i > 0; i--) begin
        automatic int j = int'(seu_rand(i + 1));
        automatic int keep = order[i];
        order[i] = order[j];
        order[j] = keep;
      end
      foreach (order[n]) begin
        repeat (500 + seu_rand(2500)) @(posedge clk);
        flip_during_burst(order[n] / 3, order[n] % 3);
        repeat (200) @(posedge clk);
        seu_drain_all();
        meas_drain();
      end
    end

    // frames go on, and the counts match the latch's model
    run_drained(400000);
    seu_drain_all();
    meas_drain();
    model = `GB_MEAS.u_meas_ref_probe.model;
    apb.read(REG_MEAS_SEQ, data);
    if (data !== 32'(gb_meas_ref_seq(model))) fail($sformatf("MEAS_SEQ %0d, model %0d", data, gb_meas_ref_seq(model)));
    if (data[15:0] !== 16'(meas_expect_seq - 1))
      fail($sformatf("MEAS_SEQ %0d, last record in the ring %0d", data, meas_expect_seq - 1));
    apb.read(REG_MEAS_DROP_CNT, data);
    if (data !== 32'(gb_meas_ref_drops(model)))
      fail($sformatf("MEAS_DROP_CNT %0d, model %0d", data, gb_meas_ref_drops(model)));
    if (data == 0) fail("no trigger was dropped, so the drop count copies were never loaded with a new value");
    apb.read(REG_RING_DROP0 + 12'(4 * RING_MEAS), data);
    if (data != 0) fail($sformatf("RING_DROP2 %0d, the ring never filled", data));
    $display("%0d flips, %0d with records in the queue, %0d register triggers, %0d drops, %0d records in the ring",
             flips, flips_queue_busy, burst_triggers, gb_meas_ref_drops(model), meas_records_checked);
    if (flips_queue_busy < COPIES) fail($sformatf("only %0d flips met a record in the queue", flips_queue_busy));
    if (gbm_sb_matched(link) < 6) fail($sformatf("only %0d frames delivered", gbm_sb_matched(link)));
    check_gaps(0);
    seu_expect_clean("after the flips");

    // All three head copies one step past the tail of the empty queue make
    // the distance 3. The latch flags it once and moves the head back to the
    // tail, so no record is lost and the records after it follow on.
    apb.write(REG_MEAS_CTRL, 32'h0);
    repeat (20) @(posedge clk);
    meas_drain();
    @(negedge clk);
    if (`GB_MEAS.meas_rec_valid !== 1'b0 || `GB_MEAS.meas_take !== 1'b0) fail("queue not idle before the pointer upset");
    seu_allowed_units[SEU_UNIT_MEAS] = 1'b1;
    gb_meas_ref_pkg::meas_illegal_expected[`GB_MEAS.u_meas_ref_probe.id] = 1;
    `GB_MEAS.u_meas_queue_head.copy0 = `GB_MEAS.meas_queue_tail + 2'd1;
    `GB_MEAS.u_meas_queue_head.copy1 = `GB_MEAS.meas_queue_tail + 2'd1;
    `GB_MEAS.u_meas_queue_head.copy2 = `GB_MEAS.meas_queue_tail + 2'd1;
    repeat (2) @(posedge clk);
    if (`GB_MEAS.meas_queue_count !== 2'd0) fail("queue not empty after the pointer distance 3");
    if (gb_meas_ref_pkg::meas_illegal_expected[`GB_MEAS.u_meas_ref_probe.id] != 0)
      fail("no illegal-state pulse of the measurement latch");
    seu_expect_illegal(SEU_UNIT_MEAS, 1, "queue pointer distance 3");
    seu_clear_illegal("after the pointer upset");
    apb.write(REG_MEAS_CTRL, 32'h1 << MEAS_CTRL_PERIODIC);
    run_drained(20000);
    seu_drain_all();
    meas_drain();
    seu_expect_clean("after the pointer upset", 1);
    meas_report();
    finish_test();
  end
endmodule
