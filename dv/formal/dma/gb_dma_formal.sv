// AXI rules, ring placement, record accounting and drain bound of the DMA at its ports
module gb_dma_formal (
    input logic clk,
    input logic rst_n,
    input logic reg_dma_enable,
    input logic reg_dma_stop,
    input logic [2:0] rptr_catch_up,
    input logic fsy_frame_valid,
    input logic [0:0] fsy_frame_chan,
    input logic fsy_frame_slot,
    input logic [10:0] fsy_frame_bytes,
    input logic [31:0] fsy_frame_status,
    input logic fsy_fb_ack,
    input logic meas_rec_valid,
    input logic awready,
    input logic wready,
    input logic [1:0] bresp,
    input logic bvalid,
    input logic [4:0] upset
);

  localparam RINGS = 3;
  localparam FRAME_BYTES_MAX = 16;
  localparam STALL_MAX = 2;
  localparam DRAIN_WORK = 69 * (STALL_MAX + 1);
  localparam DRAIN_BOUND = DRAIN_WORK + 2;

  // Rings of 64, 40 and 160 bytes, the first across a 4 KB boundary. The
  // record data are constants, since no property reads them.
  localparam logic [3*32-1:0] RING_BASE = {32'h0000_3000, 32'h0000_2000, 32'h0000_0FE0};
  localparam logic [3*32-1:0] RING_SIZE = {32'd160, 32'd40, 32'd64};
  logic [3*32-1:0] reg_ring_base;
  logic [3*32-1:0] reg_ring_size;
  logic [31:0] fsy_fb_rdata;
  logic [607:0] meas_rec_data;
  logic [3*32-1:0] reg_ring_rptr;
  logic [2:0] reg_ring_init;
  logic [2:0] reg_ring_par_err;
  logic [3*32-1:0] dma_ring_wptr;
  logic [2:0] dma_ring_halted;
  logic [2:0] dma_ring_range_halt;
  logic [2:0] dma_ring_par_halt;
  logic dma_idle;
  logic [2:0] dma_evt_record;
  logic [2:0] dma_evt_drop;
  logic [2:0] dma_evt_error;
  logic dma_evt_buf_err;
  logic dma_illegal;
  logic dma_frame_ready;
  logic dma_frame_done;
  logic [0:0] dma_frame_done_chan;
  logic dma_frame_done_slot;
  logic dma_fb_req;
  logic [9:0] dma_fb_addr;
  logic fsy_fb_rvalid;
  logic dma_meas_ready;
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;

  assign reg_ring_base = RING_BASE;
  assign reg_ring_size = RING_SIZE;
  assign fsy_fb_rdata = 32'd0;
  assign meas_rec_data = 608'd0;
  assign reg_ring_init = 3'b000;
  assign reg_ring_par_err = 3'b000;

  gb_dma #(
      .NCH(2)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dma_enable(reg_dma_enable),
      .reg_dma_stop(reg_dma_stop),
      .reg_ring_base(reg_ring_base),
      .reg_ring_size(reg_ring_size),
      .reg_ring_rptr(reg_ring_rptr),
      .reg_ring_init(reg_ring_init),
      .reg_ring_par_err(reg_ring_par_err),
      .dma_ring_wptr(dma_ring_wptr),
      .dma_ring_halted(dma_ring_halted),
      .dma_ring_range_halt(dma_ring_range_halt),
      .dma_ring_par_halt(dma_ring_par_halt),
      .dma_idle(dma_idle),
      .dma_evt_record(dma_evt_record),
      .dma_evt_drop(dma_evt_drop),
      .dma_evt_error(dma_evt_error),
      .dma_evt_buf_err(dma_evt_buf_err),
      .dma_illegal(dma_illegal),
      .fsy_frame_valid(fsy_frame_valid),
      .fsy_frame_chan(fsy_frame_chan),
      .fsy_frame_slot(fsy_frame_slot),
      .fsy_frame_bytes(fsy_frame_bytes),
      .fsy_frame_status(fsy_frame_status),
      .fsy_frame_crc(16'd0),
      .fsy_frame_tc(1'b0),
      .dma_frame_ready(dma_frame_ready),
      .dma_frame_wait(),
      .dma_frame_done(dma_frame_done),
      .dma_frame_done_chan(dma_frame_done_chan),
      .dma_frame_done_slot(dma_frame_done_slot),
      .dma_fb_req(dma_fb_req),
      .dma_fb_addr(dma_fb_addr),
      .fsy_fb_ack(fsy_fb_ack),
      .fsy_fb_rvalid(fsy_fb_rvalid),
      .fsy_fb_rdata(fsy_fb_rdata),
      .meas_rec_valid(meas_rec_valid),
      .meas_rec_data(meas_rec_data),
      .dma_meas_ready(dma_meas_ready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awlock(awlock),
      .awcache(awcache),
      .awprot(awprot),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(4'd0),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready)
  );

  // ---------------------------------------------------------------------
  // environment

  logic started = 1'b0;
  logic frame_valid_q;
  logic frame_taken_q;
  logic [13:0] frame_fields_q;
  logic meas_valid_q;
  logic meas_taken_q;

  always @(posedge clk) begin
    started <= 1'b1;
    frame_valid_q <= fsy_frame_valid;
    frame_taken_q <= dma_frame_ready;
    frame_fields_q <= {fsy_frame_chan, fsy_frame_slot, fsy_frame_bytes, fsy_frame_status[0]};
    meas_valid_q <= meas_rec_valid;
    meas_taken_q <= dma_meas_ready;
  end

  // frame buffer: a read is answered in the cycle after its acknowledge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fsy_fb_rvalid <= 1'b0;
    else fsy_fb_rvalid <= fsy_fb_ack;
  end

  // slots the DMA holds, per channel and slot
  logic [3:0] owned;
  wire [1:0] offer_index = {fsy_frame_chan, fsy_frame_slot};
  wire [1:0] done_index = {dma_frame_done_chan, dma_frame_done_slot};
  wire [1:0] read_index = dma_fb_addr[9:8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) owned <= 4'd0;
    else begin
      if (dma_frame_done) owned[done_index] <= 1'b0;
      if (dma_frame_ready) owned[offer_index] <= 1'b1;
    end
  end

  // AXI slave: B only for bursts whose last beat is in, and bounded stalls
  logic [2:0] b_pending;
  logic [2:0] aw_stall;
  logic [2:0] w_stall;
  logic [2:0] b_stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_pending <= 3'd0;
      aw_stall <= 3'd0;
      w_stall <= 3'd0;
      b_stall <= 3'd0;
    end else begin
      b_pending <= b_pending + {2'd0, wvalid && wready && wlast} - {2'd0, bvalid};
      aw_stall <= (awvalid && !awready) ? aw_stall + 3'd1 : 3'd0;
      w_stall <= (wvalid && !wready) ? w_stall + 3'd1 : 3'd0;
      b_stall <= (b_pending != 3'd0 && !bvalid) ? b_stall + 3'd1 : 3'd0;
    end
  end

  // software returns records by moving its read pointer up to the write pointer
  logic [3*32-1:0] rptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rptr_q <= {3 * 32{1'b0}};
    else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (rptr_catch_up[ring]) rptr_q[ring*32+:32] <= dma_ring_wptr[ring*32+:32];
      end
    end
  end

  assign reg_ring_rptr = rptr_q;

  function automatic logic [31:0] ring_base(input int ring);
    return reg_ring_base[ring*32+:32];
  endfunction

  function automatic logic [31:0] ring_size(input int ring);
    return reg_ring_size[ring*32+:32];
  endfunction

  always @(*) begin
    if (!started) assume (!rst_n);
    // frames: short, offered until taken, and never a slot the DMA holds
    if (fsy_frame_valid) begin
      assume (fsy_frame_bytes >= 11'd1 && fsy_frame_bytes <= FRAME_BYTES_MAX);
      assume (!owned[offer_index]);
    end
    if (started && frame_valid_q && !frame_taken_q) begin
      assume (fsy_frame_valid);
      assume ({fsy_frame_chan, fsy_frame_slot, fsy_frame_bytes, fsy_frame_status[0]} == frame_fields_q);
    end
    if (started && meas_valid_q && !meas_taken_q) begin
      assume (meas_rec_valid);
    end
    if (fsy_fb_ack) assume (dma_fb_req);
    // AXI slave
    if (bvalid) assume (b_pending != 3'd0);
    if (aw_stall >= STALL_MAX) assume (awready);
    if (w_stall >= STALL_MAX) assume (wready);
    if (b_stall >= STALL_MAX) assume (bvalid);
`ifndef DRAIN
    assume (upset == 5'd0);
`endif
  end

  // ---------------------------------------------------------------------
  // AXI: W beats follow their AW, a burst has its length, four outstanding

  logic [4:0] len_queue[8];
  logic [2:0] len_head;
  logic [2:0] len_tail;
  logic [3:0] len_count;
  logic [4:0] beat;
  logic [3:0] outstanding;
  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_head <= 3'd0;
      len_tail <= 3'd0;
      len_count <= 4'd0;
      beat <= 5'd0;
      outstanding <= 4'd0;
      for (int entry = 0; entry < 8; entry++) len_queue[entry] <= 5'd0;
    end else begin
      if (aw_fire) begin
        len_queue[len_tail] <= {1'b0, awlen[3:0]} + 5'd1;
        len_tail <= len_tail + 3'd1;
      end
      if (w_fire && wlast) begin
        len_head <= len_head + 3'd1;
        beat <= 5'd0;
      end else if (w_fire) begin
        beat <= beat + 5'd1;
      end
      len_count <= len_count + {3'd0, aw_fire} - {3'd0, w_fire && wlast};
      outstanding <= outstanding + {3'd0, aw_fire} - {3'd0, bvalid};
    end
  end

`ifdef AXI_RULES
  always @(*) begin
    if (rst_n && started) begin
      assert (awlen[7:4] == 4'd0);
      assert (outstanding <= 4'd4);
      assert (len_count <= 4'd4);
      // no W beat before its burst's AW
      if (wvalid) assert (len_count != 4'd0);
      // the last beat of a burst is its length-th
      if (wvalid && len_count != 4'd0) assert (wlast == (beat + 5'd1 == len_queue[len_head]));
      if (len_count != 4'd0) assert (beat < len_queue[len_head]);
    end
  end
`endif

`ifdef QUEUE_HELPERS
  // ---------------------------------------------------------------------
  // Induction helpers. The W queue of the DMA holds the lengths of the bursts
  // on AW whose beats are not all out, and the owed count is their sum less
  // the beats sent, plus a burst waiting on AW. They name the queue's voted
  // outputs, not the copies, so that a new vote leaves them valid.

  wire [2:0] queue_count = u_dma.u_queue.len_count;
  wire [1:0] queue_head = u_dma.u_queue.len_rd_ptr;
  wire [1:0] queue_tail = u_dma.u_queue.len_wr_ptr;
  wire [4:0] queue_beat = u_dma.u_queue.w_beat;
  wire [6:0] queue_owed = u_dma.owed;
  wire [2:0] queue_outstanding = u_dma.outstanding;
  wire [4:0] pending_len = u_dma.aw_len;
  logic [4:0] queue_len[4];
  logic [8:0] queue_sum;

  always @(*) begin
    for (int entry = 0; entry < 4; entry++) begin
      queue_len[entry] = u_dma.u_queue.len_q[2'(queue_head + 2'(entry))];
    end
    queue_sum = awvalid ? {4'd0, pending_len} : 9'd0;
    for (int entry = 0; entry < 4; entry++) begin
      if (3'(entry) < queue_count) queue_sum = queue_sum + {4'd0, queue_len[entry]};
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      assert (queue_count <= 3'd4);
      assert (queue_count[1:0] == 2'(queue_tail - queue_head));
      for (int entry = 0; entry < 4; entry++) begin
        if (3'(entry) < queue_count) assert (queue_len[entry] >= 5'd1 && queue_len[entry] <= 5'd16);
      end
      if (queue_count != 3'd0) assert (queue_beat < queue_len[0]);
      else assert (queue_beat == 5'd0);
      if (awvalid) assert (pending_len >= 5'd1 && pending_len <= 5'd16);
      assert ({2'd0, queue_owed} + {4'd0, queue_beat} == queue_sum);
      assert ({1'b0, queue_outstanding} + {3'd0, awvalid} <= 4'd4);
      assert (queue_count <= queue_outstanding);
      assert (b_pending == queue_outstanding - queue_count);
      assert (aw_stall <= 3'(STALL_MAX) && w_stall <= 3'(STALL_MAX) && b_stall <= 3'(STALL_MAX));
      if (aw_stall != 3'd0) assert (awvalid);
      if (b_stall != 3'd0) assert (b_pending != 3'd0);
`ifdef AXI_RULES
      // the port model of the W queue follows the DMA's own
      assert (len_count == {1'b0, queue_count});
      assert (len_count[2:0] == 3'(len_tail - len_head));
      assert (outstanding == {1'b0, queue_outstanding});
      assert (beat == queue_beat);
      for (int entry = 0; entry < 4; entry++) begin
        if (3'(entry) < queue_count) assert (len_queue[3'(len_head + 3'(entry))] == queue_len[entry]);
      end
`endif
    end
  end
`endif

  // ---------------------------------------------------------------------
  // rings: each record goes to its ring's next record offset, a frame as a
  // payload run 8 bytes on and then the header run at the start, and every
  // burst continues its run and stays out of the records software has not
  // returned

  logic [31:0] record_start[RINGS];
  logic [1:0] run_ring;
  logic run_frame;
  logic run_header;
  logic [31:0] run_iptr;
  logic [31:0] run_offset;
  logic [9:0] run_words;
  logic [9:0] run_bytes;

  function automatic int burst_ring(input logic [31:0] address);
    if (address >= ring_base(2)) return 2;
    if (address >= ring_base(1)) return 1;
    return 0;
  endfunction

  function automatic logic [31:0] ring_wrap(input logic [31:0] offset, input int ring);
    return offset >= ring_size(ring) ? offset - ring_size(ring) : offset;
  endfunction

  wire [4:0] aw_words = {1'b0, awlen[3:0]} + 5'd1;
  wire [31:0] aw_bytes = {25'd0, aw_words, 2'd0};
  wire [1:0] aw_ring = burst_ring(awaddr);
  wire [31:0] aw_offset = awaddr - ring_base(aw_ring);
  wire [31:0] aw_wptr = dma_ring_wptr[aw_ring*32+:32];
  wire [31:0] aw_rptr = rptr_q[aw_ring*32+:32];
  wire [31:0] aw_size = ring_size(aw_ring);
  wire [31:0] aw_from_wptr = aw_offset >= aw_wptr ? aw_offset - aw_wptr : aw_offset + aw_size - aw_wptr;
  wire [31:0] aw_free = aw_rptr > aw_wptr ? aw_rptr - aw_wptr - 32'd4 : aw_rptr + aw_size - aw_wptr - 32'd4;
  wire [31:0] aw_end = aw_offset + aw_bytes;
  wire [9:0] take_payload_words = 10'((fsy_frame_bytes + 11'd3) >> 2);
  wire [1:0] take_frame_ring = {1'b0, fsy_frame_chan[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) record_start[ring] <= 32'd0;
      run_ring <= 2'd0;
      run_frame <= 1'b0;
      run_header <= 1'b0;
      run_iptr <= 32'd0;
      run_offset <= 32'd0;
      run_words <= 10'd0;
      run_bytes <= 10'd0;
    end else if (dma_frame_ready) begin
      run_ring <= take_frame_ring;
      run_frame <= 1'b1;
      run_header <= 1'b0;
      run_iptr <= record_start[take_frame_ring];
      run_offset <= ring_wrap(record_start[take_frame_ring] + 32'd8, take_frame_ring);
      run_words <= take_payload_words;
      run_bytes <= {take_payload_words, 2'd0} + 10'd8;
    end else if (dma_meas_ready) begin
      run_ring <= 2'd2;
      run_frame <= 1'b0;
      run_header <= 1'b0;
      run_iptr <= record_start[2];
      run_offset <= record_start[2];
      run_words <= 10'd21;
      run_bytes <= 10'd84;
    end else if (aw_fire) begin
      if (aw_words == run_words[4:0] && run_words[9:5] == 5'd0 && run_frame && !run_header) begin
        run_header <= 1'b1;
        run_offset <= run_iptr;
        run_words <= 10'd2;
      end else begin
        run_offset <= (aw_end == aw_size) ? 32'd0 : aw_end;
        run_words <= run_words - {5'd0, aw_words};
      end
      if (aw_words == run_words[4:0] && run_words[9:5] == 5'd0 && (run_header || !run_frame))
        record_start[run_ring] <= ring_wrap(run_iptr + {22'd0, run_bytes}, run_ring);
    end
  end

  // burst inside its ring and clear of the records not returned
`ifdef RING_PLACE
  always @(*) begin
    if (rst_n && started && awvalid) begin
      assert (awaddr >= ring_base(0));
      assert (aw_end <= aw_size);
      assert (aw_from_wptr + aw_bytes <= aw_free);
    end
  end
`endif

  // burst where its record run continues
`ifdef RING_ORDER
  always @(*) begin
    if (rst_n && started && awvalid) begin
      assert (aw_ring == run_ring);
      assert (aw_offset == run_offset);
      assert ({5'd0, aw_words} <= run_words);
    end
  end
`endif

  // ---------------------------------------------------------------------
  // records: every frame taken goes back to the frame sync once, and every
  // record taken ends as one record event or one drop on its ring

  logic [7:0] taken[RINGS];
  logic [7:0] ended[RINGS];
  wire [2:0] take_ring = dma_frame_ready ? {1'b0, fsy_frame_chan[0], ~fsy_frame_chan[0]} :
      dma_meas_ready ? 3'b100 : 3'b000;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        taken[ring] <= 8'd0;
        ended[ring] <= 8'd0;
      end
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        taken[ring] <= taken[ring] + {7'd0, take_ring[ring]};
        ended[ring] <= ended[ring] + {7'd0, dma_evt_record[ring] || dma_evt_drop[ring]};
      end
    end
  end

  always @(*) begin
    if (rst_n && started) begin
`ifdef RECORD_RULES
      assert (!(dma_frame_ready && dma_meas_ready));
      if (dma_frame_done) assert (owned[done_index]);
      if (dma_fb_req) assert (owned[read_index]);
      // The record count is checked without upsets only.
      for (int ring = 0; ring < RINGS; ring++) begin
        assert (!(dma_evt_record[ring] && dma_evt_drop[ring]));
        assert (taken[ring] - ended[ring] <= 8'd5);
        if (dma_idle && !dma_evt_record[ring] && !dma_evt_drop[ring]) assert (taken[ring] == ended[ring]);
      end
      if (dma_idle) assert ((owned & ~({3'd0, dma_frame_done} << done_index)) == 4'd0);
      assert (!dma_illegal);
      assert (dma_ring_range_halt == 3'b000);
`endif
    end
  end

`ifdef COVER
  always @(*) begin
    if (rst_n && started) begin
      cover (dma_evt_record[0] || dma_evt_record[1]);
      cover (dma_evt_record[2]);
      cover (dma_evt_drop != 3'b000);
      cover (outstanding == 4'd2);
      cover (dma_frame_ready && taken[0] + taken[1] + taken[2] != 8'd0);
    end
  end
`endif

`ifdef DRAIN
  // ---------------------------------------------------------------------
  // Drain bound. One bit of the record state may take any value at any
  // edge, one bit at a time. From the cycle of dma_illegal the DMA is idle
  // within DRAIN_BOUND cycles, and a later dma_illegal starts the count
  // again.
  (* keep *) wire upset_0 = upset[0];
  (* keep *) wire upset_1 = upset[1];
  (* keep *) wire upset_2 = upset[2];
  (* keep *) wire upset_3 = upset[3];

  localparam [3:0] ST_IDLE = 4'b0001;
  localparam [3:0] ST_CHECK = 4'b0010;
  localparam [3:0] ST_DRAIN = 4'b1000;
  localparam STEP = STALL_MAX + 1;

  wire [3:0] record_state = u_dma.rec_state;
  wire state_illegal = u_dma.state_illegal;
  logic drain_open;
  logic [8:0] drain_time;
  wire drain_now = dma_illegal || drain_open;
  wire [8:0] drain_elapsed = dma_illegal ? 9'd0 : drain_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_open <= 1'b0;
      drain_time <= 9'd0;
    end else begin
      drain_open <= drain_now && !dma_idle;
      if (!drain_now) drain_time <= 9'd0;
      else if (drain_elapsed != 9'h1FF) drain_time <= drain_elapsed + 9'd1;
    end
  end

  // Work left in cycles at the slowest slave: S+1 cycles for every owed W
  // beat, every B response still due and a pending AW, less the stall
  // cycles already spent on the one in front. The frame buffer read in
  // flight and the held slot end alongside.
  wire [1:0] fetch_in_flight = u_dma.u_fetch.fetch_in_flight;
  wire [3:0] wfifo_count = u_dma.u_fetch.wfifo_count;
  wire [10:0] work_aw = awvalid ? 11'(STEP) - {8'd0, aw_stall} : 11'd0;
  wire [10:0] work_w = 11'(STEP) * {4'd0, queue_owed} - {8'd0, w_stall};
  wire [10:0] work_b = 11'(STEP) * ({8'd0, queue_outstanding} + {10'd0, awvalid}) - {8'd0, b_stall};
  wire [10:0] work = work_aw + work_w + work_b;
  wire [10:0] work_fetch = {9'd0, fetch_in_flight} + {10'd0, u_dma.slot_held};
  wire [10:0] work_left = work > work_fetch ? work : work_fetch;

  always @(*) begin
    assume ((upset & (upset - 5'd1)) == 5'd0);
    assume (upset[4] == 1'b0);
    if (!rst_n || !started) assume (upset == 5'd0);
    if (rst_n && started) begin
      // the bound
      if (drain_now && !dma_idle) assert (drain_elapsed < 9'(DRAIN_BOUND));

      // frame buffer reads come back in the next cycle
      assert (fetch_in_flight == {1'b0, fsy_fb_rvalid});
      if (fsy_fb_rvalid) assert (!dma_fb_req);
      if (record_state == ST_IDLE || record_state == ST_CHECK) assert (!fsy_fb_rvalid && !dma_fb_req);

      // the drain state and its work
      if (dma_illegal) assert (record_state == ST_DRAIN || state_illegal);
      if (drain_open) assert (record_state == ST_DRAIN || record_state == ST_IDLE || state_illegal);
      if (drain_open && record_state == ST_IDLE) assert (dma_idle);
      if (record_state == ST_DRAIN) begin
        assert (drain_now);
        assert (!dma_fb_req);
        assert (u_dma.fill_mode == (queue_owed != 7'd0));
        if (w_stall != 3'd0) assert (wvalid);
        assert (wfifo_count <= 4'd1);
        if (wfifo_count != 4'd0) assert (queue_count != 3'd0);
        assert ({2'd0, drain_elapsed} + work_left <= 11'(DRAIN_WORK));
      end
    end
  end

`ifdef DRAIN_COVER
  // drains that the proof covers: an upset in mid-burst with a response
  // still due, and a drain that ends
  always @(*) begin
    if (rst_n && started) begin
      cover (dma_illegal && queue_owed >= 7'd8 && queue_outstanding >= 3'd2);
      cover (record_state == ST_DRAIN && w_stall != 3'd0 && b_stall != 3'd0);
      cover (drain_open && dma_idle && drain_elapsed >= 9'd12);
    end
  end
`endif
`endif

endmodule
