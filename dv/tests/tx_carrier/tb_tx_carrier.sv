// Return-link carrier unit against its reference model
`timescale 1ns / 1ps

// The register block's part for the carrier words: shadow and active copies,
// the pending flag, refusal while pending and the copy at car_apply.
module tb_car_regs (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input logic [1:0] wr_index,
    input logic [31:0] wr_data,
    input logic commit_wr,
    input logic car_apply,
    output logic [31:0] active[4],
    output logic [31:0] shadow[4],
    output logic pending,
    output int unsigned refused
);
  localparam logic [31:0] RESET_WORDS[4] = '{32'h0000_0000, 32'h00DD_00F0, 32'h0000_0000, 32'h0000_0000};
  localparam logic [31:0] MASKS[4] = '{32'h0000_0007, 32'h0FFF_0FFF, 32'hFFFF_FFFF, 32'h0000_0FFF};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= RESET_WORDS;
      shadow <= RESET_WORDS;
      pending <= 1'b0;
    end else begin
      if (wr_valid) begin
        if (pending) refused <= refused + 1;
        else shadow[wr_index] <= wr_data & MASKS[wr_index];
      end
      if (car_apply) begin
        active <= shadow;
        pending <= 1'b0;
      end else if (commit_wr) begin
        pending <= 1'b1;
      end
    end
  end
endmodule

module tb_tx_carrier;
  import "DPI-C" function int gb_car_ref_new(int nch);
  import "DPI-C" function void gb_car_ref_regs(int model, int en, int sign, int ch, int m, int n, int cnum,
                                               int cword, int en_shadow, int sign_shadow, int ch_shadow,
                                               int m_shadow, int n_shadow, int cnum_shadow, int pending);
  import "DPI-C" function void gb_car_ref_inputs(int model, int rst_n, int srst, int amp, int chip_on,
                                                 int chip_neg, int track, int carr_lock);
  import "DPI-C" function void gb_car_ref_doppler(int model, int ch, int word);
  import "DPI-C" function void gb_car_ref_eval_cycle(int model);
  import "DPI-C" function int gb_car_ref_check(int model, int phase, int residue, int sum_hi, int sum_lo,
                                               int src);
  import "DPI-C" function void gb_car_ref_step(int model);
  import "DPI-C" function int gb_car_ref_out(int model, int what);
  import "DPI-C" function int gb_car_ref_count(int model, int what);
  import "DPI-C" function void gb_car_ref_upset(int model, int kind);

  localparam int OUT_PHASE = 0;
  localparam int OUT_RESIDUE = 1;
  localparam int OUT_QUOT = 2;
  localparam int OUT_REM = 3;
  localparam int OUT_SRC = 4;
  localparam int OUT_DIV = 5;
  localparam int OUT_SUM_LO = 6;
  localparam int OUT_SUM_HI = 7;
  localparam int OUT_FOLLOW = 8;
  localparam int OUT_HOLD = 9;
  localparam int OUT_PENDING = 10;
  localparam int OUT_N_ZERO = 11;
  localparam int OUT_APPLY = 12;
  localparam int OUT_ILLEGAL = 13;
  localparam int OUT_DAC_I = 14;
  localparam int OUT_DAC_Q = 15;
  localparam int OUT_KIND = 16;

  localparam int CNT_CHECKS = 0;
  localparam int CNT_MODEL_ERRORS = 1;
  localparam int CNT_DUT_ERRORS = 2;
  localparam int CNT_REBASES = 3;
  localparam int CNT_RATIO_JUMPS = 4;
  localparam int CNT_JOBS = 5;
  localparam int CNT_HOLDING = 9;
  localparam int CNT_FOLLOWING = 10;
  localparam int CNT_SUM_PENDING = 11;
  localparam int CNT_N_DOWN = 12;
  localparam int CNT_ABOVE_N = 13;
  localparam int CNT_SUM_PEAK = 14;
  localparam int CNT_COLLISIONS = 15;

  localparam int WORD_CTRL = 0;
  localparam int WORD_RATIO = 1;
  localparam int WORD_CWORD = 2;
  localparam int WORD_CNUM = 3;

  // Doppler stimulus kinds
  localparam int DOP_HOLD = 0;
  localparam int DOP_LOOP = 1;
  localparam int DOP_FAST = 2;
  localparam int DOP_FULL = 3;
  localparam int DOP_RAMP = 4;

  localparam int UNITS = 2;
  localparam int SIGNALS = 18;
  localparam string SIGNAL_NAMES[SIGNALS] = '{
      "car_phase", "car_residue", "car_src_word", "car_follow", "car_hold", "car_pending", "car_n_zero",
      "car_apply", "car_illegal", "dac_i", "dac_q", "car_quot_q", "car_rem_q", "car_div_q", "car_sum_q",
      "u_car_src copies", "car_kind_q", "relation"};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic reg_tx_srst = 1'b0;
  logic [10:0] reg_tx_amp = 11'd1024;
  logic tx_chip_on = 1'b0;
  logic tx_chip_neg = 1'b0;
  logic [31:0] doppler[UNITS];
  logic [1:0] ch_track = '0;
  logic [1:0] ch_carr_lock = '0;
  logic wr_valid = 1'b0;
  logic [1:0] wr_index = '0;
  logic [31:0] wr_data = '0;
  logic commit_wr = 1'b0;

  initial begin
    doppler[0] = '0;
    doppler[1] = '0;
  end

  // register block of each unit; unit 0 has two channels, unit 1 one
  logic [31:0] active[UNITS][4];
  logic [31:0] shadow[UNITS][4];
  logic pending[UNITS];
  int unsigned refused[UNITS];
  logic car_apply[UNITS];
  logic [11:0] dac_i[UNITS];
  logic [11:0] dac_q[UNITS];
  logic [31:0] car_phase[UNITS];
  logic [11:0] car_residue[UNITS];
  logic [31:0] car_src_word[UNITS];
  logic car_follow[UNITS];
  logic car_hold[UNITS];
  logic car_pending[UNITS];
  logic car_n_zero[UNITS];
  logic car_illegal[UNITS];

  for (genvar u = 0; u < UNITS; u++) begin : g_regs
    tb_car_regs regs (
        .clk(clk),
        .rst_n(rst_n),
        .wr_valid(wr_valid),
        .wr_index(wr_index),
        .wr_data(wr_data),
        .commit_wr(commit_wr),
        .car_apply(car_apply[u]),
        .active(active[u]),
        .shadow(shadow[u]),
        .pending(pending[u]),
        .refused(refused[u])
    );
  end

  gb_tx_carrier #(
      .NCH(2)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_tx_srst(reg_tx_srst),
      .reg_tx_amp(reg_tx_amp),
      .tx_chip_on(tx_chip_on),
      .tx_chip_neg(tx_chip_neg),
      .reg_coh_en(active[0][WORD_CTRL][0]),
      .reg_coh_sign(active[0][WORD_CTRL][1]),
      .reg_coh_ch(active[0][WORD_CTRL][2]),
      .reg_coh_m(active[0][WORD_RATIO][11:0]),
      .reg_coh_n(active[0][WORD_RATIO][27:16]),
      .reg_coh_cnum(active[0][WORD_CNUM][11:0]),
      .reg_coh_cword(active[0][WORD_CWORD]),
      .reg_coh_en_shadow(shadow[0][WORD_CTRL][0]),
      .reg_coh_sign_shadow(shadow[0][WORD_CTRL][1]),
      .reg_coh_ch_shadow(shadow[0][WORD_CTRL][2]),
      .reg_coh_m_shadow(shadow[0][WORD_RATIO][11:0]),
      .reg_coh_n_shadow(shadow[0][WORD_RATIO][27:16]),
      .reg_coh_cnum_shadow(shadow[0][WORD_CNUM][11:0]),
      .reg_coh_pending(pending[0]),
      .ch_doppler_fcw({doppler[1], doppler[0]}),
      .ch_track(ch_track),
      .ch_carr_lock(ch_carr_lock),
      .car_apply(car_apply[0]),
      .dac_i(dac_i[0]),
      .dac_q(dac_q[0]),
      .car_phase(car_phase[0]),
      .car_residue(car_residue[0]),
      .car_src_word(car_src_word[0]),
      .car_follow(car_follow[0]),
      .car_hold(car_hold[0]),
      .car_pending(car_pending[0]),
      .car_n_zero(car_n_zero[0]),
      .car_illegal(car_illegal[0])
  );

  gb_tx_carrier #(
      .NCH(1)
  ) dut_one (
      .clk(clk),
      .rst_n(rst_n),
      .reg_tx_srst(reg_tx_srst),
      .reg_tx_amp(reg_tx_amp),
      .tx_chip_on(tx_chip_on),
      .tx_chip_neg(tx_chip_neg),
      .reg_coh_en(active[1][WORD_CTRL][0]),
      .reg_coh_sign(active[1][WORD_CTRL][1]),
      .reg_coh_ch(active[1][WORD_CTRL][2]),
      .reg_coh_m(active[1][WORD_RATIO][11:0]),
      .reg_coh_n(active[1][WORD_RATIO][27:16]),
      .reg_coh_cnum(active[1][WORD_CNUM][11:0]),
      .reg_coh_cword(active[1][WORD_CWORD]),
      .reg_coh_en_shadow(shadow[1][WORD_CTRL][0]),
      .reg_coh_sign_shadow(shadow[1][WORD_CTRL][1]),
      .reg_coh_ch_shadow(shadow[1][WORD_CTRL][2]),
      .reg_coh_m_shadow(shadow[1][WORD_RATIO][11:0]),
      .reg_coh_n_shadow(shadow[1][WORD_RATIO][27:16]),
      .reg_coh_cnum_shadow(shadow[1][WORD_CNUM][11:0]),
      .reg_coh_pending(pending[1]),
      .ch_doppler_fcw(doppler[0]),
      .ch_track(ch_track[0]),
      .ch_carr_lock(ch_carr_lock[0]),
      .car_apply(car_apply[1]),
      .dac_i(dac_i[1]),
      .dac_q(dac_q[1]),
      .car_phase(car_phase[1]),
      .car_residue(car_residue[1]),
      .car_src_word(car_src_word[1]),
      .car_follow(car_follow[1]),
      .car_hold(car_hold[1]),
      .car_pending(car_pending[1]),
      .car_n_zero(car_n_zero[1]),
      .car_illegal(car_illegal[1])
  );

  // registers named by the specification
  logic [31:0] quot_q[UNITS];
  logic [11:0] rem_q[UNITS];
  logic [31:0] div_q[UNITS];
  logic [39:0] sum_q[UNITS];
  logic [31:0] src_copy[UNITS][3];
  logic [3:0] kind_q[UNITS];
  always_comb begin
    quot_q[0] = dut.car_quot_q;
    rem_q[0] = dut.car_rem_q;
    div_q[0] = dut.car_div_q;
    sum_q[0] = dut.car_sum_q;
    src_copy[0][0] = dut.u_car_src.copy0;
    src_copy[0][1] = dut.u_car_src.copy1;
    src_copy[0][2] = dut.u_car_src.copy2;
    kind_q[0] = dut.car_kind_q;
    quot_q[1] = dut_one.car_quot_q;
    rem_q[1] = dut_one.car_rem_q;
    div_q[1] = dut_one.car_div_q;
    sum_q[1] = dut_one.car_sum_q;
    src_copy[1][0] = dut_one.u_car_src.copy0;
    src_copy[1][1] = dut_one.u_car_src.copy1;
    src_copy[1][2] = dut_one.u_car_src.copy2;
    kind_q[1] = dut_one.car_kind_q;
  end

  int model[UNITS];
  longint unsigned cycle = 0;
  longint unsigned compared = 0;
  longint unsigned out_of_reset = 0;
  int unsigned test_errors = 0;
  int unsigned mismatches[UNITS][SIGNALS];
  int unsigned reported = 0;
  int unsigned rng = 32'h2545_F491;

  // spec checks outside the model
  int unsigned reset_pairs = 0;
  int unsigned reset_pair_errors = 0;
  int unsigned commit_latency_max[UNITS];
  int unsigned commit_late[UNITS];
  int unsigned residue_errors = 0;
  int unsigned sum_bound_errors = 0;
  longint unsigned n_zero_cycles = 0;
  int unsigned resets_mid_job[2] = '{0, 0};
  int unsigned resets_sum_pending[2] = '{0, 0};
  int unsigned resets_commit_pending[2] = '{0, 0};
  longint unsigned above_n_cycles = 0;
  bit ratio_seen[string];

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return range == 0 ? 0 : rnd() % range;
  endfunction

  // Stop after a screenful, since a broken unit differs in every cycle.
  localparam int unsigned ERROR_LIMIT = 200;

  function automatic void fail(string text);
    test_errors++;
    $error("%s", text);
    if (test_errors >= ERROR_LIMIT) $fatal(1, "test failed with %0d errors, stopped", test_errors);
  endfunction

  // ----------------------------------------------------------------------
  // comparison with the model, in the middle of every cycle

  localparam int unsigned MISMATCH_LIMIT = 1000;
  int unsigned mismatch_total = 0;

  function automatic void compare(int u, int index, longint seen, longint expected);
    if (seen == expected) return;
    mismatches[u][index]++;
    mismatch_total++;
    if (reported < 30) begin
      reported++;
      $error("cycle %0d unit %0d: %s is 0x%0h, model 0x%0h (SRST %b, cycles out of reset %0d)", cycle, u,
             SIGNAL_NAMES[index], seen, expected, reg_tx_srst, out_of_reset);
    end
    if (mismatch_total >= MISMATCH_LIMIT) $fatal(1, "%0d mismatches with the model, stopped", mismatch_total);
  endfunction

  // |S| < 108 (2^32 - 1)
  localparam longint SUM_BOUND = 64'd108 * 64'hFFFF_FFFF;

  function automatic longint magnitude(logic [39:0] value);
    longint x;
    x = longint'($signed(value));
    return x < 0 ? -x : x;
  endfunction

  function automatic longint word(int u, int what);
    return longint'(gb_car_ref_out(model[u], what)) & 64'hFFFF_FFFF;
  endfunction

  logic prev_rst_n = 1'b0;
  logic prev_srst = 1'b0;
  logic [3:0] prev_kind = '0;
  logic [39:0] prev_sum = '0;
  logic prev_pending = 1'b0;
  logic [10:0] release_amp = '0;
  logic release_chip_on = 1'b0;
  logic release_soft = 1'b0;
  logic release_chip_neg = 1'b0;
  int release_age = 99;
  int unsigned pending_age[UNITS];
  int upset_kind[UNITS] = '{0, 0};
  bit latency_void[UNITS] = '{1'b0, 1'b0};
  int upset_copy[UNITS] = '{-1, -1};
  int unsigned illegal_pulses[UNITS] = '{0, 0};

  always @(negedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      logic [31:0] act[4];
      logic [31:0] sh[4];
      int rel;
      act = active[u];
      sh = shadow[u];
      gb_car_ref_regs(model[u], act[WORD_CTRL][0], act[WORD_CTRL][1], act[WORD_CTRL][2], act[WORD_RATIO][11:0],
                      act[WORD_RATIO][27:16], act[WORD_CNUM][11:0], act[WORD_CWORD], sh[WORD_CTRL][0],
                      sh[WORD_CTRL][1], sh[WORD_CTRL][2], sh[WORD_RATIO][11:0], sh[WORD_RATIO][27:16],
                      sh[WORD_CNUM][11:0], pending[u]);
      gb_car_ref_inputs(model[u], rst_n, reg_tx_srst, reg_tx_amp, tx_chip_on, tx_chip_neg,
                        u == 0 ? ch_track : {1'b0, ch_track[0]}, u == 0 ? ch_carr_lock : {1'b0, ch_carr_lock[0]});
      gb_car_ref_doppler(model[u], 0, doppler[0]);
      gb_car_ref_doppler(model[u], 1, doppler[1]);
      if (upset_kind[u] != 0) begin
        gb_car_ref_upset(model[u], upset_kind[u]);
        upset_kind[u] = 0;
      end
      gb_car_ref_eval_cycle(model[u]);
      if (rst_n === 1'b1 && word(u, OUT_ILLEGAL) != 0) illegal_pulses[u]++;

      // the cycle in which rst_n falls is left out, as an asynchronous
      // reset clears the registers within it
      if (rst_n === 1'b1) begin
        compare(u, 0, car_phase[u], word(u, OUT_PHASE));
        compare(u, 1, car_residue[u], word(u, OUT_RESIDUE));
        compare(u, 2, car_src_word[u], word(u, OUT_SRC));
        compare(u, 3, car_follow[u], word(u, OUT_FOLLOW));
        compare(u, 4, car_hold[u], word(u, OUT_HOLD));
        compare(u, 5, car_pending[u], word(u, OUT_PENDING));
        compare(u, 6, car_n_zero[u], word(u, OUT_N_ZERO));
        compare(u, 7, car_apply[u], word(u, OUT_APPLY));
        compare(u, 8, car_illegal[u], word(u, OUT_ILLEGAL));
        compare(u, 9, dac_i[u], word(u, OUT_DAC_I) & 12'hFFF);
        compare(u, 10, dac_q[u], word(u, OUT_DAC_Q) & 12'hFFF);
        compare(u, 11, quot_q[u], word(u, OUT_QUOT));
        compare(u, 12, rem_q[u], word(u, OUT_REM));
        compare(u, 13, div_q[u], word(u, OUT_DIV));
        compare(u, 14, sum_q[u], (word(u, OUT_SUM_HI) << 32) | word(u, OUT_SUM_LO));
        for (int c = 0; c < 3; c++) if (c != upset_copy[u]) compare(u, 15, src_copy[u][c], word(u, OUT_SRC));
        upset_copy[u] = -1;
        compare(u, 16, kind_q[u], word(u, OUT_KIND));
      end
      rel = gb_car_ref_check(model[u], car_phase[u], car_residue[u], 32'(sum_q[u][39:32]), sum_q[u][31:0],
                             car_src_word[u]);
      if (rel != 0 && rst_n === 1'b1) begin
        if (rel & 2) compare(u, 17, 1, 0);
        if (rel & 1) fail($sformatf("cycle %0d unit %0d: the model breaks its own phase relation", cycle, u));
      end
      gb_car_ref_step(model[u]);

      // bounds of the specification, on the DUT's values
      if (rst_n === 1'b1) begin
        if (car_residue[u] > 12'd4094) residue_errors++;
        if (magnitude(sum_q[u]) >= SUM_BOUND) sum_bound_errors++;
        if (car_residue[u] >= active[u][WORD_RATIO][27:16] && active[u][WORD_RATIO][27:16] != 0) above_n_cycles++;
        // an illegal job kind may abort the commit job, which then runs again
        if (word(u, OUT_ILLEGAL) != 0) latency_void[u] = 1'b1;
        if (pending[u] === 1'b1 && !reg_tx_srst) begin
          pending_age[u]++;
          if (car_apply[u] === 1'b1 && !latency_void[u]) begin
            if (pending_age[u] > commit_latency_max[u]) commit_latency_max[u] = pending_age[u];
            if (pending_age[u] > 107) commit_late[u]++;
          end
        end else begin
          pending_age[u] = 0;
          latency_void[u] = 1'b0;
        end
      end else begin
        pending_age[u] = 0;
        latency_void[u] = 1'b0;
      end
    end
    if (rst_n === 1'b1) begin
      compared++;
      if (active[0][WORD_RATIO][27:16] == 0) n_zero_cycles++;
    end

    // resets that meet a job, an error sum or a pending commit (0 hard, 1 soft)
    if (prev_rst_n && !prev_srst && (!rst_n || reg_tx_srst)) begin
      int hard;
      hard = !rst_n ? 0 : 1;
      if (prev_kind != 0) resets_mid_job[hard]++;
      if (prev_sum != 0) resets_sum_pending[hard]++;
      if (prev_pending) resets_commit_pending[hard]++;
    end
    prev_kind = kind_q[0];
    prev_sum = sum_q[0];
    prev_pending = pending[0];

    // The first sample after a reset has the phase-0 table values, so the
    // pair is (+-A, 0) from the amplitude and chip of the first cycle out.
    if (rst_n === 1'b1 && !reg_tx_srst && (!prev_rst_n || prev_srst)) begin
      release_age = 0;
      release_soft = prev_rst_n;
      release_amp = reg_tx_amp;
      release_chip_on = tx_chip_on;
      release_chip_neg = tx_chip_neg;
    end else if (release_age == 0) begin
      release_age = 1;
      if (rst_n === 1'b1) begin
        logic signed [11:0] expected_i;
        expected_i = !release_chip_on ? 12'sd0 : release_chip_neg ? -$signed({1'b0, release_amp}) :
            $signed({1'b0, release_amp});
        for (int u = 0; u < UNITS; u++) begin
          reset_pairs++;
          if (dac_i[u] !== expected_i || dac_q[u] !== 12'd0) begin
            reset_pair_errors++;
            if (reset_pair_errors <= 5)
              $error("cycle %0d unit %0d: first sample after a %s reset is (%0d, %0d), (%0d, 0) expected", cycle, u,
                     release_soft ? "soft" : "hard", $signed(dac_i[u]), $signed(dac_q[u]), expected_i);
          end
        end
      end
    end else begin
      release_age = 2;
    end
    prev_rst_n = rst_n;
    prev_srst = reg_tx_srst;
    out_of_reset = (rst_n !== 1'b1 || reg_tx_srst) ? 0 : out_of_reset + 1;
    cycle++;
  end

  // ----------------------------------------------------------------------
  // stimulus of the receive channels, the chip and the amplitude

  int dop_kind[2] = '{DOP_LOOP, DOP_LOOP};
  int unsigned dop_period[2] = '{20, 20};
  int unsigned dop_step[2] = '{1000, 1000};
  int dop_rate[2] = '{0, 0};
  int unsigned dop_count[2] = '{0, 0};
  int unsigned lock_drop[2] = '{0, 0};
  int unsigned chip_len = 12;
  int unsigned chip_count = 0;
  bit chip_free = 1'b1;
  bit amp_free = 1'b1;
  int dop_bump = 0;

  always @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      logic [31:0] next;
      next = doppler[c];
      case (dop_kind[c])
        DOP_LOOP: begin
          if (dop_count[c] == 0) begin
            next = doppler[c] + 32'(int'(pick(2 * dop_step[c] + 1)) - int'(dop_step[c]));
            dop_count[c] = 1 + pick(dop_period[c]);
          end else begin
            dop_count[c]--;
          end
        end
        DOP_FAST: next = rnd();
        DOP_FULL: begin
          if (dop_count[c] == 0) begin
            case (pick(4))
              0: next = 32'h7FFF_FFFF;
              1: next = 32'h8000_0000;
              2: next = 32'h0000_0000;
              default: next = doppler[c] ^ 32'h8000_0000;
            endcase
            dop_count[c] = pick(dop_period[c]);
          end else begin
            dop_count[c]--;
          end
        end
        DOP_RAMP: next = doppler[c] + 32'(dop_rate[c]);
        default: ;
      endcase
      next = next + 32'(dop_bump);
      doppler[c] <= next;
      if (lock_drop[c] != 0 && pick(lock_drop[c]) == 0) begin
        ch_carr_lock[c] <= ~ch_carr_lock[c];
        if (pick(4) == 0) ch_track[c] <= ~ch_track[c];
      end
    end
    dop_bump = 0;
    if (chip_free) begin
      if (chip_count == 0) begin
        tx_chip_neg <= rnd() & 1;
        if (pick(200) == 0) tx_chip_on <= ~tx_chip_on;
        chip_count = pick(chip_len);
      end else begin
        chip_count--;
      end
    end
    if (amp_free && pick(3000) == 0) begin
      case (pick(4))
        0: reg_tx_amp <= 11'd2047;
        1: reg_tx_amp <= 11'd0;
        default: reg_tx_amp <= 11'(rnd());
      endcase
    end
  end

  task automatic set_doppler(int c, int kind, int unsigned period = 20, int unsigned step = 1000, int rate = 0);
    dop_kind[c] = kind;
    dop_period[c] = period;
    dop_step[c] = step;
    dop_rate[c] = rate;
    dop_count[c] = 0;
  endtask

  task automatic set_lock(int c, bit on, int unsigned flap = 0);
    @(posedge clk);
    ch_track[c] <= on;
    ch_carr_lock[c] <= on;
    lock_drop[c] = flap;
  endtask

  // ----------------------------------------------------------------------
  // software: word writes, COMMIT, resets

  task automatic write_word(int index, logic [31:0] value);
    @(posedge clk);
    wr_valid <= 1'b1;
    wr_index <= 2'(index);
    wr_data <= value;
    @(posedge clk);
    wr_valid <= 1'b0;
  endtask

  task automatic write_commit();
    @(posedge clk);
    commit_wr <= 1'b1;
    @(posedge clk);
    commit_wr <= 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_clear(int limit = 400);
    int waited = 0;
    while ((pending[0] === 1'b1 || pending[1] === 1'b1) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  typedef struct {
    bit en;
    bit sign;
    bit ch;
    int m;
    int n;
    int k;
    logic [31:0] c;
  } setting_t;

  function automatic setting_t setting(bit en, bit sign, bit ch, int m, int n, int k, logic [31:0] c);
    setting_t s;
    s.en = en;
    s.sign = sign;
    s.ch = ch;
    s.m = m;
    s.n = n;
    s.k = k;
    s.c = c;
    return s;
  endfunction

  // writes of the four words gap cycles apart, then COMMIT
  task automatic configure(setting_t s, int gap = 14, bit wait_first = 1'b1);
    if (wait_first) wait_clear();
    write_word(WORD_CTRL, {29'd0, s.ch, s.sign, s.en});
    idle(gap - 2);
    write_word(WORD_RATIO, {4'd0, 12'(s.n), 4'd0, 12'(s.m)});
    idle(gap - 2);
    write_word(WORD_CWORD, s.c);
    idle(gap - 2);
    write_word(WORD_CNUM, {20'd0, 12'(s.k)});
    idle(gap - 2);
    write_commit();
    ratio_seen[$sformatf("%0d/%0d", s.m, s.n)] = 1'b1;
  endtask

  task automatic hard_reset(int cycles = 4);
    @(posedge clk);
    rst_n <= 1'b0;
    wr_valid <= 1'b0;
    commit_wr <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic soft_reset(int cycles);
    @(posedge clk);
    reg_tx_srst <= 1'b1;
    repeat (cycles) @(posedge clk);
    reg_tx_srst <= 1'b0;
  endtask

  // A register change in the first cycle out of reset: an amplitude, a
  // shadow word, a COMMIT or the chip, chosen at random.
  task automatic first_cycle_change();
    case (pick(4))
      0: reg_tx_amp <= 11'(rnd());
      1: begin
        wr_valid <= 1'b1;
        wr_index <= 2'(pick(4));
        wr_data <= rnd();
        @(posedge clk);
        wr_valid <= 1'b0;
      end
      2: begin
        commit_wr <= 1'b1;
        @(posedge clk);
        commit_wr <= 1'b0;
      end
      default: begin
        tx_chip_on <= 1'b1;
        tx_chip_neg <= rnd() & 1;
      end
    endcase
  endtask

  // ----------------------------------------------------------------------
  // settings

  localparam int RATIOS = 6;
  localparam int RATIO_M[RATIOS] = '{240, 880, 240, 880, 3344, 3599};
  localparam int RATIO_N[RATIOS] = '{221, 221, 749, 749, 749, 3344};

  function automatic int numerator(int n);
    case (pick(4))
      0: return 0;
      1: return n > 1 ? 1 : 0;
      2: return n > 0 ? n - 1 : 0;
      default: return n > 0 ? int'(pick(n)) : 0;
    endcase
  endfunction

  function automatic setting_t random_setting();
    int n, m;
    case (pick(12))
      0: begin m = pick(4096); n = 1; end
      1: begin m = pick(4096); n = 0; end
      2: begin m = 0; n = 1 + pick(4095); end
      3: begin m = 4095; n = 4095; end
      4: begin m = pick(4096); n = pick(4096); end
      default: begin
        int r;
        r = pick(RATIOS);
        m = RATIO_M[r];
        n = RATIO_N[r];
      end
    endcase
    return setting(pick(6) != 0, rnd() & 1, rnd() & 1, m, n, numerator(n), rnd());
  endfunction

  // ----------------------------------------------------------------------
  // sections

  // S band with 240/221 and X band with 880/749, from the frequency plan
  task automatic plan_section();
    set_lock(0, 1'b1);
    set_lock(1, 1'b1);
    set_doppler(0, DOP_LOOP, 40, 1000);
    set_doppler(1, DOP_RAMP, 1, 0, 37);
    configure(setting(1'b1, 1'b1, 1'b0, 240, 221, 158, 32'h1BB7_05CA));
    idle(30000);
    configure(setting(1'b1, 1'b1, 1'b1, 880, 749, 112, 32'h1EF5_3BD0));
    idle(30000);
  endtask

  // every CCSDS ratio with both signs and three numerators, each with
  // every Doppler kind
  task automatic ratio_section(int cycles_each);
    for (int r = 0; r < RATIOS; r++) begin
      for (int sign = 0; sign < 2; sign++) begin
        for (int kind = 0; kind < 3; kind++) begin
          int k;
          k = kind == 0 ? 0 : kind == 1 ? 1 : RATIO_N[r] - 1;
          configure(setting(1'b1, 1'(sign), 1'(pick(2)), RATIO_M[r], RATIO_N[r], k, rnd()));
          set_doppler(0, DOP_LOOP, 1 + pick(60), 1 + pick(5000));
          set_doppler(1, DOP_FAST);
          idle(cycles_each / 4);
          set_doppler(0, DOP_FULL, 1 + pick(300));
          idle(cycles_each / 4);
          set_doppler(0, DOP_RAMP, 1, 0, int'(rnd()) >>> 12);
          set_doppler(1, DOP_HOLD);
          idle(cycles_each / 4);
          set_doppler(0, DOP_HOLD);
          idle(cycles_each / 4);
        end
      end
    end
  endtask

  // N = 1, N = 0, M = 0 and M = N = 4,095
  task automatic edge_section(int cycles_each);
    setting_t edges[5];
    edges[0] = setting(1'b1, 1'b0, 1'b0, 3599, 1, 0, rnd());
    edges[1] = setting(1'b1, 1'b1, 1'b0, 880, 0, 17, rnd());
    edges[2] = setting(1'b1, 1'b0, 1'b1, 0, 749, 748, rnd());
    edges[3] = setting(1'b1, 1'b1, 1'b0, 4095, 4095, 4094, rnd());
    edges[4] = setting(1'b1, 1'b0, 1'b0, 4095, 4095, 1, rnd());
    set_lock(0, 1'b1, 5000);
    set_lock(1, 1'b1, 5000);
    foreach (edges[i]) begin
      configure(edges[i]);
      set_doppler(0, DOP_LOOP, 30, 3000);
      set_doppler(1, DOP_FULL, 200);
      idle(cycles_each / 2);
      set_doppler(0, DOP_FAST);
      set_doppler(1, DOP_LOOP, 5, 100000);
      idle(cycles_each / 2);
    end
    set_lock(0, 1'b1);
    set_lock(1, 1'b1);
  endtask

  // commits while holding, while following, in mid-division with S pending,
  // two within 80 cycles, and writes in quick succession
  task automatic commit_section(int rounds);
    for (int i = 0; i < rounds; i++) begin
      setting_t s;
      s = random_setting();
      if (s.n == 0 && pick(2) == 0) s.n = RATIO_N[pick(RATIOS)];
      case (pick(5))
        0: begin
          // holding: the followed channel out of lock at the commit
          set_lock(int'(active[0][WORD_CTRL][2]), 1'b0);
          set_lock(0, 1'b0);
          configure(s);
          idle(pick(200));
          set_lock(0, 1'b1);
          set_lock(1, 1'b1);
        end
        1: begin
          // following, with a word that changes every cycle
          set_doppler(0, DOP_FAST);
          set_doppler(1, DOP_FAST);
          configure(s, 2);
        end
        2: begin
          // mid-division: COMMIT lands while a job runs and S is not 0
          set_doppler(0, DOP_LOOP, 3, 200000);
          set_doppler(1, DOP_LOOP, 3, 200000);
          idle(pick(54));
          configure(s, 14);
        end
        3: begin
          // two within 80 cycles: the second set is refused while pending
          configure(s, 14);
          idle(pick(60));
          configure(random_setting(), 2, 1'b0);
        end
        default: begin
          configure(s, 14);
        end
      endcase
      idle(100 + pick(3000));
    end
  endtask

  // A commit that lowers N below the residue: run at N = 4,095 until the
  // residue is large, then commit a narrow N.
  task automatic lower_n_section(int rounds);
    set_lock(0, 1'b1);
    set_doppler(0, DOP_LOOP, 10, 4000);
    for (int i = 0; i < rounds; i++) begin
      int narrow;
      configure(setting(1'b1, 1'(pick(2)), 1'b0, 1 + pick(4095), 4095, pick(4095), rnd()));
      wait_clear();
      while (car_residue[0] < 12'd3000) @(posedge clk);
      narrow = 1 + pick(40);
      configure(setting(1'b1, 1'(pick(2)), 1'b0, pick(4096), narrow, numerator(narrow), rnd()), 2);
      idle(3000);
    end
  endtask

  // CH moves by one commit while the channel left behind loses lock, with
  // the new channel in and out of lock at the job start
  task automatic switch_section(int rounds);
    for (int i = 0; i < rounds; i++) begin
      bit from;
      from = active[0][WORD_CTRL][2];
      set_lock(0, 1'b1);
      set_lock(1, 1'b1);
      set_doppler(0, DOP_LOOP, 8, 20000);
      set_doppler(1, DOP_LOOP, 8, 20000);
      idle(500);
      fork
        configure(setting(1'b1, 1'(pick(2)), ~from, RATIO_M[pick(RATIOS)], RATIO_N[pick(RATIOS)], 1, rnd()), 2);
        begin
          idle(8 + pick(60));
          set_lock(int'(from), 1'b0);
        end
        begin
          if (pick(3) == 0) set_lock(int'(~from), 1'b0);
          idle(pick(120));
          set_lock(int'(~from), 1'b1);
        end
      join
      idle(2000);
    end
    set_lock(0, 1'b1);
    set_lock(1, 1'b1);
  endtask

  // soft resets in mid-job, with S pending and with a commit pending, hard
  // resets in mid-traffic, each followed by a change in the first cycle out
  task automatic reset_section(int rounds);
    for (int i = 0; i < rounds; i++) begin
      set_doppler(0, pick(2) ? DOP_FAST : DOP_LOOP, 4, 50000);
      set_doppler(1, DOP_LOOP, 4, 50000);
      case (pick(4))
        0: begin
          idle(pick(300));
          soft_reset(1 + pick(3));
        end
        1: begin
          configure(random_setting(), 2);
          idle(pick(100));
          chip_free = pick(2);
          soft_reset(1 + pick(20));
          chip_free = 1'b1;
        end
        2: begin
          idle(pick(300));
          hard_reset(1 + pick(6));
        end
        default: begin
          configure(random_setting(), 14);
          idle(pick(60));
          hard_reset(1 + pick(3));
        end
      endcase
      first_cycle_change();
      idle(pick(4000));
      if (pick(2) == 0) begin
        configure(random_setting(), 14);
        idle(2000);
      end
    end
  endtask

  // Upsets: an illegal job kind, which must pulse car_illegal and free the
  // engine without a load, and one copy of the followed word, which the
  // vote hides at once.
  localparam int ILLEGAL_KINDS[11] = '{3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15};

  task automatic upset_section(int rounds);
    set_lock(0, 1'b1);
    set_lock(1, 1'b1);
    for (int i = 0; i < rounds; i++) begin
      int u;
      u = pick(UNITS);
      set_doppler(0, DOP_LOOP, 4, 50000);
      if (pick(3) == 0) configure(random_setting(), 2);
      idle(pick(2000));
      if (pick(4) != 0) for (int wait_cycles = 0; wait_cycles < 200 && kind_q[u] == 0; wait_cycles++) @(posedge clk);
      idle(pick(50));
      @(posedge clk);
      #1;
      if (pick(3) != 0) begin
        upset_kind[u] = ILLEGAL_KINDS[pick(11)];
        if (u == 0) dut.car_kind_q = 4'(upset_kind[u]);
        else dut_one.car_kind_q = 4'(upset_kind[u]);
      end else begin
        upset_copy[u] = pick(3);
        case ({u[0], 2'(upset_copy[u])})
          3'b000: dut.u_car_src.copy0 = ~dut.u_car_src.copy0;
          3'b001: dut.u_car_src.copy1 = ~dut.u_car_src.copy1;
          3'b010: dut.u_car_src.copy2 = ~dut.u_car_src.copy2;
          3'b100: dut_one.u_car_src.copy0 = ~dut_one.u_car_src.copy0;
          3'b101: dut_one.u_car_src.copy1 = ~dut_one.u_car_src.copy1;
          default: dut_one.u_car_src.copy2 = ~dut_one.u_car_src.copy2;
        endcase
      end
      idle(200);
    end
  endtask

  // A job that starts in the cycle in which the refresh counter wraps
  // (2^16 - 1 cycles after a reset) with the engine quiet otherwise. The
  // wrap must still set the refresh flag, so a refresh job follows.
  task automatic refresh_section(int rounds);
    for (int i = 0; i < rounds; i++) begin
      set_doppler(0, DOP_HOLD);
      set_doppler(1, DOP_HOLD);
      set_lock(0, 1'b1);
      set_lock(1, 1'b1);
      if (i % 2 == 0) hard_reset(1 + pick(3));
      else soft_reset(1 + pick(3));
      if (i % 4 >= 2) configure(setting(1'b1, 1'(pick(2)), 1'(pick(2)), RATIO_M[pick(RATIOS)], RATIO_N[pick(RATIOS)],
                                        1, rnd()));
      while (out_of_reset != 65533) @(posedge clk);
      if (i % 4 < 2) begin
        @(posedge clk);
        commit_wr <= 1'b1;
        @(posedge clk);
        commit_wr <= 1'b0;
      end else begin
        dop_bump = 1;
      end
      idle(400);
    end
  endtask

  // everything at random
  task automatic soak_section(longint unsigned cycles);
    longint unsigned stop;
    stop = cycle + cycles;
    while (cycle < stop) begin
      int c;
      c = pick(2);
      case (pick(10))
        0: set_doppler(c, DOP_FAST);
        1: set_doppler(c, DOP_FULL, 1 + pick(400));
        2: set_doppler(c, DOP_RAMP, 1, 0, int'(rnd()) >>> (4 + pick(24)));
        3: set_doppler(c, DOP_HOLD);
        default: set_doppler(c, DOP_LOOP, 1 + pick(200), 1 + pick(1 << pick(24)));
      endcase
      case (pick(8))
        0: set_lock(c, 1'b0);
        1: set_lock(c, 1'b1, 1000 + pick(20000));
        default: set_lock(c, 1'b1);
      endcase
      case (pick(40))
        0: begin
          soft_reset(1 + pick(10));
          first_cycle_change();
        end
        1: begin
          hard_reset(1 + pick(4));
          first_cycle_change();
        end
        default: ;
      endcase
      if (pick(3) == 0) configure(random_setting(), pick(2) ? 14 : 2, pick(4) != 0);
      idle(200 + pick(40000));
    end
  endtask

  // ----------------------------------------------------------------------

  initial begin
    longint unsigned soak;
    int unsigned seed;
    longint unsigned min_checks;

    seed = $urandom;
    rng = seed | 1;
    soak = 9500000;
    min_checks = 10000000;
    void'($value$plusargs("soak=%d", soak));
    void'($value$plusargs("min_checks=%d", min_checks));
    for (int u = 0; u < UNITS; u++) begin
      model[u] = gb_car_ref_new(u == 0 ? 2 : 1);
      commit_latency_max[u] = 0;
      commit_late[u] = 0;
      pending_age[u] = 0;
    end

    hard_reset();
    tx_chip_on <= 1'b1;
    first_cycle_change();
    idle(1000);

    $display("cycle %0d: frequency plan", cycle);
    plan_section();
    $display("cycle %0d: CCSDS ratios", cycle);
    ratio_section(8000);
    $display("cycle %0d: N = 1, N = 0, M = 0, M = N = 4,095", cycle);
    edge_section(20000);
    $display("cycle %0d: commits", cycle);
    commit_section(200);
    $display("cycle %0d: N lowered below the residue", cycle);
    lower_n_section(20);
    $display("cycle %0d: channel switches", cycle);
    switch_section(40);
    $display("cycle %0d: resets", cycle);
    reset_section(200);
    $display("cycle %0d: upsets", cycle);
    upset_section(100);
    $display("cycle %0d: job starts at the refresh counter's wrap", cycle);
    refresh_section(8);
    $display("cycle %0d: random soak of %0d cycles", cycle, soak);
    soak_section(soak);
    idle(200);

    // results
    $display("compared %0d cycles of each unit, %0d of them with N = 0", compared, n_zero_cycles);
    for (int u = 0; u < UNITS; u++)
      $display("unit %0d: relation checked in %0d cycles, re-based %0d times", u,
               gb_car_ref_count(model[u], CNT_CHECKS), gb_car_ref_count(model[u], CNT_REBASES));
    for (int u = 0; u < UNITS; u++) begin
      $display("unit %0d: jobs commit %0d, compare %0d, repayment %0d, refresh %0d", u,
               gb_car_ref_count(model[u], CNT_JOBS), gb_car_ref_count(model[u], CNT_JOBS + 1),
               gb_car_ref_count(model[u], CNT_JOBS + 2), gb_car_ref_count(model[u], CNT_JOBS + 3));
      $display("unit %0d: commits holding %0d, following %0d, with S pending %0d, lowering N below r %0d", u,
               gb_car_ref_count(model[u], CNT_HOLDING), gb_car_ref_count(model[u], CNT_FOLLOWING),
               gb_car_ref_count(model[u], CNT_SUM_PENDING), gb_car_ref_count(model[u], CNT_N_DOWN));
      $display("unit %0d: %0d cycles with r >= N, peak |S| %0d * 256, longest commit wait %0d, refused writes %0d",
               u, gb_car_ref_count(model[u], CNT_ABOVE_N), gb_car_ref_count(model[u], CNT_SUM_PEAK),
               commit_latency_max[u], refused[u]);
      $display("unit %0d: %0d job starts in the cycle of the refresh counter's wrap", u,
               gb_car_ref_count(model[u], CNT_COLLISIONS));
      for (int i = 0; i < SIGNALS; i++)
        if (mismatches[u][i] != 0) fail($sformatf("unit %0d: %0d cycles with %s off the model", u, mismatches[u][i],
                                                  SIGNAL_NAMES[i]));
      if (gb_car_ref_count(model[u], CNT_COLLISIONS) < 4)
        fail($sformatf("unit %0d: only %0d job starts at the refresh counter's wrap", u,
                       gb_car_ref_count(model[u], CNT_COLLISIONS)));
      if (gb_car_ref_count(model[u], CNT_RATIO_JUMPS) != 0)
        fail($sformatf("unit %0d: active ratio changed outside a commit", u));
      if (commit_late[u] != 0) fail($sformatf("unit %0d: %0d commits applied more than 108 cycles after COMMIT", u,
                                              commit_late[u]));
      if (gb_car_ref_count(model[u], CNT_JOBS) < 100 || gb_car_ref_count(model[u], CNT_HOLDING) == 0 ||
          gb_car_ref_count(model[u], CNT_FOLLOWING) == 0 || gb_car_ref_count(model[u], CNT_SUM_PENDING) == 0 ||
          gb_car_ref_count(model[u], CNT_JOBS + 2) == 0 || gb_car_ref_count(model[u], CNT_JOBS + 3) == 0)
        fail($sformatf("unit %0d: a commit or job kind the run must reach was not reached", u));
    end
    $display("%0d distinct ratios committed", ratio_seen.num());
    for (int r = 0; r < RATIOS; r++)
      if (!ratio_seen.exists($sformatf("%0d/%0d", RATIO_M[r], RATIO_N[r])))
        fail($sformatf("ratio %0d/%0d never committed", RATIO_M[r], RATIO_N[r]));
    $display("reset pairs %0d checked, %0d off (+-A, 0)", reset_pairs, reset_pair_errors);
    $display("hard resets in a job %0d, with S not 0 %0d, with a commit pending %0d", resets_mid_job[0],
             resets_sum_pending[0], resets_commit_pending[0]);
    $display("soft resets in a job %0d, with S not 0 %0d, with a commit pending %0d", resets_mid_job[1],
             resets_sum_pending[1], resets_commit_pending[1]);
    for (int hard = 0; hard < 2; hard++)
      if (resets_mid_job[hard] == 0 || resets_sum_pending[hard] == 0 || resets_commit_pending[hard] == 0)
        fail($sformatf("no %s reset in a job, with S pending and with a commit pending", hard ? "soft" : "hard"));
    if (gb_car_ref_count(model[0], CNT_N_DOWN) == 0 || above_n_cycles == 0)
      fail("no commit lowered N below the residue");
    if (gb_car_ref_count(model[0], CNT_MODEL_ERRORS) + gb_car_ref_count(model[1], CNT_MODEL_ERRORS) != 0)
      fail("model broke its own relation");
    $display("illegal job kinds %0d and %0d", illegal_pulses[0], illegal_pulses[1]);
    if (illegal_pulses[0] == 0 || illegal_pulses[1] == 0) fail("no illegal job kind in one of the units");
    if (reset_pairs < 100) fail($sformatf("only %0d first samples after a reset checked", reset_pairs));
    if (reset_pair_errors != 0) fail("first sample after a reset off (+-A, 0)");
    if (residue_errors != 0) fail($sformatf("%0d cycles with r above 4,094", residue_errors));
    if (sum_bound_errors != 0) fail($sformatf("%0d cycles with |S| of 2^39 or more", sum_bound_errors));
    if (n_zero_cycles == 0) fail("no cycle with N = 0");
    if (longint'(gb_car_ref_count(model[0], CNT_CHECKS)) < min_checks)
      fail($sformatf("relation checked in %0d cycles of unit 0, %0d wanted", gb_car_ref_count(model[0], CNT_CHECKS),
                     min_checks));
    if (test_errors == 0) $display("TEST PASSED");
    else $error("test failed with %0d errors", test_errors);
    $finish;
  end

  initial begin
    longint unsigned limit;
    limit = 40000000;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", limit);
  end
endmodule
