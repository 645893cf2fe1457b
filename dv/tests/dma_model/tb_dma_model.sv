// DMA against the record and burst model, with a testbench frame sync side and AXI memory
module tb_dma_model;

  import "DPI-C" function int gbm_rec_size(input int payload_len);
  import "DPI-C" function int gbm_rec_header(input int payload_len, input int ring, input int seq);
  import "DPI-C" function int gbm_ring_free(input int size, input int rptr, input int iptr);
  import "DPI-C" function int gbm_bursts(input int base, input int size, input int offset, input int record_bytes);
  import "DPI-C" function int gbm_burst_addr(input int index);
  import "DPI-C" function int gbm_burst_beats(input int index);
  import "DPI-C" function void gbm_rec_byte(input int index, input int value);
  import "DPI-C" function int gbm_crc16_bytes(input int len);
  import "DPI-C" function int gbm_dma_status(input int status, input int crc_residue);

  localparam int NCH = 2;
  localparam longint WATCHDOG = 4_000_000;

  logic clk = 1'b0;
  logic rst_n;
  logic reg_dma_enable = 1'b0;
  logic reg_dma_stop = 1'b0;
  logic [3*32-1:0] reg_ring_base = '0;
  logic [3*32-1:0] reg_ring_size = '0;
  logic [3*32-1:0] reg_ring_rptr = '0;
  logic [2:0] reg_ring_init = '0;
  logic [2:0] reg_ring_par_err = '0;
  logic [3*32-1:0] dma_ring_wptr;
  logic [2:0] dma_ring_halted;
  logic [2:0] dma_ring_range_halt;
  logic [2:0] dma_ring_par_halt;
  logic dma_evt_buf_err;
  logic dma_illegal;
  logic dma_idle;
  logic [2:0] dma_evt_record;
  logic [2:0] dma_evt_drop;
  logic [2:0] dma_evt_error;
  logic fsy_frame_valid = 1'b0;
  logic [0:0] fsy_frame_chan = '0;
  logic fsy_frame_slot = 1'b0;
  logic [10:0] fsy_frame_bytes = '0;
  logic [31:0] fsy_frame_status = '0;
  logic [15:0] fsy_frame_crc = '0;
  logic fsy_frame_tc = 1'b0;
  logic dma_frame_ready;
  logic dma_frame_wait;
  logic dma_frame_done;
  logic [0:0] dma_frame_done_chan;
  logic dma_frame_done_slot;
  logic dma_fb_req;
  logic [9:0] dma_fb_addr;
  logic fsy_fb_ack;
  logic fsy_fb_rvalid = 1'b0;
  logic [31:0] fsy_fb_rdata = '0;
  logic meas_rec_valid = 1'b0;
  logic [607:0] meas_rec_data = '0;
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
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  always #5 clk = ~clk;

  gb_dma #(
      .NCH(NCH)
  ) dut (
      .*
  );

  gb_axi_mem #(
      .SEED(7)
  ) mem (
      .*
  );

  gb_axi_chk chk (.*);

  longint cycle = 0;
  int errors = 0;

  // The frame and measurement threads wake at the same clock edges, in an
  // order the simulator chooses, so each one draws from its own generator.
  logic [31:0] frame_rng = 32'hC0FF_EE11;
  logic [31:0] meas_rng = 32'h2545_F491;

  function automatic logic [31:0] xorshift(logic [31:0] x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  function automatic int unsigned frame_rnd();
    frame_rng = xorshift(frame_rng);
    return frame_rng;
  endfunction

  function automatic int unsigned meas_rnd();
    meas_rng = xorshift(meas_rng);
    return meas_rng;
  endfunction

  // ring settings and the expected ring state
  logic [31:0] base[3];
  logic [31:0] size[3];
  logic [31:0] rptr[3];
  logic [31:0] iptr[3];
  int seq[3];
  bit halted[3];
  int exp_drops[3];
  int seen_drops[3];
  int seen_records[3];
  int seen_errors[3];
  int accepted[3];
  int exp_aw_addr[3][$];
  int exp_aw_beats[3][$];
  logic [31:0] exp_word[3][$];
  logic [31:0] exp_end[3][$];
  bit exp_fails[3][$];
  int aw_ring[$];
  int error_ring = -1;
  int aw_count = 0;
  int burst_beats_left = 0;

  function automatic int ring_of(logic [31:0] addr);
    for (int r = 0; r < 3; r++)
      if (addr >= base[r] && addr < base[r] + size[r]) return r;
    return -1;
  endfunction

  // a record taken by the DMA: decide as the model does and queue what must follow
  function automatic void record_taken(int r, int len, logic [31:0] status, logic [31:0] payload[$]);
    int bytes;
    int free;
    int n;
    bytes = gbm_rec_size(len);
    free  = gbm_ring_free(int'(size[r]), int'(rptr[r]), int'(iptr[r]));
    if (halted[r] || free < 0 || bytes > free) begin
      exp_drops[r]++;
      return;
    end
    // A frame is written payload first, from 8 bytes into the record, and its
    // two header words last. A measurement record is written in order.
    if (r < 2) begin
      n = gbm_bursts(int'(base[r]), int'(size[r]), int'((iptr[r] + 8) % size[r]), bytes - 8);
      for (int i = 0; i < n; i++) begin
        exp_aw_addr[r].push_back(gbm_burst_addr(i));
        exp_aw_beats[r].push_back(gbm_burst_beats(i));
      end
      n = gbm_bursts(int'(base[r]), int'(size[r]), int'(iptr[r]), 8);
      for (int i = 0; i < n; i++) begin
        exp_aw_addr[r].push_back(gbm_burst_addr(i));
        exp_aw_beats[r].push_back(gbm_burst_beats(i));
      end
      for (int i = 0; i < (len + 3) / 4; i++) exp_word[r].push_back(payload[i]);
      exp_word[r].push_back(32'(gbm_rec_header(len, r, seq[r])));
      exp_word[r].push_back(status);
    end else begin
      n = gbm_bursts(int'(base[r]), int'(size[r]), int'(iptr[r]), bytes);
      for (int i = 0; i < n; i++) begin
        exp_aw_addr[r].push_back(gbm_burst_addr(i));
        exp_aw_beats[r].push_back(gbm_burst_beats(i));
      end
      exp_word[r].push_back(32'(gbm_rec_header(len, r, seq[r])));
      exp_word[r].push_back(status);
      for (int i = 0; i < (len + 3) / 4; i++) exp_word[r].push_back(payload[i]);
    end
    iptr[r] = (iptr[r] + 32'(bytes)) % size[r];
    exp_end[r].push_back(iptr[r]);
    exp_fails[r].push_back(error_ring == r);
    seq[r] = (seq[r] + 1) % 256;
    accepted[r]++;
  endfunction

  // AXI address and data against the expected bursts
  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid && awready) begin
        int r;
        r = ring_of(awaddr);
        aw_count++;
        if ((awaddr & 32'hFFF) + (32'(awlen) + 1) * 4 > 4096) begin
          errors++;
          $error("burst at %08h of %0d beats crosses 4 KB", awaddr, awlen + 1);
        end
        if (awid != 0 || awcache != 4'b0011 || awprot != 0 || awlock != 0) begin
          errors++;
          $error("AW attributes id %0d cache %b prot %b lock %b", awid, awcache, awprot, awlock);
        end
        if (r < 0 || exp_aw_addr[r].size() == 0) begin
          errors++;
          $error("unexpected burst at %08h of %0d beats", awaddr, awlen + 1);
          aw_ring.push_back(-1);
        end else begin
          int a;
          int b;
          a = exp_aw_addr[r].pop_front();
          b = exp_aw_beats[r].pop_front();
          if (awaddr != 32'(a) || int'(awlen) + 1 != b) begin
            errors++;
            $error("ring %0d: burst at %08h of %0d beats, model %08h of %0d", r, awaddr, awlen + 1, a, b);
          end
          aw_ring.push_back(r);
        end
      end
      if (wvalid && wready) begin
        if (aw_ring.size() == 0) begin
          errors++;
          $error("W beat before its address");
        end else if (aw_ring[0] >= 0) begin
          int r;
          logic [31:0] want;
          r = aw_ring[0];
          want = exp_word[r].size() != 0 ? exp_word[r].pop_front() : 32'hDEAD_BEEF;
          if (wdata !== want || wstrb !== 4'hF) begin
            errors++;
            if (errors < 40) $error("ring %0d: W data %08h strobe %b, model %08h", r, wdata, wstrb, want);
          end
        end
        if (wlast && aw_ring.size() != 0) void'(aw_ring.pop_front());
      end
      for (int r = 0; r < 3; r++) begin
        if (dma_evt_record[r]) begin
          seen_records[r]++;
          if (exp_end[r].size() == 0) begin
            errors++;
            $error("ring %0d: record pulse with no record in flight", r);
          end else begin
            logic [31:0] want;
            bit fails;
            want  = exp_end[r].pop_front();
            fails = exp_fails[r].pop_front();
            if (fails) begin
              errors++;
              $error("ring %0d: record pulse for a record that saw an error", r);
            end
            if (dma_ring_wptr[r*32+:32] !== want) begin
              errors++;
              $error("ring %0d: write pointer %08h at the record pulse, model %08h", r,
                     dma_ring_wptr[r*32+:32], want);
            end
          end
        end
        if (dma_evt_drop[r]) seen_drops[r]++;
        if (dma_evt_error[r]) seen_errors[r]++;
      end
    end
  end

  // frame sync side: two slots per channel and the frame buffer port
  logic [31:0] fb[1024];
  int given[NCH][2];
  int taken[NCH][2];
  int returned[NCH][2];

  always @(posedge clk) begin
    fsy_fb_rvalid <= 1'b0;
    if (dma_fb_req && fsy_fb_ack) begin
      fsy_fb_rvalid <= 1'b1;
      fsy_fb_rdata  <= fb[dma_fb_addr];
    end
  end
  logic [15:0] ack_lfsr = 16'h7A31;
  always @(posedge clk) ack_lfsr <= {ack_lfsr[14:0], ack_lfsr[15] ^ ack_lfsr[13] ^ ack_lfsr[12] ^ ack_lfsr[10]};

  // reads are held off in about one cycle in eight, as by frame sync writes
  assign fsy_fb_ack = dma_fb_req && (ack_lfsr[2:0] != 3'b000);

  // each count has one writer: the offers give and take, the monitor returns
  always @(posedge clk) begin
    if (rst_n && dma_frame_done) begin
      if (returned[dma_frame_done_chan][dma_frame_done_slot] >= taken[dma_frame_done_chan][dma_frame_done_slot]) begin
        errors++;
        $error("channel %0d slot %0d returned but never taken", dma_frame_done_chan, dma_frame_done_slot);
      end
      returned[dma_frame_done_chan][dma_frame_done_slot] <= returned[dma_frame_done_chan][dma_frame_done_slot] + 1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      for (int r = 0; r < 3; r++)
        $display("ring %0d: %0d accepted, %0d records, %0d drops of %0d, %0d bursts and %0d words waiting", r,
                 accepted[r], seen_records[r], seen_drops[r], exp_drops[r], exp_aw_addr[r].size(),
                 exp_word[r].size());
      $display("frame valid %0b ready %0b, meas valid %0b ready %0b, idle %0b, slots given %0d %0d %0d %0d returned %0d %0d %0d %0d",
               fsy_frame_valid, dma_frame_ready, meas_rec_valid, dma_meas_ready, dma_idle, given[0][0],
               given[0][1], given[1][0], given[1][1], returned[0][0], returned[0][1], returned[1][0],
               returned[1][1]);
      $fatal(1, "watchdog: test did not finish");
    end
  end

  // offer one frame and wait for the handshake
  task automatic offer_frame(int c, int len);
    bit s;
    logic [31:0] status;
    logic [31:0] payload[$];
    // One edge between offers, so that the previous offer's valid has fallen.
    // Two nonblocking writes of the valid in one time step are not applied in
    // program order by every simulator, and the frame was then never offered.
    @(posedge clk);
    while (given[c][0] != returned[c][0] && given[c][1] != returned[c][1]) @(posedge clk);
    s = given[c][0] != returned[c][0] ? 1'b1 : 1'b0;
    given[c][s]++;
    status = frame_rnd();
    for (int w = 0; w < 256; w++) fb[{1'(c), s, 8'(w)}] = 32'h0;
    for (int w = 0; w < (len + 3) / 4; w++) begin
      logic [31:0] v;
      v = frame_rnd();
      for (int b = 0; b < 4; b++) if (4 * w + b >= len) v[8*b+:8] = 8'h00;
      fb[{1'(c), s, 8'(w)}] = v;
      payload.push_back(v);
      for (int b = 0; b < 4; b++) if (4 * w + b < len) gbm_rec_byte(4 * w + b, int'(v[8*b+:8]));
    end
    fsy_frame_valid <= 1'b1;
    fsy_frame_chan <= 1'(c);
    fsy_frame_slot <= s;
    fsy_frame_bytes <= 11'(len);
    fsy_frame_status <= status;
    @(posedge clk);
    while (!dma_frame_ready) @(posedge clk);
    taken[c][s]++;
    record_taken(c, len, 32'(gbm_dma_status(int'(status), gbm_crc16_bytes(len))), payload);
    fsy_frame_valid <= 1'b0;
  endtask

  task automatic offer_meas();
    logic [607:0] data;
    logic [31:0] payload[$];
    @(posedge clk);
    for (int i = 0; i < 19; i++) begin
      data[32*i+:32] = meas_rnd();
      payload.push_back(data[32*i+:32]);
    end
    meas_rec_valid <= 1'b1;
    meas_rec_data <= data;
    @(posedge clk);
    while (!dma_meas_ready) @(posedge clk);
    record_taken(2, 76, 32'h0, payload);
    meas_rec_valid <= 1'b0;
  endtask

  // a mix of frames of both channels and measurement records
  task automatic traffic(int frames, int meas, int min_len, int max_len);
    fork
      for (int k = 0; k < frames; k++) begin
        offer_frame(k % 2, min_len + int'(frame_rnd() % (max_len - min_len + 1)));
        repeat (frame_rnd() % 30) @(posedge clk);
      end
      for (int k = 0; k < meas; k++) begin
        offer_meas();
        repeat (meas_rnd() % 200) @(posedge clk);
      end
    join
  endtask

  // The monitor updates the counts and queues at the rising edge, so they are
  // read at the falling edge.
  task automatic wait_idle(string name);
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(dma_idle && exp_end[0].size() == 0 && exp_end[1].size() == 0 && exp_end[2].size() == 0) &&
               waited < 200000);
    repeat (20) @(posedge clk);
    if (dma_idle !== 1'b1) begin
      errors++;
      $error("%s: DMA not idle", name);
    end
    for (int r = 0; r < 3; r++) begin
      if (exp_end[r].size() != 0 || exp_aw_addr[r].size() != 0 || exp_word[r].size() != 0) begin
        errors++;
        $error("%s ring %0d: %0d records, %0d bursts and %0d words of the model never seen", name, r,
               exp_end[r].size(), exp_aw_addr[r].size(), exp_word[r].size());
        exp_end[r].delete();
        exp_fails[r].delete();
        exp_aw_addr[r].delete();
        exp_aw_beats[r].delete();
        exp_word[r].delete();
      end
      if (seen_drops[r] != exp_drops[r] || seen_errors[r] != 0 && !halted[r]) begin
        errors++;
        $error("%s ring %0d: %0d drops, model %0d", name, r, seen_drops[r], exp_drops[r]);
      end
      if (dma_ring_halted[r] !== halted[r]) begin
        errors++;
        $error("%s ring %0d: halted %0b, model %0b", name, r, dma_ring_halted[r], halted[r]);
      end
      if (!halted[r] && dma_ring_wptr[r*32+:32] !== iptr[r]) begin
        errors++;
        $error("%s ring %0d: write pointer %08h, model %08h", name, r, dma_ring_wptr[r*32+:32], iptr[r]);
      end
      $display("%s ring %0d: %0d records, %0d drops, %0d errors, write pointer %08h", name, r,
               seen_records[r], seen_drops[r], seen_errors[r], dma_ring_wptr[r*32+:32]);
    end
  endtask

  // The memory reads its settings at every rising edge, so they change at the
  // falling edge.
  task automatic memory_stalls(int unsigned aw, int unsigned w, int unsigned b, int unsigned delay);
    @(negedge clk);
    mem.aw_stall = aw;
    mem.w_stall = w;
    mem.b_stall = b;
    mem.b_delay_max = delay;
  endtask

  task automatic set_ring(int r, logic [31:0] b, logic [31:0] s);
    base[r] = b;
    size[r] = s;
    rptr[r] = 0;
    iptr[r] = 0;
    seq[r] = 0;
    halted[r] = 0;
    reg_ring_base[r*32+:32] <= b;
    reg_ring_size[r*32+:32] <= s;
    reg_ring_rptr[r*32+:32] <= 0;
    reg_ring_init[r] <= 1'b1;
    @(posedge clk);
    reg_ring_init[r] <= 1'b0;
    @(posedge clk);
  endtask

  // software empties the ring up to the write pointer
  task automatic consume(int r);
    rptr[r] = iptr[r];
    reg_ring_rptr[r*32+:32] <= iptr[r];
    @(posedge clk);
  endtask

  // one record through a ring with an error response on one of its bursts
  task automatic error_record(int r, int kind, string name);
    int drops_before;
    int records_before;
    logic [31:0] wptr_before;
    drops_before = seen_drops[r];
    records_before = seen_records[r];
    wptr_before = dma_ring_wptr[r*32+:32];
    @(negedge clk);
    if (kind == 0) begin
      mem.err_burst = int'(mem.burst_count) + 1;
      mem.err_burst_resp = 2'b10;
    end else begin
      mem.err_lo = base[r];
      mem.err_hi = base[r] + size[r] - 1;
      mem.err_window_resp = 2'b11;
    end
    error_ring = r;
    if (r == 2) offer_meas();
    else offer_frame(r, 200);
    halted[r] = 1'b1;
    exp_drops[r]++;
    error_ring = -1;
    begin
      int waited = 0;
      while (seen_drops[r] == drops_before && waited < 100000) begin
        @(negedge clk);
        waited++;
      end
    end
    if (exp_end[r].size() != 0) begin
      void'(exp_end[r].pop_back());
      void'(exp_fails[r].pop_back());
    end
    wait_idle(name);
    @(negedge clk);
    mem.err_burst = -1;
    mem.err_lo = 32'hFFFF_FFFF;
    mem.err_hi = 32'h0;
    if (seen_errors[r] != 1 || seen_records[r] != records_before || dma_ring_wptr[r*32+:32] !== wptr_before) begin
      errors++;
      $error("%s: %0d error pulses, %0d record pulses, write pointer %08h, expected 1, 0 and %08h", name,
             seen_errors[r], seen_records[r] - records_before, dma_ring_wptr[r*32+:32], wptr_before);
    end

    // a halted ring drops at once and the others carry on
    if (r == 2) offer_meas();
    else offer_frame(r, 40);
    traffic(4, 2, 8, 64);
    wait_idle({name, ", halted"});

    set_ring(r, base[r], size[r]);
    seen_errors[r] = 0;
    if (dma_ring_halted[r] !== 1'b0 || dma_ring_wptr[r*32+:32] !== 0) begin
      errors++;
      $error("%s: ring init left halted %0b write pointer %08h", name, dma_ring_halted[r],
             dma_ring_wptr[r*32+:32]);
    end
    traffic(4, 2, 8, 64);
    wait_idle({name, ", after init"});
  endtask

  initial begin
    for (int r = 0; r < 3; r++) begin
      exp_drops[r] = 0;
      seen_drops[r] = 0;
      seen_records[r] = 0;
      seen_errors[r] = 0;
      accepted[r] = 0;
    end
    for (int c = 0; c < NCH; c++)
      for (int s = 0; s < 2; s++) begin
        given[c][s] = 0;
        taken[c][s] = 0;
        returned[c][s] = 0;
      end
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    base = '{32'h1000_0E00, 32'h2000_0000, 32'h3000_0FC0};
    size = '{32'h1400, 32'h0C00, 32'h0300};
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    for (int r = 0; r < 3; r++) set_ring(r, base[r], size[r]);
    reg_dma_enable <= 1'b1;
    memory_stalls(30, 30, 30, 20);

    // rings fill from empty until records drop for lack of room
    traffic(40, 30, 8, 1024);
    wait_idle("fill");

    // software frees the rings, so the next records wrap past their ends
    for (int r = 0; r < 3; r++) consume(r);
    traffic(30, 40, 8, 300);
    wait_idle("wrap");
    for (int r = 0; r < 3; r++) consume(r);
    memory_stalls(70, 70, 30, 400);
    traffic(12, 10, 500, 1024);
    wait_idle("long stalls");
    memory_stalls(30, 30, 30, 20);

    // error responses halt a ring until it is initialised
    for (int r = 0; r < 3; r++) consume(r);
    error_record(0, 0, "SLVERR on ring 0");
    for (int r = 0; r < 3; r++) consume(r);
    error_record(2, 1, "DECERR on ring 2");
    for (int r = 0; r < 3; r++) consume(r);
    error_record(1, 1, "DECERR on ring 1");

    // stop while records are offered: the current one finishes and nothing new starts
    for (int r = 0; r < 3; r++) consume(r);
    fork
      traffic(10, 6, 100, 600);
      begin
        repeat (3000) @(posedge clk);
        reg_dma_stop <= 1'b1;
        repeat (2) @(posedge clk);
        begin
          int taken_records;
          int idle_wait;
          taken_records = accepted[0] + accepted[1] + accepted[2] + exp_drops[0] + exp_drops[1] + exp_drops[2];
          idle_wait = 0;
          while (!dma_idle && idle_wait < 100000) begin
            @(posedge clk);
            idle_wait++;
          end
          repeat (3000) begin
            @(posedge clk);
            if (!dma_idle || dma_frame_ready || dma_meas_ready || awvalid) begin
              errors++;
              $error("activity after the stop: idle %0b frame ready %0b meas ready %0b awvalid %0b",
                     dma_idle, dma_frame_ready, dma_meas_ready, awvalid);
              break;
            end
          end
          if (taken_records != accepted[0] + accepted[1] + accepted[2] + exp_drops[0] + exp_drops[1] + exp_drops[2]) begin
            errors++;
            $error("a record was taken after the stop");
          end
        end
        reg_dma_stop <= 1'b0;
      end
    join
    wait_idle("stop");

    if (mem.errors != 0 || chk.errors != 0) begin
      errors++;
      $error("AXI memory %0d and checker %0d errors", mem.errors, chk.errors);
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
