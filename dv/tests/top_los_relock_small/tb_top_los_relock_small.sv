// Top level, small build: loss of signal in TRACK, automatic return to acquisition and relock
`timescale 1ns / 1ps
`define GB_WATCHDOG 15000000
module tb_top_los_relock_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  localparam int SYMBOLS = 512;
  localparam int SYMBOL_SEED = 1301;

  // eight failing loop intervals of eight SF 12 dumps drop lock, about 21,000 cycles
  localparam longint LOSS_CYCLES = 200000;

  longint unsigned irq_rise[$];
  logic irq_before = 1'b0;
  always @(posedge clk) begin
    if (irq === 1'b1 && irq_before !== 1'b1) irq_rise.push_back(cycle);
    irq_before <= irq;
  end

  initial begin
    chandle signal;
    chandle noise;
    bit reached;
    logic [31:0] status;
    logic [31:0] irq_seen;
    longint unsigned lost_at;
    real error_hz;

    signal = make_track_source(131, 0.0, 1500.0, 0.0, 612.4, 12, 7, SYMBOLS, SYMBOL_SEED);
    noise = make_noise_source(132);
    source[0] = signal;
    source_on[0] = 1'b1;
    truth_stim[REG_CH_CODE_INIT_RST & 32'h3FF] = signal;

    hard_reset();
    apb.write(REG_IRQ_ENABLE, 32'(irq_bit(0, IRQ_LOCK_LOSS)));
    track_config(0, 12);
    channel_start(0);

    wait_state(0, ST_TRACK, 5000000, reached);
    if (!reached) begin
      fail("channel 0 did not reach TRACK within 5,000,000 cycles");
      finish_test();
    end
    repeat (30000) @(posedge clk);
    read_irq(irq_seen);
    if (!irq_seen[IRQ_TRACK]) fail("no TRACK interrupt at the first lock");
    if (irq_seen[IRQ_LOCK_LOSS]) fail("lock lost before the signal went");
    apb.write(REG_IRQ_STATUS, 32'(irq_bit(0, IRQ_TRACK) | irq_bit(0, IRQ_LOCK_LOSS)));

    // the signal goes; from here on software only reads
    irq_rise.delete();
    source[0] = noise;
    lost_at = cycle;
    while (irq_rise.size() == 0 && cycle - lost_at < LOSS_CYCLES) repeat (100) @(posedge clk);
    if (irq_rise.size() == 0) begin
      fail($sformatf("no lock-loss interrupt within %0d cycles of losing the signal", LOSS_CYCLES));
    end else begin
      $display("lock-loss interrupt %0d cycles after the signal went", irq_rise[0] - lost_at);
      read_status(0, status);
      if (int'(status[2:0]) != ST_FREQ_ACQ)
        fail($sformatf("state %0d after lock loss, FREQ_ACQ expected after an N-segment acquisition", status[2:0]));
    end
    repeat (300000) @(posedge clk);
    read_status(0, status);
    if (int'(status[2:0]) == ST_TRACK || int'(status[2:0]) == ST_IDLE)
      fail($sformatf("state %0d on noise, acquisition expected", status[2:0]));

    // the signal comes back and the channel relocks by itself
    source[0] = signal;
    wait_state(0, ST_TRACK, 6000000, reached);
    if (!reached) begin
      fail("channel 0 did not relock within 6,000,000 cycles of the signal's return");
    end else begin
      read_irq(irq_seen);
      if (!irq_seen[IRQ_TRACK]) fail("no TRACK interrupt at the relock");
      repeat (30000) @(posedge clk);
      truth_on = 1'b1;
      repeat (100000) @(posedge clk);
      truth_on = 1'b0;
      check_doppler(0, signal, 40.0, error_hz);
      check_truth(code_probe_of(REG_CH_CODE_INIT_RST & 32'h3FF), 100000);
      read_status(0, status);
      if (int'(status[2:0]) != ST_TRACK) fail($sformatf("relocked channel left TRACK, state %0d", status[2:0]));
    end
    check_probes();
    finish_test();
  end
endmodule
