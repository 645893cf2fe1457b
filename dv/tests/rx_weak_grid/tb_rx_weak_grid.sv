// Grid spacing of one receive channel through the weak search
module tb_rx_weak_grid;

  localparam int WATCHDOG = 40000;
  localparam int LEN = 1023;
  localparam logic [31:0] CODE_FCW = 32'h0997_3333;
  localparam logic [31:0] IF_FCW = 32'h4A80_0000;
  localparam logic [31:0] DOP_CENTRE = 32'h0010_0000;
  localparam logic [31:0] WEAK_WORD = 32'hFFF0_8000;
  localparam logic [63:0] HALF_CHIP = 64'h8000_0000;

  logic [31:0] reg_ch_trk = 32'd13;
  logic fqa_upd_valid = 1'b0;
  logic weak_done = 1'b0;
  logic weak_found = 1'b0;
  logic [9:0] weak_target_chip = '0;
  logic weak_dop_set_valid = 1'b0;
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
      .WEAK_EN(1)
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
      .reg_ch_fll(32'h0108_3CC0),
      .reg_ch_agc(32'h0100_0008),
      .reg_ch_trk(reg_ch_trk),
      .reg_ch_limits(32'h1010_4010),
      .reg_ch_frame(32'h2032_0400),
      .reg_ch_dop_centre(DOP_CENTRE),
      .reg_ch_weak_en(1'b1),
      .core_abort_ack(seq_abort),
      .core_fault(1'b0),
      .fqa_dop_add_valid(1'b0),
      .fqa_dop_delta(32'd0),
      .fqa_upd_valid(fqa_upd_valid),
      .fqa_upd_in_bound(1'b0),
      .loop_dop_wr_valid(1'b0),
      .loop_dop_word(32'd0),
      .loop_code_valid(1'b0),
      .loop_code_offset(32'd0),
      .loop_code_lock(1'b0),
      .loop_carr_lock(1'b0),
      .srch_grant(1'b0),
      .srch_code_req(1'b0),
      .srch_code_start(10'd0),
      .srch_slew_valid(1'b0),
      .srch_slew_frac(8'd0),
      .srch_done(1'b0),
      .srch_found(1'b0),
      .srch_target_chip(10'd0),
      .srch_target_frac(8'd0),
      .weak_grant(1'b0),
      .weak_done(weak_done),
      .weak_found(weak_found),
      .weak_target_chip(weak_target_chip),
      .weak_target_frac(8'd0),
      .weak_dop_word(DOP_CENTRE),
      .weak_dop_set_valid(weak_dop_set_valid),
      .weak_dop_set_word(WEAK_WORD),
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


  function automatic longint phase_of(longint s);
    return s * longint'(CODE_FCW);
  endfunction

  int errors = 0;
  longint s = 0;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $error("%s (sample %0d)", msg, s);
  endtask

  // early chip number of every sample, for the delta in force at that sample
  longint early_num[longint];
  logic [63:0] delta_now;
  int checked_half = 0;
  int checked_programmed = 0;
  logic checking = 1'b0;
  logic half_expected = 1'b0;
  int spacings[4] = '{0, 5, 26, 13};

  always @(posedge clk) begin
    if (rst_n) begin
      early_num[s] = (phase_of(s) + longint'(delta_now)) >>> 32;
      // the chip code of an early chip that began at sample s - 5
      if (checking && s > 8) begin
        if (agc_early_valid !== (early_num[s-5] != early_num[s-6]))
          fail($sformatf(
               "early chip code at spacing %0d, half chip %0d", reg_ch_trk[4:0], half_expected));
        if (agc_early_valid && half_expected) checked_half++;
        if (agc_early_valid && !half_expected) checked_programmed++;
      end
      s <= s + 1;
    end
  end

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  initial begin
    $display("rx_weak_grid test, seed fixed");
    delta_now = 64'(13) * CODE_FCW;
    cycles(3);
    rst_n = 1'b1;
    cycles(20);
    checking = 1'b1;
    cycles(200);

    // weak select with the fallback: one FLL update reaches the limit
    reg_ch_ctrl = 8'h01 | (8'd1 << 4) | (8'd1 << 6);
    while (seq_state != 3'd1) cycles(1);
    cycles(30);
    fqa_upd_valid = 1'b1;
    cycles(1);
    fqa_upd_valid = 1'b0;
    cycles(1);
    if (seq_state != 3'd3) fail("fallback did not enter WEAK_SEARCH");

    // the new spacing reaches the strobes one cycle after the state
    checking = 1'b0;
    cycles(4);
    delta_now = HALF_CHIP;
    half_expected = 1'b1;
    cycles(10);
    checking = 1'b1;
    while (!seq_weak_req) cycles(1);
    if (ddc_doppler_fcw !== DOP_CENTRE) fail("centre word not set on entry");

    // programmed spacing has no effect here
    foreach (spacings[i]) begin
      reg_ch_trk = spacings[i];
      cycles(1500);
    end

    // the weak search owns the Doppler word while it requests
    weak_dop_set_valid = 1'b1;
    cycles(1);
    weak_dop_set_valid = 1'b0;
    cycles(1);
    if (ddc_doppler_fcw !== WEAK_WORD) fail("weak search Doppler write not taken");

    // found at the current chip: no slew, PULL_IN with the programmed spacing
    reg_ch_trk = 32'd20;
    weak_done = 1'b1;
    weak_found = 1'b1;
    weak_target_chip = trk_code_chip;
    cycles(1);
    weak_done  = 1'b0;
    weak_found = 1'b0;
    if (seq_state != 3'd4) fail("no PULL_IN after the weak search");
    if (ddc_doppler_fcw !== WEAK_WORD) fail("handoff Doppler word not set");
    checking = 1'b0;
    half_expected = 1'b0;
    cycles(4);
    delta_now = 64'(20) * CODE_FCW;
    cycles(10);
    checking = 1'b1;
    cycles(3000);

    if (checked_half < 200 || checked_programmed < 100)
      fail($sformatf(
           "only %0d half-chip and %0d programmed early chips checked",
           checked_half,
           checked_programmed
           ));
    $display("%0d early chips at half a chip, %0d at the programmed spacing", checked_half,
             checked_programmed);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
