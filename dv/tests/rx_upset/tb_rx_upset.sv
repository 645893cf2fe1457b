// Upsets in the code generators and voted phase counters of one receive channel
module tb_rx_upset;

  localparam int WATCHDOG = 170000;
  localparam int SAMPLES = 150000;
  localparam int LEN = 1023;
  localparam int SETTLE = 400;
  localparam logic [31:0] CODE_FCW = 32'h0997_3333;
  localparam logic [31:0] IF_FCW = 32'h4A80_0000;
  localparam logic [31:0] DOP_CENTRE = 32'h4000_1235;
  localparam int SPACING = 13;
  localparam int AMPLITUDE = 400;
  localparam logic [9:0] G1_TAPS = 10'h204;
  localparam logic [9:0] G2_TAPS = 10'h3A6;
  localparam logic [9:0] G1_INIT = 10'h3FF;
  localparam logic [9:0] G2_INIT = 10'h3FF;

  logic srch_code_req = 1'b0;
  logic [9:0] srch_code_start = '0;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [9:0] adc_data = '0;
  logic [7:0] reg_ch_ctrl = 8'h00;
  wire ddc_fq_valid;
  wire [15:0] ddc_fq_i, ddc_fq_q;
  wire [31:0] ddc_doppler_fcw;
  wire [63:0] ddc_dop_phase;
  wire agc_early_valid, agc_prompt_valid;
  wire [3:0] agc_early_i, agc_early_q, agc_prompt_i, agc_prompt_q;
  wire trk_chip_valid, trk_code_valid, trk_code_bit, trk_dump_valid;
  wire [3:0] trk_chip_i, trk_chip_q;
  wire [9:0] trk_chip_index, trk_code_chip;
  wire [23:0] trk_early_i, trk_early_q, trk_prompt_i, trk_prompt_q, trk_late_i, trk_late_q;
  wire [31:0] trk_code_frac, trk_code_epoch;
  wire sym_boundary, sym_valid;
  wire [2:0] sym_soft, seq_state;
  wire seq_fll_req, seq_srch_req, seq_weak_req, seq_abort, seq_track, seq_srst, seq_illegal;
  wire [191:0] rx_ch_ro;
  wire [  6:0] rx_cnt_evt;
  wire [  7:0] rx_irq_evt;

  always #5 clk = ~clk;

  gb_rx_chan #(
      .WEAK_EN(0)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_data(adc_data),
      .reg_if_fcw(IF_FCW),
      .reg_code_fcw(CODE_FCW),
      .reg_ch_ctrl(reg_ch_ctrl),
      .reg_commit_apply(1'b0),
      .reg_ch_sf(32'd2046),
      .reg_ch_code_taps(32'h03A6_0204),
      .reg_ch_code_init(32'h03FF_03FF),
      .reg_ch_fll(32'h2808_3CC0),
      .reg_ch_agc(32'h0100_0008),
      .reg_ch_trk(SPACING),
      .reg_ch_limits(32'h1010_4010),
      .reg_ch_frame(32'h2032_0400),
      .reg_ch_dop_centre(DOP_CENTRE),
      .reg_ch_weak_en(1'b0),
      .core_abort_ack(seq_abort),
      .core_fault(1'b0),
      .fqa_dop_add_valid(1'b0),
      .fqa_dop_delta(32'd0),
      .fqa_upd_valid(1'b0),
      .fqa_upd_in_bound(1'b0),
      .loop_dop_wr_valid(1'b0),
      .loop_dop_word(32'd0),
      .loop_code_valid(1'b0),
      .loop_code_offset(32'd0),
      .loop_code_lock(1'b0),
      .loop_carr_lock(1'b0),
      .srch_grant(1'b0),
      .srch_code_req(srch_code_req),
      .srch_code_start(srch_code_start),
      .srch_slew_valid(1'b0),
      .srch_slew_frac(8'd0),
      .srch_done(1'b0),
      .srch_found(1'b0),
      .srch_target_chip(10'd0),
      .srch_target_frac(8'd0),
      .weak_grant(1'b0),
      .weak_done(1'b0),
      .weak_found(1'b0),
      .weak_target_chip(10'd0),
      .weak_target_frac(8'd0),
      .weak_dop_word(32'd0),
      .weak_dop_set_valid(1'b0),
      .weak_dop_set_word(32'd0),
      .vit_node_lock(1'b0),
      .fsy_lock(1'b0),
      .fsy_polarity(1'b0),
      .fsy_evt_frame_ok(1'b0),
      .fsy_evt_crc_fail(1'b0),
      .fsy_evt_hdr_fail(1'b0),
      .fsy_evt_drop_slot(1'b0),
      .fsy_evt_drop_lock(1'b0),
      .fsy_evt_drop_fail(1'b0),
      .dma_evt_record(1'b0),
      .dma_evt_drop(1'b0),
      .dma_evt_error(1'b0),
      .ddc_fq_valid(ddc_fq_valid),
      .ddc_fq_i(ddc_fq_i),
      .ddc_fq_q(ddc_fq_q),
      .ddc_doppler_fcw(ddc_doppler_fcw),
      .ddc_dop_phase(ddc_dop_phase),
      .agc_early_valid(agc_early_valid),
      .agc_early_i(agc_early_i),
      .agc_early_q(agc_early_q),
      .agc_prompt_valid(agc_prompt_valid),
      .agc_prompt_i(agc_prompt_i),
      .agc_prompt_q(agc_prompt_q),
      .trk_chip_valid(trk_chip_valid),
      .trk_chip_i(trk_chip_i),
      .trk_chip_q(trk_chip_q),
      .trk_chip_index(trk_chip_index),
      .trk_code_valid(trk_code_valid),
      .trk_code_bit(trk_code_bit),
      .trk_dump_valid(trk_dump_valid),
      .trk_dump_half(),
      .trk_early_i(trk_early_i),
      .trk_early_q(trk_early_q),
      .trk_prompt_i(trk_prompt_i),
      .trk_prompt_q(trk_prompt_q),
      .trk_late_i(trk_late_i),
      .trk_late_q(trk_late_q),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .trk_code_epoch(trk_code_epoch),
      .sym_boundary(sym_boundary),
      .sym_valid(sym_valid),
      .sym_soft(sym_soft),
      .sym_resync(),
      .seq_state(seq_state),
      .seq_fll_req(seq_fll_req),
      .seq_srch_req(seq_srch_req),
      .seq_weak_req(seq_weak_req),
      .seq_abort(seq_abort),
      .seq_track(seq_track),
      .seq_srst(seq_srst),
      .seq_illegal(seq_illegal),
      .rx_ch_ro(rx_ch_ro),
      .rx_cnt_evt(rx_cnt_evt),
      .rx_irq_evt(rx_irq_evt)
  );


  // Gold code from its definition
  logic code_table[LEN];
  initial begin
    logic [9:0] g1, g2;
    g1 = G1_INIT;
    g2 = G2_INIT;
    for (int m = 0; m < LEN; m++) begin
      code_table[m] = g1[9] ^ g2[9];
      g1 = {g1[8:0], ^(g1 & G1_TAPS)};
      g2 = {g2[8:0], ^(g2 & G2_TAPS)};
    end
  end

  function automatic longint phase_of(longint s);
    return s * longint'(CODE_FCW);
  endfunction
  function automatic longint chip_of(longint s);
    return phase_of(s) >>> 32;
  endfunction

  int errors = 0;
  longint s;
  logic [63:0] dop_model;
  longint chip;
  int x;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $error("%s (sample %0d)", msg, s);
  endtask

  // prompt chips despread against the local code
  int   chip_bad = 0;
  int   chip_good = 0;
  logic code_seen;
  always @(posedge clk) begin
    if (rst_n && s > SETTLE && u_dut.trk_desp_valid) begin
      code_seen = u_dut.trk_desp_i[4] ^ trk_chip_i[3];
      if (code_seen !== code_table[trk_chip_index]) chip_bad++;
      else chip_good++;
    end
  end

  // replay loads: each bit against the code from the load's start
  int load_bad = 0;
  int load_bits = 0;
  int load_pos = 0;
  always @(posedge clk) begin
    if (srch_code_req) load_pos <= 0;
    else if (trk_code_valid) begin
      if (trk_code_bit !== code_table[(int'(srch_code_start)+load_pos)%LEN]) load_bad++;
      load_bits++;
      load_pos <= load_pos + 1;
    end
  end

  task automatic load(logic [9:0] start);
    srch_code_start = start;
    srch_code_req   = 1'b1;
    @(posedge clk);
    #1;
    srch_code_req = 1'b0;
    load_bad = 0;
    load_bits = 0;
  endtask

  // injection schedule, run beside the sample loop
  logic injections_done = 1'b0;
  int   copy_flips = 0;
  int   epoch_flips = 0;
  int   phase_flips = 0;
  int   bit_index;
  int   copy;

  task automatic flip_copy();
    copy = $urandom_range(0, 2);
    bit_index = $urandom_range(0, 31);
    if ($urandom_range(0, 1) == 0) begin
      case (copy)
        0: u_dut.u_trk.u_code.u_trk_epoch.copy0[bit_index] = ~u_dut.u_trk.u_code.u_trk_epoch.copy0[bit_index];
        1: u_dut.u_trk.u_code.u_trk_epoch.copy1[bit_index] = ~u_dut.u_trk.u_code.u_trk_epoch.copy1[bit_index];
        default:
        u_dut.u_trk.u_code.u_trk_epoch.copy2[bit_index] = ~u_dut.u_trk.u_code.u_trk_epoch.copy2[bit_index];
      endcase
      epoch_flips++;
    end else begin
      case (copy)
        0: u_dut.u_ddc.u_ddc_dop_cycles.copy0[bit_index] = ~u_dut.u_ddc.u_ddc_dop_cycles.copy0[bit_index];
        1: u_dut.u_ddc.u_ddc_dop_cycles.copy1[bit_index] = ~u_dut.u_ddc.u_ddc_dop_cycles.copy1[bit_index];
        default: u_dut.u_ddc.u_ddc_dop_cycles.copy2[bit_index] = ~u_dut.u_ddc.u_ddc_dop_cycles.copy2[bit_index];
      endcase
      phase_flips++;
    end
    copy_flips++;
  endtask

  task automatic wait_prompt_index(int low, int high);
    while (!(trk_code_chip >= low && trk_code_chip <= high)) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic wait_prompt_wrap();
    while (trk_code_chip != 0) begin
      @(posedge clk);
      #1;
    end
    // chips in the pipeline still carry the old period
    repeat (300) @(posedge clk);
    #1;
  endtask

  initial begin
    int bad_before;
    logic [9:0] start;
    wait (s == 2000);
    #2;

    // clean run of the tracking generator and of two loads
    load(10'd1000);
    repeat (600) @(posedge clk);
    #2;
    if (load_bits != 256 || load_bad != 0)
      fail($sformatf("clean load: %0d bits, %0d wrong", load_bits, load_bad));
    if (chip_bad != 0 || chip_good < 50)
      fail($sformatf("clean chips: %0d wrong, %0d right", chip_bad, chip_good));

    // tracking generator flips, one in each LFSR
    for (int lfsr = 0; lfsr < 2; lfsr++) begin
      wait_prompt_index(100 + $urandom_range(0, 300), 900);
      bad_before = chip_bad;
      bit_index  = $urandom_range(0, 9);
      if (lfsr == 0)
        u_dut.u_trk.u_code.trk_gen1[bit_index] = ~u_dut.u_trk.u_code.trk_gen1[bit_index];
      else u_dut.u_trk.u_code.trk_gen2[bit_index] = ~u_dut.u_trk.u_code.trk_gen2[bit_index];
      $display("tracking LFSR %0d bit %0d flipped at prompt chip %0d", lfsr + 1, bit_index,
               trk_code_chip);
      wait_prompt_wrap();
      if (chip_bad == bad_before) fail("tracking LFSR flip changed no chip");
      $display("  %0d chips wrong before the reload", chip_bad - bad_before);
      bad_before = chip_bad;
      wait_prompt_index(1000, 1010);
      if (chip_bad != bad_before)
        fail($sformatf("%0d chips wrong in the code period after the flip", chip_bad - bad_before));
    end

    // replay generator flip during a load, then a clean load
    for (int lfsr = 0; lfsr < 2; lfsr++) begin
      start = 10'($urandom_range(0, LEN - 1));
      load(start);
      while (load_bits < 100) @(posedge clk);
      #1;
      bit_index = $urandom_range(0, 9);
      if (lfsr == 0)
        u_dut.u_trk.u_code.trk_load1[bit_index] = ~u_dut.u_trk.u_code.trk_load1[bit_index];
      else u_dut.u_trk.u_code.trk_load2[bit_index] = ~u_dut.u_trk.u_code.trk_load2[bit_index];
      repeat (300) @(posedge clk);
      #1;
      if (load_bad == 0) fail("replay LFSR flip changed no bit");
      $display("replay LFSR %0d bit %0d flipped, %0d of %0d bits wrong", lfsr + 1, bit_index,
               load_bad, load_bits);
      load(10'(LEN - 1 - int'(start)));
      repeat (600) @(posedge clk);
      #1;
      if (load_bits != 256 || load_bad != 0)
        fail($sformatf("load after the flip: %0d bits, %0d wrong", load_bits, load_bad));
    end

    // one copy of a triplicated counter, one bit for one cycle
    repeat (60) begin
      repeat ($urandom_range(100, 500)) @(posedge clk);
      #2;
      flip_copy();
    end

    // illegal sequencer state
    if (seq_state != 3'd1) fail("channel not in FREQ_ACQ before the illegal state");
    u_dut.u_seq.state_q = 3'd7;
    #1;
    if (!seq_illegal) fail("illegal state not flagged at the channel output");
    @(posedge clk);
    #1;
    if (seq_illegal || seq_state != 3'd0) fail("illegal state did not return to IDLE");
    repeat (20) @(posedge clk);
    #1;
    if (seq_state != 3'd1) fail("channel did not reacquire after the illegal state");
    injections_done = 1'b1;
  end

  initial begin
    $display("rx_upset test, seed fixed");
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    s = 0;
    dop_model = '0;
    while (s < SAMPLES) begin
      if (s == 100) reg_ch_ctrl = 8'h01;
      chip = chip_of(s);
      x = (chip % 2 == 0) ? AMPLITUDE : -AMPLITUDE;
      adc_data = x[9:0];

      // code and Doppler phase of sample s, whatever copy was hit
      if (trk_code_frac !== phase_of(s) % (64'd1 << 32)) fail("code fraction");
      if (trk_code_chip !== chip % LEN) fail("code chip");
      if (trk_code_epoch !== chip / LEN) fail("code epoch");
      if (ddc_dop_phase !== dop_model) fail("Doppler phase");
      dop_model = dop_model + {{32{ddc_doppler_fcw[31]}}, ddc_doppler_fcw};

      @(posedge clk);
      #1;
      s++;

      // copies agree again one cycle after any flip
      if (u_dut.u_trk.u_code.u_trk_epoch.copy0 !== u_dut.u_trk.u_code.u_trk_epoch.copy1 ||
          u_dut.u_trk.u_code.u_trk_epoch.copy0 !== u_dut.u_trk.u_code.u_trk_epoch.copy2)
        fail("epoch copies differ a cycle after the edge");
      if (u_dut.u_ddc.u_ddc_dop_cycles.copy0 !== u_dut.u_ddc.u_ddc_dop_cycles.copy1 ||
          u_dut.u_ddc.u_ddc_dop_cycles.copy0 !== u_dut.u_ddc.u_ddc_dop_cycles.copy2)
        fail("Doppler cycle copies differ a cycle after the edge");
    end
    if (!injections_done) fail("injection schedule did not finish");
    if (epoch_flips == 0 || phase_flips == 0) fail("a triplicated counter was never hit");
    $display("%0d copy flips (%0d epoch, %0d Doppler), %0d chips checked", copy_flips, epoch_flips,
             phase_flips, chip_good + chip_bad);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
