// Upset status of the register block. A word whose stored parity fails keeps
// a sticky error until it is written again, and the first failing word is
// held while any group has an error. Illegal-state pulses of the units set
// sticky W1C bits and are counted, as are the DMA's buffer errors.
module gb_regs_seu #(
    parameter GROUPS = 5,
    parameter GROUP_WORDS = 64
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [GROUPS*GROUP_WORDS-1:0] par_fail,
    input  wire [GROUPS*GROUP_WORDS-1:0] par_write,
    input  wire [                  14:0] core_illegal,
    input  wire [                  14:0] illegal_clear,
    input  wire                          dma_evt_buf_err,
    output wire [GROUPS*GROUP_WORDS-1:0] par_err,
    output wire [            GROUPS-1:0] group_err,
    output wire                          first_valid,
    output wire [                   5:0] first_word,
    output wire [                   2:0] first_group,
    output wire [                  14:0] illegal_status,
    output wire [                  31:0] illegal_count,
    output wire [                  31:0] buf_err_count,
    output wire                          evt_parity
);

  // shared register map, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam PAR_W = GROUPS * GROUP_WORDS;
  localparam WORD_W = SEU_PARITY_WORD_W;
  localparam GROUP_W = SEU_PARITY_FIRST_GROUP_W;
  localparam COUNT_W = 32;
  localparam EVENTS_W = 4;

  reg [PAR_W-1:0] par_err_q;
  reg parity_evt_q;
  reg first_valid_q;
  reg [WORD_W-1:0] first_word_q;
  reg [GROUP_W-1:0] first_group_q;
  reg [SEU_UNIT_W-1:0] illegal_q;
  reg [COUNT_W-1:0] illegal_count_q;
  reg [COUNT_W-1:0] buf_err_count_q;
  reg [GROUPS-1:0] group_any;
  reg [WORD_W-1:0] group_first[0:GROUPS-1];
  reg [WORD_W-1:0] pick_word;
  reg [GROUP_W-1:0] pick_group;
  reg [EVENTS_W-1:0] illegal_events;
  integer group;
  integer word;

  // lowest failing word of each group, then the lowest group
  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_any[group]   = |par_err_q[group*GROUP_WORDS+:GROUP_WORDS];
      group_first[group] = {WORD_W{1'b0}};
      for (word = GROUP_WORDS - 1; word >= 0; word = word - 1) begin
        if (par_err_q[group*GROUP_WORDS+word]) begin
          group_first[group] = word[WORD_W-1:0];
        end
      end
    end
    pick_word  = {WORD_W{1'b0}};
    pick_group = {GROUP_W{1'b0}};
    for (group = GROUPS - 1; group >= 0; group = group - 1) begin
      if (group_any[group]) begin
        pick_word  = group_first[group];
        pick_group = group[GROUP_W-1:0];
      end
    end
    illegal_events = {EVENTS_W{1'b0}};
    for (word = 0; word < SEU_UNIT_W; word = word + 1) begin
      illegal_events = illegal_events + {{(EVENTS_W - 1) {1'b0}}, core_illegal[word]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_err_q <= {PAR_W{1'b0}};
      parity_evt_q <= 1'b0;
      first_valid_q <= 1'b0;
      first_word_q <= {WORD_W{1'b0}};
      first_group_q <= {GROUP_W{1'b0}};
      illegal_q <= {SEU_UNIT_W{1'b0}};
      illegal_count_q <= {COUNT_W{1'b0}};
      buf_err_count_q <= {COUNT_W{1'b0}};
    end else begin
      par_err_q <= (par_err_q | par_fail) & ~par_write;
      parity_evt_q <= |(par_fail & ~par_err_q & ~par_write);
      if (!(|group_any)) begin
        first_valid_q <= 1'b0;
        first_word_q  <= {WORD_W{1'b0}};
        first_group_q <= {GROUP_W{1'b0}};
      end else if (!first_valid_q) begin
        first_valid_q <= 1'b1;
        first_word_q  <= pick_word;
        first_group_q <= pick_group;
      end
      illegal_q <= core_illegal | (illegal_q & ~illegal_clear);
      illegal_count_q <= illegal_count_q + {{(COUNT_W - EVENTS_W) {1'b0}}, illegal_events};
      if (dma_evt_buf_err) begin
        buf_err_count_q <= buf_err_count_q + 1'b1;
      end
    end
  end

  assign par_err = par_err_q;
  assign group_err = group_any;
  assign first_valid = first_valid_q;
  assign first_word = first_word_q;
  assign first_group = first_group_q;
  assign illegal_status = illegal_q;
  assign illegal_count = illegal_count_q;
  assign buf_err_count = buf_err_count_q;
  assign evt_parity = parity_evt_q;

endmodule
