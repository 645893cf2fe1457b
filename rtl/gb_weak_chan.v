// Channel side of the weak search. It remembers each channel's request from
// its rise until the channel is served, picks the next channel round robin
// after the one served last, keeps each channel's status words, and forms the
// per-channel grant, done, code request, Doppler set, fault and abort
// acknowledge from the state of the one search that runs.
module gb_weak_chan #(
    parameter NCH  = 2,
    parameter CH_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH-1:0] seq_weak_req,
    input wire [NCH-1:0] seq_abort,
    input wire chan_take,
    input wire chan_reset,
    input wire [CH_W-1:0] ws_cur,
    input wire ws_cur_known,
    input wire ws_busy,
    input wire ws_stop,
    input wire ws_bad,
    input wire ws_done,
    input wire pmf_code_req,
    input wire ws_dop_set,
    input wire stat_write,
    input wire [CH_W-1:0] stat_chan,
    input wire [31:0] stat_result_in,
    input wire [15:0] stat_peak_in,
    input wire [15:0] stat_mean_in,
    input wire [15:0] stat_spread_in,
    output reg [CH_W-1:0] pick_chan,
    output wire pick_pending,
    output wire ws_last_known,
    output wire [NCH-1:0] weak_grant,
    output wire [NCH-1:0] weak_done,
    output wire [NCH-1:0] weak_code_req,
    output wire [NCH-1:0] weak_dop_set_valid,
    output wire [NCH-1:0] weak_fault,
    output wire [NCH*128-1:0] weak_stat,
    output wire [NCH-1:0] weak_abort_ack
);

  localparam integer LAST_INT = NCH - 1;
  localparam [CH_W-1:0] LAST_CHAN = LAST_INT[CH_W-1:0];

  function [CH_W-1:0] ch_entry;
    input [CH_W-1:0] ch;
    begin
      ch_entry = (NCH > 1) ? ch : {CH_W{1'b0}};
    end
  endfunction

  reg [CH_W-1:0] ws_last;
  reg [ NCH-1:0] ws_req_q;
  reg [ NCH-1:0] ws_pend;
  reg [ NCH-1:0] ws_ack;

  assign ws_last_known = ({1'b0, ws_last} < NCH[CH_W:0]);
  assign pick_pending  = |ws_pend;

  // round-robin pick
  reg [CH_W:0] pick_cand;
  reg pick_any;
  integer offset;

  always @(*) begin
    pick_chan = {CH_W{1'b0}};
    pick_cand = {(CH_W + 1) {1'b0}};
    pick_any  = 1'b0;
    for (offset = 1; offset <= NCH; offset = offset + 1) begin
      pick_cand = {1'b0, ws_last} + offset[CH_W:0];
      if (pick_cand >= NCH[CH_W:0]) pick_cand = pick_cand - NCH[CH_W:0];
      if (!pick_any && ws_pend[ch_entry(pick_cand[CH_W-1:0])]) begin
        pick_any  = 1'b1;
        pick_chan = pick_cand[CH_W-1:0];
      end
    end
  end

  // remembered requests
  reg [NCH-1:0] pend_next;

  always @(*) begin
    pend_next = (ws_pend | (seq_weak_req & ~ws_req_q)) & seq_weak_req & ~seq_abort;
    if (chan_take) pend_next[ch_entry(pick_chan)] = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_last  <= LAST_CHAN;
      ws_req_q <= {NCH{1'b0}};
      ws_pend  <= {NCH{1'b0}};
      ws_ack   <= {NCH{1'b0}};
    end else begin
      ws_req_q <= seq_weak_req;
      ws_pend  <= pend_next;
      ws_ack   <= seq_abort;
      if (chan_reset) ws_last <= LAST_CHAN;
      else if (chan_take) ws_last <= pick_chan;
    end
  end

  // status words and outputs per channel
  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_out
      localparam integer CH_INT = ch;
      localparam [CH_W-1:0] CH_ID = CH_INT[CH_W-1:0];
      wire is_cur = (ws_cur == CH_ID);
      reg [31:0] stat_result;
      reg [15:0] stat_peak;
      reg [15:0] stat_mean;
      reg [15:0] stat_spread;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stat_result <= 32'd0;
          stat_peak   <= 16'd0;
          stat_mean   <= 16'd0;
          stat_spread <= 16'd0;
        end else if (stat_write && (stat_chan == CH_ID)) begin
          stat_result <= stat_result_in;
          stat_peak   <= stat_peak_in;
          stat_mean   <= stat_mean_in;
          stat_spread <= stat_spread_in;
        end
      end

      assign weak_grant[ch] = ws_busy && is_cur;
      assign weak_done[ch] = ws_done && is_cur;
      assign weak_code_req[ch] = pmf_code_req && is_cur && ws_busy && !ws_stop;
      assign weak_dop_set_valid[ch] = ws_dop_set && is_cur && ws_busy && !ws_stop;
      assign weak_fault[ch] = ws_bad && ((ws_busy && (is_cur || !ws_cur_known)) || (!ws_busy && seq_weak_req[ch]));
      assign weak_stat[ch*128+:128] = {
        16'd0, stat_spread, 16'd0, stat_mean, 16'd0, stat_peak, stat_result
      };
    end
  endgenerate

  assign weak_abort_ack = ws_ack;

endmodule
