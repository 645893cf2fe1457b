// Frame sync context states and moves, frame status and ASM polarity
module gb_frame_sync_cov #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] state_first,
    input logic [1:0] state_last_ch,
    input logic [NCH-1:0] lock,
    input logic [NCH-1:0] polarity,
    input logic [NCH-1:0] evt_ok,
    input logic [NCH-1:0] evt_crc,
    input logic [NCH-1:0] evt_hdr,
    input logic [NCH-1:0] evt_slot,
    input logic [NCH-1:0] evt_lock,
    input logic [NCH-1:0] evt_fail
);

  localparam logic [1:0] SEARCH = 2'd0;
  localparam logic [1:0] VERIFY = 2'd1;
  localparam logic [1:0] LOCK = 2'd2;

  logic [1:0] prev_first;
  logic [1:0] prev_last_ch;
  logic [NCH-1:0] lock_q;

  covergroup cg_fsy_state with function sample (logic [1:0] from, logic [1:0] to);
    cp_state: coverpoint to {
      bins search = {SEARCH};
      bins verify = {VERIFY};
      bins lock = {LOCK};
    }
    cp_move: coverpoint {from, to} {
      bins search_verify = {{SEARCH, VERIFY}};
      bins verify_lock = {{VERIFY, LOCK}};
      bins verify_search = {{VERIFY, SEARCH}};
      bins lock_search = {{LOCK, SEARCH}};
    }
  endgroup

  covergroup cg_fsy_frame with function sample (logic ok, logic crc, logic hdr, logic slot, logic lost, logic fail);
    cp_ok: coverpoint ok {bins hit = {1'b1};}
    cp_crc_fail: coverpoint crc {bins hit = {1'b1};}
    cp_hdr_fail: coverpoint hdr {bins hit = {1'b1};}
    cp_drop_slot: coverpoint slot {bins hit = {1'b1};}
    cp_drop_lock: coverpoint lost {bins hit = {1'b1};}
    cp_drop_fail: coverpoint fail {bins hit = {1'b1};}
  endgroup

  covergroup cg_fsy_polarity with function sample (logic inverted);
    cp_polarity: coverpoint inverted {
      bins normal = {1'b0};
      bins inverted = {1'b1};
    }
  endgroup

  cg_fsy_state cover_state = new();
  cg_fsy_frame cover_frame = new();
  cg_fsy_polarity cover_polarity = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_first <= SEARCH;
      prev_last_ch <= SEARCH;
      lock_q <= '0;
    end else begin
      prev_first <= state_first;
      prev_last_ch <= state_last_ch;
      lock_q <= lock;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover_state.sample(prev_first, state_first);
      if (NCH > 1) cover_state.sample(prev_last_ch, state_last_ch);
      for (int c = 0; c < NCH; c++) begin
        if (evt_ok[c] || evt_crc[c] || evt_hdr[c] || evt_slot[c] || evt_lock[c] || evt_fail[c])
          cover_frame.sample(evt_ok[c], evt_crc[c], evt_hdr[c], evt_slot[c], evt_lock[c], evt_fail[c]);
        if (lock[c] && !lock_q[c]) cover_polarity.sample(polarity[c]);
      end
    end
  end

endmodule

bind gb_frame_sync gb_frame_sync_cov #(
    .NCH(NCH)
) u_frame_sync_cov (
    .clk(clk),
    .rst_n(rst_n),
    .state_first(ctx_state[0]),
    .state_last_ch(ctx_state[NCH-1]),
    .lock(fsy_lock),
    .polarity(fsy_polarity),
    .evt_ok(fsy_evt_frame_ok),
    .evt_crc(fsy_evt_crc_fail),
    .evt_hdr(fsy_evt_hdr_fail),
    .evt_slot(fsy_evt_drop_slot),
    .evt_lock(fsy_evt_drop_lock),
    .evt_fail(fsy_evt_drop_fail)
);
