// Turnaround relation, engine invariants and bounds of the return-link carrier
module gb_tx_carrier_formal #(
    parameter PHASE_W = 10,
    parameter WORD_W = 4,
    parameter SUM_W = 10,
    parameter RATIO_W = 3,
    parameter REFRESH_W = 4,
    parameter NCH = 2,
    parameter bit FIXED = 1'b0,
    parameter int FIXED_M = 0,
    parameter int FIXED_N = 0,
    parameter int FIXED_K = 0,
    parameter bit FIXED_NEG = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic reg_tx_srst,
    input logic [10:0] reg_tx_amp,
    input logic tx_chip_on,
    input logic tx_chip_neg,
    input logic commit_write,
    input logic shadow_write,
    input logic write_en,
    input logic write_sign,
    input logic write_ch,
    input logic [RATIO_W-1:0] write_m,
    input logic [RATIO_W-1:0] write_n,
    input logic [RATIO_W-1:0] write_cnum,
    input logic [PHASE_W-1:0] write_cword,
    input logic [WORD_W*NCH-1:0] ch_doppler_fcw,
    input logic [NCH-1:0] ch_track,
    input logic [NCH-1:0] ch_carr_lock
);

  localparam LOAD_COUNT = RATIO_W + SUM_W + 1;
  localparam COUNT_W = $clog2(LOAD_COUNT + 1);
  localparam SUM_FIRST = RATIO_W + 1;
  localparam WORD_FIRST = RATIO_W + SUM_W - WORD_W + 1;
  localparam WORD_LATENCY = 2 * (LOAD_COUNT + 1);
  localparam COMMIT_LATENCY = 2 * LOAD_COUNT;
  localparam WIDE_W = (SUM_W > PHASE_W ? SUM_W : PHASE_W) + 2 * RATIO_W + 4;

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t STEP_MAX = (wide_t'(1) <<< WORD_W) - 1;
  localparam wide_t SUM_LIMIT = WORD_LATENCY * STEP_MAX;
  localparam wide_t JOB_SPAN = (LOAD_COUNT + 1) * STEP_MAX;

  // Register words: shadow copies written while no commit is pending, active
  // copies loaded at car_apply
  logic sh_en, sh_sign, sh_ch;
  logic [RATIO_W-1:0] sh_m, sh_n, sh_cnum;
  logic [PHASE_W-1:0] sh_cword;
  logic act_en, act_sign, act_ch;
  logic [RATIO_W-1:0] act_m, act_n, act_cnum;
  logic [PHASE_W-1:0] act_cword;
  logic pending;

  logic car_apply;
  logic [11:0] dac_i;
  logic [11:0] dac_q;
  logic [PHASE_W-1:0] car_phase;
  logic [RATIO_W-1:0] car_residue;
  logic [WORD_W-1:0] car_src_word;
  logic car_follow;
  logic car_hold;
  logic car_pending;
  logic car_n_zero;
  logic car_illegal;

  gb_tx_carrier #(
      .NCH(NCH),
      .PHASE_W(PHASE_W),
      .WORD_W(WORD_W),
      .SUM_W(SUM_W),
      .RATIO_W(RATIO_W),
      .REFRESH_W(REFRESH_W)
  ) u_car (
      .clk(clk),
      .rst_n(rst_n),
      .reg_tx_srst(reg_tx_srst),
      .reg_tx_amp(reg_tx_amp),
      .tx_chip_on(tx_chip_on),
      .tx_chip_neg(tx_chip_neg),
      .reg_coh_en(act_en),
      .reg_coh_sign(act_sign),
      .reg_coh_ch(act_ch),
      .reg_coh_m(act_m),
      .reg_coh_n(act_n),
      .reg_coh_cnum(act_cnum),
      .reg_coh_cword(act_cword),
      .reg_coh_en_shadow(sh_en),
      .reg_coh_sign_shadow(sh_sign),
      .reg_coh_ch_shadow(sh_ch),
      .reg_coh_m_shadow(sh_m),
      .reg_coh_n_shadow(sh_n),
      .reg_coh_cnum_shadow(sh_cnum),
      .reg_coh_pending(pending),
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

  // Register block. The words start free and keep their values through a
  // soft reset.
  always @(posedge clk) begin
    if (!pending && shadow_write) begin
      sh_en <= write_en;
      sh_ch <= write_ch;
      sh_cword <= write_cword;
    end

    if (car_apply) begin
      act_en <= sh_en;
      act_ch <= sh_ch;
      act_cword <= sh_cword;
    end

    pending <= car_apply ? commit_write : pending || commit_write;
  end

  // With FIXED set, M, N, K and the sign are constants in both copies, so a
  // commit still runs but never changes the ratio and every product by a
  // ratio word is a constant multiply.
  generate
    if (FIXED) begin : g_fixed
      assign sh_m = RATIO_W'(FIXED_M);
      assign sh_n = RATIO_W'(FIXED_N);
      assign sh_cnum = RATIO_W'(FIXED_K);
      assign sh_sign = FIXED_NEG;
      assign act_m = RATIO_W'(FIXED_M);
      assign act_n = RATIO_W'(FIXED_N);
      assign act_cnum = RATIO_W'(FIXED_K);
      assign act_sign = FIXED_NEG;
    end else begin : g_free
      always @(posedge clk) begin
        if (!pending && shadow_write) begin
          sh_sign <= write_sign;
          sh_m <= write_m;
          sh_n <= write_n;
          sh_cnum <= write_cnum;
        end

        if (car_apply) begin
          act_sign <= sh_sign;
          act_m <= sh_m;
          act_n <= sh_n;
          act_cnum <= sh_cnum;
        end
      end
    end
  endgenerate

  // unit state
  wire [COUNT_W-1:0] count = u_car.car_count_q;
  wire [3:0] kind = u_car.car_kind_q;
  wire [PHASE_W-1:0] quot = u_car.car_quot_q;
  wire [RATIO_W-1:0] rem = u_car.car_rem_q;
  wire [SUM_W-1:0] sum = u_car.car_sum_q;
  wire [WORD_W-1:0] src = u_car.car_src;
  wire [WORD_W-1:0] div = u_car.car_div_q;
  wire load = u_car.car_load;
  wire run = !reg_tx_srst;
  wire n_on = act_n != '0;
  wire free = kind == '0 && count == '0;
  wire job_on = !free;
  wire commit_job = kind[0];

  // reset first, then the soft reset only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // arithmetic on the relation's terms
  // Products by a ratio word are written as shifts and adds, which the
  // solvers take better than a full multiplier.
  function automatic wide_t times(input logic [RATIO_W-1:0] ratio, input wide_t value);
    wide_t product;
    product = '0;
    for (int b = 0; b < RATIO_W; b++) if (ratio[b]) product = product + (value <<< b);
    return product;
  endfunction

  function automatic wide_t turn(input logic [RATIO_W-1:0] m, input logic neg,
                                 input wide_t value);
    return neg ? -times(m, value) : times(m, value);
  endfunction

  function automatic wide_t word_value(input logic [WORD_W-1:0] word);
    return wide_t'($signed(word));
  endfunction

  function automatic wide_t sum_value(input logic [SUM_W-1:0] value);
    return wide_t'($signed(value));
  endfunction

  function automatic wide_t magnitude(input wide_t value);
    return value < 0 ? -value : value;
  endfunction

  // Last load, drain and the cycle before
  logic synced;
  logic draining;
  logic armed;
  logic [PHASE_W-1:0] phase_last;
  logic [RATIO_W-1:0] residue_last;
  logic [SUM_W-1:0] sum_last;
  logic [WORD_W-1:0] src_last;
  logic [RATIO_W-1:0] m_last;
  logic [RATIO_W-1:0] n_last;
  logic [RATIO_W-1:0] k_last;
  logic neg_last;
  logic [PHASE_W-1:0] cword_last;
  logic drain_armed;
  logic pending_last;
  logic [7:0] stale;
  logic [7:0] commit_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      synced <= 1'b0;
      draining <= 1'b0;
      armed <= 1'b0;
      drain_armed <= 1'b0;
      stale <= '0;
      commit_wait <= '0;
    end else begin
      synced <= run && (synced || load);
      draining <= run && (car_apply || (draining && car_residue >= act_n));
      armed <= synced && run && n_on;
      drain_armed <= run && n_on && car_residue >= act_n;

      if (!run || !n_on || src == div) stale <= '0;
      else if (src != src_last) stale <= 8'd1;
      else stale <= stale + 8'd1;

      commit_wait <= run && pending && !car_apply ? commit_wait + 8'd1 : 8'd0;
    end

    phase_last <= car_phase;
    residue_last <= car_residue;
    sum_last <= sum;
    src_last <= src;
    m_last <= act_m;
    n_last <= act_n;
    k_last <= act_cnum;
    neg_last <= act_sign;
    cword_last <= act_cword;
    pending_last <= pending;
  end

  // engine state
  wire kind_one = kind != '0 && (kind & (kind - 4'd1)) == '0;
  wire count_busy = count != '0 && count <= COUNT_W'(LOAD_COUNT);

  always @(*) begin
    if (started) begin
      assert (free || (kind_one && count_busy));
      assert (!car_illegal);
      assert (!car_apply || (commit_job && count == COUNT_W'(LOAD_COUNT)));
      assert (!commit_job || pending);
    end
  end

`ifndef BOUNDS
  // Exact quotients. The engine keeps its quotients modulo 2^PHASE_W, so
  // these follow them without the wrap: a digit step adds at most a few
  // units to twice the quotient, and that change is read off the engine.
  wire [PHASE_W-1:0] md_word_quot = u_car.u_muldiv.md_word_quot;
  wire [PHASE_W-1:0] md_sum_quot = u_car.u_muldiv.md_sum_quot;
  wire [PHASE_W-1:0] word_quot_next = u_car.u_muldiv.md_word_next[PHASE_W+RATIO_W-1:RATIO_W];
  wire [PHASE_W-1:0] sum_quot_next = u_car.u_muldiv.md_sum_next[PHASE_W+RATIO_W-1:RATIO_W];
  wire [PHASE_W-1:0] word_digit = word_quot_next - (md_word_quot << 1);
  wire [PHASE_W-1:0] sum_digit = sum_quot_next - (md_sum_quot << 1);
  wire word_valid = u_car.u_muldiv.md_word_n != '0;
  wire sum_valid = u_car.u_muldiv.md_sum_n != '0;

  wide_t word_exact;
  wide_t sum_exact;
  wide_t quot_exact;
  wide_t step_last;
  logic run_last;

  wire wide_t job_quot_exact = word_valid ? word_exact + wide_t'(u_car.u_muldiv.md_k_quot) +
      wide_t'(u_car.u_muldiv.md_k_wrap) : wide_t'(0);
  wire wide_t repay_exact = sum_valid ? sum_exact : wide_t'(0);
  wire wide_t step_exact = wide_t'(act_cword) + (n_on ? quot_exact : wide_t'(0)) +
      (n_on && load ? repay_exact : wide_t'(0)) + wide_t'(u_car.car_carry);

  always @(posedge clk) begin
    if (u_car.car_start) begin
      word_exact <= '0;
      sum_exact  <= '0;
    end else begin
      if (u_car.u_muldiv.md_word_digit)
        word_exact <= (word_exact <<< 1) + wide_t'($signed(word_digit));
      if (u_car.u_muldiv.md_sum_digit)
        sum_exact <= (sum_exact <<< 1) + wide_t'($signed(sum_digit));
    end

    if (!rst_n || !run) quot_exact <= '0;
    else if (load) quot_exact <= job_quot_exact;

    step_last <= step_exact;
    run_last  <= rst_n && run;
  end

`ifdef RELATION
  // N*P + r + sign*M*S grows by N*C + K + sign*M*D_src in every cycle,
  // modulo N*2^PHASE_W. The exact form takes the phase step before its wrap,
  // with the ratio of the cycle before, or the constants when fixed.
  wire [RATIO_W-1:0] rel_m = FIXED ? RATIO_W'(FIXED_M) : m_last;
  wire [RATIO_W-1:0] rel_n = FIXED ? RATIO_W'(FIXED_N) : n_last;
  wire [RATIO_W-1:0] rel_k = FIXED ? RATIO_W'(FIXED_K) : k_last;
  wire rel_neg = FIXED ? FIXED_NEG : neg_last;

  wire wide_t owed = times(rel_n, wide_t'(cword_last)) + wide_t'(rel_k) +
      turn(rel_m, rel_neg, word_value(src_last));
  wire wide_t change = wide_t'(car_residue) - wide_t'(residue_last) +
      turn(rel_m, rel_neg, sum_value(sum) - sum_value(sum_last));

  always @(*) begin
    if (started && run_last) assert (car_phase == phase_last + PHASE_W'(step_last));
    if (started && armed) assert (times(rel_n, step_last) + change == owed);
  end
`endif

`ifdef PARTS
  // Steps of the same growth within one cycle, from the next-state values
  // of the unit. The solvers take each of these at once but not their sum,
  // so the sum is added up by hand.
  wire [SUM_W-1:0] sum_next = sum + u_car.car_src_wide - u_car.car_div_wide - u_car.car_take;
  wire wide_t repay_on = n_on && load ? repay_exact : wide_t'(0);
  wire wide_t carry_value = wide_t'(u_car.car_carry);
  wire wide_t rem_on = wide_t'(u_car.car_rem_on);
  wire wide_t repay_rem_on = wide_t'(u_car.car_repay_rem_on);
  wire wide_t take_value = sum_value(u_car.car_take);
  wire wide_t residue_step = wide_t'(u_car.car_res_next) - wide_t'(car_residue);
  wire wide_t sum_step = sum_value(sum_next) - sum_value(sum);

  always @(*) begin
    if (started && run_last) assert (car_phase == phase_last + PHASE_W'(step_last));
    if (started && run && n_on) begin
      assert (residue_step == rem_on + repay_rem_on - times(act_n, carry_value));
      assert (sum_step == word_value(src) - word_value(div) - take_value);
      assert (turn(act_m, act_sign, sum_step) == turn(act_m, act_sign, word_value(src)) -
              turn(act_m, act_sign, word_value(div)) - turn(act_m, act_sign, take_value));
      if (load) assert (times(act_n, repay_on) + repay_rem_on == turn(act_m, act_sign, take_value));
    end
  end
`endif

  // residue and error sum
  always @(*) begin
    if (started) begin
      assert (!n_on || draining || car_residue < act_n);
      assert (car_residue <= {{(RATIO_W - 1) {1'b1}}, 1'b0});
      assert (!drain_armed || car_residue < residue_last);
      assert (magnitude(sum_value(sum)) < SUM_LIMIT);
    end
  end

  // q and s hold the division of the word last divided
  always @(*) begin
    if (started) begin
      assert (PHASE_W'(quot_exact) == quot);
      if (!synced) assert (quot_exact == '0 && rem == '0);
      if (n_on) assert (rem < act_n);
      if (synced && n_on)
        assert (times(act_n, quot_exact) + wide_t'(rem) ==
                turn(act_m, act_sign, word_value(div)) + wide_t'(act_cnum));
    end
  end

  // Operands of the job in flight: a commit job divides its word by the
  // shadow ratio, every other division uses the active words.
  wire [RATIO_W-1:0] word_m = commit_job ? sh_m : act_m;
  wire [RATIO_W-1:0] word_n = commit_job ? sh_n : act_n;
  wire [RATIO_W-1:0] word_k = commit_job ? sh_cnum : act_cnum;
  wire word_neg = commit_job ? sh_sign : act_sign;

  // After i steps of the restoring division, the quotient of the top i bits
  // of the dividend sits below its remaining bits.
  function automatic logic split_ok(input logic [RATIO_W-1:0] quotient,
                                    input logic [RATIO_W-1:0] remainder,
                                    input logic [RATIO_W-1:0] dividend,
                                    input logic [RATIO_W-1:0] divisor, input int i);
    logic [RATIO_W-1:0] done_mask;
    logic [RATIO_W-1:0] left_mask;
    done_mask = RATIO_W'((1 << i) - 1);
    left_mask = RATIO_W'((1 << (RATIO_W - i)) - 1);
    return (quotient >> i) == (dividend & left_mask) &&
        times(divisor, wide_t'(quotient & done_mask)) + wide_t'(remainder) ==
        wide_t'(dividend >> (RATIO_W - i)) && remainder < divisor;
  endfunction

  // After d digits, quotient*N + remainder is sign*M times the top d bits
  // of the operand, which the rotation has moved to the bottom.
  function automatic wide_t prefix(input wide_t value, input int d);
    wide_t top;
    top = value <<< (WIDE_W - d);
    return d == 0 ? wide_t'(0) : top >>> (WIDE_W - d);
  endfunction

  function automatic logic digits_ok(input wide_t exact, input logic [PHASE_W-1:0] quotient,
                                     input logic [RATIO_W-1:0] remainder,
                                     input wide_t operand, input int d,
                                     input logic [RATIO_W-1:0] m,
                                     input logic [RATIO_W-1:0] n, input logic neg);
    return PHASE_W'(exact) == quotient && remainder < n &&
        times(n, exact) + wide_t'(remainder) == turn(m, neg, prefix(operand, d));
  endfunction

  wire [WORD_W-1:0] md_word = u_car.u_muldiv.md_word;
  wire [SUM_W-1:0] md_sum = u_car.u_muldiv.md_sum;

  always @(*) begin
    if (started && job_on) begin
      assert (u_car.u_muldiv.md_word_n == word_n);
      assert (u_car.u_muldiv.md_word_neg == word_neg);
      assert (u_car.u_muldiv.md_sum_n == act_n);
      assert (u_car.u_muldiv.md_sum_neg == act_sign);
      if (!n_on) assert (sum == '0);
    end
    if (started && free) assert (magnitude(sum_value(sum)) <= JOB_SPAN);
  end

  // One set of engine invariants for every count. The error sum holds the
  // differences since the start of the job before the current one, and the
  // sum the current job took holds one job's worth.
  genvar step;
  generate
    for (step = 1; step <= LOAD_COUNT; step = step + 1) begin : g_step
      localparam SPLIT_DONE = step > RATIO_W ? RATIO_W : step - 1;
      localparam SUM_DONE = step < SUM_FIRST ? 0 : step - SUM_FIRST;
      localparam WORD_DONE = step < WORD_FIRST ? 0 : step - WORD_FIRST;

      wire [SUM_W-1:0] sum_taken = SUM_DONE == 0 ? md_sum :
          (md_sum >> SUM_DONE) | (md_sum << (SUM_W - SUM_DONE));

      always @(*) begin
        if (started && job_on && count == COUNT_W'(step)) begin
          if (word_n != '0) begin
            assert (split_ok(u_car.u_muldiv.md_word_a, u_car.u_muldiv.md_word_b, word_m, word_n,
                             SPLIT_DONE));
            assert (split_ok(u_car.u_muldiv.md_k_quot, u_car.u_muldiv.md_k_rem, word_k, word_n,
                             SPLIT_DONE));
            assert (digits_ok(word_exact, md_word_quot, u_car.u_muldiv.md_word_rem,
                              wide_t'(md_word), WORD_DONE, word_m, word_n, word_neg));
          end

          if (n_on) begin
            assert (split_ok(u_car.u_muldiv.md_sum_a, u_car.u_muldiv.md_sum_b, act_m, act_n,
                             SPLIT_DONE));
            assert (digits_ok(sum_exact, md_sum_quot, u_car.u_muldiv.md_sum_rem,
                              wide_t'(md_sum), SUM_DONE, act_m, act_n, act_sign));
            assert (magnitude(sum_value(sum_taken)) <= JOB_SPAN);
            assert (magnitude(sum_value(sum) - sum_value(sum_taken)) <= step * STEP_MAX);
          end
        end
      end
    end
  endgenerate
`endif

`ifdef BOUNDS
  // A changed word is divided, and a pending commit applied, within two jobs.
  always @(*) begin
    if (started) begin
      assert (stale <= WORD_LATENCY);
      assert (commit_wait <= COMMIT_LATENCY);
    end
  end
`endif

endmodule
