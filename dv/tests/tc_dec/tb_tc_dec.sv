// Telecommand decoder against the cycle model, both channels interleaved
module tb_tc_dec;
  import gb_tc_model_pkg::*;
  `include "gb_tc_bound.svh"

  localparam int NCH = 2;
  localparam longint WATCHDOG = 80_000_000;

  // targets of the aimed ends
  localparam int AIM_SEARCH = 1;
  localparam int AIM_MID_CODEBLOCK = 2;
  localparam int AIM_FIRST_PASS = 3;
  localparam int AIM_DECISION = 4;
  localparam int AIM_SECOND_PASS = 5;
  localparam int AIM_MIDDLE_WORD = 6;
  localparam int AIM_CHECK = 7;
  localparam int AIM_LAST_WORD = 8;
  localparam int AIM_COMMIT = 9;
  localparam int AIM_AFTER_OFFER = 10;
  localparam int AIM_B63_WAITING = 11;
  localparam int AIM_BOTH_WAITING = 12;
  localparam int AIM_OTHER_JOB = 13;
  localparam int AIM_START_CUT = 14;
  localparam int AIMS = 15;

  // DMA behaviour: running, stalled, freeing a slot only in a check cycle
  // that needs it, or keeping its last piece back so that a long CLTU finds
  // no slot when its first piece is full
  localparam int DMA_RUN = 0;
  localparam int DMA_STALL = 1;
  localparam int DMA_EDGE = 2;
  localparam int DMA_KEEP_ONE = 3;

  // kinds of end from outside
  localparam int END_ABORT = 0;
  localparam int END_TRACK = 1;
  localparam int END_LOCK = 2;
  localparam int END_COMMIT = 3;
  localparam int END_SRST = 4;
  localparam int END_LOSS = 5;
  localparam int END_LOSS_SRST = 6;
  localparam int END_KINDS = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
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
  logic [NCH-1:0] tc_slot_take;
  logic tc_fb_req;
  logic [9:0] tc_fb_addr;
  logic [31:0] tc_fb_wdata;
  logic fsy_tc_fb_ack;
  logic [NCH-1:0] tc_piece_valid;
  logic [NCH-1:0] tc_piece_slot;
  logic [NCH*11-1:0] tc_piece_bytes;
  logic [NCH*32-1:0] tc_piece_status;
  logic [NCH*16-1:0] tc_piece_crc;
  logic [NCH-1:0] tc_decode;
  logic [NCH-1:0] tc_invert;
  logic [NCH-1:0] tc_evt_cltu;
  logic [NCH-1:0] tc_evt_cb_ok;
  logic [NCH-1:0] tc_evt_cb_corr;
  logic [NCH-1:0] tc_evt_cb_rej;
  logic [NCH-1:0] tc_evt_abandon;
  logic [NCH-1:0] tc_evt_empty;
  logic [NCH-1:0] tc_abort_ack;
  logic tc_illegal;
  logic [NCH-1:0] tc_fault;

  always #5 clk = ~clk;

  bind gb_tc_dec gb_tc_dec_chk #(.NCH(NCH)) u_chk (.*);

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

  longint cycle = 0;
  int errors = 0;
  int mismatches = 0;

  logic [31:0] rng = 32'h2F6E_2B1D;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic bit chance(int percent_tenths);
    return int'(rnd() % 1000) < percent_tenths;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors < 40) $error("cycle %0d: %s", cycle, what);
  endfunction

  // frame sync's side: slots kept for the decoder, and the frame buffer port
  bit held[NCH][2];
  bit next_slot[NCH];
  bit done_now[NCH];
  bit done_slot[NCH];
  bit fb_busy = 1'b0;
  bit [30:0] busy_history = '0;
  logic [31:0] frame_buffer[1024];
  int slot_owner[NCH][2];

  for (genvar c = 0; c < NCH; c++) begin : g_slot
    assign fsy_slot_next[c] = next_slot[c];
    assign fsy_slot_free[c] = !held[c][next_slot[c]] || (done_now[c] && done_slot[c] == next_slot[c]);
  end

  assign fsy_tc_fb_ack = tc_fb_req && !fb_busy;

  // stimulus of each channel
  int stream[NCH];
  int position[NCH];
  int starts[NCH][$];
  bit sending[NCH];
  int period[NCH];
  longint next_bit[NCH];
  longint abort_until[NCH];
  longint srst_until[NCH];
  longint track_until[NCH];
  longint lock_until[NCH];
  longint aos_until[NCH];
  bit link_sec[NCH];
  bit link_derand[NCH];
  bit link_tol[NCH];
  bit cltu_sec[NCH];
  int item_seed = 1;

  // knobs of the current phase
  int event_rate = 0;
  int aim = AIM_SEARCH;
  longint aim_since = 0;
  int aims_given_up = 0;
  bit aiming = 1'b0;
  int aimed[AIMS][END_KINDS];
  bit twin = 1'b0;
  bit long_only = 1'b0;
  int long_share = 0;
  int short_share = 60;
  int error_share = 20;
  int double_share = 5;
  int idle_max = 48;
  int busy_share = 30;
  int dma_latency = 40;
  int dma_mode = DMA_RUN;
  bit busy_next;
  int edge_frees = 0;
  int kept_back = 0;
  int abandons_full = 0;

  // the DMA's queue of offered pieces
  typedef struct {
    bit slot;
    int bytes;
    logic [31:0] status;
    logic [15:0] crc;
    int offer;
    bit sec;
  } piece_t;
  piece_t offered[NCH][$];
  longint dma_ready[NCH];

  gb_tc_bound bound[NCH];
  int events_seen[NCH][6];
  int total_events[NCH][6];
  longint total_taken[NCH];
  int total_overflows[NCH];
  int longest_wait[NCH];
  int longest_job = 0;
  int write_waits = 0;
  int model_faults = 0;
  int pieces_read[NCH];
  int offers_seen[NCH];
  int aborts_seen[NCH];

  // pieces closed by seq_abort and a falling seq_track, without and with a soft reset
  int meetings[2];

  // one item of a channel's uplink: idle, then a CLTU of tagged codeblocks
  // with errors and an end
  function automatic void add_item(int c);
    int s;
    int count;
    int first;
    int start;
    int choice;
    int idle;
    bit invert;
    if (twin && c == 1) return;
    s = stream[c];
    invert = rnd() % 4 == 0;
    idle = rnd() % 3 == 0 ? 0 : int'(rnd() % (idle_max + 1));

    // twins: the same CLTU shape on both channels, so their codeblocks end in the same cycle
    if (twin) begin
      count = 1 + int'(rnd() % 12);
      for (int t = 0; t < NCH; t++) begin
        gbt_invert(stream[t], int'(invert));
        gbt_idle(stream[t], idle);
        starts[t].push_back(gbt_start(stream[t]));
        void'(gbt_tagged(stream[t], count, t, item_seed++, int'(link_derand[t])));
        gbt_tail(stream[t]);
        gbt_invert(stream[t], 0);
      end
      return;
    end

    gbt_invert(s, int'(invert));
    gbt_idle(s, idle);
    start = gbt_start(s);
    starts[c].push_back(start);
    if (rnd() % 10 == 0) gbt_flip(s, start + int'(rnd() % 16));

    choice = int'(rnd() % 100);
    if (choice < long_share) begin
      int lengths[7] = '{145, 146, 147, 148, 292, 293, 300};
      count = lengths[rnd()%(long_only ? 2 : 7) + (long_only ? 2 : 0)];
    end else if (choice < long_share + (100 - long_share) * short_share / 100) begin
      count = 1 + int'(rnd() % 4);
    end else begin
      count = 5 + int'(rnd() % 36);
    end
    first = gbt_tagged(s, count, c, item_seed++, int'(link_derand[c]));

    // one or two errors in a codeblock, never more: three can pass for one
    // in SEC mode and deliver a codeblock that was not sent
    for (int k = 0; k < count; k++) begin
      int base;
      int draw;
      base = gbt_sent_position(s, first + k);
      draw = int'(rnd() % 1000);
      if (draw < 10 * error_share) begin
        gbt_flip(s, base + int'(rnd() % 64));
      end else if (draw < 10 * (error_share + double_share)) begin
        int a;
        int b;
        a = int'(rnd() % 63);
        b = (a + 1 + int'(rnd() % 62)) % 63;
        gbt_flip(s, base + a);
        gbt_flip(s, base + b);
      end
    end

    choice = int'(rnd() % 10);
    if (choice < 7) begin
      gbt_tail(s);
    end else if (choice < 8) begin
      gbt_tail(s);
      gbt_flip(s, gbt_length(s) - 64 + int'(rnd() % 64));
    end else begin
      gbt_garbage(s, item_seed++);
    end
    gbt_invert(s, 0);
  endfunction

  // model against the unit, every output in every cycle
  int model_out[NCH];
  int model_req;
  int model_addr;
  int model_data;

  function automatic void compare();
    int req;
    int addr;
    int data;
    for (int c = 0; c < NCH; c++) begin
      logic [11:0] seen;
      logic [11:0] want;
      want = 12'(model_out[c]);
      seen = {tc_abort_ack[c], tc_evt_empty[c], tc_evt_abandon[c], tc_evt_cb_rej[c], tc_evt_cb_corr[c],
              tc_evt_cb_ok[c], tc_evt_cltu[c], tc_invert[c], tc_decode[c],
              tc_piece_valid[c] ? tc_piece_slot[c] : 1'b0, tc_piece_valid[c], tc_slot_take[c]};
      if (!want[1]) want[2] = 1'b0;
      if (seen !== want) begin
        mismatches++;
        if (mismatches < 30)
          $error("cycle %0d channel %0d: outputs %03h, model %03h (bits: 0 take, 1 offer, 2 slot, 3 decode, 4 invert, 5 cltu, 6 ok, 7 corr, 8 rej, 9 abandon, 10 empty, 11 abort ack)",
                 cycle, c, seen, want);
      end
      if (want[1] && tc_piece_valid[c] === 1'b1) begin
        int bytes;
        int status;
        int crc;
        int offer;
        void'(gbt_unit_piece(c, bytes, status, crc, offer));
        if (seq_abort[c] && !seq_track[c] && status[11]) begin
          meetings[reg_srst[c]]++;
          if (int'(status[14:12]) != (reg_srst[c] ? TC_END_ABORT : TC_END_TRACK_LOSS))
            fail($sformatf("channel %0d: model cause %0d with abort and TRACK falling, soft reset %b", c,
                           status[14:12], reg_srst[c]));
        end
        if (tc_piece_bytes[c*11+:11] !== 11'(bytes) || tc_piece_status[c*32+:32] !== 32'(status) ||
            tc_piece_crc[c*16+:16] !== 16'(crc)) begin
          mismatches++;
          if (mismatches < 30)
            $error("cycle %0d channel %0d: piece of %0d bytes, status %08h, CRC %04h; model %0d, %08h, %04h", cycle,
                   c, tc_piece_bytes[c*11+:11], tc_piece_status[c*32+:32], tc_piece_crc[c*16+:16], bytes,
                   status, crc);
        end
      end
      if (tc_fault[c] !== 1'b0) fail($sformatf("channel %0d: tc_fault with no upset", c));
    end
    if (tc_illegal !== 1'b0) fail("tc_illegal with no upset");
    req = model_req;
    addr = model_addr;
    data = model_data;
    if (tc_fb_req !== 1'(req) || (req != 0 && (tc_fb_addr !== 10'(addr) || tc_fb_wdata !== 32'(data)))) begin
      mismatches++;
      if (mismatches < 30)
        $error("cycle %0d: write request %0b to %03h data %08h, model %0d to %03h data %08h", cycle, tc_fb_req,
               tc_fb_addr, tc_fb_wdata, req, addr, data);
    end
  endfunction

  // the DMA reads a piece from its slot, checks it and frees the slot
  function automatic void dma_read(int c, piece_t p);
    byte unsigned octets[$];
    logic [15:0] crc;
    crc = 16'hFFFF;
    if (slot_owner[c][p.slot] != 2) fail($sformatf("channel %0d: slot %0d read but never offered", c, p.slot));
    for (int k = 0; k < p.bytes; k++) begin
      byte unsigned lane;
      int want;
      lane = frame_buffer[{1'(c), p.slot, 8'(k / 4)}][8*(k%4)+:8];
      want = gbt_unit_offer_octet(c, p.offer, k);
      if (want >= 0 && int'(lane) != want)
        fail($sformatf("channel %0d: octet %0d of the piece in slot %0d is %02h, model %02h", c, k, p.slot, lane,
                       want));
      crc ^= {lane, 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? (crc << 1) ^ 16'h1021 : crc << 1;
      octets.push_back(lane);
    end
    for (int k = p.bytes; k % 4 != 0; k++)
      if (frame_buffer[{1'(c), p.slot, 8'(k / 4)}][8*(k%4)+:8] !== 8'h00)
        fail($sformatf("channel %0d: lane %0d past the piece in slot %0d is not 0", c, k % 4, p.slot));
    if (crc !== p.crc) fail($sformatf("channel %0d: slot gives CRC %04h, piece offered with %04h", c, crc, p.crc));
    bound[c].piece(p.status, octets, p.sec);
    slot_owner[c][p.slot] = 0;
    pieces_read[c]++;
  endfunction

  // what the unit did in this cycle, seen by frame sync, the DMA and the bound
  function automatic void observe();
    if (tc_fb_req === 1'b1 && fsy_tc_fb_ack === 1'b1) begin
      int c;
      int s;
      c = int'(tc_fb_addr[9]);
      s = int'(tc_fb_addr[8]);
      if (slot_owner[c][s] == 2) fail($sformatf("channel %0d: write to slot %0d while the DMA owns it", c, s));
      if (slot_owner[c][s] == 0 && 1'(s) != next_slot[c])
        fail($sformatf("channel %0d: write to slot %0d, neither held nor next", c, s));
      frame_buffer[tc_fb_addr] = tc_fb_wdata;
    end
    for (int c = 0; c < NCH; c++) begin
      if (tc_slot_take[c] === 1'b1) begin
        if (!fsy_slot_free[c]) fail($sformatf("channel %0d takes slot %0d, which is not free", c, next_slot[c]));
        slot_owner[c][next_slot[c]] = 1;
      end
      if (tc_piece_valid[c] === 1'b1) begin
        piece_t p;
        int bytes;
        int status;
        int crc;
        p.slot = tc_piece_slot[c];
        p.bytes = int'(tc_piece_bytes[c*11+:11]);
        p.status = tc_piece_status[c*32+:32];
        p.crc = tc_piece_crc[c*16+:16];
        void'(gbt_unit_piece(c, bytes, status, crc, p.offer));
        p.sec = cltu_sec[c];
        if (slot_owner[c][p.slot] != 1)
          fail($sformatf("channel %0d: piece offered in slot %0d, which it does not hold", c, p.slot));
        slot_owner[c][p.slot] = 2;
        offered[c].push_back(p);
        offers_seen[c]++;
      end
      if (tc_evt_cltu[c] === 1'b1) begin
        cltu_sec[c] = reg_tc_sec[c];
        events_seen[c][TC_CNT_CLTU]++;
      end
      if (tc_evt_cb_ok[c] === 1'b1) begin
        bound[c].accept();
        events_seen[c][TC_CNT_CB_OK]++;
      end
      if (tc_evt_cb_corr[c] === 1'b1) events_seen[c][TC_CNT_CB_CORR]++;
      if (tc_evt_cb_rej[c] === 1'b1) events_seen[c][TC_CNT_CB_REJ]++;
      if (tc_evt_abandon[c] === 1'b1) begin
        if (tc_piece_valid[c] === 1'b1) abandons_full++;
        bound[c].abandon();
        events_seen[c][TC_CNT_ABANDON]++;
      end
      if (tc_evt_empty[c] === 1'b1) events_seen[c][TC_CNT_EMPTY]++;
    end
  endfunction

  // an end from outside, held for a while
  function automatic void start_end(int c, int kind, longint length = 0);
    if (length == 0) length = 1 + longint'(rnd() % (rnd() % 4 == 0 ? 2000 : 40));
    case (kind)
      END_ABORT: begin
        abort_until[c] = cycle + length;
        aborts_seen[c]++;
      end
      END_TRACK: track_until[c] = cycle + length;
      END_LOCK: lock_until[c] = cycle + length;

      // a soft reset, alone or joined in its first cycle by the
      // sequencer's abort, a loss of TRACK or both
      END_SRST: begin
        srst_until[c] = cycle + length;
        if (rnd() % 2 == 0) begin
          abort_until[c] = cycle + length + longint'(rnd() % 3);
          aborts_seen[c]++;
        end
        if (rnd() % 2 == 0) track_until[c] = cycle + length + longint'(rnd() % 3);
      end

      // The sequencer leaving TRACK on a loss of lock raises seq_abort in
      // the cycle in which seq_track falls, and symbol lock often goes too.
      END_LOSS, END_LOSS_SRST: begin
        abort_until[c] = cycle + 1 + longint'(rnd() % 3);
        aborts_seen[c]++;
        track_until[c] = cycle + length;
        if (rnd() % 2 == 0) lock_until[c] = cycle + length;
        if (kind == END_LOSS_SRST) srst_until[c] = cycle + length;
      end
      default: begin
        link_sec[c] = rnd() % 2 == 0;
        link_derand[c] = rnd() % 2 == 0;
        link_tol[c] = rnd() % 2 == 0;
        if (rnd() % 5 == 0) aos_until[c] = cycle + 1 + length;
        reg_commit_apply[c] <= 1'b1;
      end
    endcase
  endfunction

  // whether the model's next cycle is the aimed state of channel c
  function automatic bit aimed_at(int c, int target, bit offered_now);
    int probe;
    int other;
    int phase;
    int step;
    probe = gbt_unit_probe(c);
    other = gbt_unit_probe(1 - c);
    phase = (probe >> 8) & 7;
    step = (probe >> 2) & 63;
    case (target)
      AIM_SEARCH: return !probe[0];
      AIM_MID_CODEBLOCK: return probe[0] && phase == TC_JOB_IDLE && step > 8 && step < 60;
      AIM_FIRST_PASS: return phase == TC_JOB_FIRST_PASS && step > 2 && step < 60;
      AIM_DECISION: return phase == TC_JOB_FIRST_PASS && step == 63;
      AIM_SECOND_PASS: return phase == TC_JOB_SECOND_PASS && step > 10;
      AIM_MIDDLE_WORD: return phase == TC_JOB_MIDDLE_WORD;
      AIM_CHECK: return phase == TC_JOB_CHECK;
      AIM_LAST_WORD: return phase == TC_JOB_LAST_WORD;
      AIM_COMMIT: return phase == TC_JOB_FIRST_WORD && !busy_next;
      AIM_AFTER_OFFER: return offered_now;
      AIM_B63_WAITING: return probe[0] && phase == TC_JOB_IDLE && step == 63 && probe[1];
      AIM_BOTH_WAITING: return probe[1] && other[1] && phase == TC_JOB_IDLE && ((other >> 8) & 7) == TC_JOB_IDLE;
      AIM_OTHER_JOB: return probe[0] && ((other >> 8) & 7) != TC_JOB_IDLE;
      default: return 1'b0;
    endcase
  endfunction

  // inputs of the next cycle
  function automatic void drive();
    // frame sync's writes, at most two cycles of any 32, mostly where the
    // decoder writes
    bit writing;
    writing = 1'b0;
    for (int c = 0; c < NCH; c++)
      writing |= ((gbt_unit_probe(c) >> 8) & 7) inside {TC_JOB_MIDDLE_WORD, TC_JOB_LAST_WORD, TC_JOB_FIRST_WORD};
    busy_next = chance(writing ? 10 * busy_share : 20) && $countones(busy_history) < 2;
    fb_busy <= busy_next;
    busy_history <= {busy_history[29:0], busy_next};

    // a state that the bit timing of the phase never brings is left for another
    if (aiming && cycle - aim_since > 300_000) begin
      aims_given_up++;
      aim = 1 + int'(rnd() % (AIMS - 1));
      aim_since = cycle;
    end

    for (int c = 0; c < NCH; c++) begin
      bit valid;
      bit ending;
      reg_commit_apply[c] <= 1'b0;
      valid = 1'b0;
      if (sending[c] && cycle + 1 >= next_bit[c]) begin
        if (position[c] + 128 > gbt_length(stream[c])) add_item(c);
        sym_bit[c] <= 1'(gbt_bit(stream[c], position[c]));
        position[c]++;
        next_bit[c] += period[c];
        valid = 1'b1;
      end
      sym_valid[c] <= valid;
      while (starts[c].size() > 0 && starts[c][0] < position[c] - 1) void'(starts[c].pop_front());

      // random and aimed ends
      ending = cycle < abort_until[c] || cycle < srst_until[c] || cycle < track_until[c] || cycle < lock_until[c] ||
          cycle < aos_until[c];
      if (!ending && sending[c]) begin
        if (aiming && aim == AIM_START_CUT) begin
          // an end over the first bit of a start sequence only, so that the
          // search sees the other 15 and must not find it whole
          if (valid && starts[c].size() > 0 && starts[c][0] == position[c] - 1) begin
            int kind;
            kind = int'(rnd() % END_KINDS);
            aimed[aim][kind]++;
            start_end(c, kind, 2);
            aim = 1 + int'(rnd() % (AIMS - 1));
            aim_since = cycle;
          end
        end else if (aiming && aimed_at(c, aim, tc_piece_valid[c] === 1'b1)) begin
          int kind;
          kind = int'(rnd() % END_KINDS);
          aimed[aim][kind]++;
          start_end(c, kind);
          aim = 1 + int'(rnd() % (AIMS - 1));
          aim_since = cycle;
        end else if (event_rate > 0 && int'(rnd() % 100000) < event_rate) begin
          start_end(c, int'(rnd() % END_KINDS));
        end
      end
      seq_abort[c] <= cycle < abort_until[c];
      reg_srst[c] <= cycle < srst_until[c];
      seq_track[c] <= !(cycle < track_until[c]);
      sym_lock[c] <= !(cycle < lock_until[c]);

      // the link mode changes only with a commit
      if (reg_tc_mode[c] != !(cycle < aos_until[c])) reg_commit_apply[c] <= 1'b1;
      reg_tc_mode[c] <= !(cycle < aos_until[c]);
      reg_tc_sec[c] <= link_sec[c];
      reg_tc_derand[c] <= link_derand[c];
      reg_tc_tol[c] <= link_tol[c];
    end
  endfunction

  // the DMA, in order per channel, with its latency and stalls
  function automatic void dma();
    for (int c = 0; c < NCH; c++) begin
      bit edge_free;
      done_now[c] <= 1'b0;
      edge_free = 1'b0;

      // a slot freed in the very cycle a codeblock looks for one
      if (dma_mode == DMA_EDGE && offered[c].size() > 0 && held[c][next_slot[c]]) begin
        int probe;
        probe = gbt_unit_probe(c);
        edge_free = ((probe >> 8) & 7) == TC_JOB_CHECK && probe[11] && offered[c][0].slot == next_slot[c];
      end
      if (offered[c].size() > 0 && (edge_free || cycle >= dma_ready[c]) &&
          (edge_free || dma_mode == DMA_RUN || (dma_mode == DMA_KEEP_ONE && offered[c].size() > 1))) begin
        piece_t p;
        p = offered[c].pop_front();
        dma_read(c, p);
        done_now[c] <= 1'b1;
        done_slot[c] <= p.slot;
        dma_ready[c] = cycle + 2 + longint'(rnd() % (dma_latency + 1));
        if (edge_free) edge_frees++;
        if (dma_mode == DMA_KEEP_ONE) kept_back++;
      end
    end
  endfunction

  // slot bookkeeping of frame sync at the end of the cycle
  function automatic void keep_slots();
    for (int c = 0; c < NCH; c++) begin
      bit next_held[2];
      next_held = held[c];
      if (done_now[c]) next_held[done_slot[c]] = 1'b0;
      if (tc_slot_take[c] === 1'b1) next_held[next_slot[c]] = 1'b1;
      held[c] <= next_held;
      if (tc_slot_take[c] === 1'b1) next_slot[c] <= !next_slot[c];
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int in[NCH];
      for (int c = 0; c < NCH; c++)
        in[c] = {19'd0, reg_srst[c], next_slot[c], fsy_slot_free[c], sym_bit[c], sym_valid[c], sym_lock[c],
                 seq_track[c], seq_abort[c], reg_commit_apply[c], reg_tc_tol[c], reg_tc_derand[c], reg_tc_sec[c],
                 reg_tc_mode[c]};
      gbt_unit_step(in[0], in[1], int'(fsy_tc_fb_ack), model_out[0], model_out[1], model_req, model_addr,
                    model_data);
      compare();
      observe();
      keep_slots();
      dma();
      drive();
    end
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
    if (errors + mismatches > 1000) begin
      $display("TEST FAILED: stopped at cycle %0d after %0d errors, %0d of them mismatches with the model", cycle,
               errors + mismatches, mismatches);
      $finish;
    end
  end

  // abort acknowledgement, independent of the model
  logic [NCH-1:0] abort_before = '0;
  always @(posedge clk) begin
    if (rst_n)
      for (int c = 0; c < NCH; c++)
        if (tc_abort_ack[c] !== abort_before[c])
          fail($sformatf("channel %0d: abort acknowledge %b after seq_abort %b", c, tc_abort_ack[c], abort_before[c]));
    abort_before <= rst_n ? seq_abort : '0;
  end

  // model figures of one run between resets
  function automatic void gather();
    for (int c = 0; c < NCH; c++) begin
      total_taken[c] += gbt_unit_stat(c, 0);
      total_overflows[c] += gbt_unit_stat(c, 1);
      if (gbt_unit_stat(c, 2) > longest_wait[c]) longest_wait[c] = gbt_unit_stat(c, 2);
      for (int k = 0; k < 6; k++) total_events[c][k] += events_seen[c][k];
    end
    if (gbt_unit_stat(0, 3) > longest_job) longest_job = gbt_unit_stat(0, 3);
    write_waits += gbt_unit_stat(0, 4);
    model_faults += gbt_unit_stat(0, 5);
  endfunction

  task automatic hard_reset();
    if (rst_n) $display("hard reset with channel 0 %s and channel 1 %s", tc_decode[0] ? "in a CLTU" : "searching",
                        tc_decode[1] ? "in a CLTU" : "searching");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    gather();
    gbt_unit_reset(NCH);
    for (int c = 0; c < NCH; c++) begin
      held[c] = '{0, 0};
      next_slot[c] = 1'b0;
      done_now[c] = 1'b0;
      slot_owner[c] = '{0, 0};
      offered[c].delete();
      if (bound[c] != null) errors += bound[c].errors;
      for (int k = 0; k < 6; k++) events_seen[c][k] = 0;
      stream[c] = gbt_stream_new();
      position[c] = 0;
      starts[c].delete();
      bound[c] = new("tc_dec", c, stream[c]);
      abort_until[c] = 0;
      srst_until[c] = 0;
      track_until[c] = 0;
      lock_until[c] = 0;
      aos_until[c] = 0;
    end
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // channels send from now on at the given periods, offset apart
  task automatic send(int period0, int period1, int offset);
    period[0] = period0;
    period[1] = period1;
    next_bit[0] = cycle + 2;
    next_bit[1] = cycle + 2 + offset;
    sending[0] = period0 > 0;
    sending[1] = period1 > 0;
  endtask

  task automatic run(string name, longint cycles);
    longint stop_at;
    stop_at = cycle + cycles;
    while (cycle < stop_at) @(posedge clk);
    $display("%s: to cycle %0d, channel 0 %0d bits, channel 1 %0d bits, %0d pieces offered, %0d mismatches", name,
             cycle, position[0], position[1], offers_seen[0] + offers_seen[1], mismatches);
  endtask

  // stop the bits, end every CLTU and let the DMA take every piece
  task automatic drain();
    sending = '{0, 0};
    dma_mode = DMA_RUN;
    aiming = 1'b0;
    event_rate = 0;
    repeat (400) @(posedge clk);
    for (int c = 0; c < NCH; c++) track_until[c] = cycle + 4;
    repeat (3000) @(posedge clk);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("tc_seed=%d", seed)) rng = 32'(seed) ^ 32'h2F6E_2B1D;
    for (int c = 0; c < NCH; c++) begin
      link_sec[c] = c == 1;
      link_derand[c] = c == 1;
      link_tol[c] = c == 1;
      cltu_sec[c] = 1'b0;
      sending[c] = 1'b0;
    end
    repeat (5) @(posedge clk);
    hard_reset();

    // both channels at the top rate, bits in the same cycle and codeblocks ending together
    twin = 1'b1;
    send(320, 320, 0);
    run("top rate, same cycle", 2_000_000);
    twin = 1'b0;

    // faster bits with random ends, errors and polarities
    event_rate = 4;
    send(270, 283, 17);
    run("both channels, random ends", 3_000_000);

    // ends aimed at every state of a channel and its job
    event_rate = 0;
    aiming = 1'b1;
    aim = AIM_SEARCH;
    aim_since = cycle;
    short_share = 90;
    idle_max = 8;
    send(270, 290, 5);
    run("aimed ends", 4_000_000);
    send(280, 280, 0);
    run("aimed ends, bits in the same cycle", 4_000_000);
    aiming = 1'b0;

    // Long CLTUs on one channel at a time, then slots held back. One channel
    // alone can take a bit every 72 cycles, because two bits arriving during
    // its own job of at most 133 cycles would need a period below 67.
    long_share = 50;
    short_share = 60;
    idle_max = 48;
    error_share = 3;
    double_share = 0;
    aos_until[1] = cycle + 100_000_000;
    send(72, 0, 0);
    run("channel 0 alone, long CLTUs", 3_000_000);
    dma_mode = DMA_KEEP_ONE;
    long_share = 100;
    long_only = 1'b1;
    run("channel 0 alone, one piece kept back", 2_500_000);
    long_only = 1'b0;
    long_share = 0;
    dma_mode = DMA_STALL;
    run("channel 0 alone, DMA stalled", 500_000);
    dma_mode = DMA_EDGE;
    run("channel 0 alone, slots freed at the check", 1_500_000);
    dma_mode = DMA_RUN;
    aos_until[1] = cycle + 1;
    aos_until[0] = cycle + 100_000_000;
    long_share = 50;
    send(0, 72, 0);
    run("channel 1 alone, long CLTUs", 2_000_000);
    dma_mode = DMA_KEEP_ONE;
    long_share = 100;
    long_only = 1'b1;
    run("channel 1 alone, one piece kept back", 2_000_000);
    long_only = 1'b0;
    long_share = 0;
    dma_mode = DMA_STALL;
    run("channel 1 alone, DMA stalled", 500_000);
    dma_mode = DMA_RUN;
    aos_until[0] = cycle + 1;

    // a hard reset in mid-CLTU, then both again with the DMA stalling at times
    error_share = 20;
    double_share = 5;
    send(320, 320, 160);
    run("both before the reset", 300_000);
    while (tc_decode !== 2'b11) @(posedge clk);
    repeat (1 + rnd() % 3000) @(posedge clk);
    hard_reset();
    send(270, 270, 60);
    event_rate = 3;
    run("both after the reset", 2_000_000);
    dma_mode = DMA_STALL;
    run("both, DMA stalled", 800_000);
    dma_mode = DMA_EDGE;
    run("both, slots freed at the check", 1_500_000);
    dma_mode = DMA_RUN;
    run("both, DMA running", 500_000);

    drain();
    for (int c = 0; c < NCH; c++) begin
      bound[c].finish();
      errors += bound[c].errors;
      for (int k = 0; k < 6; k++)
        if (events_seen[c][k] != gbt_unit_counter(c, k))
          fail($sformatf("channel %0d: counter %0d is %0d, model %0d", c, k, events_seen[c][k],
                         gbt_unit_counter(c, k)));
      if (offered[c].size() != 0) fail($sformatf("channel %0d: %0d pieces never taken", c, offered[c].size()));
    end
    gather();
    for (int c = 0; c < NCH; c++) begin
      if (total_overflows[c] != 0) fail($sformatf("channel %0d: %0d input register overflows", c, total_overflows[c]));
      $display("channel %0d: %0d bits taken, longest wait of a bit %0d cycles; %0d CLTUs, %0d codeblocks accepted, %0d corrected, %0d rejected, %0d CLTUs abandoned, %0d empty; %0d pieces read, %0d aborts",
               c, total_taken[c], longest_wait[c], total_events[c][0], total_events[c][1], total_events[c][2],
               total_events[c][3], total_events[c][4], total_events[c][5], pieces_read[c], aborts_seen[c]);
    end
    if (model_faults != 0) fail($sformatf("%0d model faults", model_faults));
    $display("%0d pieces closed by an abort as TRACK fell, %0d of them in a soft reset", meetings[0] + meetings[1],
             meetings[1]);
    if (meetings[0] == 0 || meetings[1] == 0) fail("an abort as TRACK fell did not close a piece with and without a soft reset");
    $display("longest job %0d cycles, %0d write waits, %0d slots freed in a check cycle, %0d pieces read with one kept back, %0d abandons with a full piece",
             longest_job, write_waits, edge_frees, kept_back, abandons_full);
    $display("%0d aimed states not reached within 300,000 cycles and left", aims_given_up);
    for (int a = 1; a < AIMS; a++)
      $display("aimed state %0d: %0d aborts, %0d track losses, %0d lock losses, %0d commits, %0d soft resets, %0d losses of lock, %0d losses of lock in a soft reset",
               a, aimed[a][END_ABORT], aimed[a][END_TRACK], aimed[a][END_LOCK], aimed[a][END_COMMIT],
               aimed[a][END_SRST], aimed[a][END_LOSS], aimed[a][END_LOSS_SRST]);
    errors += mismatches;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d of them mismatches with the model", errors, mismatches);
    $finish;
  end
endmodule
