// Telecommand decoder, frame sync and DMA together: CLTUs to records in memory
module tb_tc_backend;

  localparam int NCH = 2;
  localparam int MAX_STREAMS = 16;
  localparam int COUNT_KINDS = 6;
  localparam logic [31:0] RING0_BASE = 32'h1000_0000;
  localparam logic [31:0] RING1_BASE = 32'h2000_0000;
  localparam logic [31:0] RING2_BASE = 32'h3000_0000;
  localparam logic [31:0] RING0_SIZE = 32'h0000_2000;
  localparam logic [31:0] RING1_SIZE = 32'h0000_1000;
  localparam logic [31:0] RING2_SIZE = 32'h0000_0100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // decoder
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
  wire [NCH-1:0] fsy_slot_free;
  wire [NCH-1:0] fsy_slot_next;
  wire fsy_tc_fb_ack;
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

  // frame sync and DMA
  wire fsy_bit_ready;
  wire fsy_frame_valid;
  wire [0:0] fsy_frame_chan;
  wire fsy_frame_slot;
  wire [10:0] fsy_frame_bytes;
  wire [31:0] fsy_frame_status;
  wire [15:0] fsy_frame_crc;
  wire fsy_frame_tc;
  wire dma_frame_ready;
  wire dma_frame_wait;
  wire dma_frame_done;
  wire [0:0] dma_frame_done_chan;
  wire dma_frame_done_slot;
  wire dma_fb_req;
  wire [9:0] dma_fb_addr;
  wire fsy_fb_ack;
  wire fsy_fb_rvalid;
  wire [31:0] fsy_fb_rdata;
  wire [NCH-1:0] fsy_lock;
  wire [NCH-1:0] fsy_polarity;
  wire [NCH-1:0] fsy_evt_frame_ok;
  wire [NCH-1:0] fsy_evt_crc_fail;
  wire [NCH-1:0] fsy_evt_hdr_fail;
  wire [NCH-1:0] fsy_evt_drop_slot;
  wire [NCH-1:0] fsy_evt_drop_lock;
  wire [NCH-1:0] fsy_evt_drop_fail;
  wire [NCH-1:0] fsy_abort_ack;
  wire fsy_illegal;
  wire [NCH-1:0] fsy_fault;

  logic [95:0] reg_ring_base = {RING2_BASE, RING1_BASE, RING0_BASE};
  logic [95:0] reg_ring_size = {RING2_SIZE, RING1_SIZE, RING0_SIZE};
  logic [95:0] reg_ring_rptr = '0;
  wire [95:0] dma_ring_wptr;
  wire [2:0] dma_ring_halted;
  wire [2:0] dma_ring_range_halt;
  wire [2:0] dma_ring_par_halt;
  wire dma_idle;
  wire [2:0] dma_evt_record;
  wire [2:0] dma_evt_drop;
  wire [2:0] dma_evt_error;
  wire dma_evt_buf_err;
  wire dma_illegal;
  wire dma_meas_ready;
  wire [3:0] awid;
  wire [31:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire awlock;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire awvalid;
  wire awready;
  wire [31:0] wdata;
  wire [3:0] wstrb;
  wire wlast;
  wire wvalid;
  wire wready;
  wire [3:0] bid;
  wire [1:0] bresp;
  wire bvalid;
  wire bready;

  gb_tc_dec #(
      .NCH(NCH)
  ) u_tc_dec (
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

  gb_frame_sync #(
      .NCH(NCH)
  ) u_frame_sync (
      .clk(clk),
      .rst_n(rst_n),
      .reg_commit_apply(reg_commit_apply),
      .reg_frame_len({2{11'd64}}),
      .reg_search_tol({2{3'd2}}),
      .reg_check_tol({2{3'd4}}),
      .reg_flywheel({2{4'd3}}),
      .reg_aos_tfvn(4'd0),
      .reg_aos_scid(16'd0),
      .reg_aos_check_en(2'b00),
      .reg_deliver_failed(2'b00),
      .sym_resync(2'b00),
      .seq_abort(seq_abort),
      .seq_track(seq_track),
      .vit_bit_valid(1'b0),
      .vit_bit_chan(1'b0),
      .vit_bit(1'b0),
      .fsy_bit_ready(fsy_bit_ready),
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
      .fsy_frame_valid(fsy_frame_valid),
      .fsy_frame_chan(fsy_frame_chan),
      .fsy_frame_slot(fsy_frame_slot),
      .fsy_frame_bytes(fsy_frame_bytes),
      .fsy_frame_status(fsy_frame_status),
      .fsy_frame_crc(fsy_frame_crc),
      .fsy_frame_tc(fsy_frame_tc),
      .dma_frame_ready(dma_frame_ready),
      .dma_frame_wait(dma_frame_wait),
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

  gb_dma #(
      .NCH(NCH)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dma_enable(1'b1),
      .reg_dma_stop(1'b0),
      .reg_ring_base(reg_ring_base),
      .reg_ring_size(reg_ring_size),
      .reg_ring_rptr(reg_ring_rptr),
      .reg_ring_init(3'b000),
      .reg_ring_par_err(3'b000),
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
      .fsy_frame_crc(fsy_frame_crc),
      .fsy_frame_tc(fsy_frame_tc),
      .dma_frame_ready(dma_frame_ready),
      .dma_frame_wait(dma_frame_wait),
      .dma_frame_done(dma_frame_done),
      .dma_frame_done_chan(dma_frame_done_chan),
      .dma_frame_done_slot(dma_frame_done_slot),
      .dma_fb_req(dma_fb_req),
      .dma_fb_addr(dma_fb_addr),
      .fsy_fb_ack(fsy_fb_ack),
      .fsy_fb_rvalid(fsy_fb_rvalid),
      .fsy_fb_rdata(fsy_fb_rdata),
      .meas_rec_valid(1'b0),
      .meas_rec_data(608'd0),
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
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready)
  );

  gb_axi_mem #(.SEED(7)) u_mem (.*);
  gb_axi_chk u_axi_chk (.*);

  // cases from tc_backend_cases.py
  int streams;
  int stream_chan[MAX_STREAMS];
  int stream_len[MAX_STREAMS];
  bit [2:0] stream_cfg[MAX_STREAMS];
  string stream_hex[MAX_STREAMS];
  string stream_ends[MAX_STREAMS];

  typedef struct {
    int bytes;
    bit [31:0] status;
    string octets;
  } piece_t;

  piece_t expected[NCH][$];
  int expect_counts[NCH][COUNT_KINDS];
  int counts[NCH][COUNT_KINDS];
  int errors;

  function automatic void expect_piece(int chan, int bytes, bit [31:0] status, string octets);
    piece_t piece;
    piece.bytes = bytes;
    piece.status = status;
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
    `include "tc_backend_cases.svh"
  end

  // events
  int waits = 0;
  int records[3];
  int drops = 0;
  int buf_errors = 0;
  int pieces_offered[NCH];

  always @(posedge clk) begin
    if (rst_n) begin
      waits += dma_frame_wait;
      buf_errors += dma_evt_buf_err;
      for (int r = 0; r < 3; r++) begin
        records[r] += dma_evt_record[r];
        drops += dma_evt_drop[r];
      end
      for (int c = 0; c < NCH; c++) begin
        pieces_offered[c] += tc_piece_valid[c];
        counts[c][0] += tc_evt_cltu[c];
        counts[c][1] += tc_evt_cb_ok[c];
        counts[c][2] += tc_evt_cb_corr[c];
        counts[c][3] += tc_evt_cb_rej[c];
        counts[c][4] += tc_evt_abandon[c];
        counts[c][5] += tc_evt_empty[c];
      end
      if (tc_illegal || fsy_illegal || dma_illegal) begin
        $error("upset check fired without an upset");
        errors++;
      end
    end
  end

  // channel bits, one every gap cycles, or two cycles apart with 150 after
  // each codeblock when gap is 0
  task automatic send_stream(int index, int gap);
    int c = stream_chan[index];
    reg_tc_sec[c] = stream_cfg[index][0];
    reg_tc_derand[c] = stream_cfg[index][1];
    reg_tc_tol[c] = stream_cfg[index][2];
    for (int k = 0; k < stream_len[index]; k++) begin
      bit block_end = hex_bit(stream_ends[index], k);
      @(posedge clk);
      sym_valid[c] <= 1'b1;
      sym_bit[c]   <= hex_bit(stream_hex[index], k);
      @(posedge clk);
      sym_valid[c] <= 1'b0;
      repeat ((gap > 0 ? gap : (block_end ? 150 : 2)) - 2) @(posedge clk);
    end
    repeat (300) @(posedge clk);
  endtask

  // A waiting piece leaves the DMA idle between its offers, so the slots
  // tell when everything is written.
  task automatic wait_quiet();
    do
      @(posedge clk);
    while (!dma_idle || fsy_frame_valid || u_frame_sync.u_slots.slot_held[0] != 2'b00 ||
           u_frame_sync.u_slots.slot_held[1] != 2'b00);
    repeat (20) @(posedge clk);
  endtask

  function automatic logic [31:0] ring_word(logic [95:0] words, int ring);
    return words[ring*32+:32];
  endfunction

  // Every record of a ring, in order from offset 0, against the pieces
  // that the generator expects of its channel.
  task automatic check_ring(int c, logic [31:0] base);
    logic [31:0] offset = 0;
    int seq = 0;
    while (expected[c].size() > 0) begin
      piece_t want = expected[c].pop_front();
      logic [31:0] word0 = u_mem.peek32(base + offset);
      logic [31:0] word1 = u_mem.peek32(base + offset + 4);
      logic [31:0] head = {8'(seq), 5'd0, 1'b1, 2'(c), 16'(want.bytes)};
      if (offset >= ring_word(dma_ring_wptr, c)) begin
        $error("channel %0d: record %0d missing, write pointer %08x", c, seq,
               ring_word(dma_ring_wptr, c));
        errors++;
        return;
      end
      if (word0 !== head || word1 !== want.status) begin
        $error("channel %0d record %0d: header %08x %08x, expected %08x %08x", c, seq, word0,
               word1, head, want.status);
        errors++;
      end
      for (int k = 0; k < ((want.bytes + 3) / 4) * 4; k++) begin
        logic [7:0] got = u_mem.peek(base + offset + 8 + k);
        logic [7:0] octet = (k < want.bytes) ? 8'(hex_octet(want.octets, k)) : 8'd0;
        if (got !== octet) begin
          $error("channel %0d record %0d octet %0d is %02x, expected %02x", c, seq, k, got,
                 octet);
          errors++;
          break;
        end
      end
      offset += 8 + 4 * ((want.bytes + 3) / 4);
      seq++;
    end
    if (offset != ring_word(dma_ring_wptr, c)) begin
      $error("channel %0d: write pointer %08x after the expected records, expected %08x", c,
             ring_word(dma_ring_wptr, c), offset);
      errors++;
    end
  endtask

  initial begin
    u_mem.aw_stall = 20;
    u_mem.w_stall = 20;
    u_mem.b_stall = 20;
    u_mem.b_delay_max = 8;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    reg_tc_mode <= '1;
    seq_track <= '1;
    sym_lock <= '1;
    repeat (3) @(posedge clk);

    // both channels at the top rate
    fork
      send_stream(0, 320);
      send_stream(1, 320);
    join
    wait_quiet();

    // Ring 0 is left with 4 bytes of room, as if software had not read it.
    // Piece 0 of the 147-codeblock CLTU waits in its slot, its last piece
    // fills the other slot, and the next CLTU finds no slot and is
    // abandoned. Once software frees the ring both pieces are written, in
    // order, and the CLTUs after them go on.
    reg_ring_rptr[31:0] <= ring_word(dma_ring_wptr, 0) + 32'd8;
    send_stream(2, 0);
    send_stream(3, 0);
    repeat (500) @(posedge clk);
    if (waits == 0 || records[0] != 1) begin
      $error("ring 0 full: %0d hand-backs, %0d records", waits, records[0]);
      errors++;
    end
    reg_ring_rptr[31:0] <= ring_word(dma_ring_wptr, 0);
    wait_quiet();
    reg_ring_rptr[31:0] <= ring_word(dma_ring_wptr, 0);
    fork
      send_stream(4, 0);
      send_stream(5, 320);
    join
    wait_quiet();

    $display("records %0d %0d, %0d hand-backs, pieces offered %0d %0d", records[0], records[1],
             waits, pieces_offered[0], pieces_offered[1]);
    check_ring(0, RING0_BASE);
    check_ring(1, RING1_BASE);
    for (int c = 0; c < NCH; c++) begin
      for (int k = 0; k < COUNT_KINDS; k++) begin
        if (counts[c][k] != expect_counts[c][k]) begin
          $error("channel %0d counter %0d is %0d, expected %0d", c, k, counts[c][k],
                 expect_counts[c][k]);
          errors++;
        end
      end
    end
    if (drops != 0 || buf_errors != 0 || u_axi_chk.errors != 0 || u_mem.errors != 0) begin
      $error("%0d drops, %0d buffer errors, %0d AXI errors", drops, buf_errors,
             u_axi_chk.errors + u_mem.errors);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    repeat (5_000_000) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
