// Top level, small build: code search at N = 64 with the noise-floor threshold, handoff against the stimulus
`timescale 1ns / 1ps
`define GB_WATCHDOG 20000000
module tb_top_srch_n64_small;
  `include "gb_top_env.svh"
  `include "gb_trk_common.svh"

  localparam int SYMBOLS = 512;
  localparam int SRCH_NLOG2 = 6;
  localparam int THETA_N64 = 32113;
  localparam int CODE_KEY = REG_CH_CODE_INIT_RST & 32'h3FF;
  localparam real HANDOFF_BOUND = 0.5;
  localparam logic [31:0] CTRL_RUN = 32'h1 << CH_CTRL_ENABLE;
  localparam logic [31:0] CTRL_SRST = (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_SRST);

  // One acquisition from FREQ_ACQ. The code NCO is compared with the
  // stimulus from 1,000 to 3,000 cycles after PULL_IN is seen, past the
  // handoff slew and before the code loop has moved it by more than a few
  // hundredths of a chip.
  task automatic acquire(string name, longint unsigned limit);
    bit reached;
    longint unsigned start = cycle;
    int probe = code_probe_of(CODE_KEY);
    logic [31:0] result;

    wait_state(0, ST_PULL_IN, limit, reached, 100);
    if (!reached) begin
      fail($sformatf("%s: no PULL_IN within %0d cycles", name, limit));
      return;
    end
    apb.read(ch_reg(0, REG_CH_SRCH_RESULT), result);
    truth_max[probe] = 0.0;
    truth_samples[probe] = 0;
    truth_misses[probe] = 0;
    truth_bound = HANDOFF_BOUND;
    repeat (1000) @(posedge clk);
    truth_on = 1'b1;
    repeat (2000) @(posedge clk);
    truth_on = 1'b0;
    $display("%s: PULL_IN after %0d cycles, search result 0x%08h, code phase within %0.4f chip of the stimulus", name,
             cycle - start, result, truth_max[probe]);
    if (!result[31]) fail($sformatf("%s: CH_SRCH_RESULT 0x%08h without the found bit", name, result));
    check_truth(probe, 1000);

    wait_state(0, ST_TRACK, 1000000, reached, 2000);
    if (!reached) fail($sformatf("%s: no TRACK within 1,000,000 cycles of PULL_IN", name));
  endtask

  initial begin
    logic [31:0] status;
    int theta = THETA_N64;

    void'($value$plusargs("theta=%d", theta));

    source[0] = make_track_source(641, -18.0, 1700.0, 0.0, 733.61, 12, 4, SYMBOLS, 6401);
    source_on[0] = 1'b1;
    truth_stim[CODE_KEY] = source[0];

    hard_reset();
    track_config(0, 12);
    apb.write(ch_reg(0, REG_CH_SRCH), (REG_CH_SRCH_RST & ~32'h7) | 32'(SRCH_NLOG2));
    apb.write(ch_reg(0, REG_CH_THETA), 32'(theta));
    channel_start(0);
    acquire("-18 dB", 6000000);

    // a strong signal, whose code sidelobes rise above the noise floor
    apb.write(ch_reg(0, REG_CH_CTRL), CTRL_SRST);
    do read_status(0, status); while (!status[CH_STATUS_SRST_ACK]);
    source[0] = make_track_source(643, 3.0, -2600.0, 0.0, 81.27, 12, 7, SYMBOLS, 6403);
    truth_stim[CODE_KEY] = source[0];
    apb.write(ch_reg(0, REG_CH_CTRL), CTRL_RUN);
    acquire("+3 dB", 6000000);

    check_probes();
    finish_test();
  end
endmodule
