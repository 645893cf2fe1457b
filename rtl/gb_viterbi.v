// Shared K = 7 rate 1/2 Viterbi decoder. Each channel's symbol pairs are
// decoded one trellis step at a time on a single add-compare-select that does
// one butterfly per cycle. Decisions go to one single-port SRAM, 256 steps per
// channel, and a traceback engine decodes 64-bit blocks after 64 steps of
// convergence. Node sync slips one symbol when the best metric grows too fast.
module gb_viterbi #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH-1:0] reg_commit_apply,
    input wire [NCH*2-1:0] reg_node_window,
    input wire [NCH-1:0] sym_resync,
    input wire [NCH-1:0] seq_abort,
    input wire [NCH-1:0] sym_valid,
    input wire [NCH*3-1:0] sym_soft,
    input wire fsy_bit_ready,
    output wire vit_bit_valid,
    output wire [0:0] vit_bit_chan,
    output wire vit_bit,
    output wire [NCH-1:0] vit_node_lock,
    output wire [NCH-1:0] vit_abort_ack,
    output wire vit_illegal,
    output wire [NCH-1:0] vit_fault
);

  // shared header, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam STATES = 64;
  localparam BUTTERFLIES = 32;
  localparam STATE_W = 6;
  localparam BFLY_W = 5;
  localparam METRIC_W = 8;
  localparam ROW_W = 8;
  localparam ROWS_PER_CHAN = 256;
  localparam BLOCK_W = 6;
  localparam BLOCK_LEN = 64;
  localparam TB_LEN = 128;
  localparam TB_COUNT_W = 8;
  localparam OUT_COUNT_W = 7;
  localparam GROWTH_W = 12;
  localparam [GROWTH_W-1:0] SLIP_LIMIT = 12'd224;
  localparam WINDOW_SEL_W = 2;
  localparam RAM_DEPTH = NCH * ROWS_PER_CHAN;
  localparam RAM_ADDR_W = (NCH > 1) ? ROW_W + 1 : ROW_W;
  localparam BANK_W = (NCH > 1) ? STATE_W + 1 : STATE_W;
  localparam CHAN_W = 1;

  // Per-channel reads index through this function. With one channel it folds
  // to a constant zero, which keeps synthesis from reading past the one-entry
  // arrays with a one-bit index.
  function [CHAN_W-1:0] ch_entry;
    input [CHAN_W-1:0] ch;
    begin
      ch_entry = (NCH > 1) ? ch : {CHAN_W{1'b0}};
    end
  endfunction

  // per-channel front ends
  wire [NCH-1:0] vit_restart;
  wire [NCH-1:0] vit_pair_valid;
  wire [NCH*GB_SOFT_W-1:0] vit_pair_first;
  wire [NCH*GB_SOFT_W-1:0] vit_pair_second;
  // The FIFO full flags are watched by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  wire [NCH-1:0] vit_fifo_full;
  // verilator lint_on UNUSEDSIGNAL
  wire [NCH-1:0] vit_input_bad;
  reg [NCH-1:0] vit_pair_take;
  reg [NCH-1:0] vit_slip;
  wire step_window_end;
  wire step_slip;

  // A context found illegal restarts its channel as a commit does.
  wire [NCH-1:0] vit_ctx_clear;

  assign vit_restart = reg_commit_apply | sym_resync | seq_abort | vit_ctx_clear;

  genvar chan_g;
  generate
    for (chan_g = 0; chan_g < NCH; chan_g = chan_g + 1) begin : g_input
      gb_vit_input u_input (
          .clk(clk),
          .rst_n(rst_n),
          .vit_restart(vit_restart[chan_g]),
          .vit_hold(seq_abort[chan_g]),
          .sym_valid(sym_valid[chan_g]),
          .sym_soft(sym_soft[chan_g*GB_SOFT_W+:GB_SOFT_W]),
          .vit_pair_take(vit_pair_take[chan_g]),
          .vit_slip(vit_slip[chan_g]),
          .vit_pair_valid(vit_pair_valid[chan_g]),
          .vit_pair_first(vit_pair_first[chan_g*GB_SOFT_W+:GB_SOFT_W]),
          .vit_pair_second(vit_pair_second[chan_g*GB_SOFT_W+:GB_SOFT_W]),
          .vit_fifo_full(vit_fifo_full[chan_g]),
          .vit_input_illegal(vit_input_bad[chan_g])
      );
    end
  endgenerate

  // symbol cost
  function [3:0] symbol_cost;
    input code_bit;
    input [GB_SOFT_W-1:0] soft_value;
    reg [3:0] reliability;
    begin
      reliability = soft_value[2] ? {soft_value, 1'b0} - 4'd7 : 4'd7 - {soft_value, 1'b0};
      symbol_cost = (code_bit == soft_value[2]) ? 4'd0 : reliability;
    end
  endfunction

  // add-compare-select control
  reg acs_busy;
  reg acs_issue;
  reg [BFLY_W-1:0] acs_x;
  reg [0:0] acs_chan;
  reg acs_kill;
  reg [GB_SOFT_W-1:0] acs_first;
  reg [GB_SOFT_W-1:0] acs_second;
  reg acs_grant_last;
  reg [NCH-1:0] acs_request;
  reg [0:0] acs_pick;
  reg acs_pick_valid;
  wire vit_acs_bad;
  integer chan;
  integer index;

  always @(*) begin
    acs_request = vit_pair_valid & ~vit_restart & ~seq_abort;
    acs_pick = 1'b0;
    acs_pick_valid = 1'b0;
    if (NCH > 1 && acs_request[NCH-1] && (acs_grant_last == 1'b0 || !acs_request[0])) begin
      acs_pick = 1'b1;
      acs_pick_valid = 1'b1;
    end else if (acs_request[0]) begin
      acs_pick = 1'b0;
      acs_pick_valid = 1'b1;
    end
  end

  always @(*) begin
    vit_pair_take = {NCH{1'b0}};
    if (!acs_busy && acs_pick_valid && !vit_acs_bad) begin
      vit_pair_take[acs_pick] = 1'b1;
    end
  end

  // pipeline registers
  reg acs_valid_s1;
  reg acs_last_s1;
  reg [BFLY_W-1:0] acs_x_s1;
  reg [METRIC_W-1:0] acs_even_s1;
  reg [METRIC_W-1:0] acs_odd_s1;
  reg [METRIC_W-1:0] acs_bm_same_s1;
  reg [METRIC_W-1:0] acs_bm_diff_s1;
  reg acs_fin;

  // Legal-value check of the add-compare-select control. Issue runs only
  // inside a busy step, and a busy step that no longer issues must have its
  // last butterfly in the pipeline, or it would never end.
  wire acs_chan_known = ({1'b0, acs_chan} < NCH[1:0]);
  assign vit_acs_bad = (acs_issue && !acs_busy) ||
                       (acs_busy && !acs_issue && !acs_last_s1 && !acs_fin) || !acs_chan_known;

  reg [METRIC_W-1:0] metric_bank[0:NCH*STATES-1];
  reg [METRIC_W-1:0] metric_next[0:STATES-1];
  reg [STATES-1:0] acs_decisions;
  reg [METRIC_W-1:0] acs_best;

  wire acs_kill_now;
  wire acs_commit;
  // The channel bit is dropped in the small build.
  // verilator lint_off UNUSEDSIGNAL
  wire [STATE_W:0] acs_even_index;
  wire [STATE_W:0] acs_odd_index;
  wire [ROW_W:0] ram_addr_full;
  // verilator lint_on UNUSEDSIGNAL
  wire acs_parity_g1;
  wire acs_parity_g2;
  wire [METRIC_W-1:0] acs_bm_same;
  wire [METRIC_W-1:0] acs_bm_diff;

  assign acs_kill_now = acs_kill || vit_restart[ch_entry(acs_chan)];
  assign acs_commit = acs_fin && !acs_kill_now;
  assign acs_even_index = {acs_chan, acs_x, 1'b0};
  assign acs_odd_index = {acs_chan, acs_x, 1'b1};

  // Branch words depend only on b XOR d, so one butterfly needs two metrics.
  assign acs_parity_g1 = acs_x[4] ^ acs_x[3] ^ acs_x[2];
  assign acs_parity_g2 = acs_x[3] ^ acs_x[2] ^ acs_x[0];
  assign acs_bm_same = {4'd0, symbol_cost(
      acs_parity_g1, acs_first
  )} + {4'd0, symbol_cost(
      ~acs_parity_g2, acs_second
  )};
  assign acs_bm_diff = {4'd0, symbol_cost(
      ~acs_parity_g1, acs_first
  )} + {4'd0, symbol_cost(
      acs_parity_g2, acs_second
  )};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_busy <= 1'b0;
      acs_issue <= 1'b0;
      acs_x <= {BFLY_W{1'b0}};
      acs_chan <= 1'b0;
      acs_kill <= 1'b0;
      acs_first <= {GB_SOFT_W{1'b0}};
      acs_second <= {GB_SOFT_W{1'b0}};
      acs_grant_last <= 1'b0;
    end else if (vit_acs_bad) begin
      acs_busy  <= 1'b0;
      acs_issue <= 1'b0;
      acs_kill  <= 1'b0;
      acs_chan  <= 1'b0;
    end else begin
      if (!acs_busy && acs_pick_valid) begin
        acs_busy <= 1'b1;
        acs_issue <= 1'b1;
        acs_x <= {BFLY_W{1'b0}};
        acs_chan <= acs_pick;
        acs_grant_last <= acs_pick;
        acs_kill <= 1'b0;
        acs_first <= vit_pair_first[ch_entry(acs_pick)*GB_SOFT_W+:GB_SOFT_W];
        acs_second <= vit_pair_second[ch_entry(acs_pick)*GB_SOFT_W+:GB_SOFT_W];
      end else begin
        if (acs_busy && vit_restart[ch_entry(acs_chan)]) begin
          acs_kill <= 1'b1;
        end
        if (acs_issue) begin
          acs_x <= acs_x + 1'b1;
          if (acs_x == BUTTERFLIES[BFLY_W-1:0] - 1'b1) begin
            acs_issue <= 1'b0;
          end
        end
        if (acs_fin) begin
          acs_busy <= 1'b0;
        end
      end
    end
  end

  // metric read and branch metrics
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid_s1 <= 1'b0;
      acs_last_s1 <= 1'b0;
      acs_x_s1 <= {BFLY_W{1'b0}};
      acs_even_s1 <= {METRIC_W{1'b0}};
      acs_odd_s1 <= {METRIC_W{1'b0}};
      acs_bm_same_s1 <= {METRIC_W{1'b0}};
      acs_bm_diff_s1 <= {METRIC_W{1'b0}};
    end else begin
      acs_valid_s1 <= acs_issue;
      acs_last_s1  <= acs_issue && (acs_x == BUTTERFLIES[BFLY_W-1:0] - 1'b1);
      if (acs_issue) begin
        acs_x_s1 <= acs_x;
        acs_even_s1 <= metric_bank[acs_even_index[BANK_W-1:0]];
        acs_odd_s1 <= metric_bank[acs_odd_index[BANK_W-1:0]];
        acs_bm_same_s1 <= acs_bm_same;
        acs_bm_diff_s1 <= acs_bm_diff;
      end
    end
  end

  // add, compare, select
  wire [METRIC_W-1:0] acs_sum_zero_even;
  wire [METRIC_W-1:0] acs_sum_zero_odd;
  wire [METRIC_W-1:0] acs_sum_one_even;
  wire [METRIC_W-1:0] acs_sum_one_odd;
  wire [METRIC_W-1:0] acs_diff_zero;
  wire [METRIC_W-1:0] acs_diff_one;
  wire acs_decision_zero;
  wire acs_decision_one;
  wire [METRIC_W-1:0] acs_new_zero;
  wire [METRIC_W-1:0] acs_new_one;
  wire [METRIC_W-1:0] acs_diff_pair;
  wire [METRIC_W-1:0] acs_pair_min;
  wire [METRIC_W-1:0] acs_diff_best;
  wire [METRIC_W-1:0] acs_best_next;

  assign acs_sum_zero_even = acs_even_s1 + acs_bm_same_s1;
  assign acs_sum_zero_odd = acs_odd_s1 + acs_bm_diff_s1;
  assign acs_sum_one_even = acs_even_s1 + acs_bm_diff_s1;
  assign acs_sum_one_odd = acs_odd_s1 + acs_bm_same_s1;
  assign acs_diff_zero = acs_sum_zero_odd - acs_sum_zero_even;
  assign acs_diff_one = acs_sum_one_odd - acs_sum_one_even;
  assign acs_decision_zero = acs_diff_zero[METRIC_W-1];
  assign acs_decision_one = acs_diff_one[METRIC_W-1];
  assign acs_new_zero = acs_decision_zero ? acs_sum_zero_odd : acs_sum_zero_even;
  assign acs_new_one = acs_decision_one ? acs_sum_one_odd : acs_sum_one_even;
  assign acs_diff_pair = acs_new_one - acs_new_zero;
  assign acs_pair_min = acs_diff_pair[METRIC_W-1] ? acs_new_one : acs_new_zero;
  assign acs_diff_best = acs_pair_min - acs_best;
  assign acs_best_next = (acs_x_s1 == {BFLY_W{1'b0}} || acs_diff_best[METRIC_W-1]) ?
      acs_pair_min : acs_best;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_fin <= 1'b0;
      acs_decisions <= {STATES{1'b0}};
      acs_best <= {METRIC_W{1'b0}};
      for (index = 0; index < STATES; index = index + 1) begin
        metric_next[index] <= {METRIC_W{1'b0}};
      end
    end else begin
      acs_fin <= acs_last_s1;
      if (acs_valid_s1) begin
        metric_next[{1'b0, acs_x_s1}] <= acs_new_zero;
        metric_next[{1'b1, acs_x_s1}] <= acs_new_one;
        acs_decisions[{1'b0, acs_x_s1}] <= acs_decision_zero;
        acs_decisions[{1'b1, acs_x_s1}] <= acs_decision_one;
        acs_best <= acs_best_next;
      end
    end
  end

  // metric banks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < NCH * STATES; index = index + 1) begin
        metric_bank[index] <= {METRIC_W{1'b0}};
      end
    end else begin
      for (index = 0; index < NCH * STATES; index = index + 1) begin
        if (vit_restart[index/STATES]) begin
          metric_bank[index] <= {METRIC_W{1'b0}};
        end else if (acs_commit && acs_chan == index[STATE_W]) begin
          metric_bank[index] <= metric_next[index%STATES];
        end
      end
    end
  end

  // step bookkeeping and node sync
  reg [ROW_W-1:0] step_row[0:NCH-1];
  reg [NCH-1:0] block_seen;
  reg [METRIC_W-1:0] best_prev[0:NCH-1];
  reg [GROWTH_W-1:0] growth_sum[0:NCH-1];
  reg [NCH-1:0] node_lock;
  reg [NCH-1:0] tb_pending;
  reg [ROW_W-1:0] tb_end_row[0:NCH-1];

  wire [METRIC_W-1:0] step_growth;
  wire [GROWTH_W-1:0] step_growth_sum;
  wire [ROW_W-1:0] acs_row;
  wire [WINDOW_SEL_W-1:0] acs_window;
  wire [ROW_W-1:0] window_mask;
  wire [GROWTH_W-1:0] slip_limit;

  assign acs_row = step_row[ch_entry(acs_chan)];
  assign step_growth = acs_best - best_prev[ch_entry(acs_chan)];
  assign step_growth_sum = growth_sum[ch_entry(
      acs_chan
  )] + {{(GROWTH_W - METRIC_W) {1'b0}}, step_growth};

  reg [NCH-1:0] tb_start;

  // Windows of 256 >> n steps divide the 256-row count, so a window ends
  // where the low 8 - n bits of the row are all ones.
  assign acs_window = reg_node_window[ch_entry(acs_chan)*WINDOW_SEL_W+:WINDOW_SEL_W];
  assign window_mask = ~({ROW_W{1'b1}} >> acs_window);
  assign slip_limit = SLIP_LIMIT >> acs_window;

  // The slip must reach the input in the step's last cycle, before the next grant.
  assign step_window_end = &(acs_row | window_mask);
  assign step_slip = acs_commit && step_window_end && (step_growth_sum >= slip_limit);

  always @(*) begin
    vit_slip = {NCH{1'b0}};
    vit_slip[acs_chan] = step_slip;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_seen <= {NCH{1'b0}};
      node_lock  <= {NCH{1'b0}};
      tb_pending <= {NCH{1'b0}};
      for (chan = 0; chan < NCH; chan = chan + 1) begin
        step_row[chan]   <= {ROW_W{1'b0}};
        best_prev[chan]  <= {METRIC_W{1'b0}};
        growth_sum[chan] <= {GROWTH_W{1'b0}};
        tb_end_row[chan] <= {ROW_W{1'b0}};
      end
    end else begin
      for (chan = 0; chan < NCH; chan = chan + 1) begin
        if (vit_restart[chan]) begin
          step_row[chan]   <= {ROW_W{1'b0}};
          best_prev[chan]  <= {METRIC_W{1'b0}};
          growth_sum[chan] <= {GROWTH_W{1'b0}};
          block_seen[chan] <= 1'b0;
          node_lock[chan]  <= 1'b0;
          tb_pending[chan] <= 1'b0;
        end else begin
          if (tb_start[chan]) begin
            tb_pending[chan] <= 1'b0;
          end
          if (acs_commit && acs_chan == chan[0:0]) begin
            step_row[chan]  <= acs_row + 1'b1;
            best_prev[chan] <= acs_best;
            if (step_window_end) begin
              growth_sum[chan] <= {GROWTH_W{1'b0}};
              node_lock[chan]  <= !step_slip;
            end else begin
              growth_sum[chan] <= step_growth_sum;
            end
            if (acs_row[BLOCK_W-1:0] == BLOCK_LEN[BLOCK_W-1:0] - 1'b1) begin
              block_seen[chan] <= 1'b1;
              if (block_seen[chan]) begin
                tb_pending[chan] <= 1'b1;
                tb_end_row[chan] <= acs_row;
              end
            end
          end
        end
      end
    end
  end

  // traceback engine
  reg tb_busy;
  reg [0:0] tb_chan;
  reg [ROW_W-1:0] tb_row;
  reg [TB_COUNT_W-1:0] tb_reads_left;
  reg [TB_COUNT_W-1:0] tb_words_left;
  reg tb_read_s1;
  reg [BLOCK_W-1:0] tb_row_s1;
  reg [STATE_W-1:0] tb_state;
  reg tb_pick_last;
  reg [NCH-1:0] out_empty;

  // Legal-value check of the traceback engine. Each word read is either
  // taken or in flight, so the words left equal the reads left plus the read
  // in flight.
  wire tb_chan_known = ({1'b0, tb_chan} < NCH[1:0]);
  wire [TB_COUNT_W-1:0] tb_words_expected = tb_reads_left + {{(TB_COUNT_W - 1) {1'b0}}, tb_read_s1};
  wire vit_tb_bad = (tb_busy && ((tb_words_left != tb_words_expected) ||
                    (tb_words_left == {TB_COUNT_W{1'b0}}) ||
                    (tb_words_left > TB_LEN[TB_COUNT_W-1:0]))) || !tb_chan_known;

  wire tb_read;
  wire tb_kill;
  wire [STATES-1:0] tb_word;
  wire tb_done;
  reg [0:0] tb_pick;
  reg tb_pick_valid;
  reg [NCH-1:0] tb_request;

  assign tb_kill = tb_busy && vit_restart[ch_entry(tb_chan)];
  assign tb_read = tb_busy && !tb_kill && !acs_commit && (tb_reads_left != {TB_COUNT_W{1'b0}});
  assign tb_done = tb_read_s1 && tb_busy && !tb_kill && (tb_words_left == 1);

  always @(*) begin
    tb_request = tb_pending & out_empty & ~vit_restart;
    tb_pick = 1'b0;
    tb_pick_valid = 1'b0;
    if (NCH > 1 && tb_request[NCH-1] && (tb_pick_last == 1'b0 || !tb_request[0])) begin
      tb_pick = 1'b1;
      tb_pick_valid = 1'b1;
    end else if (tb_request[0]) begin
      tb_pick = 1'b0;
      tb_pick_valid = 1'b1;
    end
    tb_start = {NCH{1'b0}};
    if (!tb_busy && tb_pick_valid && !vit_tb_bad) begin
      tb_start[tb_pick] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_busy <= 1'b0;
      tb_chan <= 1'b0;
      tb_row <= {ROW_W{1'b0}};
      tb_reads_left <= {TB_COUNT_W{1'b0}};
      tb_words_left <= {TB_COUNT_W{1'b0}};
      tb_read_s1 <= 1'b0;
      tb_row_s1 <= {BLOCK_W{1'b0}};
      tb_state <= {STATE_W{1'b0}};
      tb_pick_last <= 1'b0;
    end else if (vit_tb_bad) begin
      tb_busy <= 1'b0;
      tb_chan <= 1'b0;
      tb_read_s1 <= 1'b0;
    end else begin
      tb_read_s1 <= tb_read;
      if (tb_read) begin
        tb_row_s1 <= tb_row[BLOCK_W-1:0];
        tb_row <= tb_row - 1'b1;
        tb_reads_left <= tb_reads_left - 1'b1;
      end
      if (!tb_busy && tb_pick_valid) begin
        tb_busy <= 1'b1;
        tb_chan <= tb_pick;
        tb_pick_last <= tb_pick;
        tb_row <= tb_end_row[ch_entry(tb_pick)];
        tb_reads_left <= TB_LEN[TB_COUNT_W-1:0];
        tb_words_left <= TB_LEN[TB_COUNT_W-1:0];
        tb_state <= {STATE_W{1'b0}};
      end else if (tb_kill) begin
        tb_busy <= 1'b0;
        tb_read_s1 <= 1'b0;
      end else if (tb_read_s1 && tb_busy) begin
        tb_state <= {tb_state[STATE_W-2:0], tb_word[tb_state]};
        tb_words_left <= tb_words_left - 1'b1;
        if (tb_words_left == 1) begin
          tb_busy <= 1'b0;
        end
      end
    end
  end

  // decision SRAM
  wire ram_cs;
  wire [RAM_ADDR_W-1:0] ram_addr;

  assign ram_cs = acs_commit || tb_read;
  assign ram_addr_full = acs_commit ? {acs_chan, acs_row} : {tb_chan, tb_row};
  assign ram_addr = ram_addr_full[RAM_ADDR_W-1:0];

  gb_ram_sp #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (STATES),
      .ADDR_W(RAM_ADDR_W)
  ) u_traceback_ram (
      .clk(clk),
      .ram_cs(ram_cs),
      .ram_we(acs_commit),
      .ram_addr(ram_addr),
      .ram_wdata(acs_decisions),
      .ram_wmask({STATES{1'b1}}),
      .ram_rdata(tb_word)
  );

  // output blocks
  reg [BLOCK_LEN-1:0] out_bits[0:NCH-1];
  reg [OUT_COUNT_W-1:0] out_count[0:NCH-1];
  reg [BLOCK_W-1:0] out_pos[0:NCH-1];
  reg out_valid;
  reg [0:0] out_chan;
  reg out_bit;
  reg out_last;
  reg [NCH-1:0] out_ready_chan;
  reg [0:0] out_pick;
  reg out_pick_valid;
  wire out_load;

  always @(*) begin
    for (chan = 0; chan < NCH; chan = chan + 1) begin
      out_empty[chan] = (out_count[chan] == {OUT_COUNT_W{1'b0}});
      out_ready_chan[chan] = !out_empty[chan] && !vit_restart[chan];
    end
    out_pick = 1'b0;
    out_pick_valid = 1'b0;
    if (NCH > 1 && out_ready_chan[NCH-1] && (out_last == 1'b0 || !out_ready_chan[0])) begin
      out_pick = 1'b1;
      out_pick_valid = 1'b1;
    end else if (out_ready_chan[0]) begin
      out_pick = 1'b0;
      out_pick_valid = 1'b1;
    end
  end

  assign out_load = (!out_valid || fsy_bit_ready) && out_pick_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (chan = 0; chan < NCH; chan = chan + 1) begin
        out_bits[chan]  <= {BLOCK_LEN{1'b0}};
        out_count[chan] <= {OUT_COUNT_W{1'b0}};
        out_pos[chan]   <= {BLOCK_W{1'b0}};
      end
    end else begin
      for (chan = 0; chan < NCH; chan = chan + 1) begin
        if (vit_restart[chan]) begin
          out_count[chan] <= {OUT_COUNT_W{1'b0}};
          out_pos[chan]   <= {BLOCK_W{1'b0}};
        end else if (tb_done && tb_chan == chan[0:0]) begin
          out_count[chan] <= BLOCK_LEN[OUT_COUNT_W-1:0];
          out_pos[chan]   <= {BLOCK_W{1'b0}};
        end else if (out_load && out_pick == chan[0:0]) begin
          out_count[chan] <= out_count[chan] - 1'b1;
          out_pos[chan]   <= out_pos[chan] + 1'b1;
        end
        // The second half of a traceback walks the output block newest first.
        if (tb_read_s1 && tb_busy && !tb_kill && tb_chan == chan[0:0] && tb_words_left <= BLOCK_LEN) begin
          out_bits[chan][tb_row_s1] <= tb_state[STATE_W-1];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_chan  <= 1'b0;
      out_bit   <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid <= 1'b1;
        out_chan  <= out_pick;
        out_last  <= out_pick;
        out_bit   <= out_bits[ch_entry(out_pick)][out_pos[ch_entry(out_pick)]];
      end else if (fsy_bit_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  // Channel contexts found illegal, and the channels whose step or traceback
  // was lost with an illegal engine state
  genvar clear_g;
  generate
    for (clear_g = 0; clear_g < NCH; clear_g = clear_g + 1) begin : g_clear
      wire out_bad = (out_count[clear_g] > BLOCK_LEN[OUT_COUNT_W-1:0]);
      wire acs_lost = vit_acs_bad && (({31'd0, acs_chan} == clear_g) || !acs_chan_known);
      wire tb_lost = vit_tb_bad && (({31'd0, tb_chan} == clear_g) || !tb_chan_known);
      assign vit_ctx_clear[clear_g] = vit_input_bad[clear_g] || out_bad || acs_lost || tb_lost;
    end
  endgenerate

  assign vit_illegal = |vit_ctx_clear;
  assign vit_fault   = vit_ctx_clear;

  // abort handshake
  reg [NCH-1:0] abort_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_ack <= {NCH{1'b0}};
    end else begin
      for (chan = 0; chan < NCH; chan = chan + 1) begin
        abort_ack[chan] <= seq_abort[chan] &&
            !(acs_busy && acs_chan == chan[0:0]) && !(tb_busy && tb_chan == chan[0:0]);
      end
    end
  end

  assign vit_bit_valid = out_valid;
  assign vit_bit_chan = out_chan;
  assign vit_bit = out_bit;
  assign vit_node_lock = node_lock;
  assign vit_abort_ack = abort_ack;

endmodule
