// Decoder against the back-end reference model, bit for bit
module tb_vit_model;

  import "DPI-C" function int gbv_vit_make(
    input int chan,
    input int frames,
    input int len,
    input int ebn0_centi_db,
    input int seed,
    input int invert,
    input int lead
  );
  import "DPI-C" function int gbv_vit_sym(input int chan, input int index);
  import "DPI-C" function int gbv_vit_lock_after(input int chan, input int index);
  import "DPI-C" function int gbv_vit_bit_count(input int chan);
  import "DPI-C" function int gbv_vit_bit(input int chan, input int index);
  import "DPI-C" function int gbv_vit_slips(input int chan);
  import "DPI-C" function int gbv_vit_source_errors(input int chan);
  import "DPI-C" function void gbv_vit_window(input int chan, input int node_window);

  localparam int NCH = 2;
  localparam int SYM_PERIOD = 312;
  localparam longint WATCHDOG = 40_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NCH-1:0] reg_commit_apply = '0;
  logic [NCH-1:0] seq_abort = '0;
  logic [NCH*2-1:0] reg_node_window = '0;
  logic [NCH-1:0] sym_valid = '0;
  logic [NCH*3-1:0] sym_soft = '0;
  logic fsy_bit_ready = 1'b1;
  logic vit_bit_valid;
  logic [0:0] vit_bit_chan;
  logic vit_bit;
  logic [NCH-1:0] vit_node_lock;
  logic [NCH-1:0] vit_abort_ack;

  always #5 clk = ~clk;

  gb_viterbi #(
      .NCH(NCH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_commit_apply(reg_commit_apply),
      .reg_node_window(reg_node_window),
      .sym_resync('0),
      .seq_abort(seq_abort),
      .sym_valid(sym_valid),
      .sym_soft(sym_soft),
      .fsy_bit_ready(fsy_bit_ready),
      .vit_bit_valid(vit_bit_valid),
      .vit_bit_chan(vit_bit_chan),
      .vit_bit(vit_bit),
      .vit_node_lock(vit_node_lock),
      .vit_abort_ack(vit_abort_ack)
  );

  longint cycle = 0;
  int errors = 0;
  int sym_count[NCH];
  int sym_sent[NCH];
  int wait_left[NCH];
  bit [NCH-1:0] driving = '0;
  int got_total[NCH];
  int got_base[NCH];
  int sym_base[NCH];
  longint start_at[NCH];
  bit [NCH-1:0] junk = '0;
  int lock_errors[NCH];
  int expected[NCH];
  bit stall_output = 0;
  logic [15:0] lfsr = 16'hB00F;

  // a bit stream ignored until the next restart, after a mid-stream cut
  bit [NCH-1:0] cut = '0;

  // one symbol offered in the cycle of a commit pulse
  bit [NCH-1:0] restart_sym = '0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  always @(posedge clk) begin
    lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    fsy_bit_ready <= !stall_output || (lfsr[2:0] != 3'b000);
  end

  // symbols, one per SYM_PERIOD per channel, or junk while an abort is held
  always @(posedge clk) begin
    for (int c = 0; c < NCH; c++) begin
      sym_valid[c] <= 1'b0;
      if (restart_sym[c]) begin
        sym_valid[c] <= 1'b1;
        sym_soft[c*3+:3] <= 3'd7;
      end else if (junk[c]) begin
        if (wait_left[c] == 0) begin
          sym_valid[c] <= 1'b1;
          sym_soft[c*3+:3] <= 3'(cycle);
          wait_left[c] <= 20;
        end else begin
          wait_left[c] <= wait_left[c] - 1;
        end
      end else if (driving[c] && sym_sent[c] < sym_count[c]) begin
        if (sym_sent[c] == sym_base[c] ? cycle >= start_at[c] : wait_left[c] == 0) begin
          int index;
          index = sym_sent[c] - sym_base[c];
          if (index > 0 && !cut[c] && vit_node_lock[c] !== 1'(gbv_vit_lock_after(c, index - 1))) begin
            errors++;
            lock_errors[c]++;
            if (lock_errors[c] <= 3)
              $error("channel %0d: node lock %0b before symbol %0d, model %0d", c, vit_node_lock[c],
                     index, gbv_vit_lock_after(c, index - 1));
          end
          sym_valid[c] <= 1'b1;
          sym_soft[c*3+:3] <= 3'(gbv_vit_sym(c, index));
          sym_sent[c] <= sym_sent[c] + 1;
          wait_left[c] <= SYM_PERIOD - 1;
        end else if (wait_left[c] != 0) begin
          wait_left[c] <= wait_left[c] - 1;
        end
      end
    end
  end

  // output against the model, with the hold rule while stalled
  logic held_valid = 1'b0;
  logic [0:0] held_chan;
  logic held_bit;

  always @(posedge clk) begin
    if (rst_n) begin
      if (held_valid && (vit_bit_valid !== 1'b1 || vit_bit_chan !== held_chan || vit_bit !== held_bit)) begin
        errors++;
        $error("output changed while not taken: valid %0b chan %0d bit %0b", vit_bit_valid,
               vit_bit_chan, vit_bit);
      end
      held_valid <= vit_bit_valid && !fsy_bit_ready;
      held_chan  <= vit_bit_chan;
      held_bit   <= vit_bit;
      for (int c = 0; c < NCH; c++) begin
        if (vit_bit_valid && fsy_bit_ready && vit_bit_chan == 1'(c)) begin
          int want;
          want = gbv_vit_bit(c, got_total[c] - got_base[c]);
          if (want < 0) begin
            if (!cut[c]) begin
              errors++;
              $error("channel %0d: bit %0d out, model has only %0d", c, got_total[c] - got_base[c],
                     gbv_vit_bit_count(c));
            end
          end else if (int'(vit_bit) != want) begin
            errors++;
            if (errors < 20)
              $error("channel %0d: bit %0d is %0b, model %0d", c, got_total[c] - got_base[c], vit_bit, want);
          end
          got_total[c] <= got_total[c] + 1;
        end
      end
    end
  end

  task automatic load(input int c, input int frames, input int len, input int ebn0, input int seed,
                      input int invert, input int lead, input int offset);
    sym_base[c] = sym_sent[c];
    sym_count[c] = sym_base[c] + gbv_vit_make(c, frames, len, ebn0, seed, invert, lead);
    expected[c] = gbv_vit_bit_count(c);
    start_at[c] = cycle + 1 + offset;
    got_base[c] = got_total[c];
    cut[c] = 0;
  endtask

  task automatic finish(input string name, input int c, input int ebn0);
    if ((got_total[c] - got_base[c]) != expected[c]) begin
      errors++;
      $error("%s channel %0d: %0d bits out, model %0d", name, c, (got_total[c] - got_base[c]), expected[c]);
    end
    if (vit_node_lock[c] !== 1'(gbv_vit_lock_after(c, sym_count[c] - sym_base[c] - 1))) begin
      errors++;
      $error("%s channel %0d: final node lock %0b, model %0d", name, c, vit_node_lock[c],
             gbv_vit_lock_after(c, sym_count[c] - sym_base[c] - 1));
    end
    $display("%s channel %0d: Eb/N0 %0d.%02d dB, %0d symbols, %0d bits, %0d slips, %0d errors against the source",
             name, c, ebn0 / 100, ebn0 % 100, sym_count[c] - sym_base[c], (got_total[c] - got_base[c]), gbv_vit_slips(c),
             gbv_vit_source_errors(c));
  endtask

  task automatic run_pair(input string name, input int frames, input int len[NCH], input int ebn0[NCH],
                          input int seed, input int invert[NCH], input int lead[NCH],
                          input int offset[NCH]);
    for (int c = 0; c < NCH; c++) load(c, frames, len[c], ebn0[c], seed + 7 * c, invert[c], lead[c], offset[c]);
    driving = '1;
    wait (sym_sent[0] == sym_count[0] && sym_sent[1] == sym_count[1]);
    repeat (SYM_PERIOD + 3000) @(posedge clk);
    driving = '0;
    for (int c = 0; c < NCH; c++) begin
      finish(name, c, ebn0[c]);
      lock_errors[c] = 0;
    end
  endtask

  task automatic commit(input int c);
    @(posedge clk);
    reg_commit_apply[c] <= 1'b1;
    @(posedge clk);
    reg_commit_apply[c] <= 1'b0;
    @(posedge clk);
    if (vit_node_lock[c] !== 1'b0) begin
      errors++;
      $error("channel %0d: node lock still set after the commit", c);
    end
  endtask

  // A commit pulse with a symbol on sym_valid in the same cycle, as the last
  // symbol at the old rate arrives after a commit in TRACK. The decoder must
  // drop it, so the next stream pairs from its own first symbol.
  task automatic commit_with_symbol(input int c);
    @(negedge clk);
    restart_sym[c] = 1'b1;
    @(posedge clk);
    reg_commit_apply[c] <= 1'b1;
    @(negedge clk);
    restart_sym[c] = 1'b0;
    if (sym_valid[c] !== 1'b1 || reg_commit_apply[c] !== 1'b1) begin
      errors++;
      $error("channel %0d: the symbol and the commit pulse are not in one cycle", c);
    end
    @(posedge clk);
    reg_commit_apply[c] <= 1'b0;
    @(posedge clk);
    if (vit_node_lock[c] !== 1'b0) begin
      errors++;
      $error("channel %0d: node lock still set after the commit", c);
    end
  endtask

  // a new node window arrives with the commit pulse, as from the register block
  task automatic commit_window(input int c, input int node_window);
    gbv_vit_window(c, node_window);
    @(posedge clk);
    reg_node_window[c*2+:2] <= 2'(node_window);
    reg_commit_apply[c] <= 1'b1;
    @(posedge clk);
    reg_commit_apply[c] <= 1'b0;
  endtask

  // four-phase abort, with symbols offered while it is held
  task automatic abort(input int c);
    int waited;
    @(posedge clk);
    seq_abort[c] <= 1'b1;
    waited = 0;
    while (vit_abort_ack[c] !== 1'b1 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (vit_abort_ack[c] !== 1'b1) begin
      errors++;
      $error("channel %0d: no abort acknowledge in 2000 cycles", c);
    end
    junk[c] = 1'b1;
    repeat (110) @(posedge clk);
    junk[c] = 1'b0;
    if (vit_abort_ack[c] !== 1'b1 || vit_node_lock[c] !== 1'b0) begin
      errors++;
      $error("channel %0d: during the abort ack %0b node lock %0b", c, vit_abort_ack[c], vit_node_lock[c]);
    end
    seq_abort[c] <= 1'b0;
    waited = 0;
    @(posedge clk);
    while (vit_abort_ack[c] !== 1'b0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (vit_abort_ack[c] !== 1'b0) begin
      errors++;
      $error("channel %0d: abort acknowledge held after the request fell", c);
    end
  endtask

  // a stream cut mid-way, its remaining bits must never appear
  task automatic cut_stream(input int c, input int symbols, input bit by_abort, input int seed);
    commit(c);
    load(c, 40, 64, 500, seed, 0, 0, 0);
    sym_count[c] = sym_base[c] + symbols;
    driving[c] = 1'b1;
    wait (sym_sent[c] == sym_count[c]);
    repeat (40) @(posedge clk);
    driving[c] = 1'b0;
    if ((got_total[c] - got_base[c]) > expected[c]) begin
      errors++;
      $error("channel %0d: %0d bits before the cut, model %0d", c, (got_total[c] - got_base[c]), expected[c]);
    end
    cut[c] = 1'b1;
    if (by_abort) abort(c);
    else commit(c);
  endtask

  int len[NCH];
  int ebn0[NCH];
  int inv[NCH];
  int lead[NCH];
  int offset[NCH];

  initial begin
    for (int c = 0; c < NCH; c++) begin
      got_total[c] = 0;
      got_base[c] = 0;
      lock_errors[c] = 0;
      sym_count[c] = 0;
      sym_sent[c] = 0;
      sym_base[c] = 0;
      wait_left[c] = 0;
    end
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);

    // aligned and slipped pairing, symbols of both channels in the same cycle
    len = '{64, 100};
    ebn0 = '{600, 400};
    inv = '{0, 0};
    lead = '{0, 1};
    offset = '{0, 0};
    run_pair("6 and 4 dB", 10, len, ebn0, 11, inv, lead, offset);

    commit(0);
    commit(1);
    ebn0 = '{300, 200};
    inv = '{1, 0};
    lead = '{1, 0};
    offset = '{0, 131};
    stall_output = 1;
    run_pair("3 and 2 dB", 10, len, ebn0, 23, inv, lead, offset);
    stall_output = 0;

    // low SNR, inverted, restart by abort on one channel and commit on the other
    abort(0);
    commit(1);
    ebn0 = '{100, 600};
    inv = '{1, 1};
    lead = '{0, 1};
    offset = '{77, 0};
    run_pair("1 and 6 dB", 12, len, ebn0, 37, inv, lead, offset);

    // restarts in the middle of a stream, then a clean stream
    cut_stream(0, 1000, 1, 41);
    cut_stream(1, 777, 0, 43);
    abort(1);
    ebn0 = '{200, 150};
    inv = '{0, 1};
    lead = '{1, 1};
    offset = '{5, 200};
    run_pair("after cuts", 8, len, ebn0, 51, inv, lead, offset);

    // abort while symbols are flowing on the other channel
    fork
      begin
        commit(1);
        load(1, 8, 64, 400, 61, 0, 0, 0);
        driving[1] = 1'b1;
      end
      begin
        repeat (50000) @(posedge clk);
        cut_stream(0, 600, 1, 63);
      end
    join
    load(0, 6, 64, 600, 67, 0, 1, 0);
    driving[0] = 1'b1;
    wait (sym_sent[0] == sym_count[0] && sym_sent[1] == sym_count[1]);
    repeat (SYM_PERIOD + 3000) @(posedge clk);
    driving = '0;
    finish("abort beside traffic", 0, 600);
    finish("abort beside traffic", 1, 400);

    // shorter node windows, both channels starting on the wrong symbol
    commit_window(0, 1);
    commit_window(1, 2);
    ebn0 = '{400, 500};
    inv = '{0, 1};
    lead = '{1, 1};
    offset = '{0, 93};
    run_pair("node window 1 and 2", 6, len, ebn0, 71, inv, lead, offset);
    for (int c = 0; c < NCH; c++)
      if (gbv_vit_slips(c) == 0) begin
        errors++;
        $error("node window %0d: the model never slipped a wrong pairing", c + 1);
      end

    commit_window(0, 3);
    commit_window(1, 3);
    ebn0 = '{600, 600};
    inv = '{1, 0};
    lead = '{1, 0};
    offset = '{17, 0};
    stall_output = 1;
    run_pair("node window 3", 6, len, ebn0, 79, inv, lead, offset);
    stall_output = 0;

    // a mispaired restart by abort keeps the window
    abort(0);
    commit_window(1, 0);
    ebn0 = '{600, 300};
    inv = '{0, 0};
    lead = '{1, 1};
    offset = '{0, 0};
    run_pair("window kept over an abort", 6, len, ebn0, 83, inv, lead, offset);

    // a symbol in the cycle of the commit pulse, on a locked channel and on
    // one whose previous stream ended mid-pair, each followed by a stream
    // whose pairing starts on its first symbol
    commit_with_symbol(0);
    cut_stream(1, 501, 0, 89);
    commit_with_symbol(1);
    ebn0 = '{500, 500};
    inv = '{0, 1};
    lead = '{0, 0};
    offset = '{0, 41};
    run_pair("symbol with the commit", 6, len, ebn0, 97, inv, lead, offset);

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
