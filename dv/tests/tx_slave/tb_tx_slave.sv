// Return-link code NCO against a synthetic receive code phase
`timescale 1ns / 1ps
`define GB_TX_WATCHDOG 1600000
module tb_tx_slave;
  `include "gb_tx_unit_env.svh"

  // receive code NCO at a code Doppler of +360 ppm, the extreme of
  // +-800 kHz on a 2.2 GHz carrier
  localparam longint TWO32 = 64'd4294967296;
  localparam longint SPAN = 64'd1023 * TWO32;
  longint rx_phase = 64'd700 * TWO32;
  longint rx_rate = longint'(NOMINAL_FCW) + longint'(NOMINAL_FCW) * 360 / 1000000;
  longint rx_slew = 0;
  longint rx_history[4];
  longint unsigned slaved_checks = 0;
  longint unsigned delay_errors = 0;
  longint unsigned slaved_cycles = 0;

  always @(posedge clk) begin
    rx_phase = (rx_phase + rx_rate + rx_slew) % SPAN;
    if (rx_phase < 0) rx_phase += SPAN;
    rx_slew = 0;
    trk_code_chip <= 10'(rx_phase / TWO32);
    trk_code_frac <= 32'(rx_phase % TWO32);
  end

  // With tx_slaved high in cycle s, the transmit phase of cycle s - 1 is the
  // receive phase of cycle s - 3, which leaves the DAC 3 samples after the ADC.
  longint tx_prev = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (tx_slaved === 1'b1) begin
        slaved_cycles++;
        slaved_checks++;
        if (tx_prev != rx_history[2]) begin
          delay_errors++;
          if (delay_errors <= 5)
            $error("slaved at cycle %0d: transmit phase 0x%0h one cycle before, receive phase 0x%0h three before",
                   cycle, tx_prev, rx_history[2]);
        end
      end
      tx_prev = longint'(tx_code_chip) * TWO32 + longint'(tx_code_frac);
      rx_history[3] = rx_history[2];
      rx_history[2] = rx_history[1];
      rx_history[1] = rx_history[0];
      rx_history[0] = longint'(trk_code_chip) * TWO32 + longint'(trk_code_frac);
    end
  end

  function automatic longint tx_phase();
    return longint'(tx_code_chip) * TWO32 + longint'(tx_code_frac);
  endfunction

  // receive phase of two cycles before minus the transmit phase, the
  // shorter way round
  function automatic real distance_chips();
    longint distance;
    distance = (rx_history[1] - tx_phase()) % SPAN;
    if (distance < 0) distance += SPAN;
    if (distance >= SPAN / 2) distance -= SPAN;
    return real'(distance) / real'(TWO32);
  endfunction

  // move the receive phase to the transmit phase plus an offset in 1/256 chip
  task automatic place_receive(longint offset_256);
    @(negedge clk);
    rx_slew = (tx_phase() + offset_256 * (TWO32 / 256) - rx_phase) % SPAN;
  endtask

  task automatic track(bit on);
    @(posedge clk);
    seq_track <= on;
    loop_code_lock <= on;
  endtask

  task automatic wait_slaved(longint unsigned limit, string what);
    longint unsigned start = cycle;
    while (tx_slaved !== 1'b1 && cycle - start < limit) @(posedge clk);
    if (tx_slaved !== 1'b1) fail($sformatf("%s: not slaved within %0d cycles", what, limit));
    else $display("%s: slaved after %0d cycles", what, cycle - start);
  endtask

  initial begin
    longint unsigned steer_start;
    int number;

    hard_reset();
    gb_tx_rx_idle_len(probe.rx, 8);
    reg_tx_ctrl[CTRL_ENABLE] <= 1'b1;
    reg_tx_ctrl[CTRL_SLAVE_EN] <= 1'b1;

    // freewheel at the nominal rate while the channel is not tracking
    repeat (20000) @(posedge clk);
    if (tx_slaved !== 1'b0 || tx_status[1] !== 1'b0) fail("slaved or steering before the channel tracks");

    // handoff 1.5 chips ahead of the transmit phase, then TRACK with code
    // lock. The target is the receive phase of two cycles before, so the
    // error is 1.5 chips less two steps, and it closes at 2^-16 chip a cycle.
    place_receive(384);
    track(1'b1);
    repeat (10) @(posedge clk);
    if (tx_status[1] !== 1'b1) fail("STEERING not set while closing a 1.5-chip error");
    steer_start = cycle;
    wait_slaved(140000, "first lock");
    if (cycle - steer_start < 93000) fail($sformatf("1.43 chips closed in %0d cycles, faster than the bound allows",
                                                    cycle - steer_start));

    // a receive rate that drifts while slaved
    for (int i = 0; i < 40; i++) begin
      repeat (1000) @(posedge clk);
      rx_rate += (i < 20) ? 37 : -53;
      if (tx_slaved !== 1'b1) fail($sformatf("slave flag dropped while the receive rate drifts (step %0d)", i));
    end

    // loss of code lock: freewheel at the held rate while the search slews
    // the receive phase in quarter chips and hands off 0.8 chip behind
    track(1'b0);
    repeat (3) @(posedge clk);
    if (tx_slaved !== 1'b0) fail("slave flag still set three cycles after code lock fell");
    for (int i = 0; i < 6; i++) begin
      repeat (3000) @(posedge clk);
      @(negedge clk);
      rx_slew = 64;
    end
    repeat (5000) @(posedge clk);
    place_receive(-205);
    repeat (1000) @(posedge clk);
    track(1'b1);
    wait_slaved(80000, "relock");

    // a change of slave channel drops slaved mode for two cycles only
    repeat (2000) @(posedge clk);
    @(posedge clk);
    reg_tx_ctrl[CTRL_SLAVE_CH] <= 1'b1;
    begin
      int low;
      low = 0;
      repeat (6) begin
        @(posedge clk);
        if (tx_slaved === 1'b0) low++;
      end
      if (low != 2) fail($sformatf("slave flag low for %0d cycles after the slave channel change, 2 expected", low));
    end
    wait_slaved(1000, "after the slave channel change");

    // slaving off: freewheel again
    repeat (2000) @(posedge clk);
    set_ctrl(CTRL_SLAVE_EN, 1'b0);
    repeat (5) @(posedge clk);
    if (tx_slaved !== 1'b0) fail("slave flag set with SLAVE_EN cleared");
    repeat (5000) @(posedge clk);

    // the longest way round: the receive phase 511.5 chips behind. The
    // distance must shrink at 2^-16 chip a cycle from the start, and with
    // +long the steer runs to the end, 2^25 cycles.
    set_ctrl(CTRL_SLAVE_EN, 1'b1);
    track(1'b0);
    repeat (10) @(posedge clk);
    place_receive(-511 * 256 - 128);
    track(1'b1);
    repeat (20) @(posedge clk);
    begin
      real first;
      real last;
      first = distance_chips();
      repeat (300000) @(posedge clk);
      last = distance_chips();
      $display("steer from 511.5 chips: distance %0.4f chips, after 300,000 cycles %0.4f chips", first, last);
      if ((first < 0 ? -first : first) - (last < 0 ? -last : last) < 4.0)
        fail($sformatf("distance %0.4f chips after 300,000 cycles of steering from %0.4f chips", last, first));
    end

    // +long also steers back from the longest way round, 511.5 chips.
    if ($test$plusargs("long")) begin
      fork
        wait_slaved(34000000, "after 511.5 chips");
        repeat (17) begin
          repeat (2000000) @(posedge clk);
          $display("cycle %0d: distance %0.4f chips, STEERING %b", cycle, distance_chips(), tx_status[1]);
        end
      join_any
      disable fork;
    end

    $display("delay check: %0d slaved cycles, %0d with the transmit phase off the receive phase of 2 cycles before",
             slaved_checks, delay_errors);
    if (delay_errors != 0) fail("transmit phase off the delayed receive phase while slaved");
    if (slaved_checks < 40000) fail($sformatf("only %0d slaved cycles checked", slaved_checks));
    if (tx_steering_cycles[0] < 140000) fail($sformatf("only %0d steering cycles", tx_steering_cycles[0]));
    finish_test(0, 3);
  end
endmodule
