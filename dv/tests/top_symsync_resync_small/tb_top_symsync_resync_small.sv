// Top level, small build: symbol-sync recovery without frame lock
`timescale 1ns / 1ps
`define GB_WATCHDOG 12000000
`define GB_MEM_SEED 4
module tb_top_symsync_resync_small;
  `include "gb_top_env.svh"

  // The link sends 16-byte frames, and the channel is first set to 64 bytes
  // with RESYNC 1, so every pulse comes 16 * 64 + 64 = 1,088 counted symbols
  // after a symbol lock in TRACK.
  localparam int FRAME_LEN = 16;
  localparam int WRONG_LEN = 64;
  localparam int PERIOD = 16 * WRONG_LEN + 64;
  localparam int PULSES = 3;
  localparam int FRAMES = 6;
  localparam logic [31:0] RESYNC_MASK = 32'hF << FRAME_RESYNC_LSB;
  localparam logic [31:0] CTRL_ENABLE = 32'h1 << CH_CTRL_ENABLE;
  localparam logic [2:0] ST_TRACK = 3'd5;

  // Probes on the channel: the pulse, the restarts it must cause in the
  // decoder and frame sync, node lock around it and the counted symbols.
  int pulses = 0;
  int node_locked_at_pulse = 0;
  int counted = 0;
  bit check_pulse_gap = 1'b1;
  bit frame_lock_allowed = 1'b0;
  logic pulse_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      pulse_q <= dut.u_core.sym_resync[0];
      if (pulse_q && dut.u_core.vit_node_lock[0]) fail("node lock kept after the recovery pulse");
      if (dut.u_core.fsy_lock[0] && !frame_lock_allowed) fail("frame lock with the wrong frame length");
      if (dut.u_core.sym_resync[0]) begin
        pulses++;
        if (!dut.u_core.u_viterbi.vit_restart[0]) fail("decoder not restarted by the recovery pulse");
        if (!dut.u_core.u_frame_sync.fsy_restart[0]) fail("frame sync not restarted by the recovery pulse");
        if (dut.u_core.vit_node_lock[0]) node_locked_at_pulse++;
        if (check_pulse_gap && counted != PERIOD)
          fail($sformatf("recovery pulse after %0d counted symbols, expected %0d", counted, PERIOD));
        $display("cycle %0d: recovery pulse %0d after %0d counted symbols, node lock %0d", cycle, pulses, counted,
                 dut.u_core.vit_node_lock[0]);
      end
      // symbols sent in TRACK while symbol sync is locked and frame sync not
      if (dut.u_core.seq_state[2:0] != ST_TRACK || !dut.u_core.g_ch[0].u_rx.sym_lock || dut.u_core.fsy_lock[0]
          || dut.u_core.sym_resync[0])
        counted <= 0;
      else if (dut.u_core.sym_valid[0]) counted <= counted + 1;
    end
  end

  task automatic read_reg(logic [7:0] offset, output logic [31:0] data);
    apb.read(ch_reg(0, offset), data);
  endtask

  initial begin
    int link;
    int state;
    int seen;
    logic [31:0] data;
    longint unsigned start;

    if (gbm_selftest() != 0) fail("model self-test failed");
    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 5, 17, 300);
    gbm_link_frames(link, 400);
    source[0] = make_source(link, 23, 3.0, 1800.0, 611.5, 12, 3);
    source_on[0] = 1'b1;

    hard_reset();
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0800, link);
    channel_config(0, 12, WRONG_LEN, 5);
    apb.write(ch_reg(0, REG_CH_FRAME), ((REG_CH_FRAME_RST & ~RESYNC_MASK & ~32'h7FF) | (32'h1 << FRAME_RESYNC_LSB)) |
              32'(WRONG_LEN));
    dma_start();
    channel_start(0);

    // pulses while frame sync cannot lock
    start = cycle;
    while (pulses < PULSES && cycle - start < 7000000) repeat (1000) @(posedge clk);
    if (pulses < PULSES) fail($sformatf("%0d recovery pulses within 7,000,000 cycles", pulses));
    if (node_locked_at_pulse == 0) fail("node sync never locked before a pulse, so its restart was not seen");
    read_reg(REG_CH_CNT_RESYNC, data);
    if (data != 32'(pulses)) fail($sformatf("CNT_RESYNC %0d after %0d pulses", data, pulses));

    // the right length, with the reset RESYNC, restarts the chain by commit
    @(negedge clk);
    check_pulse_gap = 1'b0;
    frame_lock_allowed = 1'b1;
    seen = pulses;
    apb.write(ch_reg(0, REG_CH_FRAME), (REG_CH_FRAME_RST & ~32'h7FF) | 32'(FRAME_LEN));
    apb.write(ch_reg(0, REG_CH_CTRL), CTRL_ENABLE | (32'h1 << CH_CTRL_COMMIT));
    collect(1, FRAMES, 4000000);
    check_gaps(0);
    if (pulses != seen) fail($sformatf("%0d recovery pulses after the length was set right", pulses - seen));
    read_reg(REG_CH_CNT_RESYNC, data);
    if (data != 32'(pulses)) fail($sformatf("CNT_RESYNC %0d after %0d pulses", data, pulses));

    // the count survives a soft reset of the channel
    apb.write(ch_reg(0, REG_CH_CTRL), CTRL_ENABLE | (32'h1 << CH_CTRL_SRST));
    start = cycle;
    do read_reg(REG_CH_STATUS, data); while (!data[CH_STATUS_SRST_ACK] && cycle - start < 100000);
    if (!data[CH_STATUS_SRST_ACK]) fail("no soft reset acknowledge");
    read_reg(REG_CH_CNT_RESYNC, data);
    if (data != 32'(pulses)) fail($sformatf("CNT_RESYNC %0d in soft reset, %0d pulses", data, pulses));
    $display("%0d recovery pulses, CNT_RESYNC %0d, %0d frames after the length was set right", pulses, data,
             gbm_sb_matched(link));
    finish_test();
  end
endmodule
