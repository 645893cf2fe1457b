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
// discards the dumps taken up to and including the first whole one.
module gb_loop_half_cov #(
    parameter int NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH*32-1:0] reg_loop0,
    input logic [NCH*3-1:0] seq_state,
    input logic [NCH-1:0] seq_abort,
    input logic [NCH-1:0] dump_valid,
    input logic [NCH-1:0] dump_half
);

  localparam logic [2:0] PULL_IN = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;

  logic [NCH-1:0] active;
  logic [NCH-1:0] active_last;
  logic [NCH-1:0] discarding;
  logic [NCH-1:0] discarded_half;
  logic [NCH-1:0] marked;
  logic [NCH-1:0] taken;
  logic [NCH-1:0] ends;
  logic [7:0] used[NCH];

  covergroup cg_loop_half with function sample (logic half_first, logic whole_after_half, logic marked_end,
                                                logic abort_marked);
    cp_discard: coverpoint half_first {bins half_first = {1'b1};}
    cp_discard_whole: coverpoint whole_after_half {bins after_half = {1'b1};}
    cp_marked_end: coverpoint marked_end {bins marked = {1'b1};}
    cp_abort_marked: coverpoint abort_marked {bins marked = {1'b1};}
  endgroup

  cg_loop_half cover_half = new();

  always_comb begin
    for (int c = 0; c < NCH; c++) begin
      active[c] = seq_state[c*3+:3] inside {PULL_IN, TRACK} && !seq_abort[c];
      taken[c] = dump_valid[c] && active[c] && active_last[c];
      ends[c] = taken[c] && !discarding[c] && !dump_half[c] &&
          32'(used[c]) + 1 >= (32'd1 << reg_loop0[c*32+28+:3]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_last <= '0;
      discarding <= '0;
      discarded_half <= '0;
      marked <= '0;
      for (int c = 0; c < NCH; c++) used[c] <= '0;
    end else begin
      active_last <= active;
      for (int c = 0; c < NCH; c++) begin
        if (active[c] && !active_last[c]) begin
          discarding[c] <= 1'b1;
          discarded_half[c] <= 1'b0;
          marked[c] <= 1'b0;
          used[c] <= '0;
        end else if (taken[c] && discarding[c]) begin
          discarding[c] <= dump_half[c];
          discarded_half[c] <= dump_half[c];
        end else if (taken[c] && dump_half[c]) begin
          marked[c] <= 1'b1;
        end else if (ends[c]) begin
          marked[c] <= 1'b0;
          used[c] <= '0;
        end else if (taken[c]) begin
          used[c] <= used[c] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NCH; c++) begin
        if (taken[c] || (active_last[c] && !active[c]))
          cover_half.sample(taken[c] && discarding[c] && dump_half[c] && !discarded_half[c],
                            taken[c] && discarding[c] && !dump_half[c] && discarded_half[c],
                            ends[c] && marked[c], active_last[c] && !active[c] && marked[c]);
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
    .reg_loop0(reg_loop0),
    .seq_state(seq_state),
    .seq_abort(seq_abort),
    .dump_valid(trk_dump_valid),
    .dump_half(trk_dump_half)
);
