// Loop processor shared by the channels. One scaler moves each dump's six sums
// into the holding register of its channel, one a cycle. One engine with one
// multiplier then works through the channels round-robin, adding the dump to the
// discriminator sums and, at the end of a loop interval, running the DLL, the
// FLL-assisted Costas PLL, carrier aiding and the lock detectors. A half dump
// adds only its early and late powers and marks its interval, whose code error
// then takes the carrier's finer shift.
module gb_loop #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH*32-1:0] reg_loop0,
    input wire [NCH*32-1:0] reg_loop1,
    input wire [NCH*32-1:0] reg_loop2,
    input wire [NCH*3-1:0] seq_state,
    input wire [NCH-1:0] seq_abort,
    input wire [NCH*15-1:0] reg_sf,
    input wire [NCH*10-1:0] reg_dump_len,
    input wire [NCH*32-1:0] ddc_doppler_fcw,
    input wire [NCH-1:0] trk_dump_valid,
    input wire [NCH-1:0] trk_dump_half,
    input wire [NCH*24-1:0] trk_early_i,
    input wire [NCH*24-1:0] trk_early_q,
    input wire [NCH*24-1:0] trk_prompt_i,
    input wire [NCH*24-1:0] trk_prompt_q,
    input wire [NCH*24-1:0] trk_late_i,
    input wire [NCH*24-1:0] trk_late_q,
    output wire [NCH-1:0] loop_dop_wr_valid,
    output wire [NCH*32-1:0] loop_dop_word,
    output wire [NCH-1:0] loop_code_valid,
    output wire [NCH*32-1:0] loop_code_offset,
    output wire [NCH-1:0] loop_code_lock,
    output wire [NCH-1:0] loop_carr_lock,
    output wire [NCH-1:0] loop_abort_ack,
    output wire loop_illegal,
    output wire [NCH-1:0] loop_fault
);

  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam CH_W = (NCH > 1) ? $clog2(NCH) : 1;
  localparam REG_W = 32;
  localparam STATE_W = GB_SEQ_W;
  localparam CORR_W = GB_CORR_W;
  localparam DOP_W = GB_DOP_W;
  localparam OP_W = 16;
  localparam PROD_W = 36;
  localparam SUM_W = 42;
  localparam WIDE_W = 64;
  localparam GAIN_W = 40;
  localparam FLL_TERM_W = 52;
  localparam FREQ_W = 48;
  localparam FREQ_FRAC = 16;
  localparam CODE_FRAC = 7;
  localparam AID_SHIFT = 24;
  localparam LOCK_W = LOOP2_LOCK_FIELD_W;
  localparam COUNT_W = 8;
  localparam STEP_W = 5;
  localparam SF_W = GB_SF_W;
  localparam DUMP_LEN_W = TRK_DUMP_LEN_W;
  localparam BOOST_W = 4;
  localparam SHIFT_W = LOOP0_DUMP_SHIFT_W;
  localparam PART_W = 3;
  localparam [PART_W-1:0] PART_LAST = 3'd5;

  // engine steps
  localparam [STEP_W-1:0] STEP_HALF_END = 5'd5;
  localparam [STEP_W-1:0] STEP_POWER = 5'd9;
  localparam [STEP_W-1:0] STEP_DUMP_END = 5'd12;
  localparam [STEP_W-1:0] STEP_FREQ = 5'd20;
  localparam [STEP_W-1:0] STEP_AID = 5'd21;
  localparam [STEP_W-1:0] STEP_AID_HI_P = 5'd23;
  localparam [STEP_W-1:0] STEP_LAST = 5'd24;

  function signed [OP_W-1:0] sat16;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > 64'sd32767) sat16 = 16'sh7FFF;
      else if (value < -64'sd32768) sat16 = 16'sh8000;
      else sat16 = value[OP_W-1:0];
    end
  endfunction

  function signed [DOP_W-1:0] sat32;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > 64'sh0000_0000_7FFF_FFFF) sat32 = 32'sh7FFF_FFFF;
      else if (value < -64'sh0000_0000_8000_0000) sat32 = 32'sh8000_0000;
      else sat32 = value[DOP_W-1:0];
    end
  endfunction

  function signed [FREQ_W-1:0] sat48;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > 64'sh0000_7FFF_FFFF_FFFF) sat48 = 48'sh7FFF_FFFF_FFFF;
      else if (value < -64'sh0000_8000_0000_0000) sat48 = 48'sh8000_0000_0000;
      else sat48 = value[FREQ_W-1:0];
    end
  endfunction

  function signed [OP_W-1:0] scale_dump;
    input [CORR_W-1:0] value;
    input [LOOP0_DUMP_SHIFT_W-1:0] shift;
    reg signed [WIDE_W-1:0] wide;
    begin
      wide = {{(WIDE_W - CORR_W) {value[CORR_W-1]}}, value};
      scale_dump = sat16(wide >>> shift);
    end
  endfunction

  // Reads of per-channel state index through this function. With one channel
  // it folds to a constant zero, which keeps synthesis from reading past the
  // one-entry arrays with a one-bit index.
  function [CH_W-1:0] ch_entry;
    input [CH_W-1:0] ch;
    begin
      ch_entry = (NCH > 1) ? ch : {CH_W{1'b0}};
    end
  endfunction

  // per-channel state
  reg [NCH-1:0] hold_valid_q;
  reg [NCH-1:0] hold_half_q;
  reg [NCH-1:0] raw_half_q;
  reg [NCH-1:0] half_mark_q;
  reg signed [OP_W-1:0] hold_ei_q[0:NCH-1];
  reg signed [OP_W-1:0] hold_eq_q[0:NCH-1];
  reg signed [OP_W-1:0] hold_pi_q[0:NCH-1];
  reg signed [OP_W-1:0] hold_pq_q[0:NCH-1];
  reg signed [OP_W-1:0] hold_li_q[0:NCH-1];
  reg signed [OP_W-1:0] hold_lq_q[0:NCH-1];
  reg [NCH-1:0] raw_valid_q;
  reg [SHIFT_W-1:0] raw_shift_q[0:NCH-1];
  reg signed [OP_W-1:0] prev_pi_q[0:NCH-1];
  reg signed [OP_W-1:0] prev_pq_q[0:NCH-1];
  reg [NCH-1:0] prev_ok_q;
  reg signed [SUM_W-1:0] sum_se_q[0:NCH-1];
  reg signed [SUM_W-1:0] sum_sl_q[0:NCH-1];
  reg signed [SUM_W-1:0] sum_sp_q[0:NCH-1];
  reg signed [SUM_W-1:0] sum_sn_q[0:NCH-1];
  reg signed [SUM_W-1:0] sum_sc_q[0:NCH-1];
  reg signed [SUM_W-1:0] sum_sx_q[0:NCH-1];
  reg signed [SUM_W-1:0] power_q[0:NCH-1];
  reg [NCH-1:0] power_ok_q;
  reg signed [FREQ_W-1:0] freq_q[0:NCH-1];
  reg [COUNT_W-1:0] dump_count_q[0:NCH-1];
  reg [NCH-1:0] active_q;
  reg [NCH-1:0] dump_seen_q;
  reg [NCH-1:0] aid_seen_q;
  reg [DOP_W-1:0] aid_word_q[0:NCH-1];
  reg [NCH-1:0] ack_q;
  reg [NCH-1:0] dop_valid_q;
  reg [NCH-1:0] code_valid_q;
  reg [DOP_W-1:0] dop_word_q[0:NCH-1];
  reg [DOP_W-1:0] code_offset_q[0:NCH-1];

  // engine
  reg busy_q;
  reg [CH_W-1:0] job_ch_q;
  reg job_aid_q;
  reg job_end_q;
  reg job_half_q;
  reg [STEP_W-1:0] step_q;
  reg [CH_W-1:0] rr_q;
  reg signed [OP_W-1:0] w_ei_q;
  reg signed [OP_W-1:0] w_eq_q;
  reg signed [OP_W-1:0] w_pi_q;
  reg signed [OP_W-1:0] w_pq_q;
  reg signed [OP_W-1:0] w_li_q;
  reg signed [OP_W-1:0] w_lq_q;
  reg signed [OP_W-1:0] w_pi0_q;
  reg signed [OP_W-1:0] w_pq0_q;
  reg w_prev_ok_q;
  wire signed [PROD_W-1:0] prod_q;
  reg signed [PROD_W-1:0] cross_a_q;
  reg signed [PROD_W-1:0] cross_q;
  reg signed [PROD_W-1:0] dot_a_q;
  reg signed [GAIN_W-1:0] g_dll_q;
  reg signed [GAIN_W-1:0] g_pp_q;
  reg signed [GAIN_W-1:0] g_pi_q;
  reg signed [FLL_TERM_W-1:0] g_fll_q;
  reg signed [DOP_W-1:0] word_q;
  reg signed [PROD_W-1:0] aid_hi_q;
  wire signed [SUM_W-1:0] power_next;
  wire signed [OP_W-1:0] e_code;
  wire signed [OP_W-1:0] e_pll;
  wire signed [OP_W-1:0] e_fll;
  wire [BOOST_W-1:0] fll_boost;
  wire code_good;
  wire carr_good;
  wire [NCH-1:0] carr_hold;

  // channel status
  wire [NCH-1:0] track_state;
  wire [NCH-1:0] idle_state;
  wire [NCH-1:0] active_now;
  wire [NCH-1:0] dump_live;
  wire [NCH-1:0] capture;
  wire [NCH-1:0] aid_req;
  wire [NCH-1:0] job_req;
  genvar gc;
  generate
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_status
      wire [STATE_W-1:0] state = seq_state[gc*STATE_W+:STATE_W];
      assign track_state[gc] = (state == GB_SEQ_PULL_IN) | (state == GB_SEQ_TRACK);
      assign idle_state[gc] = (state == GB_SEQ_IDLE);
      assign active_now[gc] = track_state[gc] & ~seq_abort[gc];
      assign dump_live[gc] = trk_dump_valid[gc] & active_now[gc] & active_q[gc];
      assign capture[gc] = dump_live[gc] & dump_seen_q[gc];
      assign aid_req[gc] = ~seq_abort[gc] & ~idle_state[gc] & ~track_state[gc] & (~aid_seen_q[gc] | (ddc_doppler_fcw[gc*DOP_W+:DOP_W] != aid_word_q[gc])) & ~(busy_q & (job_ch_q == gc));
      assign job_req[gc] = (hold_valid_q[gc] & active_now[gc]) | aid_req[gc];
    end
  endgenerate

  // round-robin pick
  reg pick_valid;
  reg [CH_W-1:0] pick_ch;
  reg [CH_W:0] pick_idx;
  integer i;
  always @(*) begin
    pick_valid = 1'b0;
    pick_ch = {CH_W{1'b0}};
    for (i = NCH; i >= 1; i = i - 1) begin
      pick_idx = {1'b0, rr_q} + i[CH_W:0];
      if (pick_idx >= NCH[CH_W:0]) pick_idx = pick_idx - NCH[CH_W:0];
      if (job_req[ch_entry(pick_idx[CH_W-1:0])]) begin
        pick_valid = 1'b1;
        pick_ch = pick_idx[CH_W-1:0];
      end
    end
  end

  wire [NCH-1:0] pick_onehot;
  genvar gp;
  generate
    for (gp = 0; gp < NCH; gp = gp + 1) begin : g_pick
      assign pick_onehot[gp] = pick_valid & (pick_ch == gp);
    end
  endgenerate

  // fields of the job's channel
  wire [REG_W-1:0] loop0 = reg_loop0[ch_entry(job_ch_q)*REG_W+:REG_W];
  wire [REG_W-1:0] loop1 = reg_loop1[ch_entry(job_ch_q)*REG_W+:REG_W];
  wire [REG_W-1:0] loop2 = reg_loop2[ch_entry(job_ch_q)*REG_W+:REG_W];
  wire [LOOP_GAIN_W-1:0] gain_dll = loop0[LOOP0_DLL_GAIN_LSB+:LOOP_GAIN_W];
  wire [LOOP_GAIN_W-1:0] gain_fll = loop0[LOOP0_FLL_GAIN_LSB+:LOOP_GAIN_W];
  wire [LOOP0_DUMPS_LOG2_W-1:0] dumps_log2 = loop0[LOOP0_DUMPS_LOG2_LSB+:LOOP0_DUMPS_LOG2_W];
  wire fll_track = loop0[LOOP0_FLL_TRACK];
  wire [LOOP_GAIN_W-1:0] gain_pp = loop1[LOOP1_PLL_GAIN_P_LSB+:LOOP_GAIN_W];
  wire [LOOP_GAIN_W-1:0] gain_pi = loop1[LOOP1_PLL_GAIN_I_LSB+:LOOP_GAIN_W];
  wire [LOOP1_ERR_SHIFT_W-1:0] err_shift = loop1[LOOP1_ERR_SHIFT_LSB+:LOOP1_ERR_SHIFT_W];
  wire [LOOP1_POWER_AVG_W-1:0] power_avg = loop1[LOOP1_POWER_AVG_LSB+:LOOP1_POWER_AVG_W];
  wire [LOOP2_AID_RATIO_W-1:0] aid_ratio = loop2[LOOP2_AID_RATIO_LSB+:LOOP2_AID_RATIO_W];
  wire [LOCK_W-1:0] code_th = loop2[LOOP2_CODE_LOCK_TH_LSB+:LOCK_W];
  wire [LOCK_W-1:0] carr_th = loop2[LOOP2_CARR_LOCK_TH_LSB+:LOCK_W];
  wire [LOCK_W-1:0] lock_in = loop2[LOOP2_LOCK_IN_LSB+:LOCK_W];
  wire [LOCK_W-1:0] lock_out = loop2[LOOP2_LOCK_OUT_LSB+:LOCK_W];
  wire [STATE_W-1:0] job_state = seq_state[ch_entry(job_ch_q)*STATE_W+:STATE_W];
  wire fll_on = (job_state == GB_SEQ_PULL_IN) | (fll_track & (job_state == GB_SEQ_TRACK));
  wire [SF_W-1:0] job_sf = reg_sf[ch_entry(job_ch_q)*SF_W+:SF_W];
  wire [DUMP_LEN_W-1:0] job_dump_len = reg_dump_len[ch_entry(job_ch_q)*DUMP_LEN_W+:DUMP_LEN_W];
  wire [COUNT_W-1:0] pick_count = dump_count_q[ch_entry(pick_ch)];
  wire [LOOP0_DUMPS_LOG2_W-1:0] pick_log2 = reg_loop0[ch_entry(
      pick_ch
  )*REG_W+LOOP0_DUMPS_LOG2_LSB+:LOOP0_DUMPS_LOG2_W];
  wire [COUNT_W-1:0] pick_interval = {{(COUNT_W - 1) {1'b0}}, 1'b1} << pick_log2;
  wire pick_half = hold_half_q[ch_entry(pick_ch)];
  wire pick_ends = ((pick_count + 1'b1) == pick_interval) && !pick_half;

  // Legal-value check of the engine. A dump job that does not end an
  // interval stops after STEP_DUMP_END, a half-dump job after STEP_HALF_END,
  // and an aiding job runs only the aiding steps, so any other step of a busy
  // engine is an upset.
  wire job_ch_known = ({1'b0, job_ch_q} < NCH[CH_W:0]);
  wire rr_known = ({1'b0, rr_q} < NCH[CH_W:0]);
  wire step_bad = (step_q > STEP_LAST) || (job_aid_q && (step_q < STEP_AID)) ||
                  (!job_aid_q && !job_end_q && (step_q > STEP_DUMP_END)) ||
                  (job_half_q && (job_aid_q || job_end_q || (step_q > STEP_HALF_END)));
  wire loop_state_bad = (busy_q && step_bad) || !job_ch_known || !rr_known;

  wire cancel = busy_q & (seq_abort[ch_entry(
      job_ch_q
  )] | (~job_aid_q & ~active_now[ch_entry(
      job_ch_q
  )]));
  wire start = ~busy_q & pick_valid & ~loop_state_bad;
  wire start_dump = start & hold_valid_q[ch_entry(pick_ch)] & active_now[ch_entry(pick_ch)];

  // Scaling of a waiting dump into the holding register. A dump stays in the
  // tracking unit's outputs until the next dump, which is at least a chip away,
  // so the six sums are scaled one a cycle by one shifter, early first. The
  // shift is the one in use when the dump was taken.
  reg fill_busy_q;
  reg [CH_W-1:0] fill_ch_q;
  reg [PART_W-1:0] fill_part_q;
  reg fill_pick_valid;
  reg [CH_W-1:0] fill_pick_ch;
  reg [CORR_W-1:0] fill_raw;
  integer f;

  wire [CH_W-1:0] fill_entry = ch_entry(fill_ch_q);
  wire fill_done = fill_busy_q && (fill_part_q >= PART_LAST);

  // A fill stops when its channel goes inactive or dumps again, since the
  // sums it reads then belong to another dump.
  wire fill_drop = fill_busy_q && (!active_now[fill_entry] || !active_q[fill_entry] ||
                                   capture[fill_entry]);
  wire [NCH*CORR_W-1:0] raw_parts[0:5];

  assign raw_parts[0] = trk_early_i;
  assign raw_parts[1] = trk_early_q;
  assign raw_parts[2] = trk_prompt_i;
  assign raw_parts[3] = trk_prompt_q;
  assign raw_parts[4] = trk_late_i;
  assign raw_parts[5] = trk_late_q;

  always @(*) begin
    fill_raw = {CORR_W{1'b0}};
    for (f = 0; f < 6; f = f + 1) begin
      if (fill_part_q == f[PART_W-1:0]) fill_raw = raw_parts[f][fill_entry*CORR_W+:CORR_W];
    end
  end

  wire signed [OP_W-1:0] fill_value = scale_dump(fill_raw, raw_shift_q[fill_entry]);

  // lowest waiting channel whose holding register is free or freed now
  always @(*) begin
    fill_pick_valid = 1'b0;
    fill_pick_ch = {CH_W{1'b0}};
    for (f = NCH - 1; f >= 0; f = f - 1) begin
      if (raw_valid_q[f] && active_now[f] && active_q[f] &&
          !(fill_busy_q && (fill_ch_q == f[CH_W-1:0])) &&
          (!hold_valid_q[f] || (start_dump && (pick_ch == f[CH_W-1:0])))) begin
        fill_pick_valid = 1'b1;
        fill_pick_ch = f[CH_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy_q <= 1'b0;
      fill_ch_q   <= {CH_W{1'b0}};
      fill_part_q <= {PART_W{1'b0}};
    end else if (fill_busy_q && !fill_done && !fill_drop) begin
      fill_part_q <= fill_part_q + 1'b1;
    end else if (fill_pick_valid) begin
      fill_busy_q <= 1'b1;
      fill_ch_q   <= fill_pick_ch;
      fill_part_q <= {PART_W{1'b0}};
    end else begin
      fill_busy_q <= 1'b0;
    end
  end

  // multiplier
  gb_loop_mul u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .step(step_q),
      .ei(w_ei_q),
      .eq(w_eq_q),
      .pi(w_pi_q),
      .pq(w_pq_q),
      .li(w_li_q),
      .lq(w_lq_q),
      .pi0(w_pi0_q),
      .pq0(w_pq0_q),
      .e_code(e_code),
      .e_pll(e_pll),
      .e_fll(e_fll),
      .mant_dll(gain_dll[LOOP_GAIN_MANT_W-1:0]),
      .mant_pp(gain_pp[LOOP_GAIN_MANT_W-1:0]),
      .mant_pi(gain_pi[LOOP_GAIN_MANT_W-1:0]),
      .mant_fll(gain_fll[LOOP_GAIN_MANT_W-1:0]),
      .word(word_q),
      .aid_ratio(aid_ratio),
      .prod_q(prod_q)
  );

  // products widened for the sums
  wire signed [SUM_W-1:0] prod_wide = {{(SUM_W - PROD_W) {prod_q[PROD_W-1]}}, prod_q};
  wire signed [PROD_W-1:0] dot = dot_a_q + prod_q;
  wire signed [PROD_W-1:0] cross_signed = dot[PROD_W-1] ? -cross_q : cross_q;
  wire signed [SUM_W-1:0] cross_wide = {{(SUM_W - PROD_W) {cross_signed[PROD_W-1]}}, cross_signed};
  wire [LOOP_GAIN_EXP_W-1:0] step_exp = (step_q == 5'd16) ? gain_dll[LOOP_GAIN_W-1:LOOP_GAIN_MANT_W] : (step_q == 5'd17) ? gain_pp[LOOP_GAIN_W-1:LOOP_GAIN_MANT_W] : (step_q == 5'd18) ? gain_pi[LOOP_GAIN_W-1:LOOP_GAIN_MANT_W] : gain_fll[LOOP_GAIN_W-1:LOOP_GAIN_MANT_W];
  wire signed [GAIN_W-1:0] gain_out = {{(GAIN_W - PROD_W) {prod_q[PROD_W-1]}}, prod_q} <<< step_exp;

  // The FLL term takes the dump-length shift on top of its exponent.
  wire [BOOST_W:0] fll_exp = {1'b0, gain_fll[LOOP_GAIN_W-1:LOOP_GAIN_MANT_W]} + {1'b0, fll_boost};
  wire signed [FLL_TERM_W-1:0] fll_out = {{(FLL_TERM_W - PROD_W) {prod_q[PROD_W-1]}}, prod_q} <<< fll_exp;

  // sums of the job's channel
  wire signed [SUM_W-1:0] job_se = sum_se_q[ch_entry(job_ch_q)];
  wire signed [SUM_W-1:0] job_sl = sum_sl_q[ch_entry(job_ch_q)];
  wire signed [SUM_W-1:0] job_sp = sum_sp_q[ch_entry(job_ch_q)];
  wire signed [SUM_W-1:0] job_sn = sum_sn_q[ch_entry(job_ch_q)];
  wire signed [SUM_W-1:0] job_sc = sum_sc_q[ch_entry(job_ch_q)];
  wire signed [SUM_W-1:0] job_sx = sum_sx_q[ch_entry(job_ch_q)];
  wire signed [SUM_W-1:0] job_power = power_q[ch_entry(job_ch_q)];

  // error scaling and lock tests
  gb_loop_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .step(step_q),
      .job_end(busy_q & job_end_q),
      .job_se(job_se),
      .job_sl(job_sl),
      .job_sp(job_sp),
      .job_sn(job_sn),
      .job_sc(job_sc),
      .job_sx(job_sx),
      .job_power(job_power),
      .job_power_ok(power_ok_q[ch_entry(job_ch_q)]),
      .job_marked(half_mark_q[ch_entry(job_ch_q)]),
      .err_shift(err_shift),
      .power_avg(power_avg),
      .code_th(code_th),
      .carr_th(carr_th),
      .fll_on(fll_on),
      .sf(job_sf),
      .dump_len(job_dump_len),
      .power_next(power_next),
      .e_code_q(e_code),
      .e_pll_q(e_pll),
      .e_fll_q(e_fll),
      .fll_boost_q(fll_boost),
      .code_good_q(code_good),
      .carr_good_q(carr_good)
  );

  // carrier filter and code offset
  wire signed [FREQ_W-1:0] job_freq = freq_q[ch_entry(job_ch_q)];
  wire signed [WIDE_W-1:0] freq_sum = {{(WIDE_W - FREQ_W) {job_freq[FREQ_W-1]}}, job_freq} + {{(WIDE_W - GAIN_W) {g_pi_q[GAIN_W-1]}}, g_pi_q} + {{(WIDE_W - FLL_TERM_W) {g_fll_q[FLL_TERM_W-1]}}, g_fll_q};
  wire signed [FREQ_W-1:0] freq_new = sat48(freq_sum);
  wire signed [WIDE_W-1:0] word_sum = $signed(
      {{(WIDE_W - FREQ_W) {freq_new[FREQ_W-1]}}, freq_new} + {{(WIDE_W - GAIN_W) {g_pp_q[GAIN_W-1]}}, g_pp_q}
  ) >>> FREQ_FRAC;
  wire signed [DOP_W-1:0] word_new = sat32(word_sum);
  wire signed [WIDE_W-1:0] aid_full = ({{(WIDE_W - PROD_W) {aid_hi_q[PROD_W-1]}}, aid_hi_q} <<< OP_W) + {{(WIDE_W - PROD_W) {prod_q[PROD_W-1]}}, prod_q};
  wire signed [WIDE_W-1:0] aid_term = aid_full >>> AID_SHIFT;
  wire signed [WIDE_W-1:0] dll_term = $signed(
      {{(WIDE_W - GAIN_W) {g_dll_q[GAIN_W-1]}}, g_dll_q}
  ) >>> CODE_FRAC;
  wire signed [DOP_W-1:0] offset_new = sat32(dll_term - aid_term);

  // No FLL term in an interval that passes the carrier test, nor while the
  // carrier detector is locked or has more passing than failing intervals
  // behind it. Once the phase holds, the FLL only adds its noise, and at weak
  // signals the term of a single failing interval is enough to throw the PLL
  // out of lock.
  wire fll_held = carr_good | carr_hold[ch_entry(job_ch_q)];

  // engine sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      job_ch_q <= {CH_W{1'b0}};
      job_aid_q <= 1'b0;
      job_end_q <= 1'b0;
      job_half_q <= 1'b0;
      step_q <= {STEP_W{1'b0}};
      rr_q <= NCH[CH_W-1:0] - 1'b1;
      w_ei_q <= {OP_W{1'b0}};
      w_eq_q <= {OP_W{1'b0}};
      w_pi_q <= {OP_W{1'b0}};
      w_pq_q <= {OP_W{1'b0}};
      w_li_q <= {OP_W{1'b0}};
      w_lq_q <= {OP_W{1'b0}};
      w_pi0_q <= {OP_W{1'b0}};
      w_pq0_q <= {OP_W{1'b0}};
      w_prev_ok_q <= 1'b0;
      cross_a_q <= {PROD_W{1'b0}};
      cross_q <= {PROD_W{1'b0}};
      dot_a_q <= {PROD_W{1'b0}};
      g_dll_q <= {GAIN_W{1'b0}};
      g_pp_q <= {GAIN_W{1'b0}};
      g_pi_q <= {GAIN_W{1'b0}};
      g_fll_q <= {FLL_TERM_W{1'b0}};
      word_q <= {DOP_W{1'b0}};
      aid_hi_q <= {PROD_W{1'b0}};
    end else begin
      if (loop_state_bad) begin
        busy_q <= 1'b0;
        if (!job_ch_known) job_ch_q <= {CH_W{1'b0}};
        if (!rr_known) rr_q <= NCH[CH_W-1:0] - 1'b1;
      end else if (start) begin
        busy_q <= 1'b1;
        job_ch_q <= pick_ch;
        rr_q <= pick_ch;
        if (start_dump) begin
          job_aid_q <= 1'b0;
          job_end_q <= pick_ends;
          job_half_q <= pick_half;
          step_q <= {STEP_W{1'b0}};
          w_ei_q <= hold_ei_q[ch_entry(pick_ch)];
          w_eq_q <= hold_eq_q[ch_entry(pick_ch)];
          w_pi_q <= hold_pi_q[ch_entry(pick_ch)];
          w_pq_q <= hold_pq_q[ch_entry(pick_ch)];
          w_li_q <= hold_li_q[ch_entry(pick_ch)];
          w_lq_q <= hold_lq_q[ch_entry(pick_ch)];
          w_pi0_q <= prev_pi_q[ch_entry(pick_ch)];
          w_pq0_q <= prev_pq_q[ch_entry(pick_ch)];
          w_prev_ok_q <= prev_ok_q[ch_entry(pick_ch)];
        end else begin
          job_aid_q <= 1'b1;
          job_end_q <= 1'b0;
          job_half_q <= 1'b0;
          step_q <= STEP_AID;
          word_q <= ddc_doppler_fcw[ch_entry(pick_ch)*DOP_W+:DOP_W];
          g_dll_q <= {GAIN_W{1'b0}};
        end
      end else if (busy_q) begin
        if (cancel || (step_q == STEP_LAST) || ((step_q == STEP_DUMP_END) && !job_end_q) ||
            ((step_q == STEP_HALF_END) && job_half_q))
          busy_q <= 1'b0;
        step_q <= step_q + 1'b1;
        case (step_q)
          5'd9: cross_a_q <= prod_q;
          5'd10: cross_q <= cross_a_q - prod_q;
          5'd11: dot_a_q <= prod_q;
          5'd16: g_dll_q <= gain_out;
          5'd17: g_pp_q <= gain_out;
          5'd18: g_pi_q <= gain_out;
          5'd19: g_fll_q <= fll_held ? {FLL_TERM_W{1'b0}} : fll_out;
          STEP_FREQ: word_q <= word_new;
          STEP_AID_HI_P: aid_hi_q <= prod_q;
          default: ;
        endcase
      end
    end
  end

  // per-channel context, sums and outputs
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= {NCH{1'b0}};
      hold_half_q <= {NCH{1'b0}};
      raw_valid_q <= {NCH{1'b0}};
      raw_half_q <= {NCH{1'b0}};
      half_mark_q <= {NCH{1'b0}};
      prev_ok_q <= {NCH{1'b0}};
      power_ok_q <= {NCH{1'b0}};
      active_q <= {NCH{1'b0}};
      dump_seen_q <= {NCH{1'b0}};
      aid_seen_q <= {NCH{1'b0}};
      ack_q <= {NCH{1'b0}};
      dop_valid_q <= {NCH{1'b0}};
      code_valid_q <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        hold_ei_q[c] <= {OP_W{1'b0}};
        hold_eq_q[c] <= {OP_W{1'b0}};
        hold_pi_q[c] <= {OP_W{1'b0}};
        hold_pq_q[c] <= {OP_W{1'b0}};
        hold_li_q[c] <= {OP_W{1'b0}};
        hold_lq_q[c] <= {OP_W{1'b0}};
        raw_shift_q[c] <= {SHIFT_W{1'b0}};
        prev_pi_q[c] <= {OP_W{1'b0}};
        prev_pq_q[c] <= {OP_W{1'b0}};
        sum_se_q[c] <= {SUM_W{1'b0}};
        sum_sl_q[c] <= {SUM_W{1'b0}};
        sum_sp_q[c] <= {SUM_W{1'b0}};
        sum_sn_q[c] <= {SUM_W{1'b0}};
        sum_sc_q[c] <= {SUM_W{1'b0}};
        sum_sx_q[c] <= {SUM_W{1'b0}};
        power_q[c] <= {SUM_W{1'b0}};
        freq_q[c] <= {FREQ_W{1'b0}};
        dump_count_q[c] <= {COUNT_W{1'b0}};
        aid_word_q[c] <= {DOP_W{1'b0}};
        dop_word_q[c] <= {DOP_W{1'b0}};
        code_offset_q[c] <= {DOP_W{1'b0}};
      end
    end else begin
      dop_valid_q <= {NCH{1'b0}};
      code_valid_q <= {NCH{1'b0}};
      ack_q <= seq_abort;
      active_q <= active_now;

      // The first whole dump after activation was begun before it, mostly at
      // the code phase before the handoff, so it is dropped along with every
      // half dump ahead of it.
      dump_seen_q <= (dump_seen_q | (dump_live & ~trk_dump_half)) & active_now & active_q;

      // job start, where a half dump leaves the prompt and the count alone
      if (start_dump) begin
        hold_valid_q[pick_ch] <= 1'b0;
        if (pick_half) half_mark_q[pick_ch] <= 1'b1;
        else begin
          prev_pi_q[pick_ch] <= hold_pi_q[ch_entry(pick_ch)];
          prev_pq_q[pick_ch] <= hold_pq_q[ch_entry(pick_ch)];
          prev_ok_q[pick_ch] <= 1'b1;
          dump_count_q[pick_ch] <= pick_ends ? {COUNT_W{1'b0}} : dump_count_q[ch_entry(
              pick_ch
          )] + 1'b1;
        end
      end else if (start) begin
        aid_seen_q[pick_ch] <= 1'b1;
        aid_word_q[pick_ch] <= ddc_doppler_fcw[ch_entry(pick_ch)*DOP_W+:DOP_W];
      end

      // accumulation
      if (busy_q && !cancel && !loop_state_bad) begin
        case (step_q)
          5'd2, 5'd3: sum_se_q[job_ch_q] <= job_se + prod_wide;
          5'd4, 5'd5: sum_sl_q[job_ch_q] <= job_sl + prod_wide;
          5'd6: begin
            sum_sp_q[job_ch_q] <= job_sp + prod_wide;
            sum_sn_q[job_ch_q] <= job_sn + prod_wide;
          end
          5'd7: begin
            sum_sp_q[job_ch_q] <= job_sp + prod_wide;
            sum_sn_q[job_ch_q] <= job_sn - prod_wide;
          end
          5'd8: sum_sc_q[job_ch_q] <= job_sc + prod_wide;
          STEP_POWER:
          if (job_end_q) begin
            power_q[job_ch_q] <= power_next;
            power_ok_q[job_ch_q] <= 1'b1;
          end
          5'd12: if (w_prev_ok_q) sum_sx_q[job_ch_q] <= job_sx + cross_wide;
          STEP_FREQ: if (!job_aid_q) freq_q[job_ch_q] <= freq_new;
          STEP_LAST: begin
            code_valid_q[job_ch_q]  <= 1'b1;
            code_offset_q[job_ch_q] <= offset_new;
            if (!job_aid_q) begin
              dop_valid_q[job_ch_q] <= 1'b1;
              dop_word_q[job_ch_q] <= word_q;
              half_mark_q[job_ch_q] <= 1'b0;
              sum_se_q[job_ch_q] <= {SUM_W{1'b0}};
              sum_sl_q[job_ch_q] <= {SUM_W{1'b0}};
              sum_sp_q[job_ch_q] <= {SUM_W{1'b0}};
              sum_sn_q[job_ch_q] <= {SUM_W{1'b0}};
              sum_sc_q[job_ch_q] <= {SUM_W{1'b0}};
              sum_sx_q[job_ch_q] <= {SUM_W{1'b0}};
            end
          end
          default: ;
        endcase
      end

      // capture, fill, activation and clear, ahead of the engine
      for (c = 0; c < NCH; c = c + 1) begin
        if (capture[c]) begin
          raw_valid_q[c] <= 1'b1;
          raw_half_q[c]  <= trk_dump_half[c];
          raw_shift_q[c] <= reg_loop0[c*REG_W+LOOP0_DUMP_SHIFT_LSB+:SHIFT_W];
        end
        if (fill_busy_q && !fill_drop && (fill_ch_q == c[CH_W-1:0])) begin
          case (fill_part_q)
            3'd0: hold_ei_q[c] <= fill_value;
            3'd1: hold_eq_q[c] <= fill_value;
            3'd2: hold_pi_q[c] <= fill_value;
            3'd3: hold_pq_q[c] <= fill_value;
            3'd4: hold_li_q[c] <= fill_value;
            default: hold_lq_q[c] <= fill_value;
          endcase
          if (fill_done) begin
            hold_valid_q[c] <= 1'b1;
            hold_half_q[c]  <= raw_half_q[c];
            raw_valid_q[c]  <= 1'b0;
          end
        end
        if (active_now[c] && !active_q[c]) begin
          freq_q[c] <= {ddc_doppler_fcw[c*DOP_W+:DOP_W], {FREQ_FRAC{1'b0}}};
        end
        if (!active_now[c] || !active_q[c]) begin
          hold_valid_q[c] <= 1'b0;
          raw_valid_q[c] <= 1'b0;
          half_mark_q[c] <= 1'b0;
          prev_ok_q[c] <= 1'b0;
          sum_se_q[c] <= {SUM_W{1'b0}};
          sum_sl_q[c] <= {SUM_W{1'b0}};
          sum_sp_q[c] <= {SUM_W{1'b0}};
          sum_sn_q[c] <= {SUM_W{1'b0}};
          sum_sc_q[c] <= {SUM_W{1'b0}};
          sum_sx_q[c] <= {SUM_W{1'b0}};
          power_q[c] <= {SUM_W{1'b0}};
          power_ok_q[c] <= 1'b0;
          dump_count_q[c] <= {COUNT_W{1'b0}};
        end
        if (seq_abort[c] || track_state[c]) aid_seen_q[c] <= 1'b0;
        if (seq_abort[c] || (busy_q && (job_ch_q == c[CH_W-1:0]) && cancel)) begin
          dop_valid_q[c]  <= 1'b0;
          code_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire unused_fields = ^dumps_log2 | ^pick_onehot | ^freq_sum[WIDE_W-1:FREQ_W] | ^word_sum | ^aid_term | ^dll_term;
  // verilator lint_on UNUSEDSIGNAL

  genvar go;
  generate
    for (go = 0; go < NCH; go = go + 1) begin : g_out
      assign loop_dop_word[go*DOP_W+:DOP_W] = dop_word_q[go];
      assign loop_code_offset[go*DOP_W+:DOP_W] = code_offset_q[go];
    end
  endgenerate

  // lock detectors
  wire [NCH-1:0] lock_update;
  wire [NCH-1:0] lock_clear = ~active_now | ~active_q;
  genvar gl;
  generate
    for (gl = 0; gl < NCH; gl = gl + 1) begin : g_lock
      assign lock_update[gl] = busy_q & ~cancel & ~loop_state_bad & ~job_aid_q & (step_q == STEP_LAST) & (job_ch_q == gl);
    end
  endgenerate

  gb_loop_lock #(
      .NCH(NCH)
  ) u_lock (
      .clk(clk),
      .rst_n(rst_n),
      .clear(lock_clear),
      .update(lock_update),
      .code_good(code_good),
      .carr_good(carr_good),
      .lock_in(lock_in),
      .lock_out(lock_out),
      .code_lock_q(loop_code_lock),
      .carr_lock_q(loop_carr_lock),
      .carr_hold(carr_hold)
  );

  assign loop_dop_wr_valid = dop_valid_q;
  assign loop_code_valid = code_valid_q;
  assign loop_abort_ack = ack_q;

  // The faulted channel is the job's, or every channel where the job's own
  // index is out of range.
  wire [NCH-1:0] job_onehot = {{(NCH - 1) {1'b0}}, 1'b1} << job_ch_q;
  assign loop_illegal = loop_state_bad;
  assign loop_fault   = !loop_state_bad ? {NCH{1'b0}} : job_ch_known ? job_onehot : {NCH{1'b1}};

endmodule
