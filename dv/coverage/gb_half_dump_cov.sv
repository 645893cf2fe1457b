// Half dumps at the tracking channel and at the loop processor
module gb_trk_half_cov (
    input logic clk,
    input logic rst_n,
    input logic srst,
    input logic sym_lock,
    input logic dump_valid,
    input logic dump_half,
    input logic desp_valid,
    input logic [4:0] desp_i,
    input logic [4:0] desp_q,
    input logic [23:0] prompt_i,
    input logic [23:0] prompt_q
);

  logic half_open;
  logic lock_rose;
  logic lock_last;
  logic signed [31:0] half_prompt_i;
  logic signed [31:0] half_prompt_q;
  logic signed [31:0] after_i;
  logic signed [31:0] after_q;
  logic flipped;

  covergroup cg_trk_half with function sample (logic half, logic rose, logic flip);
    cp_half: coverpoint half {bins seen = {1'b1};}
    cp_lock_rise: coverpoint rose {bins after_half = {1'b1};}
    cp_flip: coverpoint flip {bins from_flipped = {1'b1};}
  endgroup

  cg_trk_half cover_half = new();

  // a half dump waits for its dump, and sym_lock may rise meanwhile
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_open <= 1'b0;
      lock_rose <= 1'b0;
      lock_last <= 1'b0;
    end else if (srst) begin
      half_open <= 1'b0;
      lock_rose <= 1'b0;
      lock_last <= sym_lock;
    end else begin
      lock_last <= sym_lock;
      if (dump_valid) begin
        half_open <= dump_half;
        lock_rose <= 1'b0;
      end else if (half_open && sym_lock && !lock_last) begin
        lock_rose <= 1'b1;
      end
    end
  end

  // Prompt chips since the last half dump. A chip whose despread value
  // comes out with a dump belongs to the next one, so a dump after a half
  // dump took the flipped sum when its prompt is the half dump's prompt
  // minus those chips and they do not cancel.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_prompt_i <= '0;
      half_prompt_q <= '0;
      after_i <= '0;
      after_q <= '0;
    end else if (srst) begin
      after_i <= '0;
      after_q <= '0;
    end else if (dump_valid) begin
      half_prompt_i <= $signed(prompt_i);
      half_prompt_q <= $signed(prompt_q);
      after_i <= desp_valid ? 32'($signed(desp_i)) : '0;
      after_q <= desp_valid ? 32'($signed(desp_q)) : '0;
    end else if (desp_valid) begin
      after_i <= after_i + $signed(desp_i);
      after_q <= after_q + $signed(desp_q);
    end
  end

  assign flipped = !dump_half && half_open && (after_i != 0 || after_q != 0) &&
      $signed(prompt_i) == half_prompt_i - after_i && $signed(prompt_q) == half_prompt_q - after_q;

  always @(posedge clk) begin
    if (rst_n && !srst && dump_valid) cover_half.sample(dump_half, !dump_half && half_open && lock_rose, flipped);
  end

endmodule

// The loop takes a dump from the cycle after its channel becomes active, and
// drops every dump up to the first whole one. A used half dump marks the
// interval that its channel's next Doppler word write ends.
module gb_loop_half_cov #(
    parameter int NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH*3-1:0] seq_state,
    input logic [NCH-1:0] seq_abort,
    input logic [NCH-1:0] dump_valid,
    input logic [NCH-1:0] dump_half,
    input logic [NCH-1:0] dop_wr_valid
);

  localparam logic [2:0] PULL_IN = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;

  logic [NCH-1:0] active;
  logic [NCH-1:0] active_last;
  logic [NCH-1:0] first_due;
  logic [NCH-1:0] marked;
  logic [NCH-1:0] taken;

  covergroup cg_loop_half with function sample (logic discarded, logic marked_end);
    cp_discard: coverpoint discarded {bins half_first = {1'b1};}
    cp_marked: coverpoint marked_end {bins end_marked = {1'b1};}
  endgroup

  cg_loop_half cover_half = new();

  always_comb begin
    for (int c = 0; c < NCH; c++) begin
      active[c] = seq_state[c*3+:3] inside {PULL_IN, TRACK} && !seq_abort[c];
      taken[c]  = dump_valid[c] && active[c] && active_last[c];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_last <= '0;
      first_due <= '0;
      marked <= '0;
    end else begin
      active_last <= active;
      for (int c = 0; c < NCH; c++) begin
        if (active[c] && !active_last[c]) begin
          first_due[c] <= 1'b1;
          marked[c] <= 1'b0;
        end else begin
          if (taken[c] && !dump_half[c]) first_due[c] <= 1'b0;
          if (dop_wr_valid[c]) marked[c] <= 1'b0;
          else if (taken[c] && dump_half[c] && !first_due[c]) marked[c] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NCH; c++) begin
        if (taken[c] || dop_wr_valid[c])
          cover_half.sample(taken[c] && first_due[c] && dump_half[c], dop_wr_valid[c] && marked[c]);
      end
    end
  end

endmodule

bind gb_trk_chan gb_trk_half_cov u_trk_half_cov (
    .clk(clk),
    .rst_n(rst_n),
    .srst(reg_srst),
    .sym_lock(sym_lock),
    .dump_valid(trk_dump_valid),
    .dump_half(trk_dump_half),
    .desp_valid(trk_desp_valid),
    .desp_i(trk_desp_i),
    .desp_q(trk_desp_q),
    .prompt_i(trk_prompt_i),
    .prompt_q(trk_prompt_q)
);

bind gb_loop gb_loop_half_cov #(
    .NCH(NCH)
) u_loop_half_cov (
    .clk(clk),
    .rst_n(rst_n),
    .seq_state(seq_state),
    .seq_abort(seq_abort),
    .dump_valid(trk_dump_valid),
    .dump_half(trk_dump_half),
    .dop_wr_valid(loop_dop_wr_valid)
);
