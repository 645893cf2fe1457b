// AXI rules, ring ownership and record accounting of the DMA at its ports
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
  logic [511:0] meas_rec_data;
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
  assign meas_rec_data = 512'd0;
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
      .dma_frame_ready(dma_frame_ready),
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
  logic [7:0] bursts_done;
  logic [7:0] b_seen;
  logic [2:0] aw_stall;
  logic [2:0] w_stall;
  logic [2:0] b_stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_done <= 8'd0;
      b_seen <= 8'd0;
      aw_stall <= 3'd0;
      w_stall <= 3'd0;
      b_stall <= 3'd0;
    end else begin
      bursts_done <= bursts_done + {7'd0, wvalid && wready && wlast};
      b_seen <= b_seen + {7'd0, bvalid};
      aw_stall <= (awvalid && !awready) ? aw_stall + 3'd1 : 3'd0;
      w_stall <= (wvalid && !wready) ? w_stall + 3'd1 : 3'd0;
      b_stall <= (bursts_done != b_seen && !bvalid) ? b_stall + 3'd1 : 3'd0;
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
    if (bvalid) assume (bursts_done != b_seen);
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

`ifndef DRAIN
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
      run_words <= 10'd18;
      run_bytes <= 10'd72;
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

`ifndef DRAIN
  always @(*) begin
    if (rst_n && started && awvalid) begin
      assert (awaddr >= ring_base(0));
      assert (aw_end <= aw_size);
      assert (aw_ring == run_ring);
      assert (aw_offset == run_offset);
      assert ({5'd0, aw_words} <= run_words);
      assert (aw_from_wptr + aw_bytes <= aw_free);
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
`ifndef DRAIN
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
  // one upset of the record state, then no new records: the DMA is idle
  // within DRAIN_BOUND cycles of dma_illegal
  (* keep *) wire upset_0 = upset[0];
  (* keep *) wire upset_1 = upset[1];
  (* keep *) wire upset_2 = upset[2];
  (* keep *) wire upset_3 = upset[3];
  logic upset_seen;
  logic draining;
  logic [8:0] drain_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upset_seen <= 1'b0;
      draining <= 1'b0;
      drain_cycles <= 9'd0;
    end else begin
      if (upset != 5'd0) upset_seen <= 1'b1;
      if (dma_illegal) draining <= 1'b1;
      else if (dma_idle) draining <= 1'b0;
      if (draining && !dma_idle && drain_cycles != 9'h1FF) drain_cycles <= drain_cycles + 9'd1;
    end
  end

  // Work left, in cycles at the slowest slave: every owed W beat, every B
  // response still to come and a pending AW take STALL_MAX + 1 cycles each,
  // less the stall cycles already spent on the one in front. Each drain
  // cycle takes at least one cycle off, and the frame buffer reads in flight
  // and the held slot finish alongside.
  localparam STEP = STALL_MAX + 1;
  wire [9:0] work_w = 10'(STEP * u_dma.owed) - {7'd0, w_stall};
  wire [9:0] work_b = 10'(STEP * (u_dma.outstanding + {2'd0, awvalid})) - {7'd0, b_stall};
  wire [9:0] work_aw = 10'(STEP * awvalid) - {7'd0, aw_stall};
  wire [9:0] work = work_w + work_b + work_aw;
  wire [9:0] work_fetch = {8'd0, u_dma.u_fetch.fetch_in_flight} + {9'd0, u_dma.u_fetch.slot_held};
  wire [9:0] work_left = work > work_fetch ? work : work_fetch;

  logic [9:0] work_q;
  logic draining_q;
  logic [1:0] idle_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_q <= 10'd0;
      draining_q <= 1'b0;
      idle_wait <= 2'd0;
    end else begin
      work_q <= work_left;
      draining_q <= draining && !dma_idle;
      idle_wait <= (draining && !dma_idle && work_left == 10'd0) ? idle_wait + 2'd1 : 2'd0;
    end
  end

  always @(*) begin
    // one bit of the one-hot record state takes any value, once
    assume ((upset & (upset - 5'd1)) == 5'd0);
    assume (upset[4] == 1'b0);
    if (upset_seen || !rst_n || !started) assume (upset == 5'd0);
    if (upset_seen) assume (!fsy_frame_valid && !meas_rec_valid);
    if (rst_n && started) begin
      // the work left starts within DRAIN_WORK, falls in every drain cycle,
      // and once it is gone the DMA is idle within two cycles
      if (draining && !dma_idle) assert (drain_cycles <= DRAIN_BOUND);
      if (dma_illegal) assert (work_left <= 10'(DRAIN_WORK));
      if (draining_q && draining && !dma_idle && work_q != 10'd0) assert (work_left < work_q);
      assert (idle_wait != 2'd3);
    end
  end
`endif

endmodule
