// Top level, large build: one flipped bit in each copy of every voted DMA register while both channels deliver
`timescale 1ns / 1ps
`define GB_WATCHDOG 16000000
`define GB_MEM_SEED 14
`define GB_SEU_SEED 14
module tb_top_seu_dma_tmr_large;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"

  localparam int FRAME_LEN = 24;
  localparam int TARGETS = 25;

  string target_name[TARGETS] = '{
      "ring 0 write pointer",
      "ring 1 write pointer",
      "ring 2 write pointer",
      "ring 0 record pointer",
      "ring 1 record pointer",
      "ring 2 record pointer",
      "burst offset",
      "burst address",
      "words left",
      "outstanding bursts",
      "owed beats",
      "beat count",
      "burst queue write pointer",
      "burst queue read pointer",
      "length queue write pointer",
      "length queue read pointer",
      "length queue count",
      "burst 0 end",
      "burst 1 end",
      "burst 2 end",
      "burst 3 end",
      "burst 0 length",
      "burst 1 length",
      "burst 2 length",
      "burst 3 length"
  };

  task automatic flip(int target, int copy, int index);
    case (target)
      0: `SEU_FLIP_COPY(dut.u_core.u_dma.u_ring.g_ring[0].u_wptr, copy, index)
      1: `SEU_FLIP_COPY(dut.u_core.u_dma.u_ring.g_ring[1].u_wptr, copy, index)
      2: `SEU_FLIP_COPY(dut.u_core.u_dma.u_ring.g_ring[2].u_wptr, copy, index)
      3: `SEU_FLIP_COPY(dut.u_core.u_dma.u_ring.g_ring[0].u_iptr, copy, index)
      4: `SEU_FLIP_COPY(dut.u_core.u_dma.u_ring.g_ring[1].u_iptr, copy, index)
      5: `SEU_FLIP_COPY(dut.u_core.u_dma.u_ring.g_ring[2].u_iptr, copy, index)
      6: `SEU_FLIP_COPY(dut.u_core.u_dma.u_aw_offset, copy, index)
      7: `SEU_FLIP_COPY(dut.u_core.u_dma.u_aw_addr, copy, index)
      8: `SEU_FLIP_COPY(dut.u_core.u_dma.u_aw_words_left, copy, index)
      9: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.u_outstanding, copy, index)
      10: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.u_owed, copy, index)
      11: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.u_w_beat, copy, index)
      12: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.u_bq_wr_ptr, copy, index)
      13: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.u_bq_rd_ptr, copy, index)
      14: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.u_len_wr_ptr, copy, index)
      15: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.u_len_rd_ptr, copy, index)
      16: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.u_len_count, copy, index)
      17: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.g_burst[0].u_bq_end, copy, index)
      18: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.g_burst[1].u_bq_end, copy, index)
      19: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.g_burst[2].u_bq_end, copy, index)
      20: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.g_burst[3].u_bq_end, copy, index)
      21: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.g_burst[0].u_len, copy, index)
      22: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.g_burst[1].u_len, copy, index)
      23: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.g_burst[2].u_len, copy, index)
      default: `SEU_FLIP_COPY(dut.u_core.u_dma.u_queue.g_burst[3].u_len, copy, index)
    endcase
  endtask

  // Every copy of every target once, in a seeded order. Half of the flips
  // wait for a burst on the bus, so that the in-record state is live.
  int flips_done = 0;

  task automatic inject_all();
    int order[TARGETS];
    for (int copy = 0; copy < 3; copy++) begin
      foreach (order[i]) order[i] = i;
      for (int i = TARGETS - 1; i > 0; i--) begin
        int j = int'(seu_rand(i + 1));
        int keep = order[i];
        order[i] = order[j];
        order[j] = keep;
      end
      foreach (order[step]) begin
        int index = int'(seu_rand(32));
        repeat (2000 + seu_rand(10000)) @(posedge clk);
        if (seu_rand(2) == 1) begin
          do @(posedge clk); while (!(awvalid || wvalid));
          repeat (seu_rand(8)) @(posedge clk);
        end
        @(negedge clk);
        flip(order[step], copy, index);
        flips_done++;
        $display("cycle %0d: flip bit %0d (modulo the width) of copy %0d of the %s", cycle, index, copy,
                 target_name[order[step]]);
      end
    end
  endtask

  initial begin
    int link[2];
    int last;
    logic [31:0] data;

    link[0] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 1, 141, 0);
    link[1] = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 2, 142, 0);
    gbm_link_frames(link[0], 150);
    gbm_link_frames(link[1], 150);
    source[0] = make_source(link[0], 143, 3.0, 1800.0, 77.0, 12, 1);
    source[1] = make_source(link[1], 144, 3.0, -2600.0, 480.25, 12, 6);
    source_on[0] = 1'b1;
    source_on[1] = 1'b1;
    mem.aw_stall = 30;
    mem.w_stall = 30;
    mem.b_stall = 20;
    mem.b_delay_max = 10;

    // ring 1 wraps inside a record and crosses a 4 KB line
    hard_reset();
    seu_ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0800, link[0]);
    seu_ring_setup(RING_CH1, 32'h8000_0F80, 32'h0000_0284, link[1]);
    channel_config(0, 12, FRAME_LEN, 1);
    channel_config(1, 12, FRAME_LEN, 2);
    dma_start();
    channel_start(0);
    channel_start(1);
    collect(3, 2, 6000000);
    seu_expect_clean("both channels delivering");

    fork
      inject_all();
    join_none
    while (flips_done < 3 * TARGETS && cycle < `GB_WATCHDOG - 2000000) begin
      repeat (20000) @(posedge clk);
      seu_drain_all();
    end
    if (flips_done < 3 * TARGETS) fail($sformatf("only %0d of %0d flips done", flips_done, 3 * TARGETS));
    last = gbm_sb_matched(link[0]);
    if (gbm_sb_matched(link[1]) > last) last = gbm_sb_matched(link[1]);
    collect(3, last + 2, 1500000);

    // nothing lost, repeated or misplaced, and nothing dropped by the rings
    check_gaps(0);
    check_gaps(1);
    for (int r = 0; r < 2; r++) begin
      apb.read(REG_RING_DROP0 + 12'(4 * r), data);
      if (data !== 32'h0) fail($sformatf("ring %0d dropped %0d records", r, data));
    end
    apb.read(ring_reg(RING_MEAS, REG_RING_WPTR), data);
    if (data !== 32'h0) fail($sformatf("the unused measurement ring's write pointer moved to 0x%08h", data));
    if (ring_burst_errors != 0) fail($sformatf("%0d bursts at a wrong address or length", ring_burst_errors));
    seu_expect_clean("after the flips");
    finish_test();
  end
endmodule
