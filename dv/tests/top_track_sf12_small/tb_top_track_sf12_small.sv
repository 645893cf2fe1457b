// Top level, small build: tracking at SF 12 with carrier Doppler and Doppler rate
`timescale 1ns / 1ps
`define GB_WATCHDOG 8000000
module tb_top_track_sf12_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  localparam int SYMBOLS = 512;
  localparam int SYMBOL_SEED = 1201;
  localparam real DOPPLER_BOUND_HZ = 40.0;

  initial begin
    bit reached;
    logic [31:0] status;
    logic [31:0] irq_seen;
    real error_hz;
    real worst_hz;
    int probe;
    int first;

    source[0] = make_track_source(121, 0.0, 4000.0, 300.0, 321.37, 12, 5, SYMBOLS, SYMBOL_SEED);
    source_on[0] = 1'b1;
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = source[0];

    hard_reset();
    apb.write(REG_IRQ_ENABLE, 32'(irq_bit(0, IRQ_TRACK) | irq_bit(0, IRQ_LOCK_LOSS)));
    track_config(0, 12);
    channel_start(0);

    // acquisition and pull-in
    wait_state(0, ST_TRACK, 5000000, reached);
    if (!reached) begin
      fail("channel 0 did not reach TRACK within 5,000,000 cycles");
      check_probes();
      finish_test();
    end
    read_irq(irq_seen);
    if (!irq_seen[IRQ_TRACK]) fail("TRACK interrupt not raised on entry to TRACK");
    if (irq !== 1'b1) fail("irq pin low with the TRACK interrupt enabled and pending");
    read_status(0, status);
    if (!status[CH_STATUS_CODE_LOCK] || !status[CH_STATUS_CARR_LOCK])
      fail($sformatf("TRACK without code and carrier lock, status 0x%04h", status[13:0]));

    // three carrier-loop time constants at the reset gains, then hold code
    // and carrier against the stimulus
    repeat (170000) @(posedge clk);
    probe = code_probe_of(REG_CH_CODE_INIT_RST & 32'h3FF);
    if (probe < 0) fail("no code probe on channel 0");
    worst_hz = 0.0;
    truth_on = 1'b1;
    first = sym_soft_log[0].size();
    for (int step = 0; step < 30; step++) begin
      repeat (20000) @(posedge clk);
      check_doppler(0, source[0], DOPPLER_BOUND_HZ, error_hz);
      if (error_hz > worst_hz) worst_hz = error_hz;
      if (-error_hz > worst_hz) worst_hz = -error_hz;
      read_status(0, status);
      if (int'(status[2:0]) != ST_TRACK || !status[CH_STATUS_CODE_LOCK] || !status[CH_STATUS_CARR_LOCK])
        fail($sformatf("cycle %0d: channel 0 left TRACK or lost lock, status 0x%04h", cycle, status[13:0]));
      if (step % 10 == 0) log_code_phase(0);
    end
    truth_on = 1'b0;
    $display("largest Doppler error %0.1f Hz over the run", worst_hz);
    if (probe >= 0) check_truth(probe, 500000);

    // soft symbols: the model's, and the sent ones at high SNR
    read_status(0, status);
    if (!status[CH_STATUS_SYM_LOCK]) fail("no symbol lock after the tracking run");
    if (sym_probes != 1) fail($sformatf("%0d symbol probes in the small build", sym_probes));
    else if (sym_soft_log[0].size() - first < 400)
      fail($sformatf("only %0d soft symbols during the tracking run", sym_soft_log[0].size() - first));
    else check_decisions(0, sym_soft_log[0].size() - 400, 400, SYMBOL_SEED, SYMBOLS, 1, 0);

    read_irq(irq_seen);
    if (irq_seen[IRQ_LOCK_LOSS]) fail("lock-loss interrupt raised during the tracking run");
    check_probes();
    finish_test();
  end
endmodule
