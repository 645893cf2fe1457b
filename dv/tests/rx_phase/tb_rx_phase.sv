// Sample alignment of the phase outputs of one receive channel
module tb_rx_phase;

  localparam int WATCHDOG = 80000;
  localparam int SAMPLES = 60000;
  localparam int LEN = 1023;
  localparam int SKIP = 40;
  localparam logic [31:0] CODE_FCW = 32'h0997_3333;
  localparam logic [31:0] IF_FCW = 32'h4A80_0000;
  localparam logic [31:0] DOP_CENTRE = 32'h4000_1235;
  localparam int SPACING = 13;
  localparam int AMPLITUDE = 500;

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
      .srch_code_req(1'b0),
      .srch_code_start(10'd0),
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

  // sine table from its definition
  int table_q[256];
  initial
    for (int a = 0; a < 256; a++)
      table_q[a] = $rtoi($floor(511.0 * $sin(2.0 * 3.14159265358979 * (a + 0.5) / 1024.0) + 0.5));

  function automatic void mix(input int x, input logic [31:0] theta, output int mi, output int mq);
    int q = theta[31:30];
    int a = theta[29:22];
    int sine, cosine;
    case (q)
      0: begin
        sine   = table_q[a];
        cosine = table_q[255-a];
      end
      1: begin
        sine   = table_q[255-a];
        cosine = -table_q[a];
      end
      2: begin
        sine   = -table_q[a];
        cosine = -table_q[255-a];
      end
      default: begin
        sine   = -table_q[255-a];
        cosine = table_q[a];
      end
    endcase
    mi = (x * cosine + 32) >>> 6;
    mq = (-(x * sine) + 32) >>> 6;
  endfunction

  // code NCO of sample s, no slews and no offset
  function automatic longint phase_of(longint s);
    return s * longint'(CODE_FCW);
  endfunction
  function automatic longint chip_of(longint s);
    return phase_of(s) >>> 32;
  endfunction
  function automatic longint early_of(longint s);
    return (phase_of(s) + longint'(SPACING) * longint'(CODE_FCW)) >>> 32;
  endfunction

  int errors = 0;
  int checked_dumps = 0;
  int checked_codes = 0;
  int checked_early = 0;
  int checked_index = 0;
  int epochs_seen = 0;

  // expected dump of every chip, by chip number
  int exp_i[longint];
  int exp_q[longint];
  int impulse_at;

  task automatic fail(string msg, longint s);
    errors++;
    if (errors < 20) $error("%s (sample %0d)", msg, s);
  endtask

  longint s;
  logic [63:0] dop_model;
  logic [31:0] theta_model;
  logic [31:0] fcw_prev;
  longint chip, first_sample, last_sample;
  int mi, mq, x, pick;

  initial begin
    $display("rx_phase test, seed fixed");
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    s = 0;
    dop_model = '0;
    theta_model = '0;
    impulse_at = -1;
    while (s < SAMPLES) begin
      // cycle s: drive sample s and check the outputs of this cycle
      if (s == 100) reg_ch_ctrl = 8'h01;
      chip = chip_of(s);
      if (s == 0 || chip != chip_of(s - 1)) begin
        first_sample = s;
        last_sample  = s;
        while (chip_of(last_sample + 1) == chip) last_sample++;
        pick = $urandom_range(0, 3);
        if (pick == 0) impulse_at = int'(first_sample);
        else if (pick == 1) impulse_at = int'(last_sample);
        else
          impulse_at = int'(first_sample) + $urandom_range(1, int'(last_sample - first_sample) - 1);
        exp_i[chip] = 0;
        exp_q[chip] = 0;
      end
      x = 0;
      if (s == impulse_at) x = (chip % 2 == 0) ? AMPLITUDE : -AMPLITUDE;
      adc_data = x[9:0];

      // code phase of sample s
      if (trk_code_frac !== phase_of(s) % (64'd1 << 32)) fail("code fraction", s);
      if (trk_code_chip !== chip % LEN) fail("code chip", s);
      if (trk_code_epoch !== chip / LEN) fail("code epoch", s);
      if (s > 0 && chip / LEN != chip_of(s - 1) / LEN) epochs_seen++;

      // Doppler phase of sample s and the mixer phase it implies
      if (ddc_dop_phase !== dop_model) fail("Doppler phase", s);
      if (ddc_dop_phase[31:0] + IF_FCW * s[31:0] !== theta_model) fail("carrier phase", s);
      if (x != 0) begin
        mix(x, ddc_dop_phase[31:0] + IF_FCW * s[31:0], mi, mq);
        exp_i[chip] = mi;
        exp_q[chip] = mq;
      end
      dop_model   = dop_model + {{32{ddc_doppler_fcw[31]}}, ddc_doppler_fcw};
      theta_model = theta_model + IF_FCW + ddc_doppler_fcw;

      // dumps: strobe in cycle s - 4 began chip chip_of(s - 4)
      if (s > SKIP) begin
        if (u_dut.ddc_prompt_valid !== (chip_of(s - 4) != chip_of(s - 5)))
          fail("prompt dump not four cycles after the chip start", s);
        if (u_dut.ddc_prompt_valid) begin
          checked_dumps++;
          if (u_dut.ddc_prompt_i !== 18'(exp_i[chip_of(
                  s-5
              )]) || u_dut.ddc_prompt_q !== 18'(exp_q[chip_of(
                  s-5
              )]))
            fail($sformatf(
                 "prompt dump of chip %0d is %0d %0d, expected %0d %0d",
                 chip_of(
                     s - 5
                 ),
                 $signed(
                     u_dut.ddc_prompt_i
                 ),
                 $signed(
                     u_dut.ddc_prompt_q
                 ),
                 exp_i[chip_of(
                     s-5
                 )],
                 exp_q[chip_of(
                     s-5
                 )]
                 ), s);
        end
        if (agc_prompt_valid !== (chip_of(s - 5) != chip_of(s - 6)))
          fail("prompt chip code not five cycles after the chip start", s);
        if (agc_prompt_valid) begin
          checked_codes++;
          if (agc_prompt_i[3] !== (exp_i[chip_of(s-6)] < 0)) fail("prompt chip code sign", s);
        end
        if (agc_early_valid !== (early_of(s - 5) != early_of(s - 6)))
          fail("early chip code not five cycles after the early chip start", s);
        if (agc_early_valid) checked_early++;
        if (trk_chip_valid) begin
          checked_index++;
          if (trk_chip_index !== chip_of(s - 7) % LEN) fail("chip index", s);
        end
      end

      @(posedge clk);
      #1;
      s++;
    end
    if (checked_dumps < 2000 || checked_codes < 2000 || checked_early < 2000 || checked_index < 2000)
      fail("too few chips checked", s);
    if (epochs_seen < 1) fail("no code epoch", s);
    if (ddc_doppler_fcw !== DOP_CENTRE) fail("centre word not set", s);
    $display("%0d dumps, %0d prompt codes, %0d early codes, %0d indices, %0d epochs",
             checked_dumps, checked_codes, checked_early, checked_index, epochs_seen);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
