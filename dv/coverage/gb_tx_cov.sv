// Return-link frame states and the commits applied at a frame boundary
module gb_tx_mod_cov (
    input logic clk,
    input logic rst_n,
    input logic [1:0] state
);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] ASM = 2'd1;
  localparam logic [1:0] BODY = 2'd2;

  logic [1:0] state_last;

  covergroup cg_tx_state with function sample (logic [1:0] from, logic [1:0] to);
    cp_state: coverpoint to {
      bins idle = {IDLE};
      bins asm_word = {ASM};
      bins body = {BODY};
    }
    cp_move: coverpoint {from, to} {
      bins idle_asm = {{IDLE, ASM}};
      bins asm_body = {{ASM, BODY}};
      bins body_asm = {{BODY, ASM}};
      bins stop = {{ASM, IDLE}, {BODY, IDLE}};
    }
  endgroup

  cg_tx_state cover_state = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_last <= IDLE;
    else state_last <= state;
  end

  always @(posedge clk) if (rst_n) cover_state.sample(state_last, state);

endmodule

module gb_regs_tx_cov (
    input logic clk,
    input logic rst_n,
    input logic apply,
    input logic pending,
    input logic boundary,
    input logic sf_change,
    input logic frame_change
);

  logic waited;

  // which shadowed word a commit changes, and whether it waited for the frame end
  covergroup cg_tx_commit with function sample (logic sf, logic frame, logic late);
    cp_sf: coverpoint sf {bins change = {1'b1};}
    cp_frame: coverpoint frame {bins change = {1'b1};}
    cp_wait: coverpoint late {
      bins at_once = {1'b0};
      bins after_frame = {1'b1};
    }
  endgroup

  cg_tx_commit cover_commit = new();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waited <= 1'b0;
    else if (apply) waited <= 1'b0;
    else if (pending && !boundary) waited <= 1'b1;
  end

  always @(posedge clk) if (rst_n && apply) cover_commit.sample(sf_change, frame_change, waited);

endmodule

bind gb_tx_mod gb_tx_mod_cov u_tx_mod_cov (
    .clk(clk),
    .rst_n(rst_n),
    .state(tx_state)
);

bind gb_regs_tx gb_regs_tx_cov u_regs_tx_cov (
    .clk(clk),
    .rst_n(rst_n),
    .apply(apply_now),
    .pending(pending_q),
    .boundary(tx_frame_boundary),
    .sf_change(sf_q != sf_active_q),
    .frame_change(frame_q != frame_active_q)
);
