// Smoke test of the telecommand decoder with hand-made CLTUs

module tb_tc_smoke;

  localparam int NCH = 2;
  localparam int MAX_STREAMS = 24;
  localparam int COUNT_KINDS = 6;

  bit clk;
  bit rst_n;
  always #5 clk = ~clk;

  logic [NCH-1:0] reg_tc_mode = '0;
  logic [NCH-1:0] reg_tc_sec = '0;
  logic [NCH-1:0] reg_tc_derand = '0;
  logic [NCH-1:0] reg_tc_tol = '0;
  logic [NCH-1:0] reg_commit_apply = '0;
  logic [NCH-1:0] reg_srst = '0;
  logic [NCH-1:0] seq_abort = '0;
  logic [NCH-1:0] seq_track = '0;
  logic [NCH-1:0] sym_lock = '0;
  logic [NCH-1:0] sym_valid = '0;
  logic [NCH-1:0] sym_bit = '0;
  logic [NCH-1:0] fsy_slot_free;
  logic [NCH-1:0] fsy_slot_next;
  logic fsy_tc_fb_ack;
  wire [NCH-1:0] tc_slot_take;
  wire tc_fb_req;
  wire [9:0] tc_fb_addr;
  wire [31:0] tc_fb_wdata;
  wire [NCH-1:0] tc_piece_valid;
  wire [NCH-1:0] tc_piece_slot;
  wire [NCH*11-1:0] tc_piece_bytes;
  wire [NCH*32-1:0] tc_piece_status;
  wire [NCH*16-1:0] tc_piece_crc;
  wire [NCH-1:0] tc_decode;
  wire [NCH-1:0] tc_invert;
  wire [NCH-1:0] tc_evt_cltu;
  wire [NCH-1:0] tc_evt_cb_ok;
  wire [NCH-1:0] tc_evt_cb_corr;
  wire [NCH-1:0] tc_evt_cb_rej;
  wire [NCH-1:0] tc_evt_abandon;
  wire [NCH-1:0] tc_evt_empty;
  wire [NCH-1:0] tc_abort_ack;
  wire tc_illegal;
  wire [NCH-1:0] tc_fault;

  gb_tc_dec #(
      .NCH(NCH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_tc_mode(reg_tc_mode),
      .reg_tc_sec(reg_tc_sec),
      .reg_tc_derand(reg_tc_derand),
      .reg_tc_tol(reg_tc_tol),
      .reg_commit_apply(reg_commit_apply),
      .reg_srst(reg_srst),
      .seq_abort(seq_abort),
      .seq_track(seq_track),
      .sym_lock(sym_lock),
      .sym_valid(sym_valid),
      .sym_bit(sym_bit),
      .fsy_slot_free(fsy_slot_free),
      .fsy_slot_next(fsy_slot_next),
      .tc_slot_take(tc_slot_take),
      .tc_fb_req(tc_fb_req),
      .tc_fb_addr(tc_fb_addr),
      .tc_fb_wdata(tc_fb_wdata),
      .fsy_tc_fb_ack(fsy_tc_fb_ack),
      .tc_piece_valid(tc_piece_valid),
      .tc_piece_slot(tc_piece_slot),
      .tc_piece_bytes(tc_piece_bytes),
      .tc_piece_status(tc_piece_status),
      .tc_piece_crc(tc_piece_crc),
      .tc_decode(tc_decode),
      .tc_invert(tc_invert),
      .tc_evt_cltu(tc_evt_cltu),
      .tc_evt_cb_ok(tc_evt_cb_ok),
      .tc_evt_cb_corr(tc_evt_cb_corr),
      .tc_evt_cb_rej(tc_evt_cb_rej),
      .tc_evt_abandon(tc_evt_abandon),
      .tc_evt_empty(tc_evt_empty),
      .tc_abort_ack(tc_abort_ack),
      .tc_illegal(tc_illegal),
      .tc_fault(tc_fault)
  );

  bind gb_tc_dec gb_tc_dec_chk #(.NCH(NCH)) u_chk (.*);

  // cases from the generator
  int streams;
  int stream_chan[MAX_STREAMS];
  int stream_len[MAX_STREAMS];
  bit [2:0] stream_cfg[MAX_STREAMS];
  int stream_event[MAX_STREAMS];
  int stream_sent[MAX_STREAMS];
  int stream_delay[MAX_STREAMS];
  bit stream_resume[MAX_STREAMS];
  string stream_hex[MAX_STREAMS];
  string stream_ends[MAX_STREAMS];

  typedef struct {
    int bytes;
    bit [31:0] status;
    bit [15:0] crc;
    string octets;
  } piece_t;

  piece_t expected[NCH][$];
  int expect_counts[NCH][COUNT_KINDS];
  int counts[NCH][COUNT_KINDS];
  int errors;

  function automatic void expect_piece(int chan, int bytes, bit [31:0] status, bit [15:0] crc,
                                       string octets);
    piece_t piece;
    piece.bytes = bytes;
    piece.status = status;
    piece.crc = crc;
    piece.octets = octets;
    expected[chan].push_back(piece);
  endfunction

  function automatic bit hex_bit(string text, int index);
    byte digit = text[index/4];
    int  value = (digit >= "A") ? digit - "A" + 10 : digit - "0";
    return value[3-index%4];
  endfunction

  function automatic int hex_octet(string text, int index);
    string pair = text.substr(2 * index, 2 * index + 1);
    return pair.atohex();
  endfunction

  initial begin
    `include "tc_smoke_cases.svh"
  end

  // frame buffer and the slots, as frame sync keeps them
  bit [31:0] fb_mem[1024];
  bit [1:0] held[NCH];
  bit [NCH-1:0] fill_ptr;
  bit [NCH-1:0] free_now;
  bit [NCH-1:0] free_slot;
  bit dma_hold;
  integer stall_seed = 11;

  always_comb begin
    for (int c = 0; c < NCH; c++) begin
      fsy_slot_next[c] = fill_ptr[c];
      fsy_slot_free[c] = !held[c][fill_ptr[c]] || (free_now[c] && free_slot[c] == fill_ptr[c]);
    end
  end

  // The port is busy in about one cycle in eight, as with frame sync writes.
  bit stall;
  always @(posedge clk) stall <= ($unsigned($random(stall_seed)) % 8) == 0;
  assign fsy_tc_fb_ack = tc_fb_req && !stall;

  always @(posedge clk) begin
    if (tc_fb_req && fsy_tc_fb_ack) fb_mem[tc_fb_addr] <= tc_fb_wdata;
    for (int c = 0; c < NCH; c++) begin
      if (free_now[c]) held[c][free_slot[c]] <= 1'b0;
      if (tc_slot_take[c]) begin
        if (held[c][fill_ptr[c]] && !(free_now[c] && free_slot[c] == fill_ptr[c])) begin
          $error("channel %0d took a slot that is held", c);
          errors++;
        end
        held[c][fill_ptr[c]] <= 1'b1;
        fill_ptr[c] <= ~fill_ptr[c];
      end
    end
  end

  // DMA stand-in: check each piece when offered, free its slot later
  typedef struct {
    longint due;
    bit slot;
  } free_t;
  free_t pending[NCH][$];
  longint cycle;
  longint last_end_valid[NCH];
  bit phase_shared;
  bit expect_illegal;
  bit [NCH-1:0] illegal_faults;

  task automatic check_piece(int c);
    piece_t want;
    int bytes = tc_piece_bytes[c*11+:11];
    bit [31:0] status = tc_piece_status[c*32+:32];
    bit [15:0] crc = tc_piece_crc[c*16+:16];
    bit slot = tc_piece_slot[c];
    if (expected[c].size() == 0) begin
      $error("channel %0d offered an unexpected piece, status %08x", c, status);
      errors++;
      return;
    end
    want = expected[c].pop_front();
    if (bytes != want.bytes || status != want.status || crc != want.crc) begin
      $error("channel %0d piece: bytes %0d status %08x crc %04x, expected %0d %08x %04x", c, bytes,
             status, crc, want.bytes, want.status, want.crc);
      errors++;
    end
    for (int k = 0; k < ((bytes + 3) / 4) * 4; k++) begin
      bit [31:0] word = fb_mem[{c[0], slot, 8'(k/4)}];
      int got = word[8*(k%4)+:8];
      int octet = (k < want.octets.len() / 2) ? hex_octet(want.octets, k) : 0;
      if (got != octet) begin
        $error("channel %0d piece octet %0d is %02x, expected %02x", c, k, got, octet);
        errors++;
        break;
      end
    end
    // a rejection ends the CLTU 65 cycles after the last bit's pulse
    if (status[11] && status[14:12] <= 2 && last_end_valid[c] >= 0 &&
        cycle - last_end_valid[c] != 65 && c == 0 && !phase_shared) begin
      $error("channel %0d rejection offered %0d cycles after the bit", c,
             cycle - last_end_valid[c]);
      errors++;
    end
    pending[c].push_back('{cycle + 40, slot});
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    free_now <= '0;
    for (int c = 0; c < NCH; c++) begin
      if (tc_piece_valid[c]) check_piece(c);
      if (!dma_hold && pending[c].size() > 0 && pending[c][0].due <= cycle) begin
        automatic free_t entry = pending[c].pop_front();
        free_now[c]  <= 1'b1;
        free_slot[c] <= entry.slot;
      end
      counts[c][0] += tc_evt_cltu[c];
      counts[c][1] += tc_evt_cb_ok[c];
      counts[c][2] += tc_evt_cb_corr[c];
      counts[c][3] += tc_evt_cb_rej[c];
      counts[c][4] += tc_evt_abandon[c];
      counts[c][5] += tc_evt_empty[c];
    end
    if (tc_illegal && !expect_illegal) begin
      $error("upset check fired without an upset");
      errors++;
    end
    if (tc_illegal) illegal_faults |= tc_fault;
  end

  // channel bits
  // one bit on sym_valid, then the gap: at the top rate, or short except
  // after a codeblock's last bit, which leaves room for the end work
  task automatic send_bit(int index, int k, int gap, bit last);
    int c = stream_chan[index];
    bit block_end = hex_bit(stream_ends[index], k);
    @(posedge clk);
    sym_valid[c] <= 1'b1;
    sym_bit[c]   <= hex_bit(stream_hex[index], k);
    // the pulse is sampled at the next edge
    if (block_end) last_end_valid[c] = cycle + 1;
    @(posedge clk);
    sym_valid[c] <= 1'b0;
    if (!last) repeat ((gap > 0 ? gap : (block_end ? 150 : 2)) - 2) @(posedge clk);
  endtask

  task automatic send_stream(int index, int gap);
    int c = stream_chan[index];
    int event_kind = stream_event[index];
    reg_tc_sec[c] = stream_cfg[index][0];
    reg_tc_derand[c] = stream_cfg[index][1];
    reg_tc_tol[c] = stream_cfg[index][2];
    for (int k = 0; k < stream_sent[index]; k++) begin
      send_bit(index, k, gap, k == stream_sent[index] - 1 && event_kind != 0);
    end
    if (event_kind != 0) begin
      repeat (stream_delay[index] - 1) @(posedge clk);
      end_event(c, event_kind);
    end
    if (stream_resume[index]) begin
      for (int k = stream_sent[index]; k < stream_len[index]; k++) send_bit(index, k, gap, 0);
    end
    repeat (300) @(posedge clk);
  endtask

  // an end from outside: 1 abort, 2 track loss, 3 symbol loss, 4 commit,
  // 7 a lock loss as the sequencer shows it, 8 a soft reset in TRACK
  task automatic end_event(int c, int kind);
    case (kind)
      1, 7, 8: begin
        // The sequencer drops seq_track in the cycle it raises seq_abort, so
        // kinds 7 and 8 differ only in the soft reset bit.
        seq_abort[c] <= 1'b1;
        if (kind != 1) seq_track[c] <= 1'b0;
        if (kind == 8) reg_srst[c] <= 1'b1;
        @(posedge clk);
        if (tc_abort_ack[c]) begin
          $error("abort acknowledged in its first cycle");
          errors++;
        end
        @(posedge clk);
        if (!tc_abort_ack[c] || tc_decode[c]) begin
          $error("abort not acknowledged the cycle after, or the context still decodes");
          errors++;
        end
        repeat (10) @(posedge clk);
        reg_srst[c] <= 1'b0;
        repeat (10) @(posedge clk);
        seq_abort[c] <= 1'b0;
        @(posedge clk);
        @(posedge clk);
        if (tc_abort_ack[c]) begin
          $error("abort acknowledgement held after the abort fell");
          errors++;
        end
        repeat (10) @(posedge clk);
        seq_track[c] <= 1'b1;
      end
      2: begin
        seq_track[c] <= 1'b0;
        repeat (20) @(posedge clk);
        seq_track[c] <= 1'b1;
      end
      3: begin
        sym_lock[c] <= 1'b0;
        repeat (20) @(posedge clk);
        sym_lock[c] <= 1'b1;
      end
      4: begin
        reg_commit_apply[c] <= 1'b1;
        @(posedge clk);
        reg_commit_apply[c] <= 1'b0;
      end
      default: begin
        // an illegal context state, or no job step at all
        expect_illegal = 1;
        illegal_faults = '0;
        if (kind == 6) dut.u_job.state = 7'd0;
        else if (c == 0) dut.g_ctx[0].u_ctx.state = 2'b11;
        else dut.g_ctx[1].u_ctx.state = 2'b11;
        repeat (3) @(posedge clk);
        if (illegal_faults != (NCH'(1) << c)) begin
          $error("upset of channel %0d gave faults %b", c, illegal_faults);
          errors++;
        end
        expect_illegal = 0;
      end
    endcase
  endtask

  initial begin
    for (int c = 0; c < NCH; c++) last_end_valid[c] = -1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    reg_tc_mode <= '1;
    seq_track <= '1;
    sym_lock <= '1;
    repeat (3) @(posedge clk);

    // both channels at the top rate
    phase_shared = 1;
    fork
      send_stream(0, 320);
      send_stream(1, 320);
    join
    phase_shared = 0;

    send_stream(2, 0);
    send_stream(3, 0);
    phase_shared = 1;
    send_stream(4, 320);
    phase_shared = 0;

    // the DMA holds both slots from here, so the next CLTU is abandoned
    dma_hold = 1;
    send_stream(5, 0);
    send_stream(6, 0);
    dma_hold = 0;
    repeat (100) @(posedge clk);
    send_stream(7, 0);

    // ends in the end work, a commit, a tail with one error and an abort
    // while the last bit waits in the input register
    send_stream(8, 0);
    phase_shared = 1;
    send_stream(9, 320);
    phase_shared = 0;
    send_stream(10, 0);
    send_stream(11, 0);
    phase_shared = 1;
    send_stream(12, 0);
    send_stream(13, 0);
    send_stream(14, 0);
    phase_shared = 0;
    send_stream(15, 0);

    // a lock loss and a soft reset, each meeting seq_abort in one cycle
    send_stream(16, 0);
    send_stream(17, 0);
    repeat (200) @(posedge clk);

    for (int c = 0; c < NCH; c++) begin
      if (expected[c].size() != 0) begin
        $error("channel %0d: %0d expected pieces never offered", c, expected[c].size());
        errors++;
      end
      for (int k = 0; k < COUNT_KINDS; k++) begin
        if (counts[c][k] != expect_counts[c][k]) begin
          $error("channel %0d counter %0d is %0d, expected %0d", c, k, counts[c][k],
                 expect_counts[c][k]);
          errors++;
        end
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (5_000_000) @(posedge clk);
    $error("watchdog");
    $finish;
  end

endmodule
