// Burst order, beat counts and ring ownership of the DMA, as in its proof
module gb_dma_order_chk (
    input logic clk,
    input logic rst_n,
    input logic [3*32-1:0] reg_ring_base,
    input logic [3*32-1:0] reg_ring_size,
    input logic [3*32-1:0] reg_ring_rptr,
    input logic [2:0] reg_ring_init,
    input logic [3*32-1:0] dma_ring_wptr,
    input logic [2:0] dma_evt_record,
    input logic [2:0] dma_evt_drop,
    input logic dma_illegal,
    input logic dma_idle,
    input logic fsy_frame_valid,
    input logic [0:0] fsy_frame_chan,
    input logic fsy_frame_slot,
    input logic [10:0] fsy_frame_bytes,
    input logic fsy_frame_tc,
    input logic dma_frame_ready,
    input logic dma_frame_wait,
    input logic dma_meas_ready,
    input logic dma_frame_done,
    input logic [0:0] dma_frame_done_chan,
    input logic dma_frame_done_slot,
    input logic dma_fb_req,
    input logic [9:0] dma_fb_addr,
    input logic [31:0] awaddr,
    input logic [7:0] awlen,
    input logic awvalid,
    input logic awready,
    input logic wlast,
    input logic wvalid,
    input logic wready,
    input logic bvalid
);

  localparam RINGS = 3;
  localparam logic [9:0] MEAS_RECORD_WORDS = 10'd21;
  localparam logic [10:0] MEAS_RECORD_BYTES = 11'd84;

  // burst lengths waiting for their W beats
  logic [4:0] len_queue[8];
  logic [2:0] len_head;
  logic [2:0] len_tail;
  logic [3:0] len_count;
  logic [4:0] beat;
  logic [3:0] outstanding;
  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_head <= '0;
      len_tail <= '0;
      len_count <= '0;
      beat <= '0;
      outstanding <= '0;
      for (int entry = 0; entry < 8; entry++) len_queue[entry] <= '0;
    end else begin
      if (aw_fire) begin
        len_queue[len_tail] <= {1'b0, awlen[3:0]} + 5'd1;
        len_tail <= len_tail + 3'd1;
      end
      if (w_fire && wlast) begin
        len_head <= len_head + 3'd1;
        beat <= '0;
      end else if (w_fire) begin
        beat <= beat + 5'd1;
      end
      len_count <= len_count + {3'd0, aw_fire} - {3'd0, w_fire && wlast};
      outstanding <= outstanding + {3'd0, aw_fire} - {3'd0, bvalid};
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> len_count != 4'd0)
  else $error("W beat before the AW of its burst");

  a_wlast_at_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && len_count != 4'd0 |-> wlast == (beat + 5'd1 == len_queue[len_head]))
  else $error("WLAST not on the last beat of the burst");

  a_four_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 4'd4 && len_count <= 4'd4)
  else $error("more than four bursts outstanding");

  // rings: each record starts where the previous one of its ring ended, a
  // frame as its payload run 8 bytes on and then its header run at the
  // start, and every burst continues its run and stays out of the records
  // that software has not returned
  logic [31:0] record_start[RINGS];
  logic [1:0] run_ring;
  logic run_frame;
  logic run_header;
  logic [31:0] run_iptr;
  logic [31:0] run_offset;
  logic [9:0] run_words;
  logic [10:0] run_bytes;

  function automatic logic [31:0] ring_word(input logic [3*32-1:0] words, input int ring);
    return words[ring*32+:32] & 32'hFFFF_FFFC;
  endfunction

  function automatic int burst_ring(input logic [31:0] address);
    for (int ring = 0; ring < RINGS; ring++) begin
      if (address >= ring_word(reg_ring_base, ring) &&
          address - ring_word(reg_ring_base, ring) < ring_word(reg_ring_size, ring))
        return ring;
    end
    return RINGS;
  endfunction

  int aw_ring;
  logic [31:0] aw_bytes;
  logic [31:0] aw_offset;
  logic [31:0] aw_size;
  logic [31:0] aw_from_wptr;
  logic [31:0] aw_free;
  logic [31:0] aw_wptr;
  logic [31:0] aw_rptr;

  always_comb begin
    aw_ring = burst_ring(awaddr);
    aw_bytes = ({28'd0, awlen[3:0]} + 32'd1) << 2;
    aw_offset = '0;
    aw_size = '0;
    aw_wptr = '0;
    aw_rptr = '0;
    if (aw_ring < RINGS) begin
      aw_offset = awaddr - ring_word(reg_ring_base, aw_ring);
      aw_size = ring_word(reg_ring_size, aw_ring);
      aw_wptr = ring_word(dma_ring_wptr, aw_ring);
      aw_rptr = ring_word(reg_ring_rptr, aw_ring);
    end
    aw_from_wptr = aw_offset >= aw_wptr ? aw_offset - aw_wptr : aw_offset + aw_size - aw_wptr;
    aw_free = aw_rptr > aw_wptr ? aw_rptr - aw_wptr - 32'd4 : aw_rptr + aw_size - aw_wptr - 32'd4;
  end

  function automatic logic [31:0] ring_wrap(input logic [31:0] offset, input int ring);
    return offset >= ring_word(reg_ring_size, ring) ? offset - ring_word(reg_ring_size, ring) : offset;
  endfunction

  wire [4:0] aw_words = {1'b0, awlen[3:0]} + 5'd1;
  wire [9:0] take_payload_words = 10'((fsy_frame_bytes + 11'd3) >> 2);
  wire [1:0] take_frame_ring = {1'b0, fsy_frame_chan[0]};
  wire run_last_burst = {5'd0, aw_words} == run_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) record_start[ring] <= '0;
      run_ring <= '0;
      run_frame <= 1'b0;
      run_header <= 1'b0;
      run_iptr <= '0;
      run_offset <= '0;
      run_words <= '0;
      run_bytes <= '0;
    end else begin
      if (dma_frame_ready) begin
        run_ring <= take_frame_ring;
        run_frame <= 1'b1;
        run_header <= 1'b0;
        run_iptr <= record_start[take_frame_ring];
        run_offset <= ring_wrap(record_start[take_frame_ring] + 32'd8, take_frame_ring);
        run_words <= take_payload_words;
        run_bytes <= {take_payload_words[8:0], 2'd0} + 11'd8;
      end else if (dma_meas_ready) begin
        run_ring <= 2'd2;
        run_frame <= 1'b0;
        run_header <= 1'b0;
        run_iptr <= record_start[2];
        run_offset <= record_start[2];
        run_words <= MEAS_RECORD_WORDS;
        run_bytes <= MEAS_RECORD_BYTES;
      end else if (aw_fire) begin
        if (run_last_burst && run_frame && !run_header) begin
          run_header <= 1'b1;
          run_offset <= run_iptr;
          run_words <= 10'd2;
        end else begin
          run_offset <= (aw_offset + aw_bytes == aw_size) ? 32'd0 : aw_offset + aw_bytes;
          run_words <= run_words - {5'd0, aw_words};
        end
        if (run_last_burst && (run_header || !run_frame))
          record_start[run_ring] <= ring_wrap(run_iptr + {21'd0, run_bytes}, run_ring);
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (reg_ring_init[ring]) record_start[ring] <= '0;
      end
    end
  end

  a_burst_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> aw_ring < RINGS && aw_offset + aw_bytes <= aw_size)
  else $error("burst outside its ring");

  a_burst_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> aw_ring == run_ring && aw_offset == run_offset && {5'd0, aw_words} <= run_words)
  else $error("burst not where its record run continues");

  a_burst_in_free_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && aw_ring < RINGS |-> aw_from_wptr + aw_bytes <= aw_free)
  else $error("burst over records that software has not returned");

  // The DMA holds at most one frame slot, from the take to the return, or to
  // the cycle after the take when a telecommand piece goes back to wait.
  logic held;
  logic [1:0] held_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_index <= '0;
    end else if (dma_frame_ready) begin
      held <= 1'b1;
      held_index <= {fsy_frame_chan, fsy_frame_slot};
    end else if (dma_frame_done || dma_frame_wait) begin
      held <= 1'b0;
    end
  end

  logic take_tc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_tc_q <= 1'b0;
    else take_tc_q <= dma_frame_ready && fsy_frame_tc;
  end

  a_wait_after_tc_take :
  assert property (@(posedge clk) disable iff (!rst_n) dma_frame_wait |-> take_tc_q)
  else $error("piece handed back that was not a telecommand piece taken in the cycle before");

  a_wait_no_done :
  assert property (@(posedge clk) disable iff (!rst_n) dma_frame_wait |-> !dma_frame_done)
  else $error("slot returned in the cycle its piece goes back to wait");

  a_take_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) dma_frame_ready |-> fsy_frame_valid && (!held || dma_frame_done))
  else $error("frame taken while another slot is held");

  a_done_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_frame_done |-> held && {dma_frame_done_chan, dma_frame_done_slot} == held_index)
  else $error("slot returned that the DMA does not hold");

  a_read_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n) dma_fb_req |-> held && dma_fb_addr[9:8] == held_index)
  else $error("frame buffer read of a slot the DMA does not hold");

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(dma_frame_ready && dma_meas_ready))
  else $error("frame and measurement record taken together");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) (dma_evt_record & dma_evt_drop) == 3'b000)
  else $error("record counted both written and dropped");

  // Drain bound. From the cycle of dma_illegal the DMA is idle within
  // 69 (S + 1) + 2 cycles, where S is the longest run of stall cycles of the
  // slave on AW, W or B (a B stall being a cycle with a response due and
  // BVALID low). S is taken from the slave as it runs in this drain.
  localparam DRAIN_ITEMS = 69;
  int b_due;
  int aw_wait;
  int w_wait;
  int b_wait;
  int stall_longest;
  int drain_time;
  logic drain_open;
  int stall_now;
  int stall_seen;
  int drain_elapsed;
  wire drain_now = dma_illegal || drain_open;

  always_comb begin
    drain_elapsed = dma_illegal ? 0 : drain_time;
    stall_now = aw_wait > w_wait ? aw_wait : w_wait;
    if (b_wait > stall_now) stall_now = b_wait;
    stall_seen = (!dma_illegal && stall_longest > stall_now) ? stall_longest : stall_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_due <= 0;
      aw_wait <= 0;
      w_wait <= 0;
      b_wait <= 0;
      stall_longest <= 0;
      drain_time <= 0;
      drain_open <= 1'b0;
    end else begin
      b_due <= b_due + int'(w_fire && wlast) - int'(bvalid);
      aw_wait <= (awvalid && !awready) ? aw_wait + 1 : 0;
      w_wait <= (wvalid && !wready) ? w_wait + 1 : 0;
      b_wait <= (b_due != 0 && !bvalid) ? b_wait + 1 : 0;
      drain_open <= drain_now && !dma_idle;
      drain_time <= drain_now ? drain_elapsed + 1 : 0;
      stall_longest <= drain_now ? stall_seen : 0;
    end
  end

  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_now && !dma_idle |-> drain_elapsed < DRAIN_ITEMS * (stall_seen + 1) + 2)
  else $error("drain not idle %0d cycles after dma_illegal, longest stall %0d", drain_elapsed, stall_seen);

