// Return-link carrier checks
module gb_tx_carrier_chk #(
    parameter int PHASE_W = 32,
    parameter int WORD_W = 32,
    parameter int SUM_W = 40,
    parameter int RATIO_W = 12,
    parameter int COUNT_W = 6,
    parameter int LOAD_COUNT = 53
) (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic pending,
    input logic apply,
    input logic load,
    input logic illegal,
    input logic [3:0] kind,
    input logic [COUNT_W-1:0] count,
    input logic [PHASE_W-1:0] phase,
    input logic [RATIO_W-1:0] residue,
    input logic [PHASE_W-1:0] quot,
    input logic [RATIO_W-1:0] rem,
    input logic [SUM_W-1:0] sum,
    input logic [WORD_W-1:0] src,
    input logic [WORD_W-1:0] src_a,
    input logic [WORD_W-1:0] src_b,
    input logic [WORD_W-1:0] src_c,
    input logic [WORD_W-1:0] div,
    input logic [RATIO_W-1:0] m,
    input logic [RATIO_W-1:0] n,
    input logic [RATIO_W-1:0] k,
    input logic neg,
    input logic [PHASE_W-1:0] cword,
    input logic chip_on,
    input logic [11:0] dac_i,
    input logic [11:0] dac_q
);

  typedef logic signed [127:0] wide_t;

  localparam logic [3:0] KIND_COMMIT = 4'b0001;

  // A word that stays put is divided within two jobs, and the error sum holds
  // at most that many cycles of word differences.
  localparam int WORD_LATENCY = 2 * (LOAD_COUNT + 1);
  localparam int COMMIT_LATENCY = 2 * LOAD_COUNT;
  localparam logic [RATIO_W-1:0] RESIDUE_MAX = {{(RATIO_W - 1) {1'b1}}, 1'b0};
  localparam wide_t SUM_LIMIT = WORD_LATENCY * ((wide_t'(1) <<< WORD_W) - 1);

  // N*P + r + sign*M*S grows by N*C + K + sign*M*D_src, modulo N*2^PHASE_W
  function automatic bit relation_step(
      input logic [PHASE_W-1:0] phase0, input logic [PHASE_W-1:0] phase1,
      input logic [RATIO_W-1:0] residue0, input logic [RATIO_W-1:0] residue1,
      input logic signed [SUM_W-1:0] sum0, input logic signed [SUM_W-1:0] sum1,
      input logic signed [WORD_W-1:0] word, input logic [RATIO_W-1:0] ratio_m,
      input logic [RATIO_W-1:0] ratio_n, input logic [RATIO_W-1:0] ratio_k, input logic ratio_neg,
      input logic [PHASE_W-1:0] constant);
    wide_t turn;
    wide_t change;
    wide_t modulus;
    logic [PHASE_W-1:0] phase_step;
    phase_step = phase1 - phase0;
    turn = ratio_neg ? -wide_t'(ratio_m) : wide_t'(ratio_m);
    change = wide_t'(ratio_n) * wide_t'(phase_step) + wide_t'(residue1) - wide_t'(residue0) +
        turn * (wide_t'(sum1) - wide_t'(sum0)) - wide_t'(ratio_n) * wide_t'(constant) -
        wide_t'(ratio_k) - turn * wide_t'(word);
    modulus = wide_t'(ratio_n) <<< PHASE_W;
    return (change % modulus) == 0;
  endfunction

  // N*q + s = sign*M*D_div + K, with q kept modulo 2^PHASE_W
  function automatic bit division_holds(
      input logic [PHASE_W-1:0] quotient, input logic [RATIO_W-1:0] remainder,
      input logic signed [WORD_W-1:0] word, input logic [RATIO_W-1:0] ratio_m,
      input logic [RATIO_W-1:0] ratio_n, input logic [RATIO_W-1:0] ratio_k, input logic ratio_neg);
    wide_t turn;
    wide_t change;
    wide_t modulus;
    turn = ratio_neg ? -wide_t'(ratio_m) : wide_t'(ratio_m);
    change = wide_t'(ratio_n) * wide_t'(quotient) + wide_t'(remainder) - turn * wide_t'(word) -
        wide_t'(ratio_k);
    modulus = wide_t'(ratio_n) <<< PHASE_W;
    return (change % modulus) == 0 && remainder < ratio_n;
  endfunction

  // The relation holds from the first load after a reset, and the residue
  // may stand at N or above only while it drains after a commit.
  logic synced;
  logic draining;
  logic relation_armed;
  logic drain_armed;
  logic zero_armed;
  logic divided;
  logic pending_last;
  logic [PHASE_W-1:0] phase_last;
  logic [RATIO_W-1:0] residue_last;
  logic [SUM_W-1:0] sum_last;
  logic [WORD_W-1:0] src_last;
  logic [RATIO_W-1:0] m_last;
  logic [RATIO_W-1:0] n_last;
  logic [RATIO_W-1:0] k_last;
  logic neg_last;
  logic [PHASE_W-1:0] cword_last;
  int stale;

  // The upset tests clear these from an injection that breaks the property
  // to the end of the upset's repair time.
  bit relation_check = 1'b1;
  bit division_check = 1'b1;
  bit word_check = 1'b1;

  wire run = !srst;
  wire n_on = n != '0;
  wire copies_differ = (src_a != src_b) || (src_b != src_c);
  wire wide_t sum_wide = wide_t'($signed(sum));
  wire commit_job = kind == KIND_COMMIT && count != '0;
  wire division_ok = division_holds(quot, rem, div, m, n, k, neg);
  wire relation_ok = relation_step(
      phase_last,
      phase,
      residue_last,
      residue,
      sum_last,
      sum,
      src_last,
      m_last,
      n_last,
      k_last,
      neg_last,
      cword_last
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced <= 1'b0;
      draining <= 1'b0;
      relation_armed <= 1'b0;
      drain_armed <= 1'b0;
      zero_armed <= 1'b0;
      divided <= 1'b0;
      pending_last <= 1'b0;
      phase_last <= '0;
      residue_last <= '0;
      sum_last <= '0;
      src_last <= '0;
      m_last <= '0;
      n_last <= '0;
      k_last <= '0;
      neg_last <= 1'b0;
      cword_last <= '0;
      stale <= 0;
    end else begin
      relation_armed <= synced && run && n_on;
      drain_armed <= run && n_on && residue >= n;
      zero_armed <= run && !n_on;
      pending_last <= pending;
      phase_last <= phase;
      residue_last <= residue;
      sum_last <= sum;
      src_last <= src;
      m_last <= m;
      n_last <= n;
      k_last <= k;
      neg_last <= neg;
      cword_last <= cword;

      if (!run) synced <= 1'b0;
      else if (load) synced <= 1'b1;

      // An illegal state may come from an upset, so q and s are trusted
      // again only after the next load.
      if (!run || illegal) divided <= 1'b0;
      else if (load) divided <= 1'b1;

      if (!run) draining <= 1'b0;
      else if (apply) draining <= 1'b1;
      else if (residue < n) draining <= 1'b0;

      if (!run || !n_on || src == div) stale <= 0;
      else if (src != src_last) stale <= 1;
      else stale <= stale + 1;
    end
  end

  a_relation :
  assert property (@(posedge clk) disable iff (!rst_n || !relation_check) relation_armed |-> relation_ok)
  else $error("carrier phase, residue and error sum off the turnaround relation");

  a_residue_range :
  assert property (@(posedge clk) disable iff (!rst_n) run && n_on && !draining |-> residue < n)
  else $error("residue %0d not below N = %0d outside a drain", residue, n);

  a_residue_drains :
  assert property (@(posedge clk) disable iff (!rst_n) drain_armed |-> residue < residue_last)
  else $error("residue at or above N did not fall");

  a_residue_max :
  assert property (@(posedge clk) disable iff (!rst_n) residue <= RESIDUE_MAX)
  else $error("residue %0d above %0d", residue, RESIDUE_MAX);

  a_division :
  assert property (@(posedge clk) disable iff (!rst_n || !division_check) divided && run && n_on |-> division_ok)
  else $error("q = %0d, s = %0d not the division of D_div = %0d", quot, rem, $signed(div));

  a_phase_plain :
  assert property (@(posedge clk) disable iff (!rst_n) zero_armed |-> phase == phase_last + cword_last)
  else $error("phase did not step by C with N = 0");

  a_sum_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sum_wide < SUM_LIMIT && sum_wide > -SUM_LIMIT)
  else $error("error sum out of its bound");

  a_word_divided :
  assert property (@(posedge clk) disable iff (!rst_n || !word_check) stale <= WORD_LATENCY)
  else $error("followed word not divided %0d cycles after it changed", WORD_LATENCY);

  a_commit_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || srst || illegal)
      pending && !pending_last |-> ##[1:COMMIT_LATENCY] apply)
  else $error("carrier commit not applied in time");

  // A COMMIT write in the load cycle keeps the flag set, so a second commit
  // job follows at once.
  a_commit_rearmed :
  assert property (@(posedge clk) disable iff (!rst_n || srst || illegal)
      apply ##1 pending |-> ##[0:WORD_LATENCY-1] apply)
  else $error("re-armed carrier commit not applied within %0d cycles", WORD_LATENCY);

  a_commit_job_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_job |-> pending)
  else $error("commit job without a pending commit");

  a_apply_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply |-> kind == KIND_COMMIT && count == COUNT_W'(LOAD_COUNT))
  else $error("car_apply outside the load cycle of a commit job");

  a_src_vote :
  assert property (@(posedge clk) disable iff (!rst_n) copies_differ |=> !copies_differ)
  else $error("followed word copies still differ one cycle later");

  a_illegal_recovers :
  assert property (@(posedge clk) disable iff (!rst_n) illegal |=> kind == '0 && count == '0)
  else $error("engine not free after an illegal state");

  a_dac_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !chip_on |=> dac_i == '0 && dac_q == '0)
  else $error("DAC sample with the chip off");

endmodule

bind gb_tx_carrier gb_tx_carrier_chk #(
    .PHASE_W(PHASE_W),
    .WORD_W(WORD_W),
    .SUM_W(SUM_W),
    .RATIO_W(RATIO_W),
    .COUNT_W(COUNT_W),
    .LOAD_COUNT(LOAD_COUNT)
) u_tx_carrier_chk (
    .clk(clk),
    .rst_n(rst_n),
    .srst(reg_tx_srst),
    .pending(reg_coh_pending),
    .apply(car_apply),
    .load(car_load),
    .illegal(car_illegal),
    .kind(car_kind_q),
    .count(car_count_q),
    .phase(car_phase_q),
    .residue(car_residue_q),
    .quot(car_quot_q),
    .rem(car_rem_q),
    .sum(car_sum_q),
    .src(car_src),
    .src_a(u_car_src.copy0),
    .src_b(u_car_src.copy1),
    .src_c(u_car_src.copy2),
    .div(car_div_q),
    .m(reg_coh_m),
    .n(reg_coh_n),
    .k(reg_coh_cnum),
    .neg(reg_coh_sign),
    .cword(reg_coh_cword),
    .chip_on(tx_chip_on),
    .dac_i(dac_i),
    .dac_q(dac_q)
);
