// One row update of the search chain against Z_j(t) = Z_(j-1)(t-M) + q_j(t)
// over the chain memory map, with free |T|^2/4 values
module gb_srch_chain_formal #(
    parameter NLOG2 = 6
) (
    input logic clk,
    input logic rst_n,
    input logic srch_clear,
    input logic srch_ram_block,
    input logic want_pass,
    input logic want_read,
    input logic [68:0] srch_q_sum
);

  localparam SEGMENTS = 1 << NLOG2;
  localparam ROWS = 256 >> NLOG2;
  localparam Z_W = 21;
  localparam Q_W = 23;
  localparam WORD_W = 6 * Z_W;
  localparam WIDE = (NLOG2 <= 4);
  localparam SEG_CYCLES = 16 >> NLOG2;
  localparam LAST = (NLOG2 == 6) ? 22 : 16;
  localparam CHECK = LAST + 2;
  localparam CHIP_GAP = 26;
  localparam ROW_WORDS = (NLOG2 == 3) ? 2 : (NLOG2 == 4) ? 3 : (NLOG2 == 5) ? 6 : 11;

  logic srch_pass_start;
  logic srch_row_read;
  logic srch_q_valid;
  logic [6:0] srch_q_seg;
  logic [1:0] srch_q_count;
  logic srch_rn_valid;
  logic [22:0] srch_rn;

  gb_srch_chain u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .srch_clear(srch_clear),
      .srch_ram_block(srch_ram_block),
      .srch_nlog2(3'(NLOG2)),
      .srch_pass_start(srch_pass_start),
      .srch_row_read(srch_row_read),
      .srch_q_valid(srch_q_valid),
      .srch_q_seg(srch_q_seg),
      .srch_q_count(srch_q_count),
      .srch_q_sum(srch_q_sum),
      .srch_rn_valid(srch_rn_valid),
      .srch_rn(srch_rn)
  );

  wire [5:0] track_addr = u_chain.u_chain_ram.track_addr;
  wire [WORD_W-1:0] word_upper = u_chain.u_chain_ram.word_upper;
  wire [WORD_W-1:0] word_lower = u_chain.u_chain_ram.word_lower;
  wire ram_cs = u_chain.u_chain_ram.ram_cs;
  wire ram_we = u_chain.u_chain_ram.ram_we;

  function automatic logic [Z_W-1:0] lane_of(input logic [WORD_W-1:0] word, input int lane);
    return word[lane*Z_W+:Z_W];
  endfunction

  // ---------------------------------------------------------------------
  // environment: the correlator's schedule. A row read is followed by the
  // groups of segments 1 to N in the cycles the correlator gives them, row
  // reads are at least 26 cycles apart, a pass starts only between rows, and
  // after a clear or a reset no row is read before a pass has started. An
  // abort blocks the RAM only together with a clear.

  logic started = 1'b0;
  logic placed;
  logic busy;
  logic [5:0] cycle;
  logic [4:0] gap;
  logic [7:0] row_next;
  logic [7:0] row;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
    if (srch_ram_block) assume (srch_clear);
  end

  assign srch_row_read = want_read && placed && !busy && (gap >= 5'(CHIP_GAP)) && !srch_clear;
  assign srch_pass_start = want_pass && !busy && !srch_row_read;

  wire group_cycle = busy && (cycle >= 6'd1) && (cycle <= 6'(LAST)) &&
                     (!WIDE || (cycle % SEG_CYCLES) == 0);

  assign srch_q_valid = group_cycle;
  assign srch_q_seg = WIDE ? 7'(cycle / SEG_CYCLES) : (NLOG2 == 5) ? 7'(2 * cycle - 1) : 7'(3 * cycle - 2);
  assign srch_q_count = WIDE ? 2'd1 : (NLOG2 == 5) ? 2'd2 : (cycle == 6'(LAST)) ? 2'd1 : 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed <= 1'b0;
      busy <= 1'b0;
      cycle <= 6'd0;
      gap <= 5'(CHIP_GAP);
      row_next <= 8'd0;
      row <= 8'd0;
    end else if (srch_clear) begin
      placed <= srch_pass_start;
      busy <= 1'b0;
      cycle <= 6'd0;
      gap <= 5'(CHIP_GAP);
      row_next <= 8'd0;
    end else if (srch_pass_start) begin
      placed <= 1'b1;
      row_next <= 8'd0;
      if (gap < 5'(CHIP_GAP)) gap <= gap + 5'd1;
    end else if (srch_row_read) begin
      busy <= 1'b1;
      cycle <= 6'd1;
      gap <= 5'd1;
      row <= row_next;
      row_next <= (row_next == 8'(ROWS - 1)) ? 8'd0 : row_next + 8'd1;
    end else begin
      if (gap < 5'(CHIP_GAP)) gap <= gap + 5'd1;
      if (busy && cycle == 6'(CHECK)) busy <= 1'b0;
      else if (busy) cycle <= cycle + 6'd1;
    end
  end

  // ---------------------------------------------------------------------
  // which entry each lane of the upper tracked word holds, by the memory map
  // of the specification, and where the chip's Z_(N-1) sits

  logic lane_used[0:5];
  logic [8:0] lane_row[0:5];
  logic [6:0] lane_segment[0:5];
  logic [5:0] last_word;
  int last_lane;

  always @(*) begin
    for (int lane = 0; lane < 6; lane++) begin
      lane_used[lane] = 1'b0;
      lane_row[lane] = 9'd0;
      lane_segment[lane] = 7'd0;
      if (NLOG2 >= 3) begin
        lane_row[lane] = 9'(track_addr / ROW_WORDS);
        lane_segment[lane] = 7'((track_addr % ROW_WORDS) * 6 + lane + 1);
        lane_used[lane] = (lane_segment[lane] <= 7'(SEGMENTS - 1)) && (lane_row[lane] < 9'(ROWS));
      end else if (NLOG2 == 2) begin
        lane_row[lane] = 9'(2 * track_addr + (lane >= 3 ? 1 : 0));
        lane_segment[lane] = 7'(lane % 3 + 1);
        lane_used[lane] = (lane_row[lane] < 9'(ROWS));
      end else if (NLOG2 == 1) begin
        lane_row[lane] = 9'(6 * track_addr + lane);
        lane_segment[lane] = 7'd1;
        lane_used[lane] = (lane_row[lane] < 9'(ROWS));
      end
    end
    if (NLOG2 >= 3) begin
      last_word = 6'(row * ROW_WORDS + (SEGMENTS - 2) / 6);
      last_lane = (SEGMENTS - 2) % 6;
    end else if (NLOG2 == 2) begin
      last_word = 6'(row / 2);
      last_lane = 3 * (row % 2) + 2;
    end else begin
      last_word = 6'(row / 6);
      last_lane = row % 6;
    end
  end

  // ---------------------------------------------------------------------
  // the tracked words as the row read found them, and the q of every
  // segment that lands in them

  logic [WORD_W-1:0] snap_upper;
  logic [WORD_W-1:0] snap_lower;
  logic [Z_W-1:0] lane_q[0:5];
  logic [Q_W-1:0] last_q;
  logic rn_due;
  logic group_last;
  logic [Q_W-1:0] group_last_q;

  always @(*) begin
    group_last = 1'b0;
    group_last_q = '0;
    for (int slot = 0; slot < 3; slot++) begin
      if (srch_q_valid && slot < srch_q_count && srch_q_seg + 7'(slot) == 7'(SEGMENTS)) begin
        group_last = 1'b1;
        group_last_q = srch_q_sum[slot*Q_W+:Q_W];
      end
    end
  end

  always @(posedge clk) begin
    if (srch_row_read) begin
      snap_upper <= word_upper;
      snap_lower <= word_lower;
    end
    if (group_last) last_q <= group_last_q;
    for (int lane = 0; lane < 6; lane++) begin
      for (int slot = 0; slot < 3; slot++) begin
        if (srch_q_valid && slot < srch_q_count && lane_row[lane] == {1'b0, row} &&
            srch_q_seg + 7'(slot) == lane_segment[lane])
          lane_q[lane] <= srch_q_sum[slot*Q_W+:Z_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rn_due <= 1'b0;
    else rn_due <= group_last && !srch_clear;
  end

  // Z_(N-1)(t-M) of the chip, when it is in a tracked word
  wire last_in_upper = (last_word == track_addr);
  wire last_in_lower = (last_word == track_addr - 6'd1);
  wire [Z_W-1:0] last_old = last_in_upper ? lane_of(snap_upper, last_lane) : lane_of(snap_lower, last_lane);

  // Z_(j-1)(t-M) for the entry in lane x of the upper word
  function automatic logic [Z_W-1:0] previous_entry(input int lane);
    return (lane == 0) ? lane_of(snap_lower, 5) : lane_of(snap_upper, lane - 1);
  endfunction

  // ---------------------------------------------------------------------
  // properties

  wire check = busy && (cycle == 6'(CHECK));

  always @(*) begin
    if (started && rst_n) begin
      // R_N leaves once per row, one cycle after the group holding segment N
      assert (srch_rn_valid == rn_due);
      if (rn_due && NLOG2 == 0) assert (srch_rn == last_q);
      if (rn_due && NLOG2 != 0 && (last_in_upper || last_in_lower))
        assert (srch_rn == {2'b00, last_old} + last_q);

      // the row's entries take Z_(j-1)(t-M) + q_j, every other entry holds
      if (check) begin
        for (int lane = 0; lane < 6; lane++) begin
          if (lane_used[lane] && lane_row[lane] == {1'b0, row})
            assert (lane_of(word_upper, lane) ==
                    (lane_segment[lane] == 7'd1 ? Z_W'(0) : previous_entry(lane)) + lane_q[lane]);
          else assert (lane_of(word_upper, lane) == lane_of(snap_upper, lane));
        end
      end

      // no write outside a row update, and no access while blocked
      if (ram_cs && ram_we) assert (busy && !srch_ram_block);
      if (srch_ram_block) assert (!ram_cs);

      // helpers: the row position follows the map, and the write path is
      // empty between rows
      assert (row_next < 9'(ROWS) && row < 9'(ROWS));
      assert (u_chain.srch_row == row_next);
      if (NLOG2 >= 3) begin
        assert (u_chain.srch_row_word == 6'(row_next * ROW_WORDS));
        assert (u_chain.srch_row_lane == 3'd0);
      end else if (NLOG2 == 2) begin
        assert (u_chain.srch_row_word == 6'(row_next / 2));
        assert (u_chain.srch_row_lane == 3'(3 * (row_next % 2)));
      end else if (NLOG2 == 1) begin
        assert (u_chain.srch_row_word == 6'(row_next / 6));
        assert (u_chain.srch_row_lane == 3'(row_next % 6));
      end
      if (busy) assert (cycle >= 6'd1 && cycle <= 6'(CHECK) && gap == 5'(cycle));
      if (!busy) begin
        assert (!u_chain.srch_wr_pend);
        assert (u_chain.srch_wr_mask == 6'd0);
      end
    end
  end

endmodule
