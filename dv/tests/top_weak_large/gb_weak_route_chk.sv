// Entries into WEAK_SEARCH only at an active SF of 2,046 and up, bound to every channel sequencer
package gb_weak_route_pkg;
  int unsigned weak_entries = 0;
  int unsigned low_sf_errors = 0;
  // entries into each state while the active SF is below 2,046, by the state left
  int unsigned low_sf_routes[8][8];
endpackage

module gb_weak_route_chk (
    input logic clk,
    input logic rst_n,
    input logic [14:0] reg_sf,
    input logic [2:0] seq_state,
    input logic seq_weak_req
);
  import gb_weak_route_pkg::*;

  logic [2:0] state_prev = 3'd0;
  logic [14:0] sf_prev = 15'd0;
  bit req_prev = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_state != state_prev) begin
        if (seq_state == 3'd3) weak_entries++;
        if (sf_prev < 15'd2046) begin
          low_sf_routes[state_prev][seq_state]++;
          if (seq_state == 3'd3) begin
            low_sf_errors++;
            $error("%m: WEAK_SEARCH entered from state %0d at SF %0d", state_prev, sf_prev);
          end
        end
      end
      if (seq_weak_req && !req_prev && reg_sf < 15'd2046) begin
        low_sf_errors++;
        $error("%m: weak search requested at SF %0d", reg_sf);
      end
    end
    state_prev <= seq_state;
    sf_prev <= reg_sf;
    req_prev <= seq_weak_req;
  end
endmodule

bind gb_chan_seq gb_weak_route_chk u_weak_route_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_sf(reg_sf),
    .seq_state(seq_state),
    .seq_weak_req(seq_weak_req)
);