endmodule

bind gb_dma gb_dma_order_chk u_dma_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_ring_base(reg_ring_base),
    .reg_ring_size(reg_ring_size),
    .reg_ring_rptr(reg_ring_rptr),
    .reg_ring_init(reg_ring_init),
    .dma_ring_wptr(dma_ring_wptr),
    .dma_evt_record(dma_evt_record),
    .dma_evt_drop(dma_evt_drop),
    .dma_illegal(dma_illegal),
    .dma_idle(dma_idle),
    .fsy_frame_valid(fsy_frame_valid),
    .fsy_frame_chan(fsy_frame_chan),
    .fsy_frame_slot(fsy_frame_slot),
    .fsy_frame_bytes(fsy_frame_bytes),
    .fsy_frame_tc(fsy_frame_tc),
    .dma_frame_ready(dma_frame_ready),
    .dma_frame_wait(dma_frame_wait),
    .dma_meas_ready(dma_meas_ready),
    .dma_frame_done(dma_frame_done),
    .dma_frame_done_chan(dma_frame_done_chan),
    .dma_frame_done_slot(dma_frame_done_slot),
    .dma_fb_req(dma_fb_req),
    .dma_fb_addr(dma_fb_addr),
    .awaddr(awaddr),
    .awlen(awlen),
    .awvalid(awvalid),
    .awready(awready),
    .wlast(wlast),
    .wvalid(wvalid),
    .wready(wready),
    .bvalid(bvalid)
);
