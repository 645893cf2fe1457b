// Channel sequencer states, the transitions of its table and the abort handshake
module gb_chan_seq_cov (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state,
    input logic [1:0] hs
);

  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] FREQ_ACQ = 3'd1;
  localparam logic [2:0] CODE_SEARCH = 3'd2;
  localparam logic [2:0] WEAK_SEARCH = 3'd3;
  localparam logic [2:0] PULL_IN = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;
  localparam logic [2:0] HOLDOFF = 3'd6;

  logic [2:0] state_last;

  covergroup cg_seq with function sample (logic [2:0] from, logic [2:0] to, logic [1:0] handshake);
    cp_state: coverpoint to {
      bins idle = {IDLE};
      bins freq_acq = {FREQ_ACQ};
      bins code_search = {CODE_SEARCH};
      bins weak_search = {WEAK_SEARCH};
      bins pull_in = {PULL_IN};
      bins track = {TRACK};
      bins holdoff = {HOLDOFF};
    }
    cp_move: coverpoint {from, to} {
      bins idle_freq_acq = {{IDLE, FREQ_ACQ}};
      bins freq_acq_code_search = {{FREQ_ACQ, CODE_SEARCH}};
      bins freq_acq_weak_search = {{FREQ_ACQ, WEAK_SEARCH}};
      bins freq_acq_holdoff = {{FREQ_ACQ, HOLDOFF}};
      bins code_search_pull_in = {{CODE_SEARCH, PULL_IN}};
      bins code_search_weak_search = {{CODE_SEARCH, WEAK_SEARCH}};
      bins code_search_freq_acq = {{CODE_SEARCH, FREQ_ACQ}};
      bins code_search_holdoff = {{CODE_SEARCH, HOLDOFF}};
      bins weak_search_pull_in = {{WEAK_SEARCH, PULL_IN}};
      bins weak_search_holdoff = {{WEAK_SEARCH, HOLDOFF}};
      bins pull_in_track = {{PULL_IN, TRACK}};
      bins pull_in_reacquire = {{PULL_IN, FREQ_ACQ}, {PULL_IN, WEAK_SEARCH}};
      bins track_reacquire = {{TRACK, FREQ_ACQ}, {TRACK, WEAK_SEARCH}};
      bins holdoff_freq_acq = {{HOLDOFF, FREQ_ACQ}};
      bins holdoff_weak_search = {{HOLDOFF, WEAK_SEARCH}};
      bins disable_to_idle = {
        {FREQ_ACQ, IDLE}, {CODE_SEARCH, IDLE}, {WEAK_SEARCH, IDLE}, {PULL_IN, IDLE}, {TRACK, IDLE}, {HOLDOFF, IDLE}
      };
    }
    cp_handshake: coverpoint handshake {
      bins idle = {2'd0};
      bins raise = {2'd1};
      bins fall = {2'd2};
    }
  endgroup

  cg_seq cover_seq = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_last <= IDLE;
    else state_last <= state;
  end

  always @(posedge clk) if (rst_n) cover_seq.sample(state_last, state, hs);

endmodule

bind gb_chan_seq gb_chan_seq_cov u_chan_seq_cov (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_q),
    .hs(hs_q)
);
