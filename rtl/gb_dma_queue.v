// Burst bookkeeping of the DMA. Every burst put on AW adds its length to the
// owed W beats and its ring, end pointer and last flag to the response queue.
// W beats count down the lengths in order and place WLAST, and B responses
// pop the queue. Every pointer and count here is kept in three voted copies.
module gb_dma_queue (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        aw_issue,
    input  wire [ 4:0] aw_pick,
    input  wire        aw_fire,
    input  wire [ 4:0] aw_len,
    input  wire [ 1:0] aw_ring,
    input  wire        aw_last,
    input  wire        aw_epoch,
    input  wire [29:0] aw_end,
    input  wire        mark_newest,
    input  wire        b_fire,
    input  wire        w_fire,
    output wire [ 2:0] outstanding,
    output wire [ 6:0] owed,
    output reg  [ 6:0] owed_next,
    output wire [ 1:0] bq_head_ring,
    output wire        bq_head_last,
    output wire        bq_head_epoch,
    output wire [29:0] bq_head_end,
    output wire        bq_newest_at_head,
    output wire        len_open,
    output wire        w_last
);

  localparam RING_W = 2;
  localparam PTR_W = 30;
  localparam LEN_W = 5;
  localparam OUT_W = 3;
  localparam OWED_W = 7;
  localparam BFIFO_DEPTH = 4;
  localparam BFIFO_PTR_W = 2;

  integer entry;

  // responses expected, in burst order
  reg [RING_W-1:0] bq_ring[0:BFIFO_DEPTH-1];
  reg bq_last[0:BFIFO_DEPTH-1];
  reg bq_epoch[0:BFIFO_DEPTH-1];
  wire [PTR_W-1:0] bq_end_q[0:BFIFO_DEPTH-1];
  reg [PTR_W-1:0] bq_end_next[0:BFIFO_DEPTH-1];
  wire [BFIFO_PTR_W-1:0] bq_wr_ptr;
  wire [BFIFO_PTR_W-1:0] bq_rd_ptr;
  reg [BFIFO_PTR_W-1:0] bq_wr_ptr_next;
  reg [BFIFO_PTR_W-1:0] bq_rd_ptr_next;

  // burst lengths waiting for their W beats
  wire [LEN_W-1:0] len_q[0:BFIFO_DEPTH-1];
  reg [LEN_W-1:0] len_next[0:BFIFO_DEPTH-1];
  wire [BFIFO_PTR_W-1:0] len_wr_ptr;
  wire [BFIFO_PTR_W-1:0] len_rd_ptr;
  wire [BFIFO_PTR_W:0] len_count;
  reg [BFIFO_PTR_W-1:0] len_wr_ptr_next;
  reg [BFIFO_PTR_W-1:0] len_rd_ptr_next;
  reg [BFIFO_PTR_W:0] len_count_next;

  genvar entry_g;
  generate
    for (entry_g = 0; entry_g < BFIFO_DEPTH; entry_g = entry_g + 1) begin : g_burst
      gb_vote_reg #(
          .W(PTR_W)
      ) u_bq_end (
          .clk  (clk),
          .rst_n(rst_n),
          .next (bq_end_next[entry_g]),
          .q    (bq_end_q[entry_g])
      );

      gb_vote_reg #(
          .W(LEN_W)
      ) u_len (
          .clk  (clk),
          .rst_n(rst_n),
          .next (len_next[entry_g]),
          .q    (len_q[entry_g])
      );
    end
  endgenerate

  gb_vote_reg #(
      .W(BFIFO_PTR_W)
  ) u_bq_wr_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .next (bq_wr_ptr_next),
      .q    (bq_wr_ptr)
  );

  gb_vote_reg #(
      .W(BFIFO_PTR_W)
  ) u_bq_rd_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .next (bq_rd_ptr_next),
      .q    (bq_rd_ptr)
  );

  gb_vote_reg #(
      .W(BFIFO_PTR_W)
  ) u_len_wr_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .next (len_wr_ptr_next),
      .q    (len_wr_ptr)
  );

  gb_vote_reg #(
      .W(BFIFO_PTR_W)
  ) u_len_rd_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .next (len_rd_ptr_next),
      .q    (len_rd_ptr)
  );

  gb_vote_reg #(
      .W(BFIFO_PTR_W + 1)
  ) u_len_count (
      .clk  (clk),
      .rst_n(rst_n),
      .next (len_count_next),
      .q    (len_count)
  );

  reg [OUT_W-1:0] outstanding_next;

  gb_vote_reg #(
      .W(OUT_W)
  ) u_outstanding (
      .clk  (clk),
      .rst_n(rst_n),
      .next (outstanding_next),
      .q    (outstanding)
  );

  gb_vote_reg #(
      .W(OWED_W)
  ) u_owed (
      .clk  (clk),
      .rst_n(rst_n),
      .next (owed_next),
      .q    (owed)
  );

  wire [BFIFO_PTR_W-1:0] bq_newest = bq_wr_ptr - 1'b1;

  // beat and burst counts
  wire [LEN_W-1:0] w_beat;
  reg [LEN_W-1:0] w_beat_next;
  wire w_burst_end;

  gb_vote_reg #(
      .W(LEN_W)
  ) u_w_beat (
      .clk  (clk),
      .rst_n(rst_n),
      .next (w_beat_next),
      .q    (w_beat)
  );

  always @(*) begin
    outstanding_next = outstanding;
    if (aw_fire && !b_fire) begin
      outstanding_next = outstanding + 1'b1;
    end else if (!aw_fire && b_fire) begin
      outstanding_next = outstanding - 1'b1;
    end

    owed_next = owed - {{(OWED_W - 1) {1'b0}}, w_fire};
    if (aw_issue) begin
      owed_next = owed_next + {{(OWED_W - LEN_W) {1'b0}}, aw_pick};
    end

    w_beat_next = w_beat;
    if (w_fire) begin
      w_beat_next = w_last ? {LEN_W{1'b0}} : w_beat + 1'b1;
    end

    for (entry = 0; entry < BFIFO_DEPTH; entry = entry + 1) begin
      len_next[entry] = len_q[entry];
    end
    len_wr_ptr_next = len_wr_ptr;
    len_rd_ptr_next = len_rd_ptr;
    len_count_next  = len_count;
    if (aw_fire) begin
      len_next[len_wr_ptr] = aw_len;
      len_wr_ptr_next = len_wr_ptr + 1'b1;
    end
    if (w_burst_end) begin
      len_rd_ptr_next = len_rd_ptr + 1'b1;
    end
    if (aw_fire && !w_burst_end) begin
      len_count_next = len_count + 1'b1;
    end else if (!aw_fire && w_burst_end) begin
      len_count_next = len_count - 1'b1;
    end

    for (entry = 0; entry < BFIFO_DEPTH; entry = entry + 1) begin
      bq_end_next[entry] = bq_end_q[entry];
    end
    bq_wr_ptr_next = bq_wr_ptr;
    bq_rd_ptr_next = bq_rd_ptr;
    if (aw_fire) begin
      bq_end_next[bq_wr_ptr] = aw_end;
      bq_wr_ptr_next = bq_wr_ptr + 1'b1;
    end
    if (b_fire) begin
      bq_rd_ptr_next = bq_rd_ptr + 1'b1;
    end
  end

  // The record's end is the ring's iptr, which moves only when the next record
  // of the ring starts, after every burst of this one has been issued.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < BFIFO_DEPTH; entry = entry + 1) begin
        bq_ring[entry]  <= {RING_W{1'b0}};
        bq_last[entry]  <= 1'b0;
        bq_epoch[entry] <= 1'b0;
      end
    end else begin
      if (aw_fire) begin
        bq_ring[bq_wr_ptr]  <= aw_ring;
        bq_last[bq_wr_ptr]  <= aw_last;
        bq_epoch[bq_wr_ptr] <= aw_epoch;
      end
      if (mark_newest) begin
        bq_last[bq_newest] <= 1'b1;
      end
    end
  end


  assign bq_head_ring = bq_ring[bq_rd_ptr];
  assign bq_head_last = bq_last[bq_rd_ptr];
  assign bq_head_epoch = bq_epoch[bq_rd_ptr];
  assign bq_head_end = bq_end_q[bq_rd_ptr];
  assign bq_newest_at_head = bq_newest == bq_rd_ptr;
  assign len_open = len_count != {(BFIFO_PTR_W + 1) {1'b0}};
  assign w_last = (w_beat + 1'b1) == len_q[len_rd_ptr];
  assign w_burst_end = w_fire && w_last;

endmodule
