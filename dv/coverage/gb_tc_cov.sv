// Telecommand decoder ends, accepts, starts, pieces and job meetings
module gb_tc_dec_cov #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] reg_tc_sec,
    input logic [NCH-1:0] seq_abort,
    input logic first_end,
    input logic [2:0] first_cause,
    input logic [4:0] first_distance,
    input logic first_bit_held,
    input logic last_end,
    input logic [2:0] last_cause,
    input logic [4:0] last_distance,
    input logic [NCH-1:0] ctx_ready,
    input logic [NCH-1:0] ctx_ends_block,
    input logic [NCH-1:0] ctx_cancel,
    input logic job_idle,
    input logic [0:0] job_entry,
    input logic tc_fb_req,
    input logic fsy_tc_fb_ack,
    input logic [NCH-1:0] tc_slot_take,
    input logic [NCH-1:0] tc_piece_valid,
    input logic [NCH-1:0] tc_evt_cltu,
    input logic [NCH-1:0] tc_evt_cb_ok,
    input logic [NCH-1:0] tc_evt_cb_corr,
    input logic [NCH-1:0] tc_evt_abandon,
    input logic [NCH-1:0] tc_evt_empty
);

  // verilator lint_off UNUSEDPARAM
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam logic [1:0] ACCEPT_TED = 2'b00;
  localparam logic [1:0] ACCEPT_SEC = 2'b10;
  localparam logic [1:0] ACCEPT_SEC_CORRECTED = 2'b11;

  logic [NCH-1:0] abort_q;

  wire both_last_bits = (NCH > 1) && &(ctx_ready & ctx_ends_block);
  wire write_wait = tc_fb_req && !fsy_tc_fb_ack;
  wire abort_in_job = !job_idle && seq_abort[job_entry] && !abort_q[job_entry];

  // meetings of the two channels
  wire drop_other_bit = (NCH > 1) && !job_idle && ctx_cancel[job_entry] && ctx_ready[NCH-1-job_entry];
  wire end_both_bits = (NCH > 1) && job_idle && ctx_cancel[0] && first_bit_held && ctx_ready[NCH-1];

  covergroup cg_tc_end with function sample (logic [2:0] cause);
    cp_cause: coverpoint cause {
      bins tail = {TC_END_TAIL};
      bins reject = {TC_END_REJECT};
      bins sym_loss = {TC_END_SYM_LOSS};
      bins track_loss = {TC_END_TRACK_LOSS};
      bins abort = {TC_END_ABORT};
      bins commit = {TC_END_COMMIT};
      bins upset = {TC_END_UPSET};
    }
  endgroup

  covergroup cg_tc_accept with function sample (logic [1:0] mode);
    cp_mode: coverpoint mode {
      bins ted = {ACCEPT_TED}; bins sec = {ACCEPT_SEC}; bins sec_corrected = {ACCEPT_SEC_CORRECTED};
    }
  endgroup

  // A start is found at distance 0 or 1 from 0xEB90, or at 15 or 16 for the
  // inverted sequence.
  covergroup cg_tc_start with function sample (logic [4:0] distance);
    cp_polarity: coverpoint distance {bins normal = {[0 : 1]}; bins inverted = {[15 : 16]};}
    cp_errors: coverpoint distance {bins exact = {0, 16}; bins one_error = {1, 15};}
  endgroup

  covergroup cg_tc_piece with function sample (logic abandon, logic empty, logic full_offer);
    cp_abandon: coverpoint abandon {bins hit = {1'b1};}
    cp_empty: coverpoint empty {bins hit = {1'b1};}
    cp_full_offer: coverpoint full_offer {bins hit = {1'b1};}
  endgroup

  covergroup cg_tc_job with function sample (
      logic both_last_bits, logic write_wait, logic abort_in_job, logic drop_other, logic end_both
  );
    cp_both_last_bits: coverpoint both_last_bits {bins hit = {1'b1};}
    cp_write_wait: coverpoint write_wait {bins hit = {1'b1};}
    cp_abort_in_job: coverpoint abort_in_job {bins hit = {1'b1};}
    cp_drop_other_bit: coverpoint drop_other {bins hit = {1'b1};}
    cp_end_both_bits: coverpoint end_both {bins hit = {1'b1};}
  endgroup

  cg_tc_end cover_end = new();
  cg_tc_accept cover_accept = new();
  cg_tc_start cover_start = new();
  cg_tc_piece cover_piece = new();
  cg_tc_job cover_job = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_q <= '0;
    else abort_q <= seq_abort;
  end

  // The offer of a full piece comes with the take of the next slot, at the
  // commit of the codeblock that found the piece full.
  always @(posedge clk) begin
    if (rst_n) begin
      if (first_end) cover_end.sample(first_cause);
      if (NCH > 1 && last_end) cover_end.sample(last_cause);
      if (tc_evt_cltu[0]) cover_start.sample(first_distance);
      if (NCH > 1 && tc_evt_cltu[NCH-1]) cover_start.sample(last_distance);

      for (int c = 0; c < NCH; c++) begin
        if (tc_evt_cb_ok[c]) cover_accept.sample({reg_tc_sec[c], tc_evt_cb_corr[c]});
        if (tc_evt_abandon[c] || tc_evt_empty[c] || (tc_piece_valid[c] && tc_slot_take[c]))
          cover_piece.sample(tc_evt_abandon[c], tc_evt_empty[c],
                             tc_piece_valid[c] && tc_slot_take[c]);
      end

      if (both_last_bits || write_wait || abort_in_job || drop_other_bit || end_both_bits)
        cover_job.sample(both_last_bits, write_wait, abort_in_job, drop_other_bit, end_both_bits);
    end
  end

endmodule

bind gb_tc_dec gb_tc_dec_cov #(
    .NCH(NCH)
) u_tc_dec_cov (
    .clk(clk),
    .rst_n(rst_n),
    .reg_tc_sec(reg_tc_sec),
    .seq_abort(seq_abort),
    .first_end(g_ctx[0].u_ctx.end_now),
    .first_cause(g_ctx[0].u_ctx.end_cause),
    .first_distance(g_ctx[0].u_ctx.distance),
    .first_bit_held(g_ctx[0].u_ctx.in_valid_s1),
    .last_end(g_ctx[NCH-1].u_ctx.end_now),
    .last_cause(g_ctx[NCH-1].u_ctx.end_cause),
    .last_distance(g_ctx[NCH-1].u_ctx.distance),
    .ctx_ready(ctx_ready),
    .ctx_ends_block(ctx_ends_block),
    .ctx_cancel(ctx_cancel),
    .job_idle(job_idle),
    .job_entry(job_entry),
    .tc_fb_req(tc_fb_req),
    .fsy_tc_fb_ack(fsy_tc_fb_ack),
    .tc_slot_take(tc_slot_take),
    .tc_piece_valid(tc_piece_valid),
    .tc_evt_cltu(tc_evt_cltu),
    .tc_evt_cb_ok(tc_evt_cb_ok),
    .tc_evt_cb_corr(tc_evt_cb_corr),
    .tc_evt_abandon(tc_evt_abandon),
    .tc_evt_empty(tc_evt_empty)
);
