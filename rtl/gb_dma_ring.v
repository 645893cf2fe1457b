// Ring state of the DMA. The write pointer and iptr of every ring are kept
// in three voted copies. A record's completion moves the write pointer when
// its last B response is back and every response was OKAY, and an error
// response, the range check, a parity error of the ring's registers or an
// illegal record state halts the ring until software initializes it.
module gb_dma_ring (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 2:0] reg_ring_init,
    input  wire [ 2:0] reg_ring_par_err,
    input  wire        rec_start,
    input  wire        rec_drop,
    input  wire [ 1:0] chk_ring,
    input  wire [29:0] chk_iptr_next,
    input  wire        b_fire,
    input  wire        b_error,
    input  wire [ 1:0] b_ring,
    input  wire        b_last,
    input  wire        b_epoch,
    input  wire [29:0] b_end,
    input  wire        aw_range_fail,
    input  wire [ 1:0] aw_ring,
    input  wire        state_illegal,
    input  wire        mark_none,
    input  wire [ 1:0] rec_ring,
    output wire [89:0] ring_wptr_words,
    output wire [89:0] ring_iptr_words,
    output wire [23:0] ring_seq_flat,
    output wire [ 2:0] ring_epoch_q,
    output wire [ 2:0] ring_halted_q,
    output wire [ 2:0] dma_ring_range_halt,
    output wire [ 2:0] dma_ring_par_halt,
    output wire [ 2:0] dma_evt_record,
    output wire [ 2:0] dma_evt_drop,
    output wire [ 2:0] dma_evt_error
);

  localparam RINGS = 3;
  localparam RING_W = 2;
  localparam PTR_W = 30;
  localparam SEQ_W = 8;

  integer ring;

  function ring_bit;
    input [RING_W-1:0] select;
    input [RINGS-1:0] bits;
    begin
      case (select)
        2'd0: ring_bit = bits[0];
        2'd1: ring_bit = bits[1];
        default: ring_bit = bits[2];
      endcase
    end
  endfunction

  // voted pointers
  wire [PTR_W-1:0] wptr_q[0:RINGS-1];
  wire [PTR_W-1:0] iptr_q[0:RINGS-1];
  reg [PTR_W-1:0] wptr_next[0:RINGS-1];
  reg [PTR_W-1:0] iptr_next[0:RINGS-1];
  reg [SEQ_W-1:0] ring_seq[0:RINGS-1];
  reg [RINGS-1:0] ring_epoch;
  reg [RINGS-1:0] ring_halted;
  reg [RINGS-1:0] ring_error_seen;
  reg [RINGS-1:0] ring_range_halt;
  reg [RINGS-1:0] ring_par_halt;

  genvar ring_g;
  generate
    for (ring_g = 0; ring_g < RINGS; ring_g = ring_g + 1) begin : g_ring
      gb_vote_reg #(
          .W(PTR_W)
      ) u_wptr (
          .clk  (clk),
          .rst_n(rst_n),
          .next (wptr_next[ring_g]),
          .q    (wptr_q[ring_g])
      );

      gb_vote_reg #(
          .W(PTR_W)
      ) u_iptr (
          .clk  (clk),
          .rst_n(rst_n),
          .next (iptr_next[ring_g]),
          .q    (iptr_q[ring_g])
      );

      assign ring_wptr_words[ring_g*PTR_W+:PTR_W] = wptr_q[ring_g];
      assign ring_iptr_words[ring_g*PTR_W+:PTR_W] = iptr_q[ring_g];
      assign ring_seq_flat[ring_g*SEQ_W+:SEQ_W]   = ring_seq[ring_g];
    end
  endgenerate

  // B responses and ring events
  reg [RINGS-1:0] evt_record;
  reg [RINGS-1:0] evt_drop;
  reg [RINGS-1:0] evt_error;
  reg [RINGS-1:0] drop_defer;
  wire b_stale;
  wire b_good;

  assign b_stale = b_epoch != ring_bit(b_ring, ring_epoch);
  assign b_good = !b_error && !ring_bit(
      b_ring, ring_error_seen
  ) && !ring_bit(
      b_ring, ring_halted
  ) && !b_stale;

  always @(*) begin
    for (ring = 0; ring < RINGS; ring = ring + 1) begin
      wptr_next[ring] = wptr_q[ring];
      iptr_next[ring] = iptr_q[ring];
      if (rec_start && chk_ring == ring[RING_W-1:0]) begin
        iptr_next[ring] = chk_iptr_next;
      end
      if (b_fire && b_ring == ring[RING_W-1:0] && b_last && b_good) begin
        wptr_next[ring] = b_end;
      end
      if (reg_ring_init[ring]) begin
        wptr_next[ring] = {PTR_W{1'b0}};
        iptr_next[ring] = {PTR_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_record <= {RINGS{1'b0}};
      evt_drop <= {RINGS{1'b0}};
      evt_error <= {RINGS{1'b0}};
      drop_defer <= {RINGS{1'b0}};
      ring_epoch <= {RINGS{1'b0}};
      ring_halted <= {RINGS{1'b0}};
      ring_error_seen <= {RINGS{1'b0}};
      ring_range_halt <= {RINGS{1'b0}};
      ring_par_halt <= {RINGS{1'b0}};
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        ring_seq[ring] <= {SEQ_W{1'b0}};
      end
    end else begin
      evt_record <= {RINGS{1'b0}};
      evt_drop   <= {RINGS{1'b0}};
      evt_error  <= {RINGS{1'b0}};
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        if (rec_drop && chk_ring == ring[RING_W-1:0]) begin
          evt_drop[ring] <= 1'b1;
        end
        if (rec_start && chk_ring == ring[RING_W-1:0]) begin
          ring_seq[ring] <= ring_seq[ring] + 1'b1;
        end
        if (b_fire && b_ring == ring[RING_W-1:0]) begin
          if (b_error && !ring_halted[ring] && !b_stale) begin
            ring_halted[ring] <= 1'b1;
            evt_error[ring]   <= 1'b1;
          end
          if (b_last) begin
            ring_error_seen[ring] <= 1'b0;
            if (b_good) begin
              evt_record[ring] <= 1'b1;
            end else begin
              evt_drop[ring] <= 1'b1;
            end
          end else if (b_error) begin
            ring_error_seen[ring] <= 1'b1;
          end
        end

        // A record abandoned before any burst was owed is dropped once no
        // other completion of the ring takes the cycle.
        if ((mark_none && rec_ring == ring[RING_W-1:0]) || drop_defer[ring]) begin
          if ((rec_drop && chk_ring == ring[RING_W-1:0]) ||
              (b_fire && b_ring == ring[RING_W-1:0] && b_last)) begin
            drop_defer[ring] <= 1'b1;
          end else begin
            drop_defer[ring] <= 1'b0;
            evt_drop[ring]   <= 1'b1;
          end
        end

        // upset protection halts
        if (aw_range_fail && aw_ring == ring[RING_W-1:0]) begin
          ring_range_halt[ring] <= 1'b1;
          ring_halted[ring] <= 1'b1;
          if (!ring_halted[ring]) begin
            evt_error[ring] <= 1'b1;
          end
        end
        if (reg_ring_par_err[ring] && !ring_par_halt[ring]) begin
          ring_par_halt[ring] <= 1'b1;
          ring_halted[ring]   <= 1'b1;
          if (!ring_halted[ring]) begin
            evt_error[ring] <= 1'b1;
          end
        end
        if (state_illegal && iptr_q[ring] != wptr_q[ring]) begin
          ring_halted[ring] <= 1'b1;
        end

        // Software rewrote the ring, so records still in flight become stale.
        if (reg_ring_init[ring]) begin
          ring_seq[ring] <= {SEQ_W{1'b0}};
          ring_halted[ring] <= 1'b0;
          ring_range_halt[ring] <= 1'b0;
          ring_par_halt[ring] <= 1'b0;
          ring_epoch[ring] <= ~ring_epoch[ring];
        end
      end
    end
  end


  assign ring_epoch_q = ring_epoch;
  assign ring_halted_q = ring_halted;
  assign dma_ring_range_halt = ring_range_halt;
  assign dma_ring_par_halt = ring_par_halt;
  assign dma_evt_record = evt_record;
  assign dma_evt_drop = evt_drop;
  assign dma_evt_error = evt_error;

endmodule
