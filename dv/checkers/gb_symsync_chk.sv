// Symbol sync timing checks
module gb_symsync_chk (
    input logic clk,
    input logic rst_n,
    input logic trk_desp_valid,
    input logic restart,
    input logic [14:0] sf,
    input logic sym_boundary,
    input logic sym_valid,
    input logic sym_lock
);

  a_chip_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) trk_desp_valid |-> !$past(
      trk_desp_valid, 1
  ) && !$past(
      trk_desp_valid, 2
  ) && !$past(
      trk_desp_valid, 3
  ))
  else $error("despread chips closer than 4 cycles");

  a_boundary_after_chip :
  assert property (@(posedge clk) disable iff (!rst_n) sym_boundary |-> $past(trk_desp_valid))
  else $error("boundary not in the cycle after a chip");

  a_boundary_not_with_chip :
  assert property (@(posedge clk) disable iff (!rst_n) sym_boundary |-> !trk_desp_valid)
  else $error("boundary in the cycle of a chip");

  a_valid_after_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> $past(sym_boundary))
  else $error("soft symbol without a boundary");

  a_valid_needs_lock :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> $past(sym_lock, 2))
  else $error("soft symbol before symbol lock");

  // A symbol lasts at most 2 SF - 1 chips, also when the SF changes without
  // a restart
  int   symbol_chips;
  logic [14:0] sf_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_chips <= 0;
      sf_before <= '0;
    end else begin
      sf_before <= sf;
      if (restart || sf != sf_before || sym_boundary) symbol_chips <= 0;
      else if (trk_desp_valid) symbol_chips <= symbol_chips + 1;
    end
  end

  a_sf_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) sf >= 15'd12 && sf <= 15'd30690)
  else $error("SF outside 12 to 30,690");

  a_boundary_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_desp_valid && !restart && sf == sf_before |-> symbol_chips < 2 * int'(sf) - 1)
  else $error("no boundary within 2 SF - 1 chips");

  c_lock :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(sym_lock));

endmodule

bind gb_symsync gb_symsync_chk u_symsync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .trk_desp_valid(trk_desp_valid),
    .restart(restart),
    .sf(sf),
    .sym_boundary(sym_boundary),
    .sym_valid(sym_valid),
    .sym_lock(sym_lock)
);
