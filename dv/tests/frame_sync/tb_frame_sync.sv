// Frame sync test: marker tolerances, flywheel, polarity, checks and drops
module tb_frame_sync;

  import "DPI-C" function void tb_fs_reset(
    input int chan,
    input int seed
  );
  import "DPI-C" function int tb_fs_add_noise(
    input int chan,
    input int bits
  );
  import "DPI-C" function int tb_fs_add_frame(
    input int chan,
    input int len,
    input int scid,
    input int vcid,
    input int asm_errors,
    input int crc_bad,
    input int scid_bad
  );
  import "DPI-C" function void tb_fs_invert(
    input int chan,
    input int from
  );
  import "DPI-C" function int tb_fs_bit(
    input int chan,
    input int index
  );
  import "DPI-C" function int tb_fs_length(input int chan);
  import "DPI-C" function void tb_fs_config(
    input int chan,
    input int len,
    input int search_tol,
    input int check_tol,
    input int flywheel,
    input int tfvn,
    input int scid,
    input int check_en,
    input int deliver_failed,
    input int slots_stalled
  );
  import "DPI-C" function void tb_fs_predict(
    input int chan,
    input int from,
    input int to
  );
  import "DPI-C" function void tb_fs_restart(input int chan);
  import "DPI-C" function void tb_fs_release_slots(input int chan);
  import "DPI-C" function int tb_fs_kept(input int chan);
  import "DPI-C" function int tb_fs_kept_status(
    input int chan,
    input int index
  );
  import "DPI-C" function int tb_fs_kept_bytes(
    input int chan,
    input int index
  );
  import "DPI-C" function int tb_fs_kept_byte(
    input int chan,
    input int index,
    input int byte_index
  );
  import "DPI-C" function int tb_fs_events(
    input int chan,
    input int kind
  );
  import "DPI-C" function int tb_fs_lock(input int chan);
  import "DPI-C" function int tb_fs_polarity(input int chan);

  localparam int NCH = 2;
  localparam longint WATCHDOG = 3_000_000;
  localparam int EVENT_KINDS = 6;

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
  logic [NCH-1:0] seq_track = '1;
  logic vit_bit_valid = 1'b0;
  logic [0:0] vit_bit_chan = 1'b0;
  logic vit_bit = 1'b0;
  logic fsy_bit_ready;
  logic fsy_frame_valid;
  logic [0:0] fsy_frame_chan;
  logic fsy_frame_slot;
  logic [10:0] fsy_frame_bytes;
  logic [31:0] fsy_frame_status;
  logic dma_frame_ready = 1'b0;
  logic dma_frame_done = 1'b0;
  logic [0:0] dma_frame_done_chan = 1'b0;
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
  logic fsy_illegal;
  logic [NCH-1:0] fsy_fault;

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
      .fsy_abort_ack(fsy_abort_ack),
      .fsy_illegal(fsy_illegal),
      .fsy_fault(fsy_fault)
  );

  longint cycle = 0;
  int errors = 0;
  logic [15:0] lfsr = 16'hB00B;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    lfsr  <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  // bit driver, channels interleaved with random gaps
  int sent[NCH];
  int send_to[NCH];
  logic last_chan = 1'b0;

  always @(posedge clk) begin
    logic pick_valid;
    logic [0:0] pick;
    if (!vit_bit_valid || fsy_bit_ready) begin
      pick_valid = 1'b0;
      pick = 1'b0;
      if (sent[1] < send_to[1] && (last_chan == 1'b0 || sent[0] >= send_to[0])) begin
        pick_valid = 1'b1;
        pick = 1'b1;
      end else if (sent[0] < send_to[0]) begin
        pick_valid = 1'b1;
        pick = 1'b0;
      end
      if (pick_valid && lfsr[2:0] != 3'd0) begin
        vit_bit_valid <= 1'b1;
        vit_bit_chan <= pick;
        vit_bit <= 1'(tb_fs_bit(pick, sent[pick]));
        sent[pick] <= sent[pick] + 1;
        last_chan <= pick;
      end else begin
        vit_bit_valid <= 1'b0;
      end
    end
  end

  // event counters
  int events[NCH][EVENT_KINDS];

  always @(posedge clk) begin
    for (int c = 0; c < NCH; c++) begin
      events[c][0] += fsy_evt_frame_ok[c];
      events[c][1] += fsy_evt_crc_fail[c];
      events[c][2] += fsy_evt_hdr_fail[c];
      events[c][3] += fsy_evt_drop_slot[c];
      events[c][4] += fsy_evt_drop_lock[c];
      events[c][5] += fsy_evt_drop_fail[c];
    end
  end

  // DMA side: take frames, read their slots and compare with the prediction
  bit dma_stall = 0;
  int taken[NCH];

  initial begin
    forever begin
      @(posedge clk);
      dma_frame_ready <= 1'b0;
      dma_frame_done  <= 1'b0;
      if (fsy_frame_valid && !dma_stall && lfsr[4:3] != 2'b00) begin
        int chan;
        int slot;
        int bytes;
        int words;
        int index;
        logic [31:0] status;
        logic [31:0] word;
        chan   = fsy_frame_chan;
        slot   = fsy_frame_slot;
        bytes  = fsy_frame_bytes;
        status = fsy_frame_status;
        dma_frame_ready <= 1'b1;
        @(posedge clk);
        dma_frame_ready <= 1'b0;
        index = taken[chan];
        taken[chan]++;
        if (index >= tb_fs_kept(chan)) begin
          $error("channel %0d: frame %0d offered, only %0d predicted", chan, index, tb_fs_kept(chan
                 ));
          errors++;
        end else begin
          if (status !== 32'(tb_fs_kept_status(
                  chan, index
              )) || bytes != tb_fs_kept_bytes(
                  chan, index
              )) begin
            $error("channel %0d frame %0d: status %08h bytes %0d, predicted %08h bytes %0d", chan,
                   index, status, bytes, tb_fs_kept_status(chan, index), tb_fs_kept_bytes(chan,
                                                                                          index));
            errors++;
          end
          words = (bytes + 3) / 4;
          for (int w = 0; w < words; w++) begin
            dma_fb_req  <= 1'b1;
            dma_fb_addr <= {1'(chan), 1'(slot), 8'(w)};
            do @(posedge clk); while (!fsy_fb_ack);
            dma_fb_req <= 1'b0;
            do @(posedge clk); while (!fsy_fb_rvalid);
            word = fsy_fb_rdata;
            for (int b = 0; b < 4; b++) begin
              int expected;
              expected = (4 * w + b < bytes) ? tb_fs_kept_byte(chan, index, 4 * w + b) : 0;
              if (word[8*b+:8] !== 8'(expected)) begin
                $error("channel %0d frame %0d byte %0d: %02h, predicted %02h", chan, index,
                       4 * w + b, word[8*b+:8], expected);
                errors++;
              end
            end
          end
        end
        dma_frame_done <= 1'b1;
        dma_frame_done_chan <= 1'(chan);
        dma_frame_done_slot <= 1'(slot);
      end
    end
  end

  task automatic configure(input int c, input int len, input int stol, input int ctol,
                           input int fly, input int scid, input int check_en, input int deliver);
    reg_frame_len[c*11+:11] = 11'(len);
    reg_search_tol[c*3+:3] = 3'(stol);
    reg_check_tol[c*3+:3] = 3'(ctol);
    reg_flywheel[c*4+:4] = 4'(fly);
    reg_aos_tfvn[c*2+:2] = 2'd1;
    reg_aos_scid[c*8+:8] = 8'(scid);
    reg_aos_check_en[c] = 1'(check_en);
    reg_deliver_failed[c] = 1'(deliver);
    tb_fs_config(c, len, stol, ctol, fly, 1, scid, check_en, deliver, dma_stall);
  endtask

  task automatic send(input int c, input int to);
    tb_fs_predict(c, sent[c], to);
    send_to[c] = to;
  endtask

  task automatic settle(input string name);
    while (!(sent[0] == send_to[0] && sent[1] == send_to[1])) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!dma_stall) begin
      while (!(taken[0] == tb_fs_kept(
          0
      ) && taken[1] == tb_fs_kept(
          1
      ) && !fsy_frame_valid))
      @(posedge clk);
      repeat (20) @(posedge clk);
    end
    for (int c = 0; c < NCH; c++) begin
      for (int k = 0; k < EVENT_KINDS; k++) begin
        if (events[c][k] != tb_fs_events(c, k)) begin
          $error("%s channel %0d: event %0d counted %0d, predicted %0d", name, c, k, events[c][k],
                 tb_fs_events(c, k));
          errors++;
        end
      end
      if (fsy_lock[c] !== 1'(tb_fs_lock(c)) || fsy_polarity[c] !== 1'(tb_fs_polarity(c))) begin
        $error("%s channel %0d: lock %0b polarity %0b, predicted %0d %0d", name, c, fsy_lock[c],
               fsy_polarity[c], tb_fs_lock(c), tb_fs_polarity(c));
        errors++;
      end
      $display(
          "%s channel %0d: %0d frames delivered, ok %0d crc %0d hdr %0d slot %0d lock %0d fail %0d",
          name, c, taken[c], events[c][0], events[c][1], events[c][2], events[c][3], events[c][4],
          events[c][5]);
    end
  endtask

  int mark0_commit;
  int mark0_track;
  int mark0_end;
  int mark1_a;
  int mark1_stall;
  int mark1_end;
  int mark1_verify;
  int drops0;
  int mark0_tail;
  int mark0_upset[4];
  int mark0_clean;

  // Upsets are written into a context register between two clock edges, so
  // the illegal value holds for one cycle. Outside those cycles the check
  // must stay quiet.
  bit upset_window = 0;
  int illegal_seen = 0;

  always @(posedge clk) begin
    if (rst_n && fsy_illegal) begin
      illegal_seen <= illegal_seen + 1;
      if (!upset_window) begin
        $error("illegal context reported with no upset");
        errors++;
      end
    end
  end

  // falls from VERIFY back to SEARCH on channel 1
  logic [1:0] state1_q = 2'd0;
  int verify_drops = 0;

  always @(posedge clk) begin
    state1_q <= dut.ctx_state[1];
    if (rst_n && state1_q == 2'd1 && dut.ctx_state[1] == 2'd0) verify_drops <= verify_drops + 1;
  end

  // One upset in channel 0's context in the middle of a frame. The model
  // restarts the channel there as after a loss of lock.
  task automatic upset_context(input string name, input int kind, input int to);
    send(0, to);
    while (!(sent[0] == send_to[0])) @(posedge clk);
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (!(dut.ctx_in_frame[0] && dut.ctx_state[0] == 2'd2)) begin
      $error("%s: channel 0 not locked in a frame at the upset", name);
      errors++;
    end
    upset_window = 1;
    case (kind)
      0: dut.ctx_state[0][0] = ~dut.ctx_state[0][0];
      1: dut.ctx_fill[0][0] = ~dut.ctx_fill[0][0];
      2: dut.ctx_len[0][10] = ~dut.ctx_len[0][10];
      default: dut.ctx_bit[0][12] = ~dut.ctx_bit[0][12];
    endcase
    #1;
    if (fsy_illegal !== 1'b1 || fsy_fault !== 2'b01) begin
      $error("%s: illegal %b fault %b, expected 1 and 01", name, fsy_illegal, fsy_fault);
      errors++;
    end
    tb_fs_restart(0);
    @(posedge clk);
    #1;
    if (fsy_illegal !== 1'b0 || dut.ctx_state[0] !== 2'd0 || dut.ctx_in_frame[0] !== 1'b0) begin
      $error("%s: channel 0 context not cleared", name);
      errors++;
    end
    upset_window = 0;
  endtask

  initial begin
    // channel 0 stream: tolerances, flywheel, failures, then a length change
    tb_fs_reset(0, 5);
    void'(tb_fs_add_noise(0, 200));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 5, 3, 0, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 5, 2, 0, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 6, 4, 0, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 7, 0, 1, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 7, 0, 0, 1));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 8, 5, 0, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 9, 6, 0, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 9, 0, 0, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 9, 5, 0, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 9, 5, 0, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 9, 5, 0, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 9, 0, 0, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 9, 1, 0, 0));
    void'(tb_fs_add_frame(0, 64, 8'h3C, 9, 1, 0, 0));
    mark0_commit = tb_fs_add_frame(0, 64, 8'h3C, 9, 0, 0, 0) + 300;
    void'(tb_fs_add_frame(0, 64, 8'h3C, 9, 0, 0, 0));
    for (int i = 0; i < 4; i++) void'(tb_fs_add_frame(0, 100, 8'h3C, 10, i % 3, 0, 0));
    mark0_track = tb_fs_length(0) + 500;
    for (int i = 0; i < 4; i++) void'(tb_fs_add_frame(0, 100, 8'h3C, 11, 0, 0, 0));
    mark0_end = tb_fs_length(0);
    for (int i = 0; i < 3; i++) void'(tb_fs_add_frame(0, 100, 8'h3C, 12, 0, i == 1, 0));
    mark0_tail = tb_fs_length(0);
    for (int k = 0; k < 4; k++) begin
      void'(tb_fs_add_frame(0, 100, 8'h3C, 13, 0, 0, 0));
      mark0_upset[k] = tb_fs_add_frame(0, 100, 8'h3C, 13, 1, 0, 0) + 200 + 97 * k;
      void'(tb_fs_add_frame(0, 100, 8'h3C, 13, 0, 0, 0));
    end
    for (int i = 0; i < 3; i++) void'(tb_fs_add_frame(0, 100, 8'h3C, 14, 0, 0, 0));
    mark0_clean = tb_fs_length(0);

    // channel 1 stream: inverted symbols, failed frames delivered
    tb_fs_reset(1, 9);
    void'(tb_fs_add_noise(1, 150));
    void'(tb_fs_add_frame(1, 100, 8'h11, 1, 0, 0, 0));
    void'(tb_fs_add_frame(1, 100, 8'h11, 1, 3, 0, 0));
    void'(tb_fs_add_frame(1, 100, 8'h11, 2, 0, 1, 0));
    void'(tb_fs_add_frame(1, 100, 8'h11, 2, 0, 0, 1));
    void'(tb_fs_add_frame(1, 100, 8'h11, 2, 4, 0, 0));
    void'(tb_fs_add_frame(1, 100, 8'h11, 3, 1, 0, 0));
    void'(tb_fs_add_frame(1, 100, 8'h11, 3, 0, 0, 0));
    mark1_a = tb_fs_add_frame(1, 100, 8'h11, 3, 0, 0, 0);
    for (int i = 0; i < 6; i++) void'(tb_fs_add_frame(1, 100, 8'h11, 4, 0, 0, 0));
    mark1_stall = tb_fs_length(1);
    for (int i = 0; i < 3; i++) void'(tb_fs_add_frame(1, 100, 8'h11, 5, 0, 0, 0));
    mark1_end = tb_fs_length(1);
    // noise, then a search hit whose next marker fails the check
    void'(tb_fs_add_noise(1, 150));
    void'(tb_fs_add_frame(1, 100, 8'h11, 6, 0, 0, 0));
    void'(tb_fs_add_frame(1, 100, 8'h11, 6, 4, 0, 0));
    for (int i = 0; i < 3; i++) void'(tb_fs_add_frame(1, 100, 8'h11, 7, 0, 0, 0));
    mark1_verify = tb_fs_length(1);
    tb_fs_invert(1, 0);

    configure(0, 64, 2, 4, 2, 8'h3C, 1, 0);
    configure(1, 100, 0, 3, 0, 8'h22, 0, 1);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // tolerances, flywheel and failures on both channels
    send(0, mark0_commit);
    send(1, mark1_a);
    settle("marker");

    // rate commit in the middle of a frame, new frame length
    @(posedge clk);
    reg_commit_apply[0] <= 1'b1;
    @(posedge clk);
    reg_commit_apply[0] <= 1'b0;
    tb_fs_restart(0);
    configure(0, 100, 2, 4, 2, 8'h3C, 1, 0);
    send(0, mark0_track);
    settle("commit");

    // tracking lost in the middle of a frame
    @(posedge clk);
    seq_track[0] <= 1'b0;
    tb_fs_restart(0);
    repeat (30) @(posedge clk);
    seq_track[0] <= 1'b1;
    send(0, mark0_end);
    settle("track loss");

    // no free slot while the DMA is stalled
    dma_stall = 1;
    tb_fs_release_slots(0);
    tb_fs_release_slots(1);
    configure(1, 100, 0, 3, 0, 8'h22, 0, 1);
    send(1, mark1_stall);
    settle("stalled");
    dma_stall = 0;
    while (!(taken[1] == tb_fs_kept(1) && !fsy_frame_valid)) @(posedge clk);
    repeat (20) @(posedge clk);
    tb_fs_release_slots(1);
    configure(1, 100, 0, 3, 0, 8'h22, 0, 1);

    // abort on channel 1 mid-frame while channel 0 runs on
    send(0, mark0_tail);
    send(1, mark1_stall + 1200);
    while (!(sent[1] == send_to[1])) @(posedge clk);
    @(posedge clk);
    seq_abort[1] <= 1'b1;
    tb_fs_restart(1);
    while (!(fsy_abort_ack[1])) @(posedge clk);
    repeat (3) @(posedge clk);
    seq_abort[1] <= 1'b0;
    while (!(!fsy_abort_ack[1])) @(posedge clk);
    send(1, mark1_end);
    settle("abort");

    // upsets of channel 0's state, fill, length and bit count, then frames
    // again on the next marker
    upset_context("state upset", 0, mark0_upset[0]);
    upset_context("fill upset", 1, mark0_upset[1]);
    upset_context("length upset", 2, mark0_upset[2]);
    upset_context("bit count upset", 3, mark0_upset[3]);
    send(0, mark0_clean);
    settle("upsets");
    if (illegal_seen != 4) begin
      $error("%0d illegal contexts reported, 4 upsets injected", illegal_seen);
      errors++;
    end

    // The abort segment leaves channel 1 in VERIFY at the end of its stream,
    // so the noise fails that check, and the frame with 4 marker errors fails
    // the next one. The channel then locks on the frames after it.
    drops0 = verify_drops;
    send(1, mark1_verify);
    settle("verify fail");
    if (verify_drops - drops0 != 2 || fsy_lock[1] !== 1'b1) begin
      $error("verify fail: %0d falls from VERIFY to SEARCH, lock %b, expected 2 and 1", verify_drops - drops0,
             fsy_lock[1]);
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
