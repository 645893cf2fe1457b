// Telecommand delivery: the model decoder fed from the decoder's ports, against its events, offers and the records in memory
package gb_tc_deliver_pkg;
  localparam int PIECE_CB = 146;
  localparam int CB_OCTETS = 7;
  localparam int COUNTERS = 6;

  typedef struct {
    int cltu;
    int piece;
    logic [31:0] status;
    int bytes;
    logic [15:0] crc;
    byte unsigned octets[$];
  } piece_t;

  typedef struct {
    int cltu;
    int index;
    byte unsigned octets[CB_OCTETS];
  } codeblock_t;

  // offers of the model, checked against the decoder's, waiting for memory
  piece_t offered[2][$];
  // every codeblock the model accepted, in order, and the next one memory must show
  codeblock_t accepted[2][$];
  int delivered_next[2];
  int skipped[2];
  piece_t delivered[2][$];
  int dropped_offers[2];
  int dropped_codeblocks[2];
  int open_codeblocks[2];

  // counts the decoder's events must reach, and what was seen at its ports
  int expected_count[2][COUNTERS];
  int seen_cb_ok[2];
  int seen_faults[2];
  int cltu_index[2] = '{-1, -1};
  int cltu_first_codeblock[2][$];

  // what a test injects: context upsets, slot upsets that the DMA finds,
  // and held codeblock bits flipped before b63 or during the job
  bit upset_allowed[2];
  bit buffer_error_allowed[2];
  int held_flip[2] = '{-1, -1};
  int held_flip_count[2];
  bit check_reject_allowed[2];
  int check_rejects[2];

  // end cause of each CLTU as the model gave it
  int model_cause[2][int];

  // how hard the two channels pressed on the decoder
  int same_cycle_bits;
  int same_cycle_b63;
  int near_b63;
  int longest_wait;
  int bit_offset;
  bit both_decoding;

  int errors = 0;
  int printed = 0;

  function automatic void error(string text);
    errors++;
    if (printed < 40) $error("tc delivery: %s", text);
    printed++;
  endfunction

  function automatic void clear_all();
    for (int c = 0; c < 2; c++) begin
      offered[c].delete();
      accepted[c].delete();
      delivered[c].delete();
      cltu_first_codeblock[c].delete();
      delivered_next[c] = 0;
      skipped[c] = 0;
      dropped_offers[c] = 0;
      dropped_codeblocks[c] = 0;
      open_codeblocks[c] = 0;
      seen_cb_ok[c] = 0;
      seen_faults[c] = 0;
      cltu_index[c] = -1;
      model_cause[c].delete();
      held_flip[c] = -1;
      check_reject_allowed[c] = 1'b0;
      check_rejects[c] = 0;
      same_cycle_bits = 0;
      same_cycle_b63 = 0;
      near_b63 = 0;
      longest_wait = 0;
      for (int k = 0; k < COUNTERS; k++) expected_count[c][k] = 0;
    end
  endfunction

  // the accepted codeblock a record's first codeblock must be: the next
  // one of the same CLTU number and piece index from where memory stands
  function automatic int find_first(int chan, int cltu_mod, int piece_mod);
    for (int i = delivered_next[chan]; i < accepted[chan].size(); i++) begin
      if ((accepted[chan][i].cltu & 15) == cltu_mod && accepted[chan][i].index % PIECE_CB == 0 &&
          ((accepted[chan][i].index / PIECE_CB) & 15) == piece_mod)
        return i;
    end
    return -1;
  endfunction

  // A record read from memory. It must be the oldest offer still owed to
  // memory, or a later one when the ring dropped the ones before, and its
  // codeblocks the next accepted ones in order.
  function automatic void memory_record(int chan, logic [31:0] status, byte unsigned octets[$]);
    int found = -1;
    int first;
    int count = int'(status[7:0]);
    logic [31:0] mask = ~(32'h1 << 9);

    if (status[9] && !buffer_error_allowed[chan])
      error($sformatf("channel %0d: record with the buffer error set, status 0x%08h", chan, status));
    if (octets.size() != CB_OCTETS * count)
      error($sformatf("channel %0d: record of %0d octets with %0d codeblocks", chan, octets.size(), count));
    for (int i = 0; i < offered[chan].size(); i++) begin
      if ((offered[chan][i].status & mask) == (status & mask)) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      error($sformatf("channel %0d: record with status 0x%08h was never offered, or is a repeat", chan, status));
    end else begin
      for (int i = 0; i < found; i++) begin
        dropped_offers[chan]++;
        dropped_codeblocks[chan] += int'(offered[chan][0].status[7:0]);
        void'(offered[chan].pop_front());
      end
      if (!status[9]) begin
        for (int k = 0; k < octets.size() && k < offered[chan][0].octets.size(); k++) begin
          if (octets[k] !== offered[chan][0].octets[k]) begin
            error($sformatf("channel %0d CLTU %0d piece %0d: octet %0d is 0x%02h, model 0x%02h", chan,
                            offered[chan][0].cltu, offered[chan][0].piece, k, octets[k],
                            offered[chan][0].octets[k]));
            break;
          end
        end
      end
      delivered[chan].push_back(offered[chan][0]);
      delivered[chan][$].status = status;
      delivered[chan][$].octets = octets;
      void'(offered[chan].pop_front());
    end

    // at most once and in order
    first = find_first(chan, int'(status[31:28]), int'(status[27:24]));
    if (first < 0) begin
      error($sformatf("channel %0d: record (CLTU %0d, piece %0d) holds no codeblock accepted since the last record",
                      chan, status[31:28], status[27:24]));
      return;
    end
    skipped[chan] += first - delivered_next[chan];
    for (int n = 0; n < count; n++) begin
      if (first + n >= accepted[chan].size() || accepted[chan][first+n].cltu != accepted[chan][first].cltu ||
          accepted[chan][first+n].index != accepted[chan][first].index + n) begin
        error($sformatf("channel %0d: record of %0d codeblocks runs past the accepted codeblocks of its CLTU",
                        chan, count));
        break;
      end
      if (!status[9] && octets.size() == CB_OCTETS * count)
        for (int k = 0; k < CB_OCTETS; k++)
          if (octets[CB_OCTETS*n+k] !== accepted[chan][first+n].octets[k]) begin
            error($sformatf("channel %0d CLTU %0d: codeblock %0d in memory is not the one accepted", chan,
                            accepted[chan][first].cltu, accepted[chan][first+n].index));
            break;
          end
    end
    delivered_next[chan] = first + count;
  endfunction

  // Exactly once unless a counter says so: every accepted codeblock is in
  // memory but for the open piece and the pieces the ring dropped, and the
  // decoder's counters are the model's.
  function automatic void final_check(int chan, int counters[COUNTERS], int ring_drops);
    string names[COUNTERS] = '{"CNT_TC_CLTU", "CNT_TC_CB_OK", "CNT_TC_CB_CORR", "CNT_TC_CB_REJ",
                               "CNT_TC_ABANDON", "CNT_TC_EMPTY"};
    int missing;
    for (int k = 0; k < COUNTERS; k++)
      if (counters[k] != expected_count[chan][k])
        error($sformatf("channel %0d: %s is %0d, the model says %0d", chan, names[k], counters[k],
                        expected_count[chan][k]));
    if (offered[chan].size() != 0)
      error($sformatf("channel %0d: %0d offered pieces never reached memory", chan, offered[chan].size()));
    if (dropped_offers[chan] > ring_drops)
      error($sformatf("channel %0d: %0d offers missing in memory, RING_DROP says %0d", chan,
                      dropped_offers[chan], ring_drops));
    missing = skipped[chan] + accepted[chan].size() - delivered_next[chan];
    if (missing != open_codeblocks[chan] + dropped_codeblocks[chan])
      error($sformatf("channel %0d: %0d accepted codeblocks not in memory, %0d in the open piece and %0d dropped",
                      chan, missing, open_codeblocks[chan], dropped_codeblocks[chan]));
    $display("tc delivery, channel %0d: %0d CLTUs, %0d codeblocks accepted, %0d records, counters %0d %0d %0d %0d %0d %0d",
             chan, expected_count[chan][0], accepted[chan].size(), delivered[chan].size(), counters[0], counters[1],
             counters[2], counters[3], counters[4], counters[5]);
  endfunction

  // records of one CLTU as memory showed them
  function automatic int cltu_records(int chan, int cltu, output piece_t pieces[$]);
    pieces.delete();
    for (int i = 0; i < delivered[chan].size(); i++)
      if (delivered[chan][i].cltu == cltu) pieces.push_back(delivered[chan][i]);
    return pieces.size();
  endfunction

  function automatic int cltu_model_cause(int chan, int cltu);
    return model_cause[chan].exists(cltu) ? model_cause[chan][cltu] : -1;
  endfunction
