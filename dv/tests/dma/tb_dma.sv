// DMA test: ring records against a reference of the ring rules, AXI slave with stalls and
// errors, and telecommand pieces offered by hand
module tb_dma;

  localparam longint WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_dma_enable = 1'b0;
  logic reg_dma_stop = 1'b0;
  logic [95:0] reg_ring_base = '0;
  logic [95:0] reg_ring_size = '0;
  logic [95:0] reg_ring_rptr = '0;
  logic [2:0] reg_ring_init = '0;
  logic [2:0] reg_ring_par_err = '0;
  logic [95:0] dma_ring_wptr;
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
  logic awready = 1'b0;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready = 1'b0;
  logic [3:0] bid = '0;
  logic [1:0] bresp = '0;
  logic bvalid = 1'b0;
  logic bready;

  always #5 clk = ~clk;

  gb_dma #(.NCH(2)) dut (.*);

  gb_axi_chk axi_chk (.*);

  longint cycle = 0;
  int errors = 0;
  logic [31:0] rng = 32'h1234_5678;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rng   <= {rng[30:0], rng[31] ^ rng[21] ^ rng[1] ^ rng[0]};
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  function automatic logic [31:0] payload_word(int frame_id, int word);
    return {16'(frame_id), 16'(word)} ^ 32'h5A5A_0000;
  endfunction

  // CRC-16-CCITT of the frame check, written here from the frame format
  function automatic logic [15:0] crc16(logic [7:0] bytes[], int len);
    logic [15:0] crc = 16'hFFFF;
    for (int i = 0; i < len; i++) begin
      crc ^= {bytes[i], 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? {crc[14:0], 1'b0} ^ 16'h1021 : {crc[14:0], 1'b0};
    end
    return crc;
  endfunction

  // frame buffer: each slot holds the words of the frame placed in it
  logic [31:0] slot_data[2][2][256];
  int corrupt_next = -1;
  int buf_errors = 0;
  int buf_errors_expected = 0;
  assign fsy_fb_ack = dma_fb_req && rng[3:2] != 2'b00;
  // A bit of word flip_after_read - 1 of a slot is flipped just after the
  // DMA reads it. Every byte written must be a byte checked, so the record
  // keeps the word as read and carries no buffer error.
  int flip_after_read = 0;
  int flips_after_read = 0;
  always @(posedge clk) begin
    fsy_fb_rvalid <= fsy_fb_ack;
    if (fsy_fb_ack) fsy_fb_rdata <= slot_data[dma_fb_addr[9]][dma_fb_addr[8]][dma_fb_addr[7:0]];
    if (fsy_fb_ack && flip_after_read != 0 && int'(dma_fb_addr[7:0]) == flip_after_read - 1) begin
      slot_data[dma_fb_addr[9]][dma_fb_addr[8]][dma_fb_addr[7:0]] ^= 32'h1 << rng[4:0];
      flip_after_read = 0;
      flips_after_read++;
    end
    if (dma_evt_buf_err) buf_errors++;
  end

  // Frames whose status says the CRC passed carry a correct FECF. One byte
  // may then be inverted in the slot, as an upset after the frame sync check.
  function automatic void fill_slot(int chan, int slot, int frame_id, int len, logic [31:0] status,
                                    output logic [31:0] words[$], output logic [31:0] status_out);
    logic [7:0] bytes[];
    logic [15:0] crc;
    bytes = new[len];
    for (int i = 0; i < len; i++) bytes[i] = 8'(payload_word(frame_id, i / 4) >> (8 * (i % 4)));
    if (status[0]) begin
      crc = crc16(bytes, len - 2);
      bytes[len-2] = crc[15:8];
      bytes[len-1] = crc[7:0];
    end
    status_out = status;
    if (corrupt_next >= 0) begin
      bytes[corrupt_next % len] ^= 8'(1 << (frame_id % 8));
      if (status[0]) status_out[9] = 1'b1;
      corrupt_next = -1;
    end
    words.delete();
    for (int w = 0; w < 256; w++) begin
      logic [31:0] v = 32'h0;
      for (int b = 0; b < 4; b++) if (4 * w + b < len) v[8*b+:8] = bytes[4*w+b];
      slot_data[chan][slot][w] = v;
      if (4 * w < len) words.push_back(v);
    end
  endfunction

  // AXI slave: byte memory, random ready, B after a random delay, error window
  logic [7:0] mem[longint];
  logic [31:0] aw_q_addr[$];
  int aw_q_len[$];
  logic [1:0] b_q_resp[$];
  int b_q_delay[$];
  logic [31:0] err_lo = 32'hFFFF_FFFF;
  logic [31:0] err_hi = 32'h0;
  logic [1:0] err_resp = 2'b10;
  int zero_beats = 0;
  int stall_aw = 0;
  int stall_w = 0;
  int aw_seen = 0;
  int b_sent = 0;
  logic [31:0] w_addr;
  int w_beats_left = 0;
  logic [1:0] w_resp;

  // With short_stalls set the slave stalls each channel at most
  // DRAIN_STALL cycles in a row, the slave of the stated drain bound.
  localparam DRAIN_STALL = 2;
  localparam DRAIN_BOUND = 69 * (DRAIN_STALL + 1) + 2;
  bit short_stalls = 0;
  int aw_wait = 0;
  int w_wait = 0;

  always @(posedge clk) begin
    aw_wait = (awvalid && !awready) ? aw_wait + 1 : 0;
    w_wait  = (wvalid && !wready) ? w_wait + 1 : 0;
    if (short_stalls) begin
      stall_aw <= 0;
      stall_w  <= 0;
      awready  <= rng[5] || aw_wait >= DRAIN_STALL;
      wready   <= rng[6] || w_wait >= DRAIN_STALL;
    end else begin
      if (stall_aw > 0) stall_aw <= stall_aw - 1;
      else if (rng[9:0] == 10'd5) stall_aw <= 300;
      if (stall_w > 0) stall_w <= stall_w - 1;
      else if (rng[19:10] == 10'd7) stall_w <= 200;
      awready <= stall_aw == 0 && rng[5];
      wready  <= stall_w == 0 && rng[6];
    end
    if (awvalid && awready) begin
      aw_q_addr.push_back(awaddr);
      aw_q_len.push_back(int'(awlen) + 1);
      aw_seen++;
    end
    if (w_beats_left == 0 && aw_q_addr.size() > 0) begin
      w_addr = aw_q_addr.pop_front();
      w_beats_left = aw_q_len.pop_front();
      w_resp = (w_addr >= err_lo && w_addr <= err_hi) ? err_resp : 2'b00;
    end
    if (wvalid && wready) begin
      if (w_beats_left == 0) begin
        $error("W beat without an accepted AW");
        errors++;
      end else begin
        for (int b = 0; b < 4; b++) if (wstrb[b]) mem[longint'(w_addr)+b] = wdata[8*b+:8];
        if (wstrb != 4'hF && wstrb != 4'h0) begin
          $error("partial strobe %b", wstrb);
          errors++;
        end
        if (wstrb == 4'h0) zero_beats++;
        w_addr += 4;
        w_beats_left--;
        if ((w_beats_left == 0) != wlast) begin
          $error("WLAST misplaced");
          errors++;
        end
        if (w_beats_left == 0) begin
          b_q_resp.push_back(w_resp);
          if (short_stalls) b_q_delay.push_back(int'(rng[12:10]) % (DRAIN_STALL + 1));
          else b_q_delay.push_back(int'(rng[7:0] == 8'd1 ? 400 : rng[12:10]));
        end
      end
    end
    bvalid <= 1'b0;
    if (b_q_resp.size() > 0) begin
      if (b_q_delay[0] > 0) b_q_delay[0]--;
      else begin
        bvalid <= 1'b1;
        bresp  <= b_q_resp.pop_front();
        void'(b_q_delay.pop_front());
        b_sent++;
      end
    end
  end

  // reference of the ring rules
  typedef struct {
    int ring;
    bit write;
    logic [31:0] start;
    logic [31:0] end_ptr;
    int bytes;
    int frame_id;
    int seq;
    bit tc;
    logic [31:0] status;
    logic [31:0] words[$];
  } rec_t;
  rec_t outcome_q[3][$];
  logic [31:0] burst_addr_q[$];
  int burst_len_q[$];
  logic [31:0] ref_iptr[3] = '{32'd0, 32'd0, 32'd0};
  int ref_seq[3] = '{0, 0, 0};
  bit ref_halted[3];
  int frames_sent = 0;
  int meas_sent = 0;
  int records[3];
  int drops[3];
  int stale_ok[3];
  int halts[3];

  function automatic logic [31:0] ring_field(logic [95:0] v, int r);
    return v[r*32+:32];
  endfunction

  function automatic void reference_take(int ring, int bytes, int frame_id, logic [31:0] status,
                                         logic [31:0] words[$], bit tc = 1'b0);
    rec_t rec;
    logic [31:0] size;
    logic [31:0] base;
    longint free;
    int total;
    size  = ring_field(reg_ring_size, ring);
    base  = ring_field(reg_ring_base, ring);
    free  = longint'(ring_field(reg_ring_rptr, ring)) - longint'(ref_iptr[ring]) - 4;
    total = 8 + 4 * ((bytes + 3) / 4);
    if (free < 0) free += size;
    rec.ring = ring;
    rec.bytes = bytes;
    rec.frame_id = frame_id;
    rec.tc = tc;
    rec.status = status;
    rec.words = words;
    rec.write = !ref_halted[ring] && size >= 8 && longint'(total) <= free;
    rec.start = ref_iptr[ring];
    rec.seq = ref_seq[ring];
    if (rec.write && status[9]) buf_errors_expected++;
    if (rec.write) begin
      logic [31:0] off;
      int left;
      int head_left;
      // a frame's payload from 8 bytes on and then its header, a measurement record in order
      head_left = ring < 2 ? 2 : 0;
      off  = ref_iptr[ring];
      if (head_left != 0) begin
        off += 8;
        if (off >= size) off -= size;
      end
      left = total / 4 - head_left;
      while (left > 0 || head_left > 0) begin
        logic [31:0] addr;
        int len;
        int page;
        int to_end;
        if (left == 0) begin
          off = ref_iptr[ring];
          left = head_left;
          head_left = 0;
        end
        addr = base + off;
        len = left < 16 ? left : 16;
        page = (4096 - int'(addr[11:0])) / 4;
        to_end = int'((size - off) / 4);
        if (page < len) len = page;
        if (to_end < len) len = to_end;
        if (len <= 0) begin
          $fatal(1, "reference burst of no length at offset %08h", off);
        end
        burst_addr_q.push_back(addr);
        burst_len_q.push_back(len);
        off += 4 * len;
        if (off == size) off = 0;
        left -= len;
      end
      off = ref_iptr[ring] + 32'(total);
      if (off >= size) off -= size;
      ref_iptr[ring] = off;
      ref_seq[ring]  = (ref_seq[ring] + 1) % 256;
    end
    rec.end_ptr = ref_iptr[ring];
    outcome_q[ring].push_back(rec);
  endfunction

  // sources; directed leaves the frame offers to the telecommand part
  bit traffic = 0;
  bit directed = 0;
  int meas_id = 1000;
  int free_slot[2];

  always @(posedge clk) begin
    if (fsy_frame_valid && dma_frame_ready && !directed) begin
      logic [31:0] words[$];
      logic [31:0] status;
      fill_slot(int'(fsy_frame_chan), int'(fsy_frame_slot), frames_sent, int'(fsy_frame_bytes),
                fsy_frame_status, words, status);
      reference_take(int'(fsy_frame_chan), int'(fsy_frame_bytes), frames_sent, status, words);
      frames_sent++;
      fsy_frame_valid <= 1'b0;
    end else if (!fsy_frame_valid && traffic && !directed && rng[4:3] == 2'b11) begin
      fsy_frame_valid  <= 1'b1;
      fsy_frame_chan   <= rng[8];
      fsy_frame_slot   <= rng[9];
      fsy_frame_bytes  <= 11'(8 + (rng[17:8] % 300));
      fsy_frame_status <= (rng ^ 32'hC0DE_0000) & ~32'h0000_0200;
    end
    if (meas_rec_valid && dma_meas_ready) begin
      logic [31:0] words[$];
      words.delete();
      for (int i = 0; i < 19; i++) words.push_back(payload_word(meas_id, i));
      reference_take(2, 76, meas_id, 32'd0, words);
      meas_id++;
      meas_rec_valid <= 1'b0;
    end else if (!meas_rec_valid && traffic && rng[15:11] == 5'd3) begin
      meas_rec_valid <= 1'b1;
      for (int i = 0; i < 19; i++) meas_rec_data[i*32+:32] <= payload_word(meas_id, i);
    end
  end

  // burst addresses in order, and every burst inside a ring
  bit strict_bursts = 1;
  int aw_outside = 0;
  function automatic bit in_some_ring(logic [31:0] addr, int beats);
    for (int r = 0; r < 3; r++) begin
      longint base = longint'(ring_field(reg_ring_base, r));
      longint size = longint'(ring_field(reg_ring_size, r));
      if (longint'(addr) >= base && longint'(addr) + 4 * beats <= base + size) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (awvalid && awready && !in_some_ring(awaddr, int'(awlen) + 1)) begin
      $error("burst at %08h of %0d beats outside every ring", awaddr, int'(awlen) + 1);
      aw_outside++;
      errors++;
    end
    if (awvalid && awready && strict_bursts) begin
      if (burst_addr_q.size() == 0) begin
        $error("burst at %08h not expected", awaddr);
        errors++;
      end else begin
        logic [31:0] a;
        int l;
        a = burst_addr_q.pop_front();
        l = burst_len_q.pop_front();
        if (a !== awaddr || l != int'(awlen) + 1) begin
          $error("burst %08h len %0d, expected %08h len %0d", awaddr, int'(awlen) + 1, a, l);
          errors++;
        end
      end
      if (awsize != 3'd2 || awburst != 2'd1 || awid != 4'd0 || awcache != 4'b0011 || awprot != 3'b000) begin
        $error("fixed AW fields wrong");
        errors++;
      end
    end
  end

  // record completion, pointer and memory contents
  always @(posedge clk) begin
    for (int r = 0; r < 3; r++) begin
      if (dma_evt_error[r]) halts[r]++;
      if (dma_evt_record[r] || dma_evt_drop[r]) begin
        rec_t rec;
        if (outcome_q[r].size() == 0) begin
          $error("ring %0d: completion without a record", r);
          errors++;
        end else begin
          // Drops at intake can overtake records still waiting for their B responses.
          int pick;
          pick = -1;
          for (int i = 0; i < outcome_q[r].size() && pick < 0; i++) begin
            if (outcome_q[r][i].write == dma_evt_record[r]) pick = i;
            else if ((ref_halted[r] || dma_ring_halted[r] || stale_ok[r] > 0) && dma_evt_drop[r])
              pick = i;
          end
          if (dma_evt_drop[r] && stale_ok[r] > 0) stale_ok[r]--;
          if (pick < 0) begin
            $error("ring %0d: %s with no such record expected", r,
                   dma_evt_record[r] ? "record" : "drop");
            errors++;
          end else begin
            rec = outcome_q[r][pick];
            outcome_q[r].delete(pick);
            if (dma_evt_record[r]) begin
              records[r]++;
              if (!rec.write) begin
                $error("ring %0d: record written, reference drops it", r);
                errors++;
              end
              if (strict_bursts && ring_field(dma_ring_wptr, r) !== rec.end_ptr) begin
                $error("ring %0d: wptr %08h, expected %08h", r, ring_field(dma_ring_wptr, r),
                       rec.end_ptr);
                errors++;
              end
              check_memory(rec);
            end else begin
              drops[r]++;
            end
          end
        end
      end
    end
  end

  task automatic check_memory(rec_t rec);
    logic [31:0] size;
    logic [31:0] base;
    int words;
    size  = ring_field(reg_ring_size, rec.ring);
    base  = ring_field(reg_ring_base, rec.ring);
    words = 2 + (rec.bytes + 3) / 4;
    for (int w = 0; w < words; w++) begin
      logic [31:0] expected;
      logic [31:0] got;
      logic [31:0] off;
      off = (rec.start + 4 * w) % size;
      if (w == 0) expected = {8'(rec.seq), 5'd0, rec.tc, 2'(rec.ring), 16'(rec.bytes)};
      else if (w == 1) expected = rec.status;
      else expected = rec.words[w-2];
      for (int b = 0; b < 4; b++)
      got[8*b+:8] = mem.exists(longint'(base + off) + b) ? mem[longint'(base+off)+b] : 8'hXX;
      if (got !== expected) begin
        $error("ring %0d record %0d word %0d: %08h, expected %08h", rec.ring, rec.frame_id, w, got,
               expected);
        errors++;
      end
    end
  endtask

  // one bit of one copy of a voted DMA register inverted from the testbench
  localparam int TMR_TARGETS = 25;
  task automatic flip_copy(int target, int copy, int b);
    case (target)
      0: case (copy)
          0: dut.u_ring.g_ring[0].u_wptr.copy0[b % $bits(dut.u_ring.g_ring[0].u_wptr.copy0)] = ~dut.u_ring.g_ring[0].u_wptr.copy0[b % $bits(dut.u_ring.g_ring[0].u_wptr.copy0)];
          1: dut.u_ring.g_ring[0].u_wptr.copy1[b % $bits(dut.u_ring.g_ring[0].u_wptr.copy1)] = ~dut.u_ring.g_ring[0].u_wptr.copy1[b % $bits(dut.u_ring.g_ring[0].u_wptr.copy1)];
          2: dut.u_ring.g_ring[0].u_wptr.copy2[b % $bits(dut.u_ring.g_ring[0].u_wptr.copy2)] = ~dut.u_ring.g_ring[0].u_wptr.copy2[b % $bits(dut.u_ring.g_ring[0].u_wptr.copy2)];
          default: ;
        endcase
      1: case (copy)
          0: dut.u_ring.g_ring[1].u_wptr.copy0[b % $bits(dut.u_ring.g_ring[1].u_wptr.copy0)] = ~dut.u_ring.g_ring[1].u_wptr.copy0[b % $bits(dut.u_ring.g_ring[1].u_wptr.copy0)];
          1: dut.u_ring.g_ring[1].u_wptr.copy1[b % $bits(dut.u_ring.g_ring[1].u_wptr.copy1)] = ~dut.u_ring.g_ring[1].u_wptr.copy1[b % $bits(dut.u_ring.g_ring[1].u_wptr.copy1)];
          2: dut.u_ring.g_ring[1].u_wptr.copy2[b % $bits(dut.u_ring.g_ring[1].u_wptr.copy2)] = ~dut.u_ring.g_ring[1].u_wptr.copy2[b % $bits(dut.u_ring.g_ring[1].u_wptr.copy2)];
          default: ;
        endcase
      2: case (copy)
          0: dut.u_ring.g_ring[2].u_wptr.copy0[b % $bits(dut.u_ring.g_ring[2].u_wptr.copy0)] = ~dut.u_ring.g_ring[2].u_wptr.copy0[b % $bits(dut.u_ring.g_ring[2].u_wptr.copy0)];
          1: dut.u_ring.g_ring[2].u_wptr.copy1[b % $bits(dut.u_ring.g_ring[2].u_wptr.copy1)] = ~dut.u_ring.g_ring[2].u_wptr.copy1[b % $bits(dut.u_ring.g_ring[2].u_wptr.copy1)];
          2: dut.u_ring.g_ring[2].u_wptr.copy2[b % $bits(dut.u_ring.g_ring[2].u_wptr.copy2)] = ~dut.u_ring.g_ring[2].u_wptr.copy2[b % $bits(dut.u_ring.g_ring[2].u_wptr.copy2)];
          default: ;
        endcase
      3: case (copy)
          0: dut.u_ring.g_ring[0].u_iptr.copy0[b % $bits(dut.u_ring.g_ring[0].u_iptr.copy0)] = ~dut.u_ring.g_ring[0].u_iptr.copy0[b % $bits(dut.u_ring.g_ring[0].u_iptr.copy0)];
          1: dut.u_ring.g_ring[0].u_iptr.copy1[b % $bits(dut.u_ring.g_ring[0].u_iptr.copy1)] = ~dut.u_ring.g_ring[0].u_iptr.copy1[b % $bits(dut.u_ring.g_ring[0].u_iptr.copy1)];
          2: dut.u_ring.g_ring[0].u_iptr.copy2[b % $bits(dut.u_ring.g_ring[0].u_iptr.copy2)] = ~dut.u_ring.g_ring[0].u_iptr.copy2[b % $bits(dut.u_ring.g_ring[0].u_iptr.copy2)];
          default: ;
        endcase
      4: case (copy)
          0: dut.u_ring.g_ring[1].u_iptr.copy0[b % $bits(dut.u_ring.g_ring[1].u_iptr.copy0)] = ~dut.u_ring.g_ring[1].u_iptr.copy0[b % $bits(dut.u_ring.g_ring[1].u_iptr.copy0)];
          1: dut.u_ring.g_ring[1].u_iptr.copy1[b % $bits(dut.u_ring.g_ring[1].u_iptr.copy1)] = ~dut.u_ring.g_ring[1].u_iptr.copy1[b % $bits(dut.u_ring.g_ring[1].u_iptr.copy1)];
          2: dut.u_ring.g_ring[1].u_iptr.copy2[b % $bits(dut.u_ring.g_ring[1].u_iptr.copy2)] = ~dut.u_ring.g_ring[1].u_iptr.copy2[b % $bits(dut.u_ring.g_ring[1].u_iptr.copy2)];
          default: ;
        endcase
      5: case (copy)
          0: dut.u_ring.g_ring[2].u_iptr.copy0[b % $bits(dut.u_ring.g_ring[2].u_iptr.copy0)] = ~dut.u_ring.g_ring[2].u_iptr.copy0[b % $bits(dut.u_ring.g_ring[2].u_iptr.copy0)];
          1: dut.u_ring.g_ring[2].u_iptr.copy1[b % $bits(dut.u_ring.g_ring[2].u_iptr.copy1)] = ~dut.u_ring.g_ring[2].u_iptr.copy1[b % $bits(dut.u_ring.g_ring[2].u_iptr.copy1)];
          2: dut.u_ring.g_ring[2].u_iptr.copy2[b % $bits(dut.u_ring.g_ring[2].u_iptr.copy2)] = ~dut.u_ring.g_ring[2].u_iptr.copy2[b % $bits(dut.u_ring.g_ring[2].u_iptr.copy2)];
          default: ;
        endcase
      6: case (copy)
          0: dut.u_aw_offset.copy0[b % $bits(dut.u_aw_offset.copy0)] = ~dut.u_aw_offset.copy0[b % $bits(dut.u_aw_offset.copy0)];
          1: dut.u_aw_offset.copy1[b % $bits(dut.u_aw_offset.copy1)] = ~dut.u_aw_offset.copy1[b % $bits(dut.u_aw_offset.copy1)];
          2: dut.u_aw_offset.copy2[b % $bits(dut.u_aw_offset.copy2)] = ~dut.u_aw_offset.copy2[b % $bits(dut.u_aw_offset.copy2)];
          default: ;
        endcase
      7: case (copy)
          0: dut.u_aw_addr.copy0[b % $bits(dut.u_aw_addr.copy0)] = ~dut.u_aw_addr.copy0[b % $bits(dut.u_aw_addr.copy0)];
          1: dut.u_aw_addr.copy1[b % $bits(dut.u_aw_addr.copy1)] = ~dut.u_aw_addr.copy1[b % $bits(dut.u_aw_addr.copy1)];
          2: dut.u_aw_addr.copy2[b % $bits(dut.u_aw_addr.copy2)] = ~dut.u_aw_addr.copy2[b % $bits(dut.u_aw_addr.copy2)];
          default: ;
        endcase
      8: case (copy)
          0: dut.u_queue.g_burst[0].u_bq_end.copy0[b % $bits(dut.u_queue.g_burst[0].u_bq_end.copy0)] = ~dut.u_queue.g_burst[0].u_bq_end.copy0[b % $bits(dut.u_queue.g_burst[0].u_bq_end.copy0)];
          1: dut.u_queue.g_burst[0].u_bq_end.copy1[b % $bits(dut.u_queue.g_burst[0].u_bq_end.copy1)] = ~dut.u_queue.g_burst[0].u_bq_end.copy1[b % $bits(dut.u_queue.g_burst[0].u_bq_end.copy1)];
          2: dut.u_queue.g_burst[0].u_bq_end.copy2[b % $bits(dut.u_queue.g_burst[0].u_bq_end.copy2)] = ~dut.u_queue.g_burst[0].u_bq_end.copy2[b % $bits(dut.u_queue.g_burst[0].u_bq_end.copy2)];
          default: ;
        endcase
      9: case (copy)
          0: dut.u_queue.g_burst[1].u_bq_end.copy0[b % $bits(dut.u_queue.g_burst[1].u_bq_end.copy0)] = ~dut.u_queue.g_burst[1].u_bq_end.copy0[b % $bits(dut.u_queue.g_burst[1].u_bq_end.copy0)];
          1: dut.u_queue.g_burst[1].u_bq_end.copy1[b % $bits(dut.u_queue.g_burst[1].u_bq_end.copy1)] = ~dut.u_queue.g_burst[1].u_bq_end.copy1[b % $bits(dut.u_queue.g_burst[1].u_bq_end.copy1)];
          2: dut.u_queue.g_burst[1].u_bq_end.copy2[b % $bits(dut.u_queue.g_burst[1].u_bq_end.copy2)] = ~dut.u_queue.g_burst[1].u_bq_end.copy2[b % $bits(dut.u_queue.g_burst[1].u_bq_end.copy2)];
          default: ;
        endcase
      10: case (copy)
          0: dut.u_queue.g_burst[2].u_bq_end.copy0[b % $bits(dut.u_queue.g_burst[2].u_bq_end.copy0)] = ~dut.u_queue.g_burst[2].u_bq_end.copy0[b % $bits(dut.u_queue.g_burst[2].u_bq_end.copy0)];
          1: dut.u_queue.g_burst[2].u_bq_end.copy1[b % $bits(dut.u_queue.g_burst[2].u_bq_end.copy1)] = ~dut.u_queue.g_burst[2].u_bq_end.copy1[b % $bits(dut.u_queue.g_burst[2].u_bq_end.copy1)];
          2: dut.u_queue.g_burst[2].u_bq_end.copy2[b % $bits(dut.u_queue.g_burst[2].u_bq_end.copy2)] = ~dut.u_queue.g_burst[2].u_bq_end.copy2[b % $bits(dut.u_queue.g_burst[2].u_bq_end.copy2)];
          default: ;
        endcase
      11: case (copy)
          0: dut.u_queue.g_burst[3].u_bq_end.copy0[b % $bits(dut.u_queue.g_burst[3].u_bq_end.copy0)] = ~dut.u_queue.g_burst[3].u_bq_end.copy0[b % $bits(dut.u_queue.g_burst[3].u_bq_end.copy0)];
          1: dut.u_queue.g_burst[3].u_bq_end.copy1[b % $bits(dut.u_queue.g_burst[3].u_bq_end.copy1)] = ~dut.u_queue.g_burst[3].u_bq_end.copy1[b % $bits(dut.u_queue.g_burst[3].u_bq_end.copy1)];
          2: dut.u_queue.g_burst[3].u_bq_end.copy2[b % $bits(dut.u_queue.g_burst[3].u_bq_end.copy2)] = ~dut.u_queue.g_burst[3].u_bq_end.copy2[b % $bits(dut.u_queue.g_burst[3].u_bq_end.copy2)];
          default: ;
        endcase
      12: case (copy)
          0: dut.u_queue.g_burst[0].u_len.copy0[b % $bits(dut.u_queue.g_burst[0].u_len.copy0)] = ~dut.u_queue.g_burst[0].u_len.copy0[b % $bits(dut.u_queue.g_burst[0].u_len.copy0)];
          1: dut.u_queue.g_burst[0].u_len.copy1[b % $bits(dut.u_queue.g_burst[0].u_len.copy1)] = ~dut.u_queue.g_burst[0].u_len.copy1[b % $bits(dut.u_queue.g_burst[0].u_len.copy1)];
          2: dut.u_queue.g_burst[0].u_len.copy2[b % $bits(dut.u_queue.g_burst[0].u_len.copy2)] = ~dut.u_queue.g_burst[0].u_len.copy2[b % $bits(dut.u_queue.g_burst[0].u_len.copy2)];
          default: ;
        endcase
      13: case (copy)
          0: dut.u_queue.g_burst[1].u_len.copy0[b % $bits(dut.u_queue.g_burst[1].u_len.copy0)] = ~dut.u_queue.g_burst[1].u_len.copy0[b % $bits(dut.u_queue.g_burst[1].u_len.copy0)];
          1: dut.u_queue.g_burst[1].u_len.copy1[b % $bits(dut.u_queue.g_burst[1].u_len.copy1)] = ~dut.u_queue.g_burst[1].u_len.copy1[b % $bits(dut.u_queue.g_burst[1].u_len.copy1)];
          2: dut.u_queue.g_burst[1].u_len.copy2[b % $bits(dut.u_queue.g_burst[1].u_len.copy2)] = ~dut.u_queue.g_burst[1].u_len.copy2[b % $bits(dut.u_queue.g_burst[1].u_len.copy2)];
          default: ;
        endcase
      14: case (copy)
          0: dut.u_queue.g_burst[2].u_len.copy0[b % $bits(dut.u_queue.g_burst[2].u_len.copy0)] = ~dut.u_queue.g_burst[2].u_len.copy0[b % $bits(dut.u_queue.g_burst[2].u_len.copy0)];
          1: dut.u_queue.g_burst[2].u_len.copy1[b % $bits(dut.u_queue.g_burst[2].u_len.copy1)] = ~dut.u_queue.g_burst[2].u_len.copy1[b % $bits(dut.u_queue.g_burst[2].u_len.copy1)];
          2: dut.u_queue.g_burst[2].u_len.copy2[b % $bits(dut.u_queue.g_burst[2].u_len.copy2)] = ~dut.u_queue.g_burst[2].u_len.copy2[b % $bits(dut.u_queue.g_burst[2].u_len.copy2)];
          default: ;
        endcase
      15: case (copy)
          0: dut.u_queue.g_burst[3].u_len.copy0[b % $bits(dut.u_queue.g_burst[3].u_len.copy0)] = ~dut.u_queue.g_burst[3].u_len.copy0[b % $bits(dut.u_queue.g_burst[3].u_len.copy0)];
          1: dut.u_queue.g_burst[3].u_len.copy1[b % $bits(dut.u_queue.g_burst[3].u_len.copy1)] = ~dut.u_queue.g_burst[3].u_len.copy1[b % $bits(dut.u_queue.g_burst[3].u_len.copy1)];
          2: dut.u_queue.g_burst[3].u_len.copy2[b % $bits(dut.u_queue.g_burst[3].u_len.copy2)] = ~dut.u_queue.g_burst[3].u_len.copy2[b % $bits(dut.u_queue.g_burst[3].u_len.copy2)];
          default: ;
        endcase
      16: case (copy)
          0: dut.u_queue.u_owed.copy0[b % $bits(dut.u_queue.u_owed.copy0)] = ~dut.u_queue.u_owed.copy0[b % $bits(dut.u_queue.u_owed.copy0)];
          1: dut.u_queue.u_owed.copy1[b % $bits(dut.u_queue.u_owed.copy1)] = ~dut.u_queue.u_owed.copy1[b % $bits(dut.u_queue.u_owed.copy1)];
          2: dut.u_queue.u_owed.copy2[b % $bits(dut.u_queue.u_owed.copy2)] = ~dut.u_queue.u_owed.copy2[b % $bits(dut.u_queue.u_owed.copy2)];
          default: ;
        endcase
      17: case (copy)
          0: dut.u_queue.u_outstanding.copy0[b % $bits(dut.u_queue.u_outstanding.copy0)] = ~dut.u_queue.u_outstanding.copy0[b % $bits(dut.u_queue.u_outstanding.copy0)];
          1: dut.u_queue.u_outstanding.copy1[b % $bits(dut.u_queue.u_outstanding.copy1)] = ~dut.u_queue.u_outstanding.copy1[b % $bits(dut.u_queue.u_outstanding.copy1)];
          2: dut.u_queue.u_outstanding.copy2[b % $bits(dut.u_queue.u_outstanding.copy2)] = ~dut.u_queue.u_outstanding.copy2[b % $bits(dut.u_queue.u_outstanding.copy2)];
          default: ;
        endcase
      18: case (copy)
          0: dut.u_queue.u_w_beat.copy0[b % $bits(dut.u_queue.u_w_beat.copy0)] = ~dut.u_queue.u_w_beat.copy0[b % $bits(dut.u_queue.u_w_beat.copy0)];
          1: dut.u_queue.u_w_beat.copy1[b % $bits(dut.u_queue.u_w_beat.copy1)] = ~dut.u_queue.u_w_beat.copy1[b % $bits(dut.u_queue.u_w_beat.copy1)];
          2: dut.u_queue.u_w_beat.copy2[b % $bits(dut.u_queue.u_w_beat.copy2)] = ~dut.u_queue.u_w_beat.copy2[b % $bits(dut.u_queue.u_w_beat.copy2)];
          default: ;
        endcase
      19: case (copy)
          0: dut.u_aw_words_left.copy0[b % $bits(dut.u_aw_words_left.copy0)] = ~dut.u_aw_words_left.copy0[b % $bits(dut.u_aw_words_left.copy0)];
          1: dut.u_aw_words_left.copy1[b % $bits(dut.u_aw_words_left.copy1)] = ~dut.u_aw_words_left.copy1[b % $bits(dut.u_aw_words_left.copy1)];
          2: dut.u_aw_words_left.copy2[b % $bits(dut.u_aw_words_left.copy2)] = ~dut.u_aw_words_left.copy2[b % $bits(dut.u_aw_words_left.copy2)];
          default: ;
        endcase
      20: case (copy)
          0: dut.u_queue.u_bq_wr_ptr.copy0[b % $bits(dut.u_queue.u_bq_wr_ptr.copy0)] = ~dut.u_queue.u_bq_wr_ptr.copy0[b % $bits(dut.u_queue.u_bq_wr_ptr.copy0)];
          1: dut.u_queue.u_bq_wr_ptr.copy1[b % $bits(dut.u_queue.u_bq_wr_ptr.copy1)] = ~dut.u_queue.u_bq_wr_ptr.copy1[b % $bits(dut.u_queue.u_bq_wr_ptr.copy1)];
          2: dut.u_queue.u_bq_wr_ptr.copy2[b % $bits(dut.u_queue.u_bq_wr_ptr.copy2)] = ~dut.u_queue.u_bq_wr_ptr.copy2[b % $bits(dut.u_queue.u_bq_wr_ptr.copy2)];
          default: ;
        endcase
      21: case (copy)
          0: dut.u_queue.u_bq_rd_ptr.copy0[b % $bits(dut.u_queue.u_bq_rd_ptr.copy0)] = ~dut.u_queue.u_bq_rd_ptr.copy0[b % $bits(dut.u_queue.u_bq_rd_ptr.copy0)];
          1: dut.u_queue.u_bq_rd_ptr.copy1[b % $bits(dut.u_queue.u_bq_rd_ptr.copy1)] = ~dut.u_queue.u_bq_rd_ptr.copy1[b % $bits(dut.u_queue.u_bq_rd_ptr.copy1)];
          2: dut.u_queue.u_bq_rd_ptr.copy2[b % $bits(dut.u_queue.u_bq_rd_ptr.copy2)] = ~dut.u_queue.u_bq_rd_ptr.copy2[b % $bits(dut.u_queue.u_bq_rd_ptr.copy2)];
          default: ;
        endcase
      22: case (copy)
          0: dut.u_queue.u_len_wr_ptr.copy0[b % $bits(dut.u_queue.u_len_wr_ptr.copy0)] = ~dut.u_queue.u_len_wr_ptr.copy0[b % $bits(dut.u_queue.u_len_wr_ptr.copy0)];
          1: dut.u_queue.u_len_wr_ptr.copy1[b % $bits(dut.u_queue.u_len_wr_ptr.copy1)] = ~dut.u_queue.u_len_wr_ptr.copy1[b % $bits(dut.u_queue.u_len_wr_ptr.copy1)];
          2: dut.u_queue.u_len_wr_ptr.copy2[b % $bits(dut.u_queue.u_len_wr_ptr.copy2)] = ~dut.u_queue.u_len_wr_ptr.copy2[b % $bits(dut.u_queue.u_len_wr_ptr.copy2)];
          default: ;
        endcase
      23: case (copy)
          0: dut.u_queue.u_len_rd_ptr.copy0[b % $bits(dut.u_queue.u_len_rd_ptr.copy0)] = ~dut.u_queue.u_len_rd_ptr.copy0[b % $bits(dut.u_queue.u_len_rd_ptr.copy0)];
          1: dut.u_queue.u_len_rd_ptr.copy1[b % $bits(dut.u_queue.u_len_rd_ptr.copy1)] = ~dut.u_queue.u_len_rd_ptr.copy1[b % $bits(dut.u_queue.u_len_rd_ptr.copy1)];
          2: dut.u_queue.u_len_rd_ptr.copy2[b % $bits(dut.u_queue.u_len_rd_ptr.copy2)] = ~dut.u_queue.u_len_rd_ptr.copy2[b % $bits(dut.u_queue.u_len_rd_ptr.copy2)];
          default: ;
        endcase
      24: case (copy)
          0: dut.u_queue.u_len_count.copy0[b % $bits(dut.u_queue.u_len_count.copy0)] = ~dut.u_queue.u_len_count.copy0[b % $bits(dut.u_queue.u_len_count.copy0)];
          1: dut.u_queue.u_len_count.copy1[b % $bits(dut.u_queue.u_len_count.copy1)] = ~dut.u_queue.u_len_count.copy1[b % $bits(dut.u_queue.u_len_count.copy1)];
          2: dut.u_queue.u_len_count.copy2[b % $bits(dut.u_queue.u_len_count.copy2)] = ~dut.u_queue.u_len_count.copy2[b % $bits(dut.u_queue.u_len_count.copy2)];
          default: ;
        endcase
      default: ;
    endcase
  endtask

  // telecommand pieces: the wait pulse follows the take of a piece, and a
  // waiting piece's slot is never returned
  logic take_tc_q = 1'b0;
  logic [1:0] take_index_q = '0;
  int tc_waits = 0;
  bit tc_waiting[2][2];

  always @(posedge clk) begin
    take_tc_q <= fsy_frame_valid && dma_frame_ready && fsy_frame_tc;
    take_index_q <= {fsy_frame_chan, fsy_frame_slot};
    if (dma_frame_wait) begin
      tc_waits++;
      if (!take_tc_q) begin
        $error("wait pulse without a telecommand piece taken in the cycle before");
        errors++;
      end
    end
    if (dma_frame_done && tc_waiting[dma_frame_done_chan][dma_frame_done_slot]) begin
      $error("slot %0d of channel %0d returned while its piece waits", dma_frame_done_slot,
             dma_frame_done_chan);
      errors++;
    end
  end

  // One piece of a CLTU in a slot, offered until the DMA keeps it. The CRC
  // offered is the one of the slot's octets, or a wrong one when corrupt is
  // set, which the DMA must report as a buffer error. A piece that waits is
  // offered again after a frame of the other channel when frame_between is
  // set, as frame sync passes over a waiting channel. The number of waits
  // comes back in waits.
  int piece_id = 5000;

  task automatic offer_piece(int chan, int slot, int bytes, logic [31:0] status, bit corrupt,
                             bit frame_between, output int waits);
    logic [7:0] octets[];
    logic [31:0] words[$];
    logic [15:0] crc;
    octets = new[bytes];
    for (int i = 0; i < bytes; i++) octets[i] = 8'(payload_word(piece_id, i / 4) >> (8 * (i % 4)));
    crc = crc16(octets, bytes);
    if (corrupt) crc ^= 16'h0100;
    words.delete();
    for (int w = 0; w < (bytes + 3) / 4; w++) begin
      logic [31:0] v = 32'h0;
      for (int b = 0; b < 4; b++) if (4 * w + b < bytes) v[8*b+:8] = octets[4*w+b];
      words.push_back(v);
    end
    offer_slot_words(chan, slot, bytes, status, crc, words, corrupt, frame_between, waits);
  endtask

  task automatic offer_slot_words(int chan, int slot, int bytes, logic [31:0] status,
                                  logic [15:0] crc, logic [31:0] words[$], bit corrupt,
                                  bit frame_between, output int waits);
    for (int w = 0; w < 256; w++) slot_data[chan][slot][w] = w < words.size() ? words[w] : 32'h0;
    waits = 0;
    tc_waiting[chan][slot] = 1;
    forever begin
      fsy_frame_valid  <= 1'b1;
      fsy_frame_chan   <= 1'(chan);
      fsy_frame_slot   <= 1'(slot);
      fsy_frame_bytes  <= 11'(bytes);
      fsy_frame_status <= status;
      fsy_frame_crc    <= crc;
      fsy_frame_tc     <= 1'b1;
      do @(posedge clk); while (!dma_frame_ready);
      fsy_frame_valid <= 1'b0;
      fsy_frame_tc    <= 1'b0;
      @(posedge clk);
      if (!dma_frame_wait) break;
      waits++;
      if (frame_between) offer_frame(1 - chan, 0, 40);
    end
    tc_waiting[chan][slot] = 0;
    reference_take(chan, bytes, piece_id, corrupt ? status | 32'h0000_0200 : status, words, 1'b1);
    piece_id++;
  endtask

  task automatic offer_frame(int chan, int slot, int bytes);
    logic [31:0] words[$];
    logic [31:0] status;
    fsy_frame_valid  <= 1'b1;
    fsy_frame_chan   <= 1'(chan);
    fsy_frame_slot   <= 1'(slot);
    fsy_frame_bytes  <= 11'(bytes);
    fsy_frame_status <= 32'h0000_0003;
    fsy_frame_crc    <= 16'h0000;
    fsy_frame_tc     <= 1'b0;
    do @(posedge clk); while (!dma_frame_ready);
    fill_slot(chan, slot, frames_sent, bytes, 32'h0000_0003, words, status);
    reference_take(chan, bytes, frames_sent, status, words);
    frames_sent++;
    fsy_frame_valid <= 1'b0;
    @(posedge clk);
    if (dma_frame_wait) begin
      $error("frame handed back as a waiting piece");
      errors++;
    end
  endtask

  // the same bit of all three copies of the next burst offset, beyond what the vote repairs
  task automatic flip_offset_all(int b);
    dut.u_aw_offset.copy0[b] = ~dut.u_aw_offset.copy0[b];
    dut.u_aw_offset.copy1[b] = ~dut.u_aw_offset.copy1[b];
    dut.u_aw_offset.copy2[b] = ~dut.u_aw_offset.copy2[b];
  endtask

  task automatic wait_idle();
    do
      @(posedge clk);
    while (!(dma_idle && b_q_resp.size() == 0 && (reg_dma_stop || !fsy_frame_valid && !meas_rec_valid)));
    repeat (10) @(posedge clk);
  endtask

  task automatic consume_all();
    for (int r = 0; r < 3; r++) reg_ring_rptr[r*32+:32] = ring_field(dma_ring_wptr, r);
  endtask

  task automatic ring_init(int r);
    @(posedge clk);
    reg_ring_init[r] <= 1'b1;
    ref_iptr[r] = 0;
    ref_seq[r] = 0;
    ref_halted[r] = 0;
    reg_ring_rptr[r*32+:32] = 0;
    @(posedge clk);
    reg_ring_init[r] <= 1'b0;
  endtask

  initial begin
    reg_ring_base = {32'h3000_0FE0, 32'h2000_0000, 32'h1000_0F00};
    reg_ring_size = {32'h0000_0200, 32'h0000_0800, 32'h0000_0400};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    reg_dma_enable <= 1'b1;

    // traffic with rings filling and wrapping, software reading now and then
    for (int round = 0; round < 12; round++) begin
      traffic = 1;
      repeat (3000) @(posedge clk);
      traffic = 0;
      wait_idle();
      if (round % 3 != 2) consume_all();
    end
    $display("traffic: records %0d %0d %0d, drops %0d %0d %0d", records[0], records[1], records[2],
             drops[0], drops[1], drops[2]);
    if (drops[0] == 0 || records[0] < 10 || records[2] == 0) begin
      $error("traffic did not fill and wrap the rings");
      errors++;
    end

    // SLVERR then DECERR halt ring 1, the others carry on
    consume_all();
    for (int kind = 0; kind < 2; kind++) begin
      err_lo   = 32'h2000_0000;
      err_hi   = 32'h2000_07FF;
      err_resp = kind == 0 ? 2'b10 : 2'b11;
      traffic  = 1;
      repeat (200) @(posedge clk);
      while (!dma_ring_halted[1]) @(posedge clk);
      ref_halted[1] = 1;
      repeat (2000) @(posedge clk);
      traffic = 0;
      wait_idle();
      err_lo = 32'hFFFF_FFFF;
      err_hi = 32'h0;
      if (!dma_ring_halted[1] || halts[1] != kind + 1) begin
        $error("ring 1 not halted once by error response %0d", kind);
        errors++;
      end
      if (ring_field(dma_ring_wptr, 0) == 0 && records[0] == 0) begin
        $error("ring 0 stopped by ring 1's error");
        errors++;
      end
      ring_init(1);
      consume_all();
    end

    // stop: bursts finish, no new record, idle stays
    traffic = 1;
    repeat (1500) @(posedge clk);
    reg_dma_stop <= 1'b1;
    do @(posedge clk); while (!dma_idle);
    begin
      int aw_at_idle;
      aw_at_idle = aw_seen;
      repeat (2000) @(posedge clk);
      if (aw_seen != aw_at_idle || !dma_idle) begin
        $error("DMA issued a burst while stopped");
        errors++;
      end
      if (b_q_resp.size() != 0 || w_beats_left != 0) begin
        $error("idle with writes outstanding");
        errors++;
      end
    end
    reg_dma_stop <= 1'b0;
    repeat (1000) @(posedge clk);
    traffic = 0;
    wait_idle();
    // buffer errors: a byte of a checked frame inverted in its slot before the DMA reads it
    consume_all();
    traffic = 1;
    for (int i = 0; i < 24; i++) begin
      corrupt_next = int'(rng[17:8]);
      while (corrupt_next >= 0) @(posedge clk);
      repeat (int'(rng[7:0])) @(posedge clk);
      if (i % 6 == 5) begin
        traffic = 0;
        wait_idle();
        consume_all();
        traffic = 1;
      end
    end
    traffic = 0;
    wait_idle();
    $display("buffer errors: %0d, expected %0d", buf_errors, buf_errors_expected);
    if (buf_errors != buf_errors_expected || buf_errors_expected == 0) begin
      $error("buffer error pulses %0d, expected %0d", buf_errors, buf_errors_expected);
      errors++;
    end

    // a slot bit flipped just after the DMA has read its word
    consume_all();
    traffic = 1;
    for (int i = 0; i < 24; i++) begin
      flip_after_read = 1 + int'(rng[0]);
      while (flip_after_read != 0) @(posedge clk);
      repeat (int'(rng[7:0])) @(posedge clk);
      if (i % 6 == 5) begin
        traffic = 0;
        wait_idle();
        consume_all();
        traffic = 1;
      end
    end
    traffic = 0;
    wait_idle();
    $display("slot bits flipped after their read: %0d, buffer errors %0d", flips_after_read, buf_errors);
    if (buf_errors != buf_errors_expected) begin
      $error("buffer error pulses %0d after flips behind the read, expected %0d", buf_errors, buf_errors_expected);
      errors++;
    end

    // one bit of one copy of a pointer, address or count at a time, with records flowing
    consume_all();
    begin
      automatic int flips = 0;
      automatic int records_before = records[0] + records[1] + records[2];
      traffic = 1;
      // every copy of every voted register, four times, at random cycles and bits
      for (int round = 0; round < 4; round++) begin
        for (int target = 0; target < TMR_TARGETS; target++) begin
          for (int copy = 0; copy < 3; copy++) begin
            repeat (1 + int'(rng[7:0])) @(posedge clk);
            #1 flip_copy(target, copy, int'(rng[27:22]));
            flips++;
          end
        end
        traffic = 0;
        wait_idle();
        consume_all();
        traffic = 1;
      end
      traffic = 0;
      wait_idle();
      $display("voted copies: %0d flips, %0d records", flips,
               records[0] + records[1] + records[2] - records_before);
      if (records[0] + records[1] + records[2] - records_before < 50) begin
        $error("too few records while the copies were flipped");
        errors++;
      end
    end
    for (int r = 0; r < 3; r++) begin
      if (outcome_q[r].size() != 0 || dma_ring_halted[r]) begin
        $error("ring %0d: %0d records open, halted %0b after the voted-copy flips", r,
               outcome_q[r].size(), dma_ring_halted[r]);
        errors++;
      end
    end

    // a ring initialized while one of its records is being issued drops that record
    consume_all();
    traffic = 1;
    begin
      automatic int ring_hit;
      automatic int drops_before;
      do @(posedge clk);
      while (!(dut.rec_state == 4'b0100 && dut.aw_words_left > 16 && !dut.aw_valid &&
               dut.aw_ring != 2'd2));
      traffic = 0;
      ring_hit = int'(dut.aw_ring);
      drops_before = drops[ring_hit];
      strict_bursts = 0;
      stale_ok[ring_hit] = outcome_q[ring_hit].size();
      ring_init(ring_hit);
      wait_idle();
      if (dma_ring_halted[ring_hit] || drops[ring_hit] == drops_before ||
          outcome_q[ring_hit].size() != 0) begin
        $error("ring %0d init in flight: halted %0b, %0d drops, %0d records open", ring_hit,
               dma_ring_halted[ring_hit], drops[ring_hit] - drops_before,
               outcome_q[ring_hit].size());
        errors++;
      end
      stale_ok[ring_hit] = 0;
    end
    burst_addr_q.delete();
    burst_len_q.delete();
    strict_bursts = 1;

    // a parity error on ring 1's registers halts it for good
    consume_all();
    strict_bursts = 0;
    traffic = 1;
    repeat (800) @(posedge clk);
    begin
      automatic int halts_before = halts[1];
      ref_halted[1] = 1;
      reg_ring_par_err[1] <= 1'b1;
      repeat (5) @(posedge clk);
      reg_ring_par_err[1] <= 1'b0;
      repeat (1500) @(posedge clk);
      traffic = 0;
      wait_idle();
      if (!dma_ring_halted[1] || !dma_ring_par_halt[1] || dma_ring_range_halt[1] ||
          halts[1] != halts_before + 1) begin
        $error("parity halt of ring 1: halted %0b parity %0b range %0b, %0d error pulses",
               dma_ring_halted[1], dma_ring_par_halt[1], dma_ring_range_halt[1],
               halts[1] - halts_before);
        errors++;
      end
    end
    ring_init(1);
    burst_addr_q.delete();
    burst_len_q.delete();
    strict_bursts = 1;
    #1;
    if (dma_ring_par_halt[1]) begin
      $error("ring init left the parity halt");
      errors++;
    end

    // all copies of the next burst offset upset: the range check halts the ring
    consume_all();
    strict_bursts = 0;
    traffic = 1;
    begin
      int ring_hit;
      do @(posedge clk);
      while (!(dut.rec_state == 4'b0100 && dut.aw_words_left > 16 && !dut.aw_valid));
      ring_hit = int'(dut.aw_ring);
      ref_halted[ring_hit] = 1;
      #1 flip_offset_all(24);
      repeat (1500) @(posedge clk);
      traffic = 0;
      wait_idle();
      if (!dma_ring_halted[ring_hit] || !dma_ring_range_halt[ring_hit]) begin
        $error("range check: ring %0d halted %0b range %0b", ring_hit, dma_ring_halted[ring_hit],
               dma_ring_range_halt[ring_hit]);
        errors++;
      end
      ring_init(ring_hit);
    end
    burst_addr_q.delete();
    burst_len_q.delete();
    strict_bursts = 1;

    // illegal record state: owed beats drained, rings in flight halted, and
    // the DMA idle within DRAIN_BOUND cycles of dma_illegal at the short
    // stalls. Upsets land in mid-burst, on a pending AW and in a random cycle.
    short_stalls = 1;
    for (int upset = 0; upset < 9; upset++) begin
      logic [31:0] wptr_before[3];
      automatic int zero_before = zero_beats;
      automatic int owed_at_upset;
      automatic int drain_cycles = 0;
      automatic int state_bit = int'(rng[2:0]) % 4;
      consume_all();
      traffic = 1;
      repeat (50 + int'(rng[8:0])) @(posedge clk);
      case (upset % 3)
        0: do @(posedge clk); while (!(wvalid && dut.u_queue.w_beat != 0 && dut.outstanding >= 2));
        1: do @(posedge clk); while (!(awvalid && !awready));
        default: @(posedge clk);
      endcase
      #1;
      owed_at_upset = int'(dut.owed);
      strict_bursts = 0;
      for (int r = 0; r < 3; r++) ref_halted[r] = 1;
      dut.rec_state[state_bit] = ~dut.rec_state[state_bit];
      traffic = 0;
      reg_dma_stop <= 1'b1;
      // a record whose last response meets the detection edge still completes
      @(posedge clk);
      #1;
      for (int r = 0; r < 3; r++) wptr_before[r] = ring_field(dma_ring_wptr, r);
      if (!dma_illegal) begin
        $error("upset %0d: no illegal-state pulse", upset);
        errors++;
      end
      while (!dma_idle && drain_cycles <= DRAIN_BOUND) begin
        @(posedge clk);
        #1;
        drain_cycles++;
      end
      if (drain_cycles > DRAIN_BOUND) begin
        $error("upset %0d: not idle %0d cycles after dma_illegal", upset, DRAIN_BOUND);
        errors++;
      end
      wait_idle();
      if (owed_at_upset > 2 && zero_beats == zero_before) begin
        $error("upset %0d: no owed beat was drained with zero strobes", upset);
        errors++;
      end
      if (w_beats_left != 0 || aw_q_addr.size() != 0 || b_q_resp.size() != 0) begin
        $error("upset %0d: idle with %0d beats and %0d responses owed", upset, w_beats_left,
               b_q_resp.size());
        errors++;
      end
      for (int r = 0; r < 3; r++) begin
        if (dma_ring_halted[r] && ring_field(dma_ring_wptr, r) !== wptr_before[r]) begin
          $error("upset %0d: ring %0d halted by the drain, write pointer moved", upset, r);
          errors++;
        end
        if (outcome_q[r].size() != 0) begin
          $error("upset %0d: ring %0d: %0d records never completed after the drain", upset, r,
                 outcome_q[r].size());
          errors++;
        end
      end
      $display("drain %0d: state bit %0d, %0d beats owed, idle %0d cycles after dma_illegal, halted %b, %0d zero-strobe beats",
               upset, state_bit, owed_at_upset, drain_cycles, dma_ring_halted, zero_beats - zero_before);
      for (int r = 0; r < 3; r++) ring_init(r);
      reg_dma_stop <= 1'b0;
      burst_addr_q.delete();
      burst_len_q.delete();
      strict_bursts = 1;
    end
    short_stalls = 0;

    // telecommand pieces: header mark and CRC check
    traffic = 0;
    wait_idle();
    directed = 1;
    for (int r = 0; r < 3; r++) ring_init(r);
    begin
      logic [7:0] check[];
      int waits;
      int buf_before;
      int drops_before;
      int records_before[3];
      logic [31:0] word0;

      // the testbench CRC against the CRC-16-CCITT check value of "123456789"
      check = new[9];
      for (int i = 0; i < 9; i++) check[i] = 8'h31 + 8'(i);
      if (crc16(check, 9) !== 16'h29B1) begin
        $error("testbench CRC %04h, expected 29B1", crc16(check, 9));
        errors++;
      end

      // The example piece of the telecommand specification: 14 octets
      // 18 20 00 0D 00 C0 00 11 22 33 44 55 66 77, CRC 0x0FB4, status
      // 0x00019802. Its record is 0x0004000E, the status, then the words.
      buf_before = buf_errors;
      offer_slot_words(0, 0, 14, 32'h0001_9802, 16'h0FB4,
                       '{32'h0D00_2018, 32'h1100_C000, 32'h5544_3322, 32'h0000_7766}, 1'b0, 1'b0,
                       waits);
      wait_idle();
      word0 = {mem[32'h1000_0F03], mem[32'h1000_0F02], mem[32'h1000_0F01], mem[32'h1000_0F00]};
      if (word0 !== 32'h0004_000E || waits != 0 || buf_errors != buf_before) begin
        $error("example piece: word 0 %08h, expected 0004000E, %0d waits, %0d buffer errors",
               word0, waits, buf_errors - buf_before);
        errors++;
      end

      // pieces with an odd codeblock count and with an even one, each with
      // the right CRC and then a wrong one
      offer_piece(0, 1, 14, 32'h1000_8003, 1'b0, 1'b0, waits);
      offer_piece(0, 0, 14, 32'h2100_8802, 1'b0, 1'b0, waits);
      offer_piece(1, 0, 7, 32'h3000_8101, 1'b1, 1'b0, waits);
      offer_piece(1, 1, 7, 32'h3100_8102, 1'b1, 1'b0, waits);
      wait_idle();
      if (buf_errors - buf_before != 2) begin
        $error("telecommand buffer errors %0d, expected 2", buf_errors - buf_before);
        errors++;
      end

      // ring 0 filled to 96 bytes of room: a piece of 91 octets (a record of
      // 100 bytes) waits, while a frame of channel 1 and measurement records
      // are written, and is kept once software frees the ring
      consume_all();
      for (int i = 0; i < 3; i++) offer_frame(0, i % 2, 300);
      wait_idle();
      drops_before = drops[0];
      records_before = records;
      traffic = 1;
      fork
        offer_piece(0, 1, 91, 32'h4000_880D, 1'b0, 1'b1, waits);
        begin
          repeat (4000) @(posedge clk);
          if (records[0] != records_before[0] || drops[0] != drops_before) begin
            $error("waiting piece written or dropped: %0d records, %0d drops",
                   records[0] - records_before[0], drops[0] - drops_before);
            errors++;
          end
          reg_ring_rptr[31:0] <= ring_field(dma_ring_wptr, 0);
        end
      join
      traffic = 0;
      wait_idle();
      $display("telecommand wait: %0d waits, records %0d %0d %0d meanwhile", waits,
               records[0] - records_before[0], records[1] - records_before[1],
               records[2] - records_before[2]);
      if (waits < 2 || records[0] != records_before[0] + 1 || drops[0] != drops_before ||
          records[1] - records_before[1] < 2 || records[2] == records_before[2]) begin
        $error("telecommand wait: %0d waits, %0d %0d %0d records, %0d drops on ring 0", waits,
               records[0] - records_before[0], records[1] - records_before[1],
               records[2] - records_before[2], drops[0] - drops_before);
        errors++;
      end

      // a piece waits while the DMA is stopped, as frames do
      consume_all();
      reg_dma_stop <= 1'b1;
      wait_idle();
      fork
        offer_piece(1, 0, 21, 32'h5000_8103, 1'b0, 1'b0, waits);
        begin
          repeat (300) @(posedge clk);
          if (!fsy_frame_valid) begin
            $error("piece taken while the DMA was stopped");
            errors++;
          end
          reg_dma_stop <= 1'b0;
        end
      join
      wait_idle();

      // a halted ring drops a piece and returns its slot
      drops_before = drops[1];
      ref_halted[1] = 1;
      reg_ring_par_err[1] <= 1'b1;
      repeat (3) @(posedge clk);
      offer_piece(1, 1, 14, 32'h5100_8102, 1'b0, 1'b0, waits);
      reg_ring_par_err[1] <= 1'b0;
      wait_idle();
      if (drops[1] != drops_before + 1 || waits != 0) begin
        $error("piece on a halted ring: %0d drops, %0d waits", drops[1] - drops_before, waits);
        errors++;
      end
      ring_init(1);
    end
    directed = 0;

    // records flow again after the faults
    consume_all();
    traffic = 1;
    repeat (3000) @(posedge clk);
    traffic = 0;
    wait_idle();
    if (axi_chk.errors != 0 || aw_outside != 0) begin
      $error("AXI checker %0d errors, %0d bursts outside the rings", axi_chk.errors, aw_outside);
      errors++;
    end
    for (int r = 0; r < 3; r++) begin
      if (outcome_q[r].size() != 0) begin
        $error("ring %0d: %0d records never completed", r, outcome_q[r].size());
        errors++;
      end
    end
    $display("total: frames %0d, measurements %0d, records %0d %0d %0d, drops %0d %0d %0d",
             frames_sent, meas_id - 1000, records[0], records[1], records[2], drops[0], drops[1],
             drops[2]);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
