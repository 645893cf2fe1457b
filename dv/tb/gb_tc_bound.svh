// Delivery bound of one telecommand channel, from the stream sent and the pieces in memory
class gb_tc_bound;
  string name;
  int chan;
  int stream;
  int errors = 0;
  int accepted = 0;
  int delivered = 0;
  int junk = 0;
  int abandons = 0;
  int abandons_used = 0;
  int pieces = 0;
  int whole = 0;
  int last_entry = -1;

  // the CLTU whose last piece has not come yet
  bit open = 0;
  int open_cltu;
  int open_piece;
  bit open_junk;
  int cltu_entry;

  function new(string name, int chan, int stream);
    this.name = name;
    this.chan = chan;
    this.stream = stream;
  endfunction

  function void fail(string what);
    errors++;
    if (errors < 20) $error("%s channel %0d: %s", name, chan, what);
  endfunction

  // events of the channel: a codeblock accepted, a CLTU abandoned
  function void accept();
    accepted++;
  endfunction

  function void abandon();
    abandons++;
  endfunction

  // Codeblocks sent with gbt_tagged carry their own entry of the stream's
  // record, so a delivered one is matched to the one sent. Octets that match
  // no entry come from a false start and must fill whole CLTUs.
  function int entry_of(byte unsigned octets[7]);
    int entry;
    entry = {octets[0][6:0], octets[1], octets[2]};
    if (octets[0][7] != 1'(chan)) return -1;
    if (gb_tc_model_pkg::gbt_sent_kind(stream, entry) != gb_tc_model_pkg::TC_SENT_DATA) return -1;
    for (int k = 0; k < 7; k++)
      if (gb_tc_model_pkg::gbt_sent_octet(stream, entry, k) != int'(octets[k])) return -1;
    return entry;
  endfunction

  // A codeblock that does not open a CLTU as sent can still open one when
  // the 16 bits before it pass for a start sequence, as after an end in
  // mid-CLTU.
  function bit start_before(int entry, bit inverted);
    logic [15:0] window;
    int first;
    first = gb_tc_model_pkg::gbt_sent_position(stream, entry);
    for (int k = 0; k < 16; k++) window[15-k] = 1'(gb_tc_model_pkg::gbt_bit(stream, first - 16 + k));
    return $countones(window ^ (inverted ? 16'h146F : 16'hEB90)) <= 1;
  endfunction

  // a piece as the DMA reads it from its slot; sec is the mode its CLTU was decoded in
  function void piece(logic [31:0] status, byte unsigned data[$], bit sec);
    int count;
    int cltu;
    int index;
    int cause;
    bit last;
    bit continuing;
    count = int'(status[7:0]);
    index = int'(status[27:24]);
    cltu = int'(status[31:28]);
    last = status[11];
    cause = int'(status[14:12]);
    pieces++;
    if (data.size() != 7 * count) begin
      fail($sformatf("piece of %0d codeblocks holds %0d octets", count, data.size()));
      return;
    end

    continuing = open && cltu == open_cltu && index == ((open_piece + 1) % 16);
    if (open && !continuing) begin
      if (abandons_used < abandons) abandons_used++;
      else fail($sformatf("CLTU %0d ends without a last piece and no abandon is counted", open_cltu));
      open = 0;
    end
    if (!continuing && index != 0) fail($sformatf("piece %0d of CLTU %0d comes without the pieces before it", index, cltu));

    for (int k = 0; k < count; k++) begin
      byte unsigned octets[7];
      int entry;
      for (int j = 0; j < 7; j++) octets[j] = data[7*k+j];
      entry = entry_of(octets);
      if (k == 0 && !continuing) begin
        open_junk = entry < 0;
        if (entry >= 0 && !gb_tc_model_pkg::gbt_sent_first(stream, entry) && !start_before(entry, status[10]))
          fail($sformatf("CLTU %0d starts at codeblock %0d, which follows no start sequence", cltu, entry));
      end else if (open_junk != (entry < 0)) begin
        fail($sformatf("CLTU %0d mixes sent codeblocks with others", cltu));
      end else if (entry >= 0 && entry != cltu_entry + 1) begin
        fail($sformatf("codeblock %0d follows %0d inside CLTU %0d", entry, cltu_entry, cltu));
      end
      if (entry >= 0) begin
        if (entry <= last_entry) fail($sformatf("codeblock %0d delivered again or after %0d", entry, last_entry));
        if (gb_tc_model_pkg::gbt_sent_errors(stream, entry) > (sec ? 1 : 0))
          fail($sformatf("codeblock %0d, sent with %0d errors, reached memory", entry,
                         gb_tc_model_pkg::gbt_sent_errors(stream, entry)));
        last_entry = entry;
        cltu_entry = entry;
      end else begin
        junk++;
      end
      delivered++;
    end

    if (!last) begin
      open = 1;
      open_cltu = cltu;
      open_piece = index;
      return;
    end
    open = 0;
    whole++;

    // a tail or a reject must be what was sent after the last codeblock delivered
    if (!open_junk && (cause == gb_tc_model_pkg::TC_END_TAIL || cause == gb_tc_model_pkg::TC_END_REJECT)) begin
      int next_kind;
      int next_errors;
      next_kind = gb_tc_model_pkg::gbt_sent_kind(stream, cltu_entry + 1);
      next_errors = gb_tc_model_pkg::gbt_sent_errors(stream, cltu_entry + 1);
      if (cause == gb_tc_model_pkg::TC_END_TAIL &&
          !(next_kind == gb_tc_model_pkg::TC_SENT_TAIL && next_errors == 0))
        fail($sformatf("CLTU %0d ends as TAIL after codeblock %0d, which no clean tail follows", cltu, cltu_entry));
      if (cause == gb_tc_model_pkg::TC_END_REJECT &&
          !(next_kind == gb_tc_model_pkg::TC_SENT_GARBAGE ||
            (next_kind == gb_tc_model_pkg::TC_SENT_TAIL && next_errors > 0) ||
            (next_kind == gb_tc_model_pkg::TC_SENT_DATA && next_errors > (sec ? 1 : 0))))
        fail($sformatf("CLTU %0d ends as REJECT after codeblock %0d, which no bad codeblock follows", cltu, cltu_entry));
    end
  endfunction

  // every accepted codeblock delivered, but for one at most per abandoned CLTU
  function void finish();
    if (open) begin
      if (abandons_used < abandons) abandons_used++;
      else fail($sformatf("CLTU %0d ends without a last piece and no abandon is counted", open_cltu));
    end
    if (delivered > accepted) fail($sformatf("%0d codeblocks delivered, %0d accepted", delivered, accepted));
    if (accepted - delivered > abandons)
      fail($sformatf("%0d codeblocks accepted, %0d delivered, %0d CLTUs abandoned", accepted, delivered, abandons));
    $display("%s channel %0d: %0d codeblocks accepted, %0d delivered (%0d not sent as such) in %0d pieces, %0d CLTUs whole, %0d abandoned",
             name, chan, accepted, delivered, junk, pieces, whole, abandons);
  endfunction
endclass
