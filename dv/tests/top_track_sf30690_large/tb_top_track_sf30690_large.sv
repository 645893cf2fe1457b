// Top level, large build: tracking at SF 30,690 on channel 0 with Doppler and Doppler rate
`timescale 1ns / 1ps
`define GB_WATCHDOG 11000000
module tb_top_track_sf30690_large;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  // A symbol is 819,200 cycles, so the run holds about three symbols after
  // TRACK. Symbol sync needs hundreds of symbols to lock at this rate, so the
  // soft symbols are checked against the model only for boundaries here, and
  // the code and carrier are held against the stimulus instead.
  localparam int SF = 30690;
  localparam int DUMP_LEN = 15;
  localparam int SYMBOLS = 64;
  localparam int SYMBOL_SEED = 3069;
  localparam real DOPPLER_BOUND_HZ = 40.0;
  localparam logic [31:0] CH1_INIT = 32'h03FF_0155;

  initial begin
    bit reached;
    logic [31:0] status;
    logic [31:0] irq_seen;
    real error_hz;
    real worst_hz;
    int probe;

    source[0] = make_track_source(3069, 0.0, -2500.0, -400.0, 77.6, SF, 12345, SYMBOLS, SYMBOL_SEED);
    source_on[0] = 1'b1;
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = source[0];

    hard_reset();
    apb.write(ch_reg(1, REG_CH_CTRL), 32'h1 << CH_CTRL_SRST);
    apb.write(ch_reg(1, REG_CH_CODE_INIT), CH1_INIT);
    apb.write(ch_reg(1, REG_CH_CTRL), 32'h0);
    apb.write(REG_IRQ_ENABLE, 32'(irq_bit(0, IRQ_TRACK) | irq_bit(0, IRQ_LOCK_LOSS)));
    // SYM_PASSES 0, because 64 more passes of the final level would add 52 million cycles
    track_config(0, SF, DUMP_LEN, 40, 1, REG_CH_LIMITS_RST, 0);
    channel_start(0);

    wait_state(0, ST_TRACK, 6000000, reached);
    if (!reached) begin
      fail("channel 0 did not reach TRACK within 6,000,000 cycles");
      check_probes();
      finish_test();
    end
    read_irq(irq_seen);
    if (!irq_seen[IRQ_TRACK]) fail("TRACK interrupt not raised on entry to TRACK");
    read_status(0, status);
    if (!status[CH_STATUS_CODE_LOCK] || !status[CH_STATUS_CARR_LOCK])
      fail($sformatf("TRACK without code and carrier lock, status 0x%04h", status[13:0]));

    repeat (30000) @(posedge clk);
    probe = code_probe_of(REG_CH_CODE_INIT_RST & 32'h3FF);
    if (probe < 0 || code_probe_of(CH1_INIT & 32'h3FF) < 0) fail("code probes do not match the two channels");
    worst_hz = 0.0;
    truth_on = 1'b1;
    for (int step = 0; step < 25; step++) begin
      repeat (100000) @(posedge clk);
      check_doppler(0, source[0], DOPPLER_BOUND_HZ, error_hz);
      if (error_hz > worst_hz) worst_hz = error_hz;
      if (-error_hz > worst_hz) worst_hz = -error_hz;
      read_status(0, status);
      if (int'(status[2:0]) != ST_TRACK || !status[CH_STATUS_CODE_LOCK] || !status[CH_STATUS_CARR_LOCK])
        fail($sformatf("cycle %0d: channel 0 left TRACK or lost lock, status 0x%04h", cycle, status[13:0]));
      if (step % 8 == 0) log_code_phase(0);
    end
    truth_on = 1'b0;
    $display("largest Doppler error %0.1f Hz over the run", worst_hz);
    if (probe >= 0) check_truth(probe, 2000000);

    // channel 1 stayed idle, and its probes saw no symbol
    read_status(1, status);
    if (int'(status[2:0]) != ST_IDLE) fail($sformatf("channel 1 left IDLE, status 0x%04h", status[13:0]));
    foreach (sym_checked[i]) if (i < sym_probes && sym_checked[i] != 0)
      fail($sformatf("symbol probe %0d sent %0d symbols, none expected before symbol lock", i, sym_checked[i]));

    read_irq(irq_seen);
    if (irq_seen[IRQ_LOCK_LOSS]) fail("lock-loss interrupt raised during the tracking run");
    check_probes();
    finish_test();
  end
endmodule
