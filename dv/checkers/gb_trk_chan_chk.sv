// Assertions of the tracking channel, bound into every instance
module gb_trk_chan_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_srst,
    input logic sym_boundary,
    input logic sym_lock,
    input logic [14:0] reg_sf,
    input logic agc_early_valid,
    input logic agc_prompt_valid,
    input logic agc_late_valid,
    input logic srch_code_req,
    input logic trk_delta_over,
    input logic seq_half_chip,
    input logic [31:0] trk_delta,
    input logic trk_request,
    input logic trk_late_wait,
    input logic trk_late_half,
    input logic trk_half_request,
    input logic trk_dump_valid,
    input logic trk_dump_half,
    input logic trk_early_stb,
    input logic trk_prompt_stb,
    input logic trk_late_stb,
    input logic [2:0] trk_stb_owed,
    input logic trk_code_valid,
    input logic [9:0] trk_code_chip,
    input logic [9:0] trk_chip_index,
    input logic [9:0] trk_gen_index,
    input logic seq_slew_valid,
    input logic [10:0] seq_slew_chips,
    input logic trk_slew_pend,
    input logic [10:0] trk_slew_chips_q,
    input logic [7:0] trk_slew_frac_q,
    input logic seq_abort,
    input logic trk_swap,
    input logic trk_align,
    input logic trk_load_seek,
    input logic [8:0] trk_load_left,
    input logic [9:0] trk_load_index
);

  localparam int CODE_LEN = 1023;
  localparam int LOAD_LEN = 256;
  localparam int LOAD_WAIT = 260;

  wire active = rst_n && !reg_srst;

  // Settings and input protocol
  spacing_below_chip :
  assert property (@(posedge clk) disable iff (!active) !trk_delta_over)
  else $error("grid spacing is a chip or more");

  half_chip_spacing :
  assert property (@(posedge clk) disable iff (!active) seq_half_chip |=> trk_delta == 32'h8000_0000)
  else $error("grid spacing not half a chip in WEAK_SEARCH");

  boundary_between_chips :
  assert property (@(posedge clk) disable iff (!active) sym_boundary |-> !agc_prompt_valid)
  else $error("symbol boundary in the cycle of a prompt chip");

  // Strobes of each grid at least four cycles apart, counted from the last
  // strobe since the last reset
  localparam int STROBE_GAP = 4;
  logic [2:0] strobes;
  int since_strobe[3];

  assign strobes = {trk_late_stb, trk_prompt_stb, trk_early_stb};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < 3; g++) since_strobe[g] <= STROBE_GAP;
    end else begin
      for (int g = 0; g < 3; g++)
      if (reg_srst) since_strobe[g] <= STROBE_GAP;
      else if (strobes[g]) since_strobe[g] <= 1;
      else if (since_strobe[g] < STROBE_GAP) since_strobe[g] <= since_strobe[g] + 1;
    end
  end

  // The correlators take the codes of those chips at the same spacing.
  logic [2:0] codes;
  int since_code[3];

  assign codes = {agc_late_valid, agc_prompt_valid, agc_early_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < 3; g++) since_code[g] <= STROBE_GAP;
    end else begin
      for (int g = 0; g < 3; g++)
      if (reg_srst) since_code[g] <= STROBE_GAP;
      else if (codes[g]) since_code[g] <= 1;
      else if (since_code[g] < STROBE_GAP) since_code[g] <= since_code[g] + 1;
    end
  end

  for (genvar g = 0; g < 3; g++) begin : g_grid
    code_spacing :
    assert property (@(posedge clk) disable iff (!active) codes[g] |-> since_code[g] >= STROBE_GAP)
    else $error("grid %0d chip code %0d cycles after the one before", g, $sampled(since_code[g]));

    strobe_spacing :
    assert property (@(posedge clk) disable iff (!active) strobes[g] |-> since_strobe[g] >= STROBE_GAP)
    else $error("grid %0d strobe %0d cycles after the one before", g, $sampled(since_strobe[g]));

    strobe_held :
    cover property (@(posedge clk) disable iff (!active) trk_stb_owed[g]);
  end

  // Indices stay in the code
  index_in_code :
  assert property (@(posedge clk) disable iff (!active)
      trk_code_chip < CODE_LEN && trk_chip_index < CODE_LEN && trk_gen_index < CODE_LEN &&
      trk_load_index < CODE_LEN)
  else $error("chip index outside the code");

  // A dump waiting for its late chip is never overtaken. A half dump may be,
  // and then closes with the dump.
  one_dump_open :
  assert property (@(posedge clk) disable iff (!active) trk_late_wait && !trk_late_half |-> !trk_request)
  else $error("dump request while the previous dump waits for its late chip");

  // Half dumps
  half_without_lock :
  assert property (@(posedge clk) disable iff (!active) trk_half_request |-> $past(!sym_lock, 2))
  else $error("half dump with symbol lock");

  half_not_with_dump :
  assert property (@(posedge clk) disable iff (!active) trk_half_request |-> !trk_request)
  else $error("half dump requested in the cycle of a dump request");

  half_flag_with_dump :
  assert property (@(posedge clk) disable iff (!active) trk_dump_half |-> trk_dump_valid)
  else $error("half dump flag without a dump");

  // At most one half request between two dump requests, whatever reg_sf
  // does in between
  logic half_asked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) half_asked <= 1'b0;
    else if (reg_srst || trk_request) half_asked <= 1'b0;
    else if (trk_half_request) half_asked <= 1'b1;
  end

  one_half_request :
  assert property (@(posedge clk) disable iff (!active) trk_half_request |-> !half_asked)
  else $error("second half dump requested since the last dump request");

  half_sf_change :
  cover property (@(posedge clk) disable iff (!active) half_asked && !trk_request && reg_sf != $past(reg_sf));

  logic half_since_dump;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) half_since_dump <= 1'b0;
    else if (reg_srst) half_since_dump <= 1'b0;
    else if (trk_dump_valid) half_since_dump <= trk_dump_half;
  end

  one_half_per_dump :
  assert property (@(posedge clk) disable iff (!active) trk_dump_valid && trk_dump_half |-> !half_since_dump)
  else $error("second half dump since the last dump");

  half_dump_seen :
  cover property (@(posedge clk) disable iff (!active) trk_dump_valid && trk_dump_half);

  half_merged :
  cover property (@(posedge clk) disable iff (!active) trk_request && trk_late_wait && trk_late_half);

  // Search code loads are 256 bits long and start in time
  int   load_bits;
  int   load_wait;
  logic load_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_bits <= 0;
      load_wait <= 0;
      load_open <= 1'b0;
    end else if (reg_srst || srch_code_req) begin
      load_bits <= 0;
      load_wait <= 0;
      load_open <= srch_code_req;
    end else if (load_open) begin
      load_wait <= load_wait + 1;
      if (trk_code_valid) load_bits <= load_bits + 1;
      if (trk_code_valid && load_bits == LOAD_LEN - 1) load_open <= 1'b0;
    end
  end

  load_starts :
  assert property (@(posedge clk) disable iff (!active) load_open && load_bits == 0 |-> load_wait <= LOAD_WAIT)
  else $error("search code load did not start in time");

  load_unbroken :
  assert property (@(posedge clk) disable iff (!active)
      trk_code_valid && load_open && load_bits < LOAD_LEN - 1 && !srch_code_req |=>
      trk_code_valid || srch_code_req || reg_srst)
  else $error("search code load broken off");

  load_length :
  assert property (@(posedge clk) disable iff (!active) trk_code_valid |-> load_open)
  else $error("search code bit outside a load");

  // Slews wait for the replay generator
  logic slew_asked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slew_asked <= 1'b0;
    else if (reg_srst) slew_asked <= 1'b0;
    else if (seq_slew_valid && (seq_slew_chips != 11'd0 || trk_slew_pend)) slew_asked <= 1'b1;
    else if (trk_swap) slew_asked <= 1'b0;
  end

  one_slew_pending :
  assert property (@(posedge clk) disable iff (!active) seq_slew_valid |-> !slew_asked)
  else $error("slew request while another slew is pending");

  pending_slew_aligns :
  assert property (@(posedge clk) disable iff (!active)
      trk_slew_pend |-> trk_align || trk_load_seek || trk_load_left != 9'd0)
  else $error("pending slew with the replay generator idle");

  function automatic int slew_goal(logic [9:0] chip, logic [10:0] chips);
    return ((int'(chip) + int'($signed(chips)) - 1) % CODE_LEN + 2 * CODE_LEN) % CODE_LEN;
  endfunction

  // The first cycle of an abort leaves a pending slew that moves nothing
  logic abort_last;
  logic slew_cancelled;
  wire  abort_first = seq_abort && !abort_last;
  wire  slew_cancel = abort_first && trk_slew_pend && !trk_swap && !seq_slew_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_last <= 1'b0;
      slew_cancelled <= 1'b0;
    end else begin
      abort_last <= seq_abort;
      if (reg_srst || seq_slew_valid || trk_swap) slew_cancelled <= 1'b0;
      else if (slew_cancel) slew_cancelled <= 1'b1;
    end
  end

  abort_cancels_slew :
  assert property (@(posedge clk) disable iff (!active)
      slew_cancel |=> trk_slew_pend && trk_slew_chips_q == 11'd0 && trk_slew_frac_q == 8'd0)
  else $error("pending slew kept its move through an abort");

  cancelled_slew_moves_nothing :
  assert property (@(posedge clk) disable iff (!active)
      trk_swap && slew_cancelled |-> trk_slew_chips_q == 11'd0 && trk_slew_frac_q == 8'd0)
  else $error("cancelled slew moved the NCO");

  abort_keeps_request :
  assert property (@(posedge clk) disable iff (!active)
      abort_first && seq_slew_valid && (seq_slew_chips != 11'd0 || trk_slew_pend) |=>
      trk_slew_pend && trk_slew_chips_q == $past(seq_slew_chips))
  else $error("slew request lost in the first cycle of an abort");

  slew_cancel_seen :
  cover property (@(posedge clk) disable iff (!active) slew_cancel);

  aligned_at_slew :
  assert property (@(posedge clk) disable iff (!active)
      trk_swap |-> int'(trk_load_index) == slew_goal(trk_code_chip, trk_slew_chips_q))
  else $error("replay generator not at the slew's index when the slew takes effect");

endmodule

bind gb_trk_chan gb_trk_chan_chk u_gb_trk_chan_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_srst(reg_srst),
    .sym_boundary(sym_boundary),
    .sym_lock(sym_lock),
    .reg_sf(reg_sf),
    .agc_early_valid(agc_early_valid),
    .agc_prompt_valid(agc_prompt_valid),
    .agc_late_valid(agc_late_valid),
    .srch_code_req(srch_code_req),
    .trk_delta_over(u_code.trk_delta_over),
    .seq_half_chip(seq_half_chip),
    .trk_delta(u_code.trk_delta),
    .trk_request(trk_request),
    .trk_late_wait(trk_late_wait),
    .trk_late_half(trk_late_half),
    .trk_half_request(trk_half_request),
    .trk_dump_valid(trk_dump_valid),
    .trk_dump_half(trk_dump_half),
    .trk_early_stb(trk_early_stb),
    .trk_prompt_stb(trk_prompt_stb),
    .trk_late_stb(trk_late_stb),
    .trk_stb_owed(u_code.trk_stb_owed),
    .trk_code_valid(trk_code_valid),
    .trk_code_chip(trk_code_chip),
    .trk_chip_index(trk_chip_index),
    .trk_gen_index(u_code.trk_gen_index),
    .seq_slew_valid(seq_slew_valid),
    .seq_slew_chips(seq_slew_chips),
    .trk_slew_pend(u_code.trk_slew_pend),
    .trk_slew_chips_q(u_code.trk_slew_chips_q),
    .trk_slew_frac_q(u_code.trk_slew_frac_q),
    .seq_abort(seq_abort),
    .trk_swap(u_code.trk_swap),
    .trk_align(u_code.trk_align),
    .trk_load_seek(u_code.trk_load_seek),
    .trk_load_left(u_code.trk_load_left),
    .trk_load_index(u_code.trk_load_index)
);
