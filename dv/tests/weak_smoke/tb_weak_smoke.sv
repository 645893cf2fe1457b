// Quick weak-search test through the real FFT engine
`timescale 1ns/1ps

module tb_weak_smoke;

  localparam int NCH = 2;
  localparam int CHAN = 1;
  localparam int WATCHDOG = 1_500_000;
  localparam int ABORT_AFTER = 90_000;
  localparam int CHIP_CYCLES = 27;
  localparam int EARLY_LEAD = 13;
  localparam int SF = 2046;
  localparam int PARTS = 128;
  localparam int BITS = 2;
  localparam int BLOCK = 5;
  localparam int TRUE_HYP = 11;
  localparam int TRUE_BIN = 5;
  localparam int AMP = 9;
  localparam int STEP = 10066330;
  localparam int CENTRE = 1000;
  localparam real PI = 3.14159265358979;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  // local code, an m-sequence of period 1,023 from x^10 + x^3 + 1
  bit code[0:1022];

  initial begin
    bit [9:0] lfsr;
    lfsr = 10'h3FF;
    for (int k = 0; k < 1023; k++) begin
      code[k] = lfsr[9];
      lfsr = {lfsr[8:0], lfsr[9] ^ lfsr[2]};
    end
  end

  function automatic int code_sign(input int chip);
    int k;
    k = chip % 1023;
    if (k < 0) k += 1023;
    return code[k] ? -1 : 1;
  endfunction

  function automatic bit [3:0] level(input real x);
    int v;
    v = $floor(x / 2.0);
    if (v > 7) v = 7;
    if (v < -8) v = -8;
    return 4'(v);
  endfunction

  // registers of the unit
  reg [NCH*96-1:0] reg_weak_cfg;
  reg [NCH*15-1:0] reg_sf;
  reg [NCH*16-1:0] reg_aid_ratio;
  reg [NCH*32-1:0] reg_dop_centre;
  reg [NCH-1:0] seq_weak_req = '0;
  reg [NCH-1:0] seq_abort = '0;
  reg [NCH-1:0] seq_fll_req = '0;

  initial begin
    reg_weak_cfg = '0;
    reg_sf = '0;
    reg_aid_ratio = '0;
    reg_dop_centre = '0;
    for (int c = 0; c < NCH; c++) begin
      reg_weak_cfg[c*96+:32] = {16'h0500, 8'(BITS), 8'(PARTS)};
      reg_weak_cfg[c*96+32+:32] = {4'd0, 4'd1, 2'd0, 6'd0, 2'd0, 6'(BLOCK), 2'd0, 6'd1};
      reg_weak_cfg[c*96+64+:32] = 32'(STEP);
      reg_sf[c*15+:15] = 15'(SF);
      reg_dop_centre[c*32+:32] = 32'(CENTRE);
    end
  end

  // chip strobes and samples of the served channel
  reg [NCH-1:0] agc_prompt_valid = '0;
  reg [NCH-1:0] agc_early_valid = '0;
  reg [NCH*4-1:0] agc_prompt_i = '0;
  reg [NCH*4-1:0] agc_prompt_q = '0;
  reg [NCH*4-1:0] agc_early_i = '0;
  reg [NCH*4-1:0] agc_early_q = '0;

  int strobe_count = 0;
  int chip_offset = 0;
  int pair0_strobe = -1;
  int chip_phase = 0;

  always @(posedge clk) begin
    agc_prompt_valid <= '0;
    agc_early_valid <= '0;
    if (rst_n) begin
      chip_phase <= (chip_phase == CHIP_CYCLES - 1) ? 0 : chip_phase + 1;
      // An even hypothesis lines chip X up with the prompt window, an odd one
      // with the early window, which starts half a chip earlier.
      if (chip_phase == CHIP_CYCLES - 1) begin
        int chip;
        real theta;
        real value;
        chip = chip_offset + strobe_count + 1;
        theta = 2.0 * PI * TRUE_BIN * real'(strobe_count + 1 - pair0_strobe) / real'(SF);
        value = (TRUE_HYP % 2 == 0) ? real'(code_sign(chip)) :
                                      0.5 * real'(code_sign(chip) + code_sign(chip + 1));
        agc_prompt_valid[CHAN] <= 1'b1;
        agc_prompt_i[CHAN*4+:4] <= level(AMP * value * $cos(theta));
        agc_prompt_q[CHAN*4+:4] <= level(AMP * value * $sin(theta));
        strobe_count <= strobe_count + 1;
      end
      if (chip_phase == CHIP_CYCLES - 1 - EARLY_LEAD) begin
        int chip;
        real theta;
        real value;
        chip = chip_offset + strobe_count + 1;
        theta = 2.0 * PI * TRUE_BIN * real'(strobe_count + 1 - pair0_strobe) / real'(SF);
        value = (TRUE_HYP % 2 == 1) ? real'(code_sign(chip)) :
                                      0.5 * real'(code_sign(chip - 1) + code_sign(chip));
        agc_early_valid[CHAN] <= 1'b1;
        agc_early_i[CHAN*4+:4] <= level(AMP * value * $cos(theta));
        agc_early_q[CHAN*4+:4] <= level(AMP * value * $sin(theta));
      end
    end
  end

  // search code generator of each channel: a seek, then 256 chips
  reg [NCH-1:0] trk_code_valid = '0;
  reg [NCH-1:0] trk_code_bit = '0;
  wire [NCH-1:0] weak_code_req;
  wire [9:0] weak_code_start;
  int load_chip[NCH];
  int load_wait[NCH];
  int load_left[NCH];

  always @(posedge clk) begin
    for (int c = 0; c < NCH; c++) begin
      trk_code_valid[c] <= 1'b0;
      if (weak_code_req[c]) begin
        load_chip[c] = weak_code_start;
        load_wait[c] = weak_code_start / 4 + 1;
        load_left[c] = 256;
      end else if (load_wait[c] > 0) begin
        load_wait[c]--;
      end else if (load_left[c] > 0) begin
        trk_code_valid[c] <= 1'b1;
        trk_code_bit[c] <= code[load_chip[c]];
        load_chip[c] = (load_chip[c] + 1) % 1023;
        load_left[c]--;
      end
    end
  end

  // FFT engine and weak search
  wire fft_fll_grant;
  wire [0:0] fft_grant_chan;
  wire fft_weak_grant;
  wire fft_busy;
  wire fft_wr_ready;
  wire fft_done;
  wire [4:0] fft_exponent;
  wire fft_rd_ready;
  wire fft_rd_data_valid;
  wire [31:0] fft_rd_data;
  wire [NCH-1:0] fft_abort_ack;
  wire fft_illegal;
  wire [NCH-1:0] fft_fault;

  wire weak_req;
  wire weak_release;
  wire weak_wr_valid;
  wire [13:0] weak_wr_addr;
  wire [31:0] weak_wr_data;
  wire weak_start;
  wire [3:0] weak_log2n;
  wire [13:0] weak_base;
  wire weak_scale_fixed;
  wire [13:0] weak_sched;
  wire weak_rd_valid;
  wire [13:0] weak_rd_addr;
  wire [NCH-1:0] weak_grant;
  wire [NCH-1:0] weak_done;
  wire weak_found;
  wire [9:0] weak_target_chip;
  wire [7:0] weak_target_frac;
  wire [31:0] weak_dop_word;
  wire [NCH-1:0] weak_dop_set_valid;
  wire [31:0] weak_dop_set_word;
  wire [NCH*128-1:0] weak_stat;
  wire weak_illegal;
  wire [NCH-1:0] weak_fault;
  wire [NCH-1:0] weak_abort_ack;

  // the test's own write into the running half
  reg inject = 1'b0;
  reg [13:0] inject_addr = '0;
  wire port_wr_valid = inject ? 1'b1 : weak_wr_valid;
  wire [13:0] port_wr_addr = inject ? inject_addr : weak_wr_addr;
  wire [31:0] port_wr_data = inject ? 32'h3FFF_3FFF : weak_wr_data;

  gb_fft #(
      .NCH(NCH),
      .WEAK_EN(1)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fll_req(seq_fll_req),
      .weak_req(weak_req),
      .seq_abort(seq_abort),
      .fft_fll_grant(fft_fll_grant),
      .fft_grant_chan(fft_grant_chan),
      .fft_weak_grant(fft_weak_grant),
      .fft_busy(fft_busy),
      .fqa_release(1'b0),
      .fqa_wr_valid(1'b0),
      .fqa_wr_addr(14'd0),
      .fqa_wr_data(32'd0),
      .fqa_start(1'b0),
      .fqa_log2n(4'd14),
      .fqa_scale_fixed(1'b0),
      .fqa_sched(14'd0),
      .fqa_rd_valid(1'b0),
      .fqa_rd_addr(14'd0),
      .weak_release(weak_release),
      .weak_wr_valid(port_wr_valid),
      .weak_wr_addr(port_wr_addr),
      .weak_wr_data(port_wr_data),
      .weak_start(weak_start),
      .weak_log2n(weak_log2n),
      .weak_base(weak_base),
      .weak_scale_fixed(weak_scale_fixed),
      .weak_sched(weak_sched),
      .weak_rd_valid(weak_rd_valid),
      .weak_rd_addr(weak_rd_addr),
      .fft_wr_ready(fft_wr_ready),
      .fft_done(fft_done),
      .fft_exponent(fft_exponent),
      .fft_rd_ready(fft_rd_ready),
      .fft_rd_data_valid(fft_rd_data_valid),
      .fft_rd_data(fft_rd_data),
      .fft_abort_ack(fft_abort_ack),
      .fft_illegal(fft_illegal),
      .fft_fault(fft_fault)
  );

  gb_weak_search #(
      .NCH(NCH)
  ) u_weak (
      .clk(clk),
      .rst_n(rst_n),
      .reg_weak_cfg(reg_weak_cfg),
      .reg_sf(reg_sf),
      .reg_aid_ratio(reg_aid_ratio),
      .reg_dop_centre(reg_dop_centre),
      .seq_weak_req(seq_weak_req),
      .seq_abort(seq_abort),
      .agc_prompt_valid(agc_prompt_valid),
      .agc_early_valid(agc_early_valid),
      .agc_prompt_i(agc_prompt_i),
      .agc_prompt_q(agc_prompt_q),
      .agc_early_i(agc_early_i),
      .agc_early_q(agc_early_q),
      .trk_code_valid(trk_code_valid),
      .trk_code_bit(trk_code_bit),
      .weak_code_req(weak_code_req),
      .weak_code_start(weak_code_start),
      .weak_req(weak_req),
      .weak_release(weak_release),
      .weak_wr_valid(weak_wr_valid),
      .weak_wr_addr(weak_wr_addr),
      .weak_wr_data(weak_wr_data),
      .weak_start(weak_start),
      .weak_log2n(weak_log2n),
      .weak_base(weak_base),
      .weak_scale_fixed(weak_scale_fixed),
      .weak_sched(weak_sched),
      .weak_rd_valid(weak_rd_valid),
      .weak_rd_addr(weak_rd_addr),
      .fft_weak_grant(fft_weak_grant),
      .fft_wr_ready(fft_wr_ready),
      .fft_done(fft_done),
      .fft_exponent(fft_exponent),
      .fft_rd_ready(fft_rd_ready),
      .fft_rd_data_valid(fft_rd_data_valid),
      .fft_rd_data(fft_rd_data),
      .weak_grant(weak_grant),
      .weak_done(weak_done),
      .weak_found(weak_found),
      .weak_target_chip(weak_target_chip),
      .weak_target_frac(weak_target_frac),
      .weak_dop_word(weak_dop_word),
      .weak_dop_set_valid(weak_dop_set_valid),
      .weak_dop_set_word(weak_dop_set_word),
      .weak_stat(weak_stat),
      .weak_illegal(weak_illegal),
      .weak_fault(weak_fault),
      .weak_abort_ack(weak_abort_ack)
  );

  // The visit's pair 0 is the 16th prompt strobe after the Doppler set. The
  // signal is placed so that hypothesis TRUE_HYP of block BLOCK is right.
  int visits = 0;

  always @(posedge clk) begin
    if (weak_dop_set_valid[CHAN]) begin
      visits++;
      if (weak_dop_set_word != 32'(CENTRE)) begin
        $error("Doppler set %0d, expected the centre %0d", weak_dop_set_word, CENTRE);
        errors++;
      end
      pair0_strobe = strobe_count + 16;
      chip_offset = 16 * BLOCK + TRUE_HYP / 2 - pair0_strobe;
    end
  end

  // no upset check may fire without an upset
  int upsets = 0;

  always @(posedge clk) begin
    if (rst_n && (fft_illegal || weak_illegal || fft_fault != '0 || weak_fault != '0)) upsets++;
  end

  // a write into the half being transformed, during the second transform of the second bit
  int transforms = 0;
  bit injected = 1'b0;

  always @(posedge clk) begin
    inject <= 1'b0;
    if (weak_dop_set_valid[CHAN]) transforms = 0;
    else if (fft_done) transforms++;
    if (!injected && transforms == 33 && u_fft.eng_run && u_fft.arb_own_weak && !weak_wr_valid) begin
      inject <= 1'b1;
      inject_addr <= {weak_base[13], 13'd42};
      injected = 1'b1;
    end
  end

  initial begin
    int done_strobes;
    int u_d;
    int want_chip;
    longint want_word;
    bit [31:0] result;
    u_fft.u_fft_chk.wr_half_expected = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    // abort while the first bit is transformed and the second stored
    seq_weak_req[CHAN] <= 1'b1;
    repeat (ABORT_AFTER) @(posedge clk);
    if (!u_fft.arb_own_weak || weak_grant != 2'(1 << CHAN)) begin
      $error("no weak job running at the abort");
      errors++;
    end
    seq_abort[CHAN] <= 1'b1;
    seq_weak_req[CHAN] <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (!weak_abort_ack[CHAN] || weak_grant != '0 || u_fft.arb_own_weak) begin
      $error("abort: ack %0d grant %0d job %0d", weak_abort_ack[CHAN], weak_grant,
             u_fft.arb_own_weak);
      errors++;
    end
    repeat (20) @(posedge clk);
    seq_abort[CHAN] <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (weak_abort_ack[CHAN]) begin
      $error("abort acknowledge held after the abort");
      errors++;
    end
    visits = 0;

    // the search again, to the end
    seq_weak_req[CHAN] <= 1'b1;
    while (!weak_done[CHAN]) @(posedge clk);
    done_strobes = strobe_count - (agc_prompt_valid[CHAN] ? 1 : 0);
    u_d = done_strobes - pair0_strobe;
    want_chip = (16 * BLOCK + TRUE_HYP / 2 + u_d + 1) % 1023;
    want_word = (CENTRE + ((longint'(TRUE_BIN) * STEP + 64) >>> 7)) & 64'hFFFF_FFFF;
    result = weak_stat[CHAN*128+:32];
    $display("done at cycle %0d: found %0d chip %0d frac %0d word %0d (pair %0d)", cycle, weak_found,
             weak_target_chip, weak_target_frac, weak_dop_word, u_d);
    $display("result 0x%08h peak %0d mean %0d spread %0d", result, weak_stat[CHAN*128+32+:16],
             weak_stat[CHAN*128+64+:16], weak_stat[CHAN*128+96+:16]);
    if (!weak_found) begin
      $error("signal not found");
      errors++;
    end
    if (weak_target_chip != 10'(want_chip) || weak_target_frac != 8'((TRUE_HYP % 2) * 128)) begin
      $error("target %0d + %0d/256, expected %0d + %0d/256", weak_target_chip, weak_target_frac,
             want_chip, (TRUE_HYP % 2) * 128);
      errors++;
    end
    if (weak_dop_word != 32'(want_word)) begin
      $error("Doppler word %0d, expected %0d", weak_dop_word, want_word);
      errors++;
    end
    if (result[30:24] != 7'(TRUE_BIN) || result[9:0] != 10'(16 * BLOCK + TRUE_HYP / 2) ||
        result[23] != 1'(TRUE_HYP % 2) || !result[31]) begin
      $error("status word 0x%08h", result);
      errors++;
    end
    if (upsets != 0) begin
      $error("%0d upset check pulses without an upset", upsets);
      errors++;
    end
    if (visits != 1) begin
      $error("%0d visits, expected 1", visits);
      errors++;
    end
    if (!injected || u_fft.u_fft_chk.wr_half_fails != 1) begin
      $error("write into the running half: injected %0d, flagged %0d times", injected,
             u_fft.u_fft_chk.wr_half_fails);
      errors++;
    end
    @(posedge clk);
    seq_weak_req[CHAN] <= 1'b0;
    repeat (10) @(posedge clk);
    if (weak_grant != '0 || fft_busy) begin
      $error("unit or engine still busy after the search");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