endpackage

module gb_tc_deliver_chk #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] reg_tc_mode,
    input logic [NCH-1:0] reg_tc_sec,
    input logic [NCH-1:0] reg_tc_derand,
    input logic [NCH-1:0] reg_tc_tol,
    input logic [NCH-1:0] reg_commit_apply,
    input logic [NCH-1:0] reg_srst,
    input logic [NCH-1:0] seq_abort,
    input logic [NCH-1:0] seq_track,
    input logic [NCH-1:0] sym_lock,
    input logic [NCH-1:0] sym_valid,
    input logic [NCH-1:0] sym_bit,
    input logic [NCH-1:0] fsy_slot_free,
    input logic [NCH-1:0] fsy_slot_next,
    input logic [NCH-1:0] tc_slot_take,
    input logic tc_fb_req,
    input logic [9:0] tc_fb_addr,
    input logic [31:0] tc_fb_wdata,
    input logic fsy_tc_fb_ack,
    input logic [NCH-1:0] tc_piece_valid,
    input logic [NCH-1:0] tc_piece_slot,
    input logic [NCH*11-1:0] tc_piece_bytes,
    input logic [NCH*32-1:0] tc_piece_status,
    input logic [NCH*16-1:0] tc_piece_crc,
    input logic [NCH-1:0] tc_decode,
    input logic [NCH-1:0] tc_invert,
    input logic [NCH-1:0] tc_evt_cltu,
    input logic [NCH-1:0] tc_evt_cb_ok,
    input logic [NCH-1:0] tc_evt_cb_corr,
    input logic [NCH-1:0] tc_evt_cb_rej,
    input logic [NCH-1:0] tc_evt_abandon,
    input logic [NCH-1:0] tc_evt_empty,
    input logic [NCH-1:0] tc_abort_ack,
    input logic tc_illegal,
    input logic [NCH-1:0] tc_fault
);
  import gb_tc_deliver_pkg::*;
  import gb_tc_model_pkg::*;

  // the last cycle a committed codeblock may take, from its b63
  localparam int BUDGET = 133;

  typedef struct {
    bit cltu;
    bit cb_ok;
    bit cb_corr;
    bit cb_rej;
    bit abandon;
    bit empty;
    bit take;
    bit offer;
    int slot;
    int bytes;
    logic [31:0] status;
    logic [15:0] crc;
  } events_t;

  longint unsigned cycle_count = 0;

  // input registers and codeblock bits as the decoder holds them
  bit input_full[2];
  bit input_bit[2];
  longint unsigned input_cycle[2];
  longint unsigned b63_cycle[2];
  logic [63:0] held[2];
  int held_count[2];
  bit polarity[2];

  // the job: its channel, the cycle of b63, and whether it ends in the decision
  int job_chan = -1;
  int commit_chan = -1;
  longint unsigned job_t = 0;
  bit job_reject = 1'b0;
  logic [31:0] job_writes[2][int];
  logic [31:0] model_writes[2][int];

  // the model's open piece, word by word
  logic [31:0] piece_words[2][256];
  int piece_slot[2];
  bit abort_before[2];

  int single_position[128];

  initial begin
    logic [6:0] power;
    power = 7'h01;
    foreach (single_position[s]) single_position[s] = -1;
    for (int i = 62; i >= 0; i--) begin
      single_position[power] = i;
      power = power[6] ? ((power << 1) ^ 7'h45) : (power << 1);
    end
  end

  function automatic logic [6:0] syndrome(logic [63:0] block);
    logic [6:0] s = '0;
    for (int i = 0; i < 63; i++) begin
      logic b = block[63-i] ^ (i >= 56);
      s = {s[5:0], b} ^ (s[6] ? 7'h45 : 7'h00);
    end
    return s;
  endfunction

  function automatic void reset_mirror();
    for (int c = 0; c < 2; c++) begin
      gbt_dec_hard_reset(c);
      input_full[c] = 1'b0;
      held_count[c] = 0;
      job_writes[c].delete();
      model_writes[c].delete();
      abort_before[c] = 1'b0;
      b63_cycle[c] = 0;
    end
    job_chan = -1;
    clear_all();
  endfunction

  // the model's actions after this cycle's calls, as the events the decoder must show
  function automatic void collect_actions(int c, output events_t e);
    int kind, slot, word, data, bytes, status, crc, ref_index;
    bit added = 1'b0;
    e = '{default: 0};
    while (gbt_dec_next_act(c, kind, slot, word, data, bytes, status, crc, ref_index) != 0) begin
      case (kind)
        TC_ACT_CLTU: begin
          e.cltu = 1'b1;
          cltu_index[c]++;
          cltu_first_codeblock[c].push_back(accepted[c].size());
        end
        TC_ACT_CB_OK: begin
          codeblock_t cb;
          int first = CB_OCTETS * open_codeblocks[c];
          e.cb_ok = 1'b1;
          cb.cltu = cltu_index[c];
          cb.index = accepted[c].size() - cltu_first_codeblock[c][$];
          for (int k = 0; k < CB_OCTETS; k++)
            cb.octets[k] = piece_words[c][(first+k)/4][8*((first+k)%4)+:8];
          accepted[c].push_back(cb);
          open_codeblocks[c]++;
          added = 1'b1;
        end
        TC_ACT_CB_CORR: e.cb_corr = 1'b1;
        TC_ACT_CB_REJ: e.cb_rej = 1'b1;
        TC_ACT_ABANDON: begin
          // The codeblock that abandons its CLTU counts as accepted and is
          // never delivered, whether or not the model reports it as such.
          e.abandon = 1'b1;
          e.cb_ok = 1'b1;
          if (added) begin
            void'(accepted[c].pop_back());
            open_codeblocks[c]--;
            added = 1'b0;
          end
        end
        TC_ACT_EMPTY: e.empty = 1'b1;
        TC_ACT_TAKE: begin
          e.take = 1'b1;
          piece_slot[c] = slot;
          open_codeblocks[c] = 0;
          for (int w = 0; w < 256; w++) piece_words[c][w] = '0;
        end
        TC_ACT_WRITE: begin
          piece_words[c][word] = data;
          model_writes[c][(slot<<8)|word] = data;
        end
        TC_ACT_OFFER: begin
          piece_t p;
          e.offer = 1'b1;
          e.slot = slot;
          e.bytes = bytes;
          e.status = status;
          e.crc = crc[15:0];
          p.cltu = cltu_index[c];
          p.piece = int'(e.status[27:24]);
          p.status = e.status;
          p.bytes = bytes;
          p.crc = e.crc;
          for (int k = 0; k < bytes; k++) p.octets.push_back(byte'(gbt_dec_offer_octet(c, ref_index, k)));
          offered[c].push_back(p);
          open_codeblocks[c] = 0;
          if (e.status[11]) model_cause[c][cltu_index[c]] = int'(e.status[14:12]);
        end
        default: ;
      endcase
    end
    if (gbt_dec_faults(c) != 0) error($sformatf("channel %0d: the model reports misuse or a lost action", c));
  endfunction

  // The decoder's side comes in as an argument, because the second
  // simulator cannot read the bound ports from inside a function.
  function automatic void compare_events(int c, events_t e, events_t seen, bit slot_free);
    if ({seen.cltu, seen.cb_ok, seen.cb_corr, seen.cb_rej, seen.abandon, seen.empty, seen.take, seen.offer} !==
        {e.cltu, e.cb_ok, e.cb_corr, e.cb_rej, e.abandon, e.empty, e.take, e.offer})
      error($sformatf(
            "cycle %0d channel %0d: events cltu ok corr rej abandon empty take offer %b%b%b%b%b%b%b%b, model %b%b%b%b%b%b%b%b",
            cycle_count, c, seen.cltu, seen.cb_ok, seen.cb_corr, seen.cb_rej, seen.abandon, seen.empty, seen.take,
            seen.offer, e.cltu, e.cb_ok, e.cb_corr, e.cb_rej, e.abandon, e.empty, e.take, e.offer));
    else if (e.offer && (seen.status !== e.status || seen.bytes != e.bytes || seen.crc !== e.crc ||
                         seen.slot != e.slot))
      error($sformatf("cycle %0d channel %0d: offer slot %0d, %0d octets, status 0x%08h, CRC 0x%04h; model %0d, %0d, 0x%08h, 0x%04h",
                      cycle_count, c, seen.slot, seen.bytes, seen.status, seen.crc, e.slot, e.bytes, e.status,
                      e.crc));
    if (e.take && !slot_free) error($sformatf("cycle %0d channel %0d: slot taken while not free", cycle_count, c));
    if (e.abandon && slot_free)
      error($sformatf("cycle %0d channel %0d: CLTU abandoned with a free slot", cycle_count, c));
    expected_count[c][0] += e.cltu;
    expected_count[c][1] += e.cb_ok;
    expected_count[c][2] += e.cb_corr;
    expected_count[c][3] += e.cb_rej;
    expected_count[c][4] += e.abandon;
    expected_count[c][5] += e.empty;
    seen_cb_ok[c] += seen.cb_ok;
  endfunction

  // the job's words against the model's, at the commit
  function automatic void compare_writes(int c);
    int a;
    if (model_writes[c].first(a)) do begin
      if (!job_writes[c].exists(a))
        error($sformatf("cycle %0d channel %0d: word %0d of slot %0d not written by the job", cycle_count, c,
                        a & 255, a >> 8));
      else if (job_writes[c][a] !== model_writes[c][a])
        error($sformatf("cycle %0d channel %0d: word %0d of slot %0d written as 0x%08h, model 0x%08h", cycle_count,
                        c, a & 255, a >> 8, job_writes[c][a], model_writes[c][a]));
    end while (model_writes[c].next(a));
    if (job_writes[c].size() != model_writes[c].size())
      error($sformatf("cycle %0d channel %0d: the job wrote %0d words, the model %0d", cycle_count, c,
                      job_writes[c].size(), model_writes[c].size()));
  endfunction

  function automatic void take_bit(int c, bit value, bit sec);
    if (cycle_count - input_cycle[c] > longint'(longest_wait)) longest_wait = int'(cycle_count - input_cycle[c]);
    if (gbt_dec_decoding(c) == 0) begin
      if (gbt_dec_take_bit(c, value) == TC_BIT_START) begin
        polarity[c] = gbt_dec_inverted(c) != 0;
        held_count[c] = 0;
      end
      return;
    end

    // codeblock bits reach the model at b63
    held[c] = {held[c][62:0], value};
    held_count[c]++;
    if (held_count[c] < 64) return;
    for (int i = 63; i >= 0; i--) void'(gbt_dec_take_bit(c, held[c][i]));
    begin
      logic [6:0] s = syndrome(held[c] ^ {64{polarity[c]}});
      job_reject = !(s == 0 || (sec && single_position[s] >= 0));
    end
    job_chan = c;
    job_t = cycle_count;
    job_writes[c].delete();
    model_writes[c].delete();
    held_count[c] = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_mirror();
    end else begin
      int cause[2];
      bit busy;
      bit rejected_in_check[2];
      events_t e[2];
      cycle_count++;
      rejected_in_check = '{0, 0};

      // a held bit flipped by the test at the last falling edge
      for (int c = 0; c < NCH; c++) begin
        if (held_flip[c] < 0) continue;
        if (gbt_dec_decoding(c) == 0 || held_count[c] != held_flip_count[c] || held_flip[c] >= held_count[c])
          error($sformatf("cycle %0d channel %0d: held bit %0d flipped with %0d codeblock bits in the mirror, %0d in the decoder",
                          cycle_count, c, held_flip[c], held_count[c], held_flip_count[c]));
        else held[c][held_flip[c]] = ~held[c][held_flip[c]];
        held_flip[c] = -1;
      end

      for (int c = 0; c < NCH; c++) begin
        bit decoding;
        gbt_dec_set_link(c, reg_tc_sec[c], reg_tc_derand[c], reg_tc_tol[c]);
        decoding = gbt_dec_decoding(c) != 0;
        // the status follows an upset state in the cycle the upset is found
        if (tc_fault[c] !== 1'b1 &&
            (tc_decode[c] !== decoding || tc_invert[c] !== (decoding && gbt_dec_inverted(c) != 0)))
          error($sformatf("cycle %0d channel %0d: TC_DECODE %b TC_INVERT %b, model %b %b", cycle_count, c,
                          tc_decode[c], tc_invert[c], decoding, gbt_dec_inverted(c) != 0));
        if (tc_abort_ack[c] !== abort_before[c])
          error($sformatf("cycle %0d channel %0d: tc_abort_ack %b a cycle after seq_abort %b", cycle_count, c,
                          tc_abort_ack[c], abort_before[c]));
        abort_before[c] = seq_abort[c];
        if (tc_fault[c] === 1'b1) begin
          seen_faults[c]++;
          if (!upset_allowed[c]) error($sformatf("cycle %0d channel %0d: tc_fault without an upset", cycle_count, c));
        end
        cause[c] = reg_srst[c] ? TC_END_ABORT : tc_fault[c] ? TC_END_UPSET : !seq_track[c] ? TC_END_TRACK_LOSS :
            seq_abort[c] ? TC_END_ABORT : !sym_lock[c] ? TC_END_SYM_LOSS :
            (reg_commit_apply[c] || !reg_tc_mode[c]) ? TC_END_COMMIT : 0;
      end
      busy = job_chan >= 0 && job_t < cycle_count;

      if (tc_fb_req && fsy_tc_fb_ack && job_chan >= 0 && int'(tc_fb_addr[9]) == job_chan)
        job_writes[job_chan][int'(tc_fb_addr[8:0])] = tc_fb_wdata;

      // ends from outside, in every cycle
      for (int c = 0; c < NCH; c++) begin
        if (cause[c] == 0) continue;
        if (gbt_dec_decoding(c) != 0) begin
          $display("cycle %0d channel %0d: CLTU %0d ends with cause %0d (soft reset %b, abort %b, track %b, lock %b, commit %b, mode %b)",
                   cycle_count, c, cltu_index[c], cause[c], reg_srst[c], seq_abort[c], seq_track[c], sym_lock[c],
                   reg_commit_apply[c], reg_tc_mode[c]);
          model_cause[c][cltu_index[c]] = cause[c];
        end
        gbt_dec_end_cltu(c, cause[c]);
        if (job_chan == c) job_chan = -1;
        input_full[c] = 1'b0;
        held_count[c] = 0;
      end

      // the job's end
      if (busy && job_chan >= 0) begin
        int c;
        c = job_chan;
        if (job_reject) begin
          if (cycle_count == job_t + 64) begin
            gbt_dec_finish_job(c, 0, 0);
            job_chan = -1;
          end
        end else if (tc_evt_cb_rej[c] === 1'b1 && check_reject_allowed[c]) begin
          // A held bit flipped during the job: the check finds the two
          // syndromes apart and rejects a codeblock that the mirror accepted.
          $display("cycle %0d channel %0d: codeblock rejected in the check, %0d cycles after its b63", cycle_count, c,
                   cycle_count - job_t);
          gbt_dec_end_cltu(c, TC_END_REJECT);
          model_cause[c][cltu_index[c]] = TC_END_REJECT;
          rejected_in_check[c] = 1'b1;
          check_reject_allowed[c] = 1'b0;
          check_rejects[c]++;
          job_chan = -1;
        end else if (tc_evt_cb_ok[c] === 1'b1) begin
          gbt_dec_finish_job(c, tc_evt_abandon[c] !== 1'b1, fsy_slot_next[c]);
          if (tc_evt_abandon[c] !== 1'b1) commit_chan = c;
          job_chan = -1;
        end else if (cycle_count > job_t + BUDGET) begin
          error($sformatf("cycle %0d channel %0d: codeblock end work not over %0d cycles after its last bit",
                          cycle_count, c, BUDGET));
          gbt_dec_finish_job(c, 1, fsy_slot_next[c]);
          job_chan = -1;
        end
      end

      // one bit a cycle, channel 0 first, none while the job runs
      if (!busy) begin
        if (input_full[0] && cause[0] == 0) begin
          input_full[0] = 1'b0;
          take_bit(0, input_bit[0], reg_tc_sec[0]);
        end else if (NCH > 1 && input_full[1] && cause[1] == 0) begin
          input_full[1] = 1'b0;
          take_bit(1, input_bit[1], reg_tc_sec[NCH-1]);
        end
      end

      for (int c = 0; c < NCH; c++) begin
        if (cause[c] != 0 || sym_valid[c] !== 1'b1) continue;
        if (input_full[c])
          error($sformatf("cycle %0d channel %0d: a bit arrived with the input register still full", cycle_count, c));
        else begin
          input_full[c] = 1'b1;
          input_bit[c] = sym_bit[c];
          input_cycle[c] = cycle_count;
          if (gbt_dec_decoding(c) != 0 && held_count[c] == 63) b63_cycle[c] = cycle_count;
        end
      end
      if (NCH > 1) begin
        if (cause[0] == 0 && cause[1] == 0 && sym_valid[0] === 1'b1 && sym_valid[1] === 1'b1) same_cycle_bits++;
        if (cause[0] == 0 && cause[1] == 0 && sym_valid[1] === 1'b1) bit_offset = int'(cycle_count - input_cycle[0]);
        if (b63_cycle[0] == cycle_count && b63_cycle[1] == cycle_count) same_cycle_b63++;
        if ((b63_cycle[0] == cycle_count && b63_cycle[1] + 3 >= cycle_count && b63_cycle[1] != 0) ||
            (b63_cycle[1] == cycle_count && b63_cycle[0] + 3 >= cycle_count && b63_cycle[0] != 0))
          near_b63++;
        both_decoding = gbt_dec_decoding(0) != 0 && gbt_dec_decoding(1) != 0;
      end

      for (int c = 0; c < NCH; c++) begin
        events_t seen;
        seen.cltu = tc_evt_cltu[c] === 1'b1;
        seen.cb_ok = tc_evt_cb_ok[c] === 1'b1;
        seen.cb_corr = tc_evt_cb_corr[c] === 1'b1;
        seen.cb_rej = tc_evt_cb_rej[c] === 1'b1;
        seen.abandon = tc_evt_abandon[c] === 1'b1;
        seen.empty = tc_evt_empty[c] === 1'b1;
        seen.take = tc_slot_take[c] === 1'b1;
        seen.offer = tc_piece_valid[c] === 1'b1;
        seen.slot = int'(tc_piece_slot[c]);
        seen.bytes = int'(tc_piece_bytes[c*11+:11]);
        seen.status = tc_piece_status[c*32+:32];
        seen.crc = tc_piece_crc[c*16+:16];
        collect_actions(c, e[c]);
        if (rejected_in_check[c]) e[c].cb_rej = 1'b1;
        compare_events(c, e[c], seen, fsy_slot_free[c] === 1'b1);
      end
      if (commit_chan >= 0) begin
        compare_writes(commit_chan);
        commit_chan = -1;
      end
    end
  end
endmodule

bind gb_tc_dec gb_tc_deliver_chk #(
    .NCH(NCH)
) u_tc_deliver_chk (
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
