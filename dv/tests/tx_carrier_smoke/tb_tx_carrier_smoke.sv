// Return-link carrier smoke test: phase 0, a constant word, coherent words
module tb_tx_carrier_smoke;

  localparam int NCH = 2;
  localparam int WATCHDOG = 200000;
  localparam int APPLY_MAX = 108;
  localparam int SETTLE = 200;
  localparam longint TWO32 = 64'h1_0000_0000;
  localparam bit [31:0] QUARTER_64 = 32'h0400_0000;
  localparam int AMP = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT inputs
  logic reg_tx_srst = 1'b0;
  logic [10:0] reg_tx_amp = 11'(AMP);
  logic tx_chip_on = 1'b0;
  logic tx_chip_neg = 1'b0;
  logic reg_coh_en;
  logic reg_coh_sign;
  logic reg_coh_ch;
  logic [11:0] reg_coh_m;
  logic [11:0] reg_coh_n;
  logic [11:0] reg_coh_cnum;
  logic [31:0] reg_coh_cword;
  logic reg_coh_en_shadow = 1'b0;
  logic reg_coh_sign_shadow = 1'b0;
  logic reg_coh_ch_shadow = 1'b0;
  logic [11:0] reg_coh_m_shadow = 12'd240;
  logic [11:0] reg_coh_n_shadow = 12'd221;
  logic [11:0] reg_coh_cnum_shadow = 12'd0;
  logic [31:0] reg_coh_cword_shadow = 32'd0;
  logic reg_coh_pending;
  logic [NCH*32-1:0] ch_doppler_fcw = '0;
  logic [NCH-1:0] ch_track = '0;
  logic [NCH-1:0] ch_carr_lock = '0;

  // DUT outputs
  wire car_apply;
  wire [11:0] dac_i;
  wire [11:0] dac_q;
  wire [31:0] car_phase;
  wire [11:0] car_residue;
  wire [31:0] car_src_word;
  wire car_follow;
  wire car_hold;
  wire car_pending;
  wire car_n_zero;
  wire car_illegal;

  gb_tx_carrier #(
      .NCH(NCH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_tx_srst(reg_tx_srst),
      .reg_tx_amp(reg_tx_amp),
      .tx_chip_on(tx_chip_on),
      .tx_chip_neg(tx_chip_neg),
      .reg_coh_en(reg_coh_en),
      .reg_coh_sign(reg_coh_sign),
      .reg_coh_ch(reg_coh_ch),
      .reg_coh_m(reg_coh_m),
      .reg_coh_n(reg_coh_n),
      .reg_coh_cnum(reg_coh_cnum),
      .reg_coh_cword(reg_coh_cword),
      .reg_coh_en_shadow(reg_coh_en_shadow),
      .reg_coh_sign_shadow(reg_coh_sign_shadow),
      .reg_coh_ch_shadow(reg_coh_ch_shadow),
      .reg_coh_m_shadow(reg_coh_m_shadow),
      .reg_coh_n_shadow(reg_coh_n_shadow),
      .reg_coh_cnum_shadow(reg_coh_cnum_shadow),
      .reg_coh_pending(reg_coh_pending),
      .ch_doppler_fcw(ch_doppler_fcw),
      .ch_track(ch_track),
      .ch_carr_lock(ch_carr_lock),
      .car_apply(car_apply),
      .dac_i(dac_i),
      .dac_q(dac_q),
      .car_phase(car_phase),
      .car_residue(car_residue),
      .car_src_word(car_src_word),
      .car_follow(car_follow),
      .car_hold(car_hold),
      .car_pending(car_pending),
      .car_n_zero(car_n_zero),
      .car_illegal(car_illegal)
  );

  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Register block stand-in: a commit write sets the pending flag, and the
  // shadow words move to the active ones at the end of the apply cycle.
  logic commit_write = 1'b0;
  int   apply_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_coh_pending <= 1'b0;
      reg_coh_en <= 1'b0;
      reg_coh_sign <= 1'b0;
      reg_coh_ch <= 1'b0;
      reg_coh_m <= 12'd240;
      reg_coh_n <= 12'd221;
      reg_coh_cnum <= 12'd0;
      reg_coh_cword <= 32'd0;
    end else if (car_apply) begin
      reg_coh_pending <= 1'b0;
      reg_coh_en <= reg_coh_en_shadow;
      reg_coh_sign <= reg_coh_sign_shadow;
      reg_coh_ch <= reg_coh_ch_shadow;
      reg_coh_m <= reg_coh_m_shadow;
      reg_coh_n <= reg_coh_n_shadow;
      reg_coh_cnum <= reg_coh_cnum_shadow;
      reg_coh_cword <= reg_coh_cword_shadow;
    end else if (commit_write) begin
      reg_coh_pending <= 1'b1;
    end
  end

  // DAC reference: the sample of cycle t comes from the chip of cycle t-1
  // and the phase of cycle t-2.
  int sine_table[256];
  logic [31:0] phase_hist[2];
  logic chip_on_last;
  logic chip_neg_last;
  logic [10:0] amp_last;

  function automatic void build_table();
    for (int k = 0; k < 256; k++) begin
      int entry = int'($floor(512.0 * $sin(2.0 * 3.14159265358979323846 * k / 1024.0) + 0.5));
      sine_table[k] = (entry > 511) ? 511 : entry;
    end
  endfunction

  function automatic int magnitude(input int k, input int amp);
    if (k == 0) return 0;
    if (k == 256) return amp;
    return (amp * sine_table[k] + 256) >>> 9;
  endfunction

  function automatic void expected_pair(input logic [31:0] phase, input logic on, input logic neg,
                                        input int amp, output int dac_cos, output int dac_sin);
    int quadrant = phase[31:30];
    int angle = phase[29:22];
    int near = magnitude(angle, amp);
    int far = magnitude(256 - angle, amp);
    int sin_value;
    int cos_value;
    case (quadrant)
      0: begin
        sin_value = near;
        cos_value = far;
      end
      1: begin
        sin_value = far;
        cos_value = -near;
      end
      2: begin
        sin_value = -near;
        cos_value = -far;
      end
      default: begin
        sin_value = -far;
        cos_value = near;
      end
    endcase
    if (!on) begin
      sin_value = 0;
      cos_value = 0;
    end else if (neg) begin
      sin_value = -sin_value;
      cos_value = -cos_value;
    end
    dac_cos = cos_value;
    dac_sin = sin_value;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int want_i;
    int want_q;
    if (!rst_n) begin
      phase_hist[0] = '0;
      phase_hist[1] = '0;
      chip_on_last = 1'b0;
      chip_neg_last = 1'b0;
      amp_last = '0;
    end else begin
      cycle++;
      expected_pair(phase_hist[1], chip_on_last, chip_neg_last, amp_last, want_i, want_q);
      if ($signed(dac_i) !== want_i || $signed(dac_q) !== want_q)
        fail($sformatf(
             "DAC pair (%0d, %0d), expected (%0d, %0d) for phase 0x%08h",
             $signed(
                 dac_i
             ),
             $signed(
                 dac_q
             ),
             want_i,
             want_q,
             phase_hist[1]
             ));
      if (car_illegal) fail("illegal engine state");
      phase_hist[1] = phase_hist[0];
      phase_hist[0] = car_phase;
      chip_on_last = tx_chip_on;
      chip_neg_last = tx_chip_neg;
      amp_last = reg_tx_amp;
    end
  end

  // Random chip signs
  always @(negedge clk) tx_chip_neg <= 1'($urandom_range(1, 0));

  task automatic commit(input bit en, input bit sign, input bit ch, input int m, input int n,
                        input int k, input bit [31:0] cword);
    reg_coh_en_shadow = en;
    reg_coh_sign_shadow = sign;
    reg_coh_ch_shadow = ch;
    reg_coh_m_shadow = 12'(m);
    reg_coh_n_shadow = 12'(n);
    reg_coh_cnum_shadow = 12'(k);
    reg_coh_cword_shadow = cword;
    commit_write = 1'b1;
    @(negedge clk);
    commit_write = 1'b0;
    apply_wait   = 1;
    while (reg_coh_pending) begin
      @(negedge clk);
      apply_wait++;
    end
    if (apply_wait > APPLY_MAX)
      fail($sformatf("commit took effect %0d cycles after the write", apply_wait));
  endtask

  // Quotient and remainder the engine must hold for a word
  task automatic check_division(input longint word, input string what);
    longint numerator;
    longint quot;
    longint rem;
    numerator = (reg_coh_sign ? -longint'(reg_coh_m) : longint'(reg_coh_m)) * word +
        longint'(reg_coh_cnum);
    quot = numerator / longint'(reg_coh_n);
    rem = numerator - quot * longint'(reg_coh_n);
    if (rem < 0) begin
      rem += reg_coh_n;
      quot -= 1;
    end
    if (dut.car_quot_q !== quot[31:0] || longint'(dut.car_rem_q) != rem)
      fail($sformatf(
           "%s: q = %0d, s = %0d, expected %0d, %0d",
           what,
           dut.car_quot_q,
           dut.car_rem_q,
           quot[31:0],
           rem
           ));
  endtask

  // Phase advance over a span: N*dP + dr must equal span*(N*C + K + sign*M*D)
  // modulo N*2^32 when no difference is pending at either end.
  task automatic check_rate(input int span, input longint word, input string what);
    longint n = reg_coh_n;
    longint turn = reg_coh_sign ? -longint'(reg_coh_m) : longint'(reg_coh_m);
    longint start_phase = car_phase;
    longint start_residue = car_residue;
    longint advance;
    longint want;
    if (car_pending) fail({what, ": error sum not settled at the start"});
    repeat (span) @(negedge clk);
    if (car_pending) fail({what, ": error sum not settled at the end"});
    advance = n * ((longint'(car_phase) - start_phase) & (TWO32 - 1)) +
        longint'(car_residue) - start_residue;
    want = longint'(span) * (n * longint'(reg_coh_cword) + longint'(reg_coh_cnum) + turn * word);
    if (((advance - want) % (n * TWO32)) != 0)
      fail($sformatf("%s: phase advance off the word %0d", what, word));
  endtask

  task automatic set_word(input int ch, input bit [31:0] word);
    ch_doppler_fcw[32*ch+:32] = word;
  endtask

  logic [11:0] turn_i;
  logic [11:0] turn_q;
  logic [31:0] phase_before;
  logic [11:0] residue_before;

  initial begin
    build_table();
    fork
      begin
        #(WATCHDOG * 10);
        $fatal(1, "watchdog");
      end
    join_none
    #23 rst_n = 1'b1;
    @(negedge clk);

    // Phase 0 from reset gives (+-A, 0)
    tx_chip_on = 1'b1;
    repeat (200) begin
      @(negedge clk);
      if (car_phase !== 32'd0) fail("phase moved with C = 0");
      if (dac_q !== 12'd0 || ($signed(dac_i) != AMP && $signed(dac_i) != -AMP))
        fail("pair at phase 0 is not (+-A, 0)");
    end
    if (car_hold || car_follow || car_n_zero) fail("status with coherence off");

    // A constant word of 1/64 turn: a quarter turn every 16 samples
    commit(0, 0, 0, 240, 221, 0, QUARTER_64);
    repeat (4) @(negedge clk);
    for (int step = 0; step < 64; step++) begin
      phase_before = car_phase;
      @(negedge clk);
      if (car_phase - phase_before !== QUARTER_64) fail("phase step is not C");
    end
    force tx_chip_neg = 1'b0;
    @(negedge clk);
    @(negedge clk);
    turn_i = dac_i;
    turn_q = dac_q;
    repeat (16) @(negedge clk);
    if (dac_i !== -turn_q || dac_q !== turn_i)
      fail("pair did not turn a quarter counter-clockwise");
    release tx_chip_neg;

    // Amplitude extremes
    reg_tx_amp = 11'd2047;
    repeat (100) @(negedge clk);
    reg_tx_amp = 11'd1;
    repeat (100) @(negedge clk);
    reg_tx_amp = 11'(AMP);

    // Coherent on channel 1, the S-band plan
    set_word(1, 32'd123456);
    ch_track[1] = 1'b1;
    ch_carr_lock[1] = 1'b1;
    commit(1, 1, 1, 240, 221, 158, 32'h1BB7_05CA);
    if (car_src_word !== 32'd123456) fail("commit did not take the channel word");
    repeat (SETTLE) @(negedge clk);
    if (!car_follow || car_hold) fail("not following a locked channel");
    check_division(123456, "S band");
    check_rate(221 * 9, 123456, "S band");

    // Words that step like a loop, then settle
    for (int step = 0; step < 300; step++) begin
      set_word(1, 32'(-900000 + $urandom_range(1800000, 0)));
      repeat ($urandom_range(150, 1)) @(negedge clk);
      if (step % 30 == 7) commit(1, 1, 1, 240, 221, 158, 32'h1BB7_05CA);
    end
    set_word(1, -32'sd987654);
    repeat (SETTLE) @(negedge clk);
    check_division(-987654, "negative word");
    check_rate(221 * 7, -987654, "negative word");

    // Loss of lock holds the word, relock follows again
    ch_carr_lock[1] = 1'b0;
    set_word(1, 32'd5555);
    repeat (10) @(negedge clk);
    if (car_follow || !car_hold || car_src_word !== -32'sd987654) fail("word not held");
    ch_carr_lock[1] = 1'b1;
    repeat (SETTLE) @(negedge clk);
    if (car_src_word !== 32'd5555) fail("word not followed after relock");
    check_division(5555, "relock");

    // A commit of the same words while a refresh job runs
    while (dut.car_kind_q !== 4'b1000) @(negedge clk);
    commit(1, 1, 1, 240, 221, 158, 32'h1BB7_05CA);
    repeat (SETTLE) @(negedge clk);
    check_division(5555, "commit in a refresh");

    // Extreme ratio
    commit(1, 0, 1, 4095, 4000, 3999, 32'h8000_0001);
    set_word(1, 32'h7FFF_FFFF);
    repeat (SETTLE) @(negedge clk);
    check_division(32'h7FFF_FFFF, "large ratio");

    // A residue that climbs by 1 a cycle, then a commit to N = 1 with the
    // word changing during the commit job, so that its repayment loads while
    // the residue drains
    set_word(1, 32'd0);
    commit(1, 0, 1, 1, 4000, 1, 32'd77);
    repeat (SETTLE) @(negedge clk);
    check_division(0, "residue ramp");
    while (car_residue !== 12'd3000) @(negedge clk);
    set_word(1, 32'd20000);
    commit(1, 1, 1, 4095, 1, 4095, 32'd77);
    residue_before = car_residue;
    repeat (60) @(negedge clk);
    if (residue_before < 12'd2000 || car_residue < 12'd1000) fail("residue did not drain slowly");
    repeat (3000) @(negedge clk);
    check_division(20000, "N = 1");

    // Coherence on channel 0 with N = 0, then off
    set_word(0, 32'hFFFF_0000);
    ch_track[0] = 1'b1;
    ch_carr_lock[0] = 1'b1;
    commit(1, 0, 0, 240, 0, 0, 32'd1000);
    repeat (20) @(negedge clk);
    if (!car_n_zero || car_pending) fail("N = 0 not shown");
    for (int step = 0; step < 16; step++) begin
      phase_before   = car_phase;
      residue_before = car_residue;
      @(negedge clk);
      if (car_phase - phase_before !== 32'd1000 || car_residue !== residue_before)
        fail("phase step with N = 0 is not C alone");
    end
    commit(0, 0, 0, 880, 749, 112, 32'h1EF5_3BD0);
    repeat (SETTLE) @(negedge clk);
    if (car_src_word !== 32'd0 || car_hold || car_follow) fail("coherence not off");
    check_division(0, "coherence off");

    // Soft reset clears the phase and the word, the commit words stay
    tx_chip_on  = 1'b0;
    reg_tx_srst = 1'b1;
    repeat (5) @(negedge clk);
    if (car_phase !== 32'd0 || car_residue !== 12'd0 || car_src_word !== 32'd0 || car_pending)
      fail("soft reset did not clear the carrier");
    reg_tx_srst = 1'b0;
    tx_chip_on  = 1'b1;
    repeat (SETTLE) @(negedge clk);
    check_division(0, "after soft reset");

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
