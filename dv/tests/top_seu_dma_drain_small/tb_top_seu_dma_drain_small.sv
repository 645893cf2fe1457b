// Top level, small build: the DMA state made illegal in burst 5 of a nine-burst record
`timescale 1ns / 1ps
`define GB_WATCHDOG 16000000
`define GB_MEM_SEED 15
`define GB_SEU_SEED 15
module tb_top_seu_dma_drain_small;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"

  // 520-byte records: eight payload bursts of 16 beats, then the header burst of 2
  localparam int FRAME_LEN = 512;
  localparam int RECORD_BYTES = 520;
  localparam logic [31:0] RING_BASE = 32'h8000_0000;
  localparam logic [31:0] RING_SIZE = 32'h0000_1000;
  localparam int TARGET_BURST = 5;

  // bus counts since reset
  int aw_total = 0;
  int beats_accepted = 0;
  int beats_sent = 0;
  int w_bursts = 0;
  int w_beat = 0;
  int record_first_aw = -1;

  // after the injection
  bit injected = 1'b0;
  bit w_exempt = 1'b0;
  int aw_after = 0;
  int aw_allowed = 0;
  int beats_after = 0;
  int strobed_after = 0;

  // Drain bound at the memory's own stalls: S is the longest run of stall
  // cycles on AW, W or B (a response due and BVALID low) from dma_illegal on.
  int b_due = 0;
  int aw_wait = 0;
  int w_wait = 0;
  int b_wait = 0;
  int stall_longest = 0;
  int drain_elapsed = -1;
  int drain_idle_at = -1;
  bit drain_late = 1'b0;

  function automatic int drain_bound();
    return 69 * (stall_longest + 1) + 2;
  endfunction

  function automatic int stall_now();
    int longest = aw_wait;
    if (w_wait > longest) longest = w_wait;
    if (b_wait > longest) longest = b_wait;
    return longest;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      b_due += int'(wvalid && wready && wlast) - int'(bvalid && bready);
      aw_wait = (awvalid && !awready) ? aw_wait + 1 : 0;
      w_wait = (wvalid && !wready) ? w_wait + 1 : 0;
      b_wait = (b_due != 0 && !bvalid) ? b_wait + 1 : 0;
      if (dut.u_core.u_dma.dma_illegal) begin
        drain_elapsed = 0;
        drain_idle_at = -1;
        stall_longest = stall_now();
      end else if (drain_elapsed >= 0 && drain_idle_at < 0) begin
        drain_elapsed++;
        if (stall_now() > stall_longest) stall_longest = stall_now();
      end
      if (drain_elapsed >= 0 && drain_idle_at < 0) begin
        if (dut.u_core.u_dma.dma_idle) drain_idle_at = drain_elapsed;
        else if (drain_elapsed >= drain_bound()) drain_late = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid && awready) begin
        if (awaddr == RING_BASE + 32'(RECORD_BYTES) + 32'd8 && record_first_aw < 0) record_first_aw = aw_total;
        aw_total++;
        beats_accepted += int'(awlen) + 1;
        if (injected) aw_after++;
      end
      if (wvalid && wready) begin
        if (injected) begin
          beats_after++;
          if (wstrb !== 4'h0) begin
            if (w_exempt) w_exempt = 1'b0;
            else strobed_after++;
          end else begin
            w_exempt = 1'b0;
          end
        end
        w_beat++;
        beats_sent++;
        if (wlast) begin
          w_bursts++;
          w_beat = 0;
        end
      end
    end
  end

  // burst 5 of the target record has sent some beats, bursts 6 to 8 are accepted and 9 is not
  function automatic bit in_target_window();
    if (record_first_aw < 0) return 1'b0;
    return aw_total == record_first_aw + 8 && w_bursts == record_first_aw + TARGET_BURST - 1 && w_beat >= 1 &&
        w_beat <= 15;
  endfunction

  initial begin
    int link;
    int owed;
    int state;
    logic [31:0] wptr_before;
    logic [31:0] data;
    seu_status_t status;
    longint unsigned start;

    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 4, 151, 0);
    gbm_link_frames(link, 8);
    source[0] = make_source(link, 152, 3.0, 1200.0, 260.0, 12, 4);
    source_on[0] = 1'b1;

    // beats slower than addresses, so that AW runs ahead of W
    mem.aw_stall = 0;
    mem.w_stall = 70;
    mem.b_stall = 10;
    mem.b_delay_max = 4;

    hard_reset();
    seu_ring_setup(RING_CH0, RING_BASE, RING_SIZE, link);
    channel_config(0, 12, FRAME_LEN, 4);
    dma_start();
    channel_start(0);

    // the first record is written whole
    collect(1, 1, 9000000);
    seu_expect_clean("first record written");
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), wptr_before);
    if (wptr_before !== 32'(RECORD_BYTES))
      fail($sformatf("write pointer 0x%08h after the first record, expected 0x%08h", wptr_before, RECORD_BYTES));

    // wait for the window in the second record
    start = cycle;
    while (!in_target_window() && cycle - start < 4000000) @(negedge clk);
    if (!in_target_window()) begin
      fail("burst 5 of the second record was never in flight with bursts 6 to 8 accepted");
      finish_test();
    end
    owed = beats_accepted - beats_sent;
    w_exempt = wvalid;
    aw_allowed = awvalid ? 1 : 0;
    seu_allowed_units[SEU_UNIT_DMA] = 1'b1;
    dut.u_core.u_dma.rec_state = 4'b0000;
    injected = 1'b1;
    $display("cycle %0d: DMA state set to 0 with %0d beats of burst %0d sent, %0d bursts accepted, %0d beats owed",
             cycle, w_beat, w_bursts - record_first_aw + 1, aw_total - record_first_aw, owed);

    // the drain ends with the DMA idle within the bound at the memory's
    // stalls, and the bus quiet
    start = cycle;
    while (drain_elapsed < 0 && cycle - start < 10) @(negedge clk);
    if (drain_elapsed < 0) fail("no dma_illegal pulse after the upset");
    while (drain_idle_at < 0 && !drain_late) @(negedge clk);
    if (drain_late)
      fail($sformatf("DMA not idle %0d cycles after dma_illegal, longest stall %0d", drain_bound(), stall_longest));
    $display("DMA idle %0d cycles after dma_illegal, longest stall %0d, bound %0d", drain_idle_at,
             stall_longest, drain_bound());
    apb.read(REG_DMA_STATUS, data);
    if (!data[DMA_STATUS_IDLE]) fail("DMA_STATUS does not read idle after the drain");
    repeat (200) @(posedge clk);
    if (aw_after > aw_allowed) fail($sformatf("%0d bursts issued after the illegal state", aw_after));
    if (w_beat != 0) fail($sformatf("the drain left a burst open after %0d beats", w_beat));
    if (w_bursts != aw_total) fail($sformatf("%0d bursts accepted but %0d ended by WLAST", aw_total, w_bursts));
    if (mem.aw_q.size() != 0 || mem.b_q.size() != 0 || bvalid)
      fail($sformatf("memory still holds %0d bursts without data and %0d responses", mem.aw_q.size(), mem.b_q.size()));
    if (strobed_after != 0) fail($sformatf("%0d beats with WSTRB set after the illegal state", strobed_after));
    if (aw_after == 0 && beats_after != owed) fail($sformatf("%0d beats drained, %0d were owed", beats_after, owed));
    if (beats_sent != beats_accepted)
      fail($sformatf("%0d beats accepted on AW but %0d sent", beats_accepted, beats_sent));
    $display("%0d beats drained", beats_after);

    // the ring halts with its pointer unmoved, and the event is reported
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), data);
    if (data !== wptr_before)
      fail($sformatf("write pointer moved from 0x%08h to 0x%08h by the drain", wptr_before, data));
    seu_read(status);
    if (!status.dma_status[DMA_STATUS_HALT_LSB+RING_CH0]) fail($sformatf("ring 0 not halted, %s", seu_text(status)));
    if (status.dma_status[DMA_STATUS_RANGE_LSB+:3] !== 3'b000 || status.dma_status[DMA_STATUS_PARITY_LSB+:3] !== 3'b000)
      fail($sformatf("range or parity halt after the DMA's own recovery, %s", seu_text(status)));
    seu_expect_illegal(SEU_UNIT_DMA, 1, "DMA state 0");
    seu_clear_illegal("DMA");

    // the channel keeps its lock, the ring restarts after an init, and frames resume
    channel_state(0, state);
    if (state != SEU_SEQ_TRACK) fail($sformatf("channel 0 in state %0d after the DMA upset", state));
    ring_drain(RING_CH0, 0);
    seu_ring_setup(RING_CH0, RING_BASE, RING_SIZE, link);
    collect(1, gbm_sb_matched(link) + 1, 6000000);
    seu_check_no_repeat(0);
    seu_expect_clean("after the ring restart", 1);
    finish_test();
  end
endmodule
