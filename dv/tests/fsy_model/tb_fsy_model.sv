// Frame sync against the back-end reference model, with a testbench DMA side
module tb_fsy_model;

  import "DPI-C" function void gbv_fsy_config(
    input int chan,
    input int len,
    input int search_tol,
    input int check_tol,
    input int flywheel,
    input int tfvn,
    input int scid,
    input int check_en,
    input int seed
  );
  import "DPI-C" function void gbv_fsy_clear(input int chan);
  import "DPI-C" function void gbv_fsy_noise(input int chan, input int bits);
  import "DPI-C" function void gbv_fsy_frames(
    input int chan,
    input int count,
    input int len,
    input int asm_errors,
    input int fault
  );
  import "DPI-C" function void gbv_fsy_invert(input int chan, input int invert);
  import "DPI-C" function int gbv_fsy_stream_len(input int chan);
  import "DPI-C" function void gbv_fsy_truncate(input int chan, input int bits);
  import "DPI-C" function int gbv_fsy_feed(input int chan);
  import "DPI-C" function int gbv_fsy_restart(input int chan, input int len);
  import "DPI-C" function int gbv_fsy_frame_count(input int chan);
  import "DPI-C" function int gbv_fsy_frame_len(input int chan, input int frame);
  import "DPI-C" function int gbv_fsy_frame_byte(input int chan, input int frame, input int index);
  import "DPI-C" function int gbv_fsy_frame_status(input int chan, input int frame);
  import "DPI-C" function int gbv_fsy_frame_outcome(input int chan, input int frame);
  import "DPI-C" function int gbv_fsy_lock(input int chan);
  import "DPI-C" function int gbv_fsy_polarity(input int chan);

  localparam int NCH = 2;
  localparam longint WATCHDOG = 3_000_000;

  // event codes, outcome first and then the drop of the same frame
  localparam int EV_OK = 1;
  localparam int EV_CRC = 2;
  localparam int EV_HDR = 3;
  localparam int EV_DROP_SLOT = 4;
  localparam int EV_DROP_LOCK = 5;
  localparam int EV_DROP_FAIL = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NCH-1:0] reg_commit_apply = '0;
  logic [NCH*11-1:0] reg_frame_len = '0;
  logic [NCH*3-1:0] reg_search_tol = '0;
  logic [NCH*3-1:0] reg_check_tol = '0;
  logic [NCH*4-1:0] reg_flywheel = '0;
  logic [NCH*2-1:0] reg_aos_tfvn = '0;
  logic [NCH*8-1:0] reg_aos_scid = '0;
  logic [NCH-1:0] reg_aos_check_en = '0;
  logic [NCH-1:0] reg_deliver_failed = '0;
  logic [NCH-1:0] seq_abort = '0;
  logic [NCH-1:0] seq_track = '0;
  logic vit_bit_valid = 1'b0;
  logic [0:0] vit_bit_chan = '0;
  logic vit_bit = 1'b0;
  logic fsy_bit_ready;
  logic fsy_frame_valid;
  logic [0:0] fsy_frame_chan;
  logic fsy_frame_slot;
  logic [10:0] fsy_frame_bytes;
  logic [31:0] fsy_frame_status;
  logic dma_frame_ready = 1'b0;
  logic dma_frame_done = 1'b0;
  logic [0:0] dma_frame_done_chan = '0;
  logic dma_frame_done_slot = 1'b0;
  logic dma_fb_req = 1'b0;
  logic [9:0] dma_fb_addr = '0;
  logic fsy_fb_ack;
  logic fsy_fb_rvalid;
  logic [31:0] fsy_fb_rdata;
  logic [NCH-1:0] fsy_lock;
  logic [NCH-1:0] fsy_polarity;
  logic [NCH-1:0] fsy_evt_frame_ok;
  logic [NCH-1:0] fsy_evt_crc_fail;
  logic [NCH-1:0] fsy_evt_hdr_fail;
  logic [NCH-1:0] fsy_evt_drop_slot;
  logic [NCH-1:0] fsy_evt_drop_lock;
  logic [NCH-1:0] fsy_evt_drop_fail;
  logic [NCH-1:0] fsy_abort_ack;

  always #5 clk = ~clk;

  gb_frame_sync #(
      .NCH(NCH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_commit_apply(reg_commit_apply),
      .reg_frame_len(reg_frame_len),
      .reg_search_tol(reg_search_tol),
      .reg_check_tol(reg_check_tol),
      .reg_flywheel(reg_flywheel),
      .reg_aos_tfvn(reg_aos_tfvn),
      .reg_aos_scid(reg_aos_scid),
      .reg_aos_check_en(reg_aos_check_en),
      .reg_deliver_failed(reg_deliver_failed),
      .sym_resync('0),
      .seq_abort(seq_abort),
      .seq_track(seq_track),
      .vit_bit_valid(vit_bit_valid),
      .vit_bit_chan(vit_bit_chan),
      .vit_bit(vit_bit),
      .fsy_bit_ready(fsy_bit_ready),
      .fsy_slot_free(),
      .fsy_slot_next(),
      .tc_slot_take('0),
      .tc_fb_req(1'b0),
      .tc_fb_addr('0),
      .tc_fb_wdata('0),
      .fsy_tc_fb_ack(),
      .tc_piece_valid('0),
      .tc_piece_slot('0),
      .tc_piece_bytes('0),
      .tc_piece_status('0),
      .tc_piece_crc('0),
      .fsy_frame_valid(fsy_frame_valid),
      .fsy_frame_chan(fsy_frame_chan),
      .fsy_frame_slot(fsy_frame_slot),
      .fsy_frame_bytes(fsy_frame_bytes),
      .fsy_frame_status(fsy_frame_status),
      .fsy_frame_crc(),
      .fsy_frame_tc(),
      .dma_frame_ready(dma_frame_ready),
      .dma_frame_wait(1'b0),
      .dma_frame_done(dma_frame_done),
      .dma_frame_done_chan(dma_frame_done_chan),
      .dma_frame_done_slot(dma_frame_done_slot),
      .dma_fb_req(dma_fb_req),
      .dma_fb_addr(dma_fb_addr),
      .fsy_fb_ack(fsy_fb_ack),
      .fsy_fb_rvalid(fsy_fb_rvalid),
      .fsy_fb_rdata(fsy_fb_rdata),
      .fsy_lock(fsy_lock),
      .fsy_polarity(fsy_polarity),
      .fsy_evt_frame_ok(fsy_evt_frame_ok),
      .fsy_evt_crc_fail(fsy_evt_crc_fail),
      .fsy_evt_hdr_fail(fsy_evt_hdr_fail),
      .fsy_evt_drop_slot(fsy_evt_drop_slot),
      .fsy_evt_drop_lock(fsy_evt_drop_lock),
      .fsy_evt_drop_fail(fsy_evt_drop_fail),
      .fsy_abort_ack(fsy_abort_ack)
  );

  longint cycle = 0;
  int errors = 0;
  int slot_errors = 0;
  bit slot_reuse = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  // expected events and offers per channel
  int exp_evt[NCH][$];
  int exp_frame[NCH][$];
  bit exp_slot[NCH][$];
  int seen_evt[NCH];
  int offered[NCH];

  // reference slot state
  bit held[NCH][2];
  bit next_slot[NCH];
  bit has_slot[NCH];
  bit cur_slot[NCH];
  bit deliver_failed[NCH];

  bit [NCH-1:0] feeding = '0;
  bit [NCH-1:0] ignoring = '0;
  bit quiet = 0;
  bit dma_stall = 0;
  logic [31:0] rng = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic void frame_end(int c);
    int idx;
    int outcome;
    idx = gbv_fsy_frame_count(c) - 1;
    outcome = gbv_fsy_frame_outcome(c, idx);
    exp_evt[c].push_back(outcome == 0 ? EV_OK : outcome == 1 ? EV_CRC : EV_HDR);
    if (!has_slot[c]) begin
      exp_evt[c].push_back(EV_DROP_SLOT);
    end else if (outcome != 0 && !deliver_failed[c]) begin
      exp_evt[c].push_back(EV_DROP_FAIL);
      held[c][cur_slot[c]] = 1'b0;
      if (slot_reuse) next_slot[c] = cur_slot[c];
    end else begin
      exp_frame[c].push_back(idx);
      exp_slot[c].push_back(cur_slot[c]);
    end
    has_slot[c] = 1'b0;
  endfunction

  function automatic void frame_start(int c);
    if (!held[c][next_slot[c]]) begin
      has_slot[c] = 1'b1;
      cur_slot[c] = next_slot[c];
      held[c][next_slot[c]] = 1'b1;
      next_slot[c] = !next_slot[c];
    end else begin
      has_slot[c] = 1'b0;
    end
  endfunction

  // a frame cut short by a restart of the channel
  function automatic void frame_cut(int c, int len);
    if (gbv_fsy_restart(c, len) != 0) begin
      exp_evt[c].push_back(EV_DROP_LOCK);
      if (has_slot[c]) held[c][cur_slot[c]] = 1'b0;
      if (has_slot[c] && slot_reuse) next_slot[c] = cur_slot[c];
      has_slot[c] = 1'b0;
    end
  endfunction

  // bit driver, one bit per cycle at most, channels picked at random
  always @(posedge clk) begin
    vit_bit_valid <= 1'b0;
    if (!quiet && (rnd() % 8) != 0) begin
      int c;
      int r;
      c = int'(rnd() % 2);
      if (!(feeding[c] || ignoring[c])) c = 1 - c;
      if (ignoring[c]) begin
        vit_bit_valid <= 1'b1;
        vit_bit_chan <= 1'(c);
        vit_bit <= 1'(rnd());
      end else if (feeding[c]) begin
        r = gbv_fsy_feed(c);
        if (r < 0) begin
          feeding[c] = 1'b0;
        end else begin
          vit_bit_valid <= 1'b1;
          vit_bit_chan <= 1'(c);
          vit_bit <= r[0];
          if (r[1]) frame_start(c);
          if (r[2]) frame_end(c);
        end
      end
    end
  end

  // events against the expected lists
  task automatic take_event(int c, int code);
    string names[7] = '{"none", "frame_ok", "crc_fail", "hdr_fail", "drop_slot", "drop_lock", "drop_fail"};
    if (exp_evt[c].size() == 0) begin
      errors++;
      $error("channel %0d: %s event %0d, none expected", c, names[code], seen_evt[c]);
    end else begin
      int want;
      want = exp_evt[c].pop_front();
      if (want != code) begin
        errors++;
        $error("channel %0d: event %0d is %s, model %s", c, seen_evt[c], names[code], names[want]);
      end
    end
    seen_evt[c]++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NCH; c++) begin
        if (fsy_evt_frame_ok[c]) take_event(c, EV_OK);
        if (fsy_evt_crc_fail[c]) take_event(c, EV_CRC);
        if (fsy_evt_hdr_fail[c]) take_event(c, EV_HDR);
        if (fsy_evt_drop_slot[c]) take_event(c, EV_DROP_SLOT);
        if (fsy_evt_drop_lock[c]) take_event(c, EV_DROP_LOCK);
        if (fsy_evt_drop_fail[c]) take_event(c, EV_DROP_FAIL);
        if (int'(fsy_evt_frame_ok[c]) + int'(fsy_evt_crc_fail[c]) + int'(fsy_evt_hdr_fail[c]) > 1) begin
          errors++;
          $error("channel %0d: more than one outcome pulse in a cycle", c);
        end
      end
      if (fsy_bit_ready !== 1'b1) begin
        errors++;
        $error("fsy_bit_ready low outside reset");
      end
    end
  end

  // testbench DMA: take an offered frame, read its slot, return it
  task automatic dma_take();
    int c;
    int idx;
    int len;
    int words;
    bit slot;
    logic [31:0] status;
    c = int'(fsy_frame_chan);
    slot = fsy_frame_slot;
    len = int'(fsy_frame_bytes);
    status = fsy_frame_status;
    repeat (rnd() % 4) begin
      @(posedge clk);
      if (!fsy_frame_valid || fsy_frame_chan != 1'(c) || fsy_frame_slot != slot ||
          fsy_frame_status != status) begin
        errors++;
        $error("offered frame changed before it was taken");
      end
    end
    dma_frame_ready <= 1'b1;
    @(posedge clk);
    dma_frame_ready <= 1'b0;
    if (exp_frame[c].size() == 0) begin
      errors++;
      $error("channel %0d: frame offered, model offers none", c);
      return;
    end
    idx = exp_frame[c].pop_front();
    if (slot != exp_slot[c].pop_front()) begin
      errors++;
      slot_errors++;
      $error("channel %0d: frame %0d in slot %0d, expected the other", c, idx, slot);

      // follow the design's slot from here so the later checks stay meaningful
      held[c][!slot] = 1'b0;
      held[c][slot] = 1'b1;
      if (has_slot[c]) begin
        cur_slot[c] = !slot;
        held[c][!slot] = 1'b1;
        next_slot[c] = slot;
      end else begin
        next_slot[c] = !slot;
      end
      for (int k = 0; k < exp_slot[c].size(); k++) exp_slot[c][k] = !exp_slot[c][k];
    end
    if (len != gbv_fsy_frame_len(c, idx) || status != 32'(gbv_fsy_frame_status(c, idx))) begin
      errors++;
      $error("channel %0d: frame %0d has %0d bytes status %08h, model %0d bytes status %08h", c, idx,
             len, status, gbv_fsy_frame_len(c, idx), gbv_fsy_frame_status(c, idx));
    end
    words = (gbv_fsy_frame_len(c, idx) + 3) / 4;
    for (int w = 0; w < words; w++) begin
      logic [31:0] want;
      dma_fb_req  <= 1'b1;
      dma_fb_addr <= {1'(c), slot, 8'(w)};
      @(posedge clk);
      while (fsy_fb_ack !== 1'b1) @(posedge clk);
      dma_fb_req <= 1'b0;
      @(posedge clk);
      if (fsy_fb_rvalid !== 1'b1) begin
        errors++;
        $error("channel %0d: no read data the cycle after the acknowledge", c);
      end
      for (int b = 0; b < 4; b++) begin
        int v;
        v = gbv_fsy_frame_byte(c, idx, 4 * w + b);
        want[8*b+:8] = v < 0 ? 8'h00 : 8'(v);
      end
      if (fsy_fb_rdata !== want) begin
        errors++;
        if (errors < 30)
          $error("channel %0d: frame %0d word %0d is %08h, model %08h", c, idx, w, fsy_fb_rdata, want);
      end
    end
    offered[c]++;

    // return the slot with no bit near it
    quiet = 1;
    repeat (3) @(posedge clk);
    dma_frame_done <= 1'b1;
    dma_frame_done_chan <= 1'(c);
    dma_frame_done_slot <= slot;
    @(posedge clk);
    dma_frame_done <= 1'b0;
    held[c][slot] = 1'b0;
    repeat (3) @(posedge clk);
    quiet = 0;
  endtask

  initial begin
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      if (fsy_frame_valid === 1'b1 && !dma_stall) dma_take();
    end
  end

  // register fields of one channel
  task automatic configure(int c, int len_reg, int len, int search_tol, int check_tol, int flywheel,
                           int tfvn, int scid, int check_en, int deliver, int seed);
    reg_frame_len[c*11+:11] = 11'(len_reg);
    reg_search_tol[c*3+:3] = 3'(search_tol);
    reg_check_tol[c*3+:3] = 3'(check_tol);
    reg_flywheel[c*4+:4] = 4'(flywheel);
    reg_aos_tfvn[c*2+:2] = 2'(tfvn);
    reg_aos_scid[c*8+:8] = 8'(scid);
    reg_aos_check_en[c] = 1'(check_en);
    reg_deliver_failed[c] = 1'(deliver);
    deliver_failed[c] = 1'(deliver);
    gbv_fsy_config(c, len, search_tol, check_tol, flywheel, tfvn, scid, check_en, seed);
  endtask

  task automatic run(string name, int drain);
    feeding = '1;
    wait (feeding == '0);
    repeat (drain) @(posedge clk);
    for (int c = 0; c < NCH; c++) begin
      if (fsy_lock[c] !== 1'(gbv_fsy_lock(c)) || fsy_polarity[c] !== 1'(gbv_fsy_polarity(c))) begin
        errors++;
        $error("%s channel %0d: lock %0b polarity %0b, model %0d and %0d", name, c, fsy_lock[c],
               fsy_polarity[c], gbv_fsy_lock(c), gbv_fsy_polarity(c));
      end
      $display("%s channel %0d: %0d frames in the model, %0d offered, %0d events, %0d events missing", name,
               c, gbv_fsy_frame_count(c), offered[c], seen_evt[c], exp_evt[c].size());
    end
  endtask

  task automatic quiet_cycles(int n);
    quiet = 1;
    repeat (n) @(posedge clk);
  endtask

  task automatic commit(int c, int len_reg, int len);
    quiet_cycles(3);
    reg_frame_len[c*11+:11] <= 11'(len_reg);
    reg_commit_apply[c] <= 1'b1;
    @(posedge clk);
    reg_commit_apply[c] <= 1'b0;
    frame_cut(c, len);
    quiet_cycles(3);
    quiet = 0;
  endtask

  // the channel restarts with some random bits offered while it is held off
  task automatic hold_off(int c, bit by_abort, int len);
    quiet_cycles(3);
    if (by_abort) seq_abort[c] <= 1'b1;
    else seq_track[c] <= 1'b0;
    @(posedge clk);
    frame_cut(c, len);
    quiet = 0;
    ignoring[c] = 1'b1;
    @(posedge clk);
    if (by_abort && fsy_abort_ack[c] !== 1'b1) begin
      errors++;
      $error("channel %0d: no abort acknowledge the cycle after the abort", c);
    end
    repeat (300) @(posedge clk);
    if (by_abort && fsy_abort_ack[c] !== 1'b1) begin
      errors++;
      $error("channel %0d: abort acknowledge not held", c);
    end
    quiet_cycles(3);
    ignoring[c] = 1'b0;
    if (by_abort) seq_abort[c] <= 1'b0;
    else seq_track[c] <= 1'b1;
    quiet_cycles(3);
    if (by_abort && fsy_abort_ack[c] !== 1'b0) begin
      errors++;
      $error("channel %0d: abort acknowledge still up after the abort fell", c);
    end
    quiet = 0;
  endtask

  initial begin
    for (int c = 0; c < NCH; c++) begin
      seen_evt[c] = 0;
      offered[c] = 0;
      held[c][0] = 0;
      held[c][1] = 0;
      next_slot[c] = 0;
      has_slot[c] = 0;
    end
    // a dropped or cut frame hands its slot to the next frame
    slot_reuse = 1;
    configure(0, 64, 64, 2, 3, 2, 1, 8'h5A, 1, 0, 3);
    configure(1, 37, 37, 0, 0, 0, 0, 8'hC3, 1, 1, 5);
    seq_track = '1;
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);

    // marker errors at and above each tolerance, flywheel, CRC and header errors
    gbv_fsy_noise(0, 77);
    gbv_fsy_frames(0, 1, 64, 3, 0);
    gbv_fsy_frames(0, 1, 64, 2, 0);
    gbv_fsy_frames(0, 1, 64, 3, 0);
    gbv_fsy_frames(0, 2, 64, 0, 0);
    gbv_fsy_frames(0, 2, 64, 4, 0);
    gbv_fsy_frames(0, 1, 64, 1, 0);
    gbv_fsy_frames(0, 3, 64, 5, 0);
    gbv_fsy_frames(0, 3, 64, 0, 0);
    gbv_fsy_frames(0, 2, 64, 0, 1);
    gbv_fsy_frames(0, 1, 64, 0, 2);
    gbv_fsy_frames(0, 1, 64, 2, 3);
    gbv_fsy_frames(0, 2, 64, 9, 0);
    gbv_fsy_frames(0, 2, 64, 20, 0);
    gbv_fsy_noise(0, 300);
    gbv_fsy_invert(0, 1);
    gbv_fsy_frames(0, 4, 64, 1, 0);
    gbv_fsy_frames(0, 1, 64, 3, 1);
    gbv_fsy_frames(0, 1, 64, 4, 0);
    gbv_fsy_invert(0, 0);
    gbv_fsy_frames(0, 4, 64, 2, 0);

    gbv_fsy_noise(1, 50);
    gbv_fsy_frames(1, 1, 37, 1, 0);
    gbv_fsy_frames(1, 2, 37, 0, 0);
    gbv_fsy_frames(1, 1, 37, 1, 0);
    gbv_fsy_frames(1, 3, 37, 0, 0);
    gbv_fsy_frames(1, 2, 37, 0, 1);
    gbv_fsy_frames(1, 1, 37, 0, 2);
    gbv_fsy_invert(1, 1);
    gbv_fsy_frames(1, 1, 37, 0, 3);
    gbv_fsy_frames(1, 4, 37, 0, 0);
    gbv_fsy_frames(1, 1, 37, 1, 0);
    gbv_fsy_frames(1, 3, 37, 0, 0);
    gbv_fsy_truncate(1, gbv_fsy_stream_len(1) - 100);
    run("tolerances", 2000);

    // length change by commit, the second channel in the middle of a frame
    commit(0, 3, 8);
    commit(1, 2000, 1024);
    gbv_fsy_clear(0);
    gbv_fsy_clear(1);
    gbv_fsy_noise(0, 40);
    gbv_fsy_frames(0, 8, 8, 0, 0);
    gbv_fsy_frames(0, 1, 8, 1, 1);
    gbv_fsy_frames(0, 3, 8, 0, 0);
    gbv_fsy_frames(0, 2, 8, 0, 0);
    gbv_fsy_truncate(0, gbv_fsy_stream_len(0) - 30);
    gbv_fsy_invert(1, 0);
    gbv_fsy_noise(1, 10);
    gbv_fsy_frames(1, 3, 1024, 0, 0);
    gbv_fsy_frames(1, 1, 1024, 2, 1);
    run("new lengths", 20000);

    // full slots while the DMA is held off, then abort and track loss mid-frame
    commit(0, 64, 64);
    gbv_fsy_clear(0);
    gbv_fsy_clear(1);
    dma_stall = 1;
    gbv_fsy_frames(0, 6, 64, 0, 0);
    gbv_fsy_frames(0, 1, 64, 0, 1);
    gbv_fsy_frames(0, 2, 64, 0, 0);
    gbv_fsy_frames(1, 3, 1024, 0, 0);
    gbv_fsy_truncate(1, gbv_fsy_stream_len(1) - 4000);
    run("slots full", 200);
    dma_stall = 0;
    repeat (20000) @(posedge clk);
    hold_off(1, 1, 1024);
    gbv_fsy_frames(0, 2, 64, 0, 0);
    gbv_fsy_truncate(0, gbv_fsy_stream_len(0) - 200);
    run("before track loss", 200);
    hold_off(0, 0, 64);
    gbv_fsy_clear(0);
    gbv_fsy_clear(1);
    gbv_fsy_frames(0, 4, 64, 0, 0);
    gbv_fsy_frames(1, 2, 1024, 0, 0);
    run("after restarts", 20000);

    for (int c = 0; c < NCH; c++) begin
      if (exp_evt[c].size() != 0 || exp_frame[c].size() != 0) begin
        errors++;
        $error("channel %0d: %0d events and %0d frames of the model never seen", c, exp_evt[c].size(),
               exp_frame[c].size());
      end
    end
    $display("%0d offered frames in a slot other than the one the slot rule gives", slot_errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
