// Assertions on the weak search's channel requests and round-robin pick
module gb_weak_chan_chk #(
    parameter NCH  = 2,
    parameter CH_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] seq_weak_req,
    input logic [NCH-1:0] seq_abort,
    input logic chan_take,
    input logic [CH_W-1:0] pick_chan,
    input logic [CH_W-1:0] ws_last,
    input logic [NCH-1:0] ws_pend,
    input logic ws_busy,
    input logic [NCH-1:0] weak_grant
);

  // distance of a channel after the one served last, 1 to NCH
  function automatic int after_last(input int chan, input int last);
    return (chan > last) ? chan - last : chan - last + NCH;
  endfunction

  // the picked channel waits and no waiting channel comes before it
  function automatic bit first_waiting(input logic [NCH-1:0] pend, input int last, input int pick);
    for (int chan = 0; chan < NCH; chan++) begin
      if (pend[chan] && (after_last(chan, last) < after_last(pick, last))) return 1'b0;
    end
    return pend[pick];
  endfunction

  wire pick_first = first_waiting(ws_pend, int'(ws_last), int'(pick_chan));
  wire [NCH-1:0] taken = chan_take ? (NCH'(1) << pick_chan) : '0;

  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) chan_take |-> !ws_busy);
  a_take_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) chan_take |-> pick_first);

  for (genvar c = 0; c < NCH; c++) begin : g_chan
    a_rise_kept :
    assert property (@(posedge clk) disable iff (!rst_n) ($rose(seq_weak_req[c]) && !seq_abort[c]) |=> ws_pend[c]);
    a_wait_live :
    assert property (@(posedge clk) disable iff (!rst_n) ws_pend[c] |-> $past(seq_weak_req[c] && !seq_abort[c]));
    a_grant_from_take :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(weak_grant[c]) |-> $past(taken[c]));
    a_served_not_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) weak_grant[c] |-> !ws_pend[c]);
  end

endmodule

bind gb_weak_chan gb_weak_chan_chk #(
    .NCH (NCH),
    .CH_W(CH_W)
) u_weak_chan_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_weak_req(seq_weak_req),
    .seq_abort(seq_abort),
    .chan_take(chan_take),
    .pick_chan(pick_chan),
    .ws_last(ws_last),
    .ws_pend(ws_pend),
    .ws_busy(ws_busy),
    .weak_grant(weak_grant)
);
