// Return-link carrier jobs, commits, follow and hold, N = 0 and the drain
module gb_tx_carrier_cov (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic start,
    input logic [3:0] start_kind,
    input logic [3:0] kind,
    input logic load,
    input logic pending,
    input logic follow,
    input logic hold,
    input logic n_zero,
    input logic [11:0] residue,
    input logic [11:0] n
);

  localparam logic [3:0] COMMIT = 4'b0001;
  localparam logic [3:0] COMPARE = 4'b0010;
  localparam logic [3:0] REPAY = 4'b0100;
  localparam logic [3:0] REFRESH = 4'b1000;

  logic pending_last;
  logic follow_last;
  logic hold_last;

  covergroup cg_car_job with function sample (logic [3:0] job);
    cp_kind: coverpoint job {
      bins commit = {COMMIT};
      bins compare = {COMPARE};
      bins repay = {REPAY};
      bins refresh = {REFRESH};
    }
  endgroup

  // A commit cannot arrive during a commit job, because the pending flag is
  // already set for the whole job.
  covergroup cg_car_commit with function sample (logic [3:0] running);
    cp_during: coverpoint running {
      bins free = {4'b0000};
      bins compare = {COMPARE};
      bins repay = {REPAY};
      bins refresh = {REFRESH};
    }
  endgroup

  covergroup cg_car_follow with function sample (logic [1:0] from, logic [1:0] to);
    cp_move: coverpoint {from, to} {bins follow_hold = {4'b1001}; bins hold_follow = {4'b0110};}
  endgroup

  covergroup cg_car_mode with function sample (logic zero);
    cp_n_zero: coverpoint zero {bins active = {1'b1};}
  endgroup

  covergroup cg_car_drain with function sample (logic draining);
    cp_repay: coverpoint draining {bins drain = {1'b1};}
  endgroup

  cg_car_job cover_job = new();
  cg_car_commit cover_commit = new();
  cg_car_follow cover_follow = new();
  cg_car_mode cover_mode = new();
  cg_car_drain cover_drain = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_last <= 1'b0;
      follow_last <= 1'b0;
      hold_last <= 1'b0;
    end else begin
      pending_last <= pending;
      follow_last <= follow;
      hold_last <= hold;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !srst) begin
      if (start) cover_job.sample(start_kind);
      if (pending && !pending_last) cover_commit.sample(kind);
      cover_follow.sample({follow_last, hold_last}, {follow, hold});
      if (n_zero) cover_mode.sample(1'b1);
      if (load && kind == REPAY && n != '0) cover_drain.sample(residue >= n);
    end
  end

endmodule

bind gb_tx_carrier gb_tx_carrier_cov u_tx_carrier_cov (
    .clk(clk),
    .rst_n(rst_n),
    .srst(reg_tx_srst),
    .start(car_start),
    .start_kind(car_start_kind),
    .kind(car_kind_q),
    .load(car_load),
    .pending(reg_coh_pending),
    .follow(car_follow),
    .hold(car_hold),
    .n_zero(car_n_zero),
    .residue(car_residue_q),
    .n(reg_coh_n)
);
