// Code search smoke test: detection, handoff, failure, abort and arbitration
module tb_srch_smoke;
  localparam NCH = 2;
  localparam longint WATCHDOG = 2_500_000;

  import "DPI-C" function void srch_tb_init(input int seed);
  import "DPI-C" function int srch_tb_code_bit(input int k);
  import "DPI-C" function int srch_tb_chip(
    input int ch,
    input int g,
    input int idx,
    input int offset,
    input int amp,
    input int sigma16,
    input int sf
  );
  import "DPI-C" function void srch_tb_expect(
    input  int ch,
    input  int g_end,
    input  int nlog2,
    input  int start,
    input  int theta,
    output int rn,
    output int amag,
    output int hit
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6 clk = ~clk;

  logic [NCH*3-1:0] reg_srch_nlog2;
  logic [NCH*2-1:0] reg_srch_klog2;
  logic [NCH*4-1:0] reg_srch_dwells;
  logic [NCH*4-1:0] reg_srch_accept;
  logic [NCH*8-1:0] reg_srch_passes;
  logic [NCH*16-1:0] reg_srch_theta;
  logic [NCH*10-1:0] reg_srch_code_start;
  logic [NCH-1:0] seq_srch_req;
  logic [NCH-1:0] seq_abort;
  logic [NCH-1:0] trk_chip_valid;
  logic [NCH*4-1:0] trk_chip_i;
  logic [NCH*4-1:0] trk_chip_q;
  logic [NCH*10-1:0] trk_chip_index;
  logic [NCH-1:0] trk_code_valid;
  logic [NCH-1:0] trk_code_bit;
  wire [NCH-1:0] srch_grant;
  wire [NCH-1:0] srch_code_req;
  wire [9:0] srch_code_start;
  wire [NCH-1:0] srch_slew_valid;
  wire [7:0] srch_slew_frac;
  wire [NCH-1:0] srch_done;
  wire srch_found;
  wire [9:0] srch_target_chip;
  wire [7:0] srch_target_frac;
  wire [31:0] srch_peak_metric;
  wire srch_obs_valid;
  wire [9:0] srch_obs_index;
  wire [31:0] srch_obs_rn;
  wire [15:0] srch_obs_amag;
  wire srch_obs_hit;
  wire [NCH-1:0] srch_abort_ack;
  wire srch_illegal;
  wire [NCH-1:0] srch_fault;

  gb_code_search #(
      .NCH(NCH)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_srch_nlog2     (reg_srch_nlog2),
      .reg_srch_klog2     (reg_srch_klog2),
      .reg_srch_dwells    (reg_srch_dwells),
      .reg_srch_accept    (reg_srch_accept),
      .reg_srch_passes    (reg_srch_passes),
      .reg_srch_theta     (reg_srch_theta),
      .reg_srch_code_start(reg_srch_code_start),
      .seq_srch_req       (seq_srch_req),
      .seq_abort          (seq_abort),
      .trk_chip_valid     (trk_chip_valid),
      .trk_chip_i         (trk_chip_i),
      .trk_chip_q         (trk_chip_q),
      .trk_chip_index     (trk_chip_index),
      .trk_code_valid     (trk_code_valid),
      .trk_code_bit       (trk_code_bit),
      .srch_grant         (srch_grant),
      .srch_code_req      (srch_code_req),
      .srch_code_start    (srch_code_start),
      .srch_slew_valid    (srch_slew_valid),
      .srch_slew_frac     (srch_slew_frac),
      .srch_done          (srch_done),
      .srch_found         (srch_found),
      .srch_target_chip   (srch_target_chip),
      .srch_target_frac   (srch_target_frac),
      .srch_peak_metric   (srch_peak_metric),
      .srch_obs_valid     (srch_obs_valid),
      .srch_obs_index     (srch_obs_index),
      .srch_obs_rn        (srch_obs_rn),
      .srch_obs_amag      (srch_obs_amag),
      .srch_obs_hit       (srch_obs_hit),
      .srch_abort_ack     (srch_abort_ack),
      .srch_illegal       (srch_illegal),
      .srch_fault         (srch_fault)
  );

  // channel stimulus settings
  int amp[NCH];
  int sigma16[NCH];
  int sf[NCH];
  int offset[NCH];
  int start_code[NCH];
  int nlog2_cfg[NCH];
  int theta_cfg[NCH];

  // chip generators, 26 or 27 cycles apart, the chip in progress at a slew
  // shortened by the slew
  int chip_g[NCH];
  int chip_idx[NCH];
  int recent_g[NCH][4];
  int recent_idx[NCH][4];
  int slew_short[NCH];
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  for (genvar ch = 0; ch < NCH; ch++) begin : g_chip
    initial begin
      int wait_cycles;
      int packed_chip;
      trk_chip_valid[ch] = 1'b0;
      chip_g[ch] = 0;
      chip_idx[ch] = 100 + 400 * ch;
      slew_short[ch] = 0;
      @(posedge rst_n);
      forever begin
        wait_cycles = ((chip_g[ch] * 69) % 100 < 69) ? 27 : 26;
        wait_cycles = wait_cycles - slew_short[ch];
        slew_short[ch] = 0;
        repeat (wait_cycles - 1) @(posedge clk);
        packed_chip =
            srch_tb_chip(ch, chip_g[ch], chip_idx[ch], offset[ch], amp[ch], sigma16[ch], sf[ch]);
        trk_chip_i[ch*4+:4] <= packed_chip[7:4];
        trk_chip_q[ch*4+:4] <= packed_chip[3:0];
        trk_chip_index[ch*10+:10] <= chip_idx[ch][9:0];
        trk_chip_valid[ch] <= 1'b1;
        for (int r = 3; r > 0; r--) begin
          recent_g[ch][r]   = recent_g[ch][r-1];
          recent_idx[ch][r] = recent_idx[ch][r-1];
        end
        recent_g[ch][0]   = chip_g[ch];
        recent_idx[ch][0] = chip_idx[ch];
        // A slew pulsed with this chip lands in the chip in progress, which
        // is the next one to come out.
        @(negedge clk);
        if (srch_slew_valid[ch]) slew_short[ch] = (srch_slew_frac * 26) / 256;
        @(posedge clk);
        trk_chip_valid[ch] <= 1'b0;
        chip_g[ch]++;
        chip_idx[ch] = (chip_idx[ch] + 1) % 1023;
      end
    end

    // local code bits after a request
    initial begin
      trk_code_valid[ch] = 1'b0;
      trk_code_bit[ch]   = 1'b0;
      forever begin
        @(posedge clk);
        if (srch_code_req[ch]) begin
          int s;
          s = srch_code_start;
          repeat (2) @(posedge clk);
          for (int k = 0; k < 256; k++) begin
            trk_code_valid[ch] <= 1'b1;
            trk_code_bit[ch]   <= srch_tb_code_bit(s + k) [0];
            @(posedge clk);
          end
          trk_code_valid[ch] <= 1'b0;
        end
      end
    end
  end

  // observation check against the direct sum
  int obs_count;
  int obs_errors;
  int slew_count;
  int last_slew_frac;

  always @(posedge clk) begin
    if (rst_n && srch_obs_valid) begin
      int ch;
      int g;
      int rn;
      int amag;
      int hit;
      ch = srch_grant[1] ? 1 : 0;
      g  = -1;
      for (int r = 0; r < 4; r++)
      if (recent_idx[ch][r] == srch_obs_index && g < 0) g = recent_g[ch][r];
      if (g < 0) begin
        fail($sformatf("obs index %0d not among the recent chips of channel %0d", srch_obs_index, ch
             ));
        obs_errors++;
      end else begin
        srch_tb_expect(ch, g, nlog2_cfg[ch], start_code[ch], theta_cfg[ch], rn, amag, hit);
        if (rn != srch_obs_rn || amag != srch_obs_amag || hit != srch_obs_hit) begin
          if (obs_errors < 10)
            fail($sformatf(
                 "obs ch %0d chip %0d: rn %0d amag %0d hit %0d, expected %0d %0d %0d",
                 ch,
                 g,
                 srch_obs_rn,
                 srch_obs_amag,
                 srch_obs_hit,
                 rn,
                 amag,
                 hit
                 ));
          obs_errors++;
        end
      end
      obs_count++;
    end
    for (int ch = 0; ch < NCH; ch++)
    if (rst_n && srch_slew_valid[ch]) begin
      slew_count++;
      last_slew_frac = srch_slew_frac;
    end
  end

  task automatic set_channel(input int ch, input int nlog2, input int klog2, input int dwells,
                             input int accept, input int passes, input int theta, input int start);
    reg_srch_nlog2[ch*3+:3] <= nlog2[2:0];
    reg_srch_klog2[ch*2+:2] <= klog2[1:0];
    reg_srch_dwells[ch*4+:4] <= dwells[3:0];
    reg_srch_accept[ch*4+:4] <= accept[3:0];
    reg_srch_passes[ch*8+:8] <= passes[7:0];
    reg_srch_theta[ch*16+:16] <= theta[15:0];
    reg_srch_code_start[ch*10+:10] <= start[9:0];
    nlog2_cfg[ch]  = nlog2;
    theta_cfg[ch]  = theta;
    start_code[ch] = start;
  endtask

  // Upsets are written into the job state between two clock edges, so the
  // illegal value holds for one cycle. Outside those cycles the check must
  // stay quiet.
  bit upset_window = 0;
  int illegal_seen = 0;
  always @(posedge clk) begin
    if (rst_n && srch_illegal) begin
      illegal_seen++;
      if (!upset_window) fail("illegal state reported with no upset");
    end
  end

  // flip one bit of the state (kind 0) or of the busy flag (kind 1), with a
  // request of channel ch pending or not
  task automatic upset(input string name, input int kind, input int bit_index,
                       input logic [NCH-1:0] fault_expected);
    @(negedge clk);
    upset_window = 1;
    if (kind == 0) dut.srch_state[bit_index] = ~dut.srch_state[bit_index];
    else dut.srch_busy = ~dut.srch_busy;
    #1;
    if (srch_illegal !== 1'b1 || srch_fault !== fault_expected)
      fail($sformatf(
           "%s: illegal %b fault %b, expected 1 and %b",
           name,
           srch_illegal,
           srch_fault,
           fault_expected
           ));
    @(posedge clk);
    #1;
    if (srch_illegal !== 1'b0 || dut.srch_state !== 3'd0 || srch_grant !== '0)
      fail($sformatf("%s: unit not idle a cycle after the check", name));
    upset_window = 0;
  endtask

  // a job of channel ch stopped by an upset in a pass; the sequencer then
  // aborts and asks again, and the new job must find the code
  task automatic upset_in_pass(input int ch, input int kind, input int bit_index,
                               input string name);
    seq_srch_req[ch] <= 1'b1;
    do @(posedge clk); while (dut.srch_state != 3'd3);
    repeat ($urandom_range(3000, 40000)) @(posedge clk);
    if (dut.srch_state != 3'd3) fail($sformatf("%s: job no longer in a pass", name));
    upset(name, kind, bit_index, 2'b01 << ch);
    seq_abort[ch] <= 1'b1;
    seq_srch_req[ch] <= 1'b0;
    repeat (3) @(posedge clk);
    seq_abort[ch] <= 1'b0;
    repeat (3) @(posedge clk);
    run_job(ch, 1'b1, {name, ", next job"});
  endtask

  // one job from request to done, with the handoff checked against the planted offset
  task automatic run_job(input int ch, input bit expect_found, input string name);
    int expected;
    seq_srch_req[ch] <= 1'b1;
    obs_count  = 0;
    slew_count = 0;
    do @(posedge clk); while (!srch_done[ch]);
    seq_srch_req[ch] <= 1'b0;
    if (srch_found !== expect_found)
      fail($sformatf("%s: found %0b, expected %0b", name, srch_found, expect_found));
    if (expect_found) begin
      expected = (recent_idx[ch][0] + 1 + offset[ch]) % 1023;
      if (srch_target_chip != expected)
        fail($sformatf("%s: target chip %0d, expected %0d", name, srch_target_chip, expected));
      if (srch_target_frac != 0) fail($sformatf("%s: target fraction %0d", name, srch_target_frac));
    end
    $display("%s: found %0b target %0d peak %0d after %0d hypotheses and %0d slews", name,
             srch_found, srch_target_chip, srch_peak_metric, obs_count, slew_count);
    @(posedge clk);
    if (srch_grant[ch]) fail($sformatf("%s: grant still high after done", name));
  endtask

  initial begin
    srch_tb_init(1);
    seq_srch_req <= '0;
    seq_abort <= '0;
    obs_errors = 0;
    amp = '{8, 8};
    sigma16 = '{64, 64};
    sf = '{12, 12};
    offset = '{37, 611};
    set_channel(0, 5, 2, 3, 2, 8, 19661, 5);
    set_channel(1, 6, 2, 3, 2, 8, 39322, 900);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);

    // both channels ask at once, channel 0 goes first
    seq_srch_req <= 2'b11;
    @(posedge clk);
    @(posedge clk);
    if (srch_grant != 2'b01) fail($sformatf("first grant %b, expected channel 0", srch_grant));
    seq_srch_req <= 2'b00;
    fork
      run_job(0, 1'b1, "N=32 ch0");
      begin
        @(posedge clk);
        seq_srch_req[1] <= 1'b1;
      end
    join
    run_job(1, 1'b1, "N=64 ch1");

    // N = 1, 2 and 4 without transitions, which would cancel their long segments
    sf[0] = 0;
    set_channel(0, 0, 2, 3, 2, 8, 19661, 77);
    run_job(0, 1'b1, "N=1 ch0");
    set_channel(0, 1, 1, 2, 1, 8, 19661, 1000);
    run_job(0, 1'b1, "N=2 ch0");
    set_channel(0, 2, 3, 3, 2, 8, 19661, 300);
    run_job(0, 1'b1, "N=4 ch0");
    sf[0]  = 12;

    // noise only, two passes with one quarter-chip slew between them
    amp[0] = 0;
    set_channel(0, 3, 2, 3, 2, 2, 19661, 10);
    run_job(0, 1'b0, "N=8 noise ch0");
    if (obs_count != 2046) fail($sformatf("noise job: %0d hypotheses, expected 2046", obs_count));
    if (slew_count != 1 || last_slew_frac != 64)
      fail($sformatf("noise job: %0d slews of %0d, expected one of 64", slew_count, last_slew_frac
           ));

    // abort in the middle of a pass
    set_channel(1, 4, 2, 3, 2, 8, 19661, 44);
    seq_srch_req[1] <= 1'b1;
    repeat (20000) @(posedge clk);
    if (srch_grant != 2'b10) fail($sformatf("abort test: channel 1 not granted"));
    seq_abort[1] <= 1'b1;
    seq_srch_req[1] <= 1'b0;
    @(posedge clk);
    #1;
    if (srch_grant != 2'b00) fail($sformatf("abort test: grant %b after abort", srch_grant));
    repeat (2) @(posedge clk);
    if (!srch_abort_ack[1]) fail($sformatf("abort test: no acknowledge"));
    repeat (100) @(posedge clk);
    if (!srch_abort_ack[1]) fail($sformatf("abort test: acknowledge dropped while abort high"));
    seq_abort[1] <= 1'b0;
    repeat (2) @(posedge clk);
    if (srch_abort_ack[1]) fail($sformatf("abort test: acknowledge still high"));

    // channel 1 searches again after the abort, N = 16
    run_job(1, 1'b1, "N=16 ch1");

    // upsets of the state and busy flag in a pass, and of the state of an
    // idle unit, which loses no job and faults no channel
    void'($urandom(5));
    amp[0] = 8;
    set_channel(0, 4, 2, 3, 2, 8, 19661, 300);
    upset_in_pass(0, 0, 2, "state upset ch0");
    set_channel(1, 5, 2, 3, 2, 8, 19661, 700);
    upset_in_pass(1, 1, 0, "busy upset ch1");
    repeat (50) @(posedge clk);
    upset("idle state upset", 0, 0, 2'b00);
    if (illegal_seen != 3) fail($sformatf("%0d illegal states for 3 upsets", illegal_seen));

    if (obs_errors != 0) fail($sformatf("%0d observation mismatches", obs_errors));
    $display("cycles %0d", cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // no done while aborting, no done from an idle unit
  always @(posedge clk) begin
    if (rst_n && (srch_done & seq_abort) != 0) fail($sformatf("done during abort"));
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end
endmodule
