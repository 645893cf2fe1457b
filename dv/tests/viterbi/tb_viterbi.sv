// Decoder test: two channels against the step-by-step decoder in tb_viterbi.c
module tb_viterbi;

  import "DPI-C" function int tb_vit_make(
    input int chan,
    input int bits,
    input int ebn0_centi_db,
    input int seed,
    input int invert,
    input int lead
  );
  import "DPI-C" function int tb_vit_sym(
    input int chan,
    input int index
  );
  import "DPI-C" function int tb_vit_src(
    input int chan,
    input int index
  );
  import "DPI-C" function int tb_vit_decode(input int chan);
  import "DPI-C" function int tb_vit_exp(
    input int chan,
    input int index
  );
  import "DPI-C" function int tb_vit_lock(input int chan);
  import "DPI-C" function int tb_vit_slips(input int chan);

  localparam int NCH = 2;
  localparam int MAX_BITS = 20000;
  localparam int WATCHDOG = 12_000_000;
  localparam int NOISE_FREE = 9900;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NCH-1:0] reg_commit_apply = '0;
  logic [NCH-1:0] seq_abort = '0;
  logic [NCH-1:0] sym_valid = '0;
  logic [NCH*3-1:0] sym_soft = '0;
  logic fsy_bit_ready = 1'b1;
  logic vit_bit_valid;
  logic [0:0] vit_bit_chan;
  logic vit_bit;
  logic [NCH-1:0] vit_node_lock;
  logic [NCH-1:0] vit_abort_ack;
  logic vit_illegal;
  logic [NCH-1:0] vit_fault;

  always #5 clk = ~clk;

  gb_viterbi #(
      .NCH(NCH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_commit_apply(reg_commit_apply),
      .reg_node_window('0),
      .sym_resync('0),
      .seq_abort(seq_abort),
      .sym_valid(sym_valid),
      .sym_soft(sym_soft),
      .fsy_bit_ready(fsy_bit_ready),
      .vit_bit_valid(vit_bit_valid),
      .vit_bit_chan(vit_bit_chan),
      .vit_bit(vit_bit),
      .vit_node_lock(vit_node_lock),
      .vit_abort_ack(vit_abort_ack),
      .vit_illegal(vit_illegal),
      .vit_fault(vit_fault)
  );

  // stimulus state
  int sym_count[NCH];
  int sym_sent[NCH];
  int gap[NCH];
  int wait_left[NCH];
  bit driving = 0;
  bit [NCH-1:0] got_bit[MAX_BITS];
  int got_count[NCH];
  int errors = 0;
  longint cycle = 0;
  logic [15:0] lfsr = 16'hACE1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) $fatal(1, "watchdog: test did not finish");
  end

  // random backpressure from frame sync
  always @(posedge clk) begin
    lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    fsy_bit_ready <= (lfsr[1:0] != 2'b00);
  end

  // symbol drivers
  always @(posedge clk) begin
    for (int c = 0; c < NCH; c++) begin
      sym_valid[c] <= 1'b0;
      if (driving && sym_sent[c] < sym_count[c]) begin
        if (wait_left[c] == 0) begin
          sym_valid[c] <= 1'b1;
          sym_soft[c*3+:3] <= 3'(tb_vit_sym(c, sym_sent[c]));
          sym_sent[c] <= sym_sent[c] + 1;
          wait_left[c] <= gap[c] - 1;
        end else begin
          wait_left[c] <= wait_left[c] - 1;
        end
      end
    end
  end

  // output collector
  always @(posedge clk) begin
    if (vit_bit_valid && fsy_bit_ready) begin
      if (got_count[vit_bit_chan] < MAX_BITS)
        got_bit[got_count[vit_bit_chan]][vit_bit_chan] <= vit_bit;
      got_count[vit_bit_chan] <= got_count[vit_bit_chan] + 1;
    end
  end

  // Upsets are written into a register between two clock edges, so the
  // illegal value holds for one cycle. Outside those cycles the check must
  // stay quiet.
  bit upset_window = 0;
  int illegal_seen = 0;

  always @(posedge clk) begin
    if (rst_n && vit_illegal) begin
      illegal_seen <= illegal_seen + 1;
      if (!upset_window) begin
        $error("illegal state reported with no upset");
        errors++;
      end
    end
  end

  task automatic check_upset(input string name, input logic [NCH-1:0] fault_exp);
    #1;
    if (vit_illegal !== 1'b1 || vit_fault !== fault_exp) begin
      $error("%s: illegal %b fault %b, expected 1 and %b", name, vit_illegal, vit_fault, fault_exp);
      errors++;
    end
    @(posedge clk);
    #1;
    if (vit_illegal !== 1'b0) begin
      $error("%s: illegal state still reported a cycle later", name);
      errors++;
    end
  endtask

  // one upset of each checked register while both channels decode
  task automatic inject_upsets(input int seed);
    int chan_hit;
    int pick;
    int stream_seed;
    stream_seed = seed;
    void'($urandom(seed));
    for (int c = 0; c < NCH; c++) begin
      void'(tb_vit_make(c, 2048, 500, stream_seed + c, 0, 0));
      sym_count[c] = 1800;
      sym_sent[c] = 0;
      gap[c] = 40;
      wait_left[c] = 0;
    end
    driving = 1;

    // step issue dropped in the middle of a step
    pick = 3 + (seed % 20);
    wait (dut.acs_busy && dut.acs_issue && dut.acs_x == 5'(pick));
    @(negedge clk);
    chan_hit = dut.acs_chan;
    upset_window = 1;
    dut.acs_issue = ~dut.acs_issue;
    check_upset("issue flip", 2'b01 << chan_hit);
    if (dut.acs_busy !== 1'b0 || dut.acs_issue !== 1'b0) begin
      $error("issue flip: add-compare-select not idle after the check");
      errors++;
    end
    upset_window = 0;

    // busy set while the add-compare-select waits
    wait (!dut.acs_busy && !dut.acs_issue && !dut.acs_fin);
    @(negedge clk);
    if (!dut.acs_busy && !dut.acs_issue && !dut.acs_fin && !dut.acs_last_s1) begin
      chan_hit = dut.acs_chan;
      upset_window = 1;
      dut.acs_busy = ~dut.acs_busy;
      check_upset("busy flip", 2'b01 << chan_hit);
      upset_window = 0;
    end else begin
      $error("busy flip: no idle cycle found");
      errors++;
    end

    // traceback word count
    repeat ($urandom_range(4000, 200)) @(posedge clk);
    wait (dut.tb_busy && dut.tb_words_left < 8'd100 && dut.tb_words_left > 8'd8);
    @(negedge clk);
    chan_hit = dut.tb_chan;
    upset_window = 1;
    dut.tb_words_left[3] = ~dut.tb_words_left[3];
    check_upset("traceback count flip", 2'b01 << chan_hit);
    if (dut.tb_busy !== 1'b0) begin
      $error("traceback count flip: traceback not idle after the check");
      errors++;
    end
    upset_window = 0;

    // symbol FIFO count of channel 1
    repeat ($urandom_range(4000, 200)) @(posedge clk);
    @(negedge clk);
    upset_window = 1;
    dut.g_input[1].u_input.fifo_count[0] = ~dut.g_input[1].u_input.fifo_count[0];
    check_upset("symbol FIFO count flip", 2'b10);
    upset_window = 0;

    // top bit of an empty symbol FIFO count of channel 0, which would read
    // as a full FIFO if the pointers could not tell the two apart
    repeat ($urandom_range(4000, 200)) @(posedge clk);
    do @(negedge clk); while (dut.g_input[0].u_input.fifo_count != 3'd0);
    upset_window = 1;
    dut.g_input[0].u_input.fifo_count[2] = ~dut.g_input[0].u_input.fifo_count[2];
    check_upset("empty symbol FIFO count top bit flip", 2'b01);
    upset_window = 0;

    // top bit of a symbol FIFO read pointer of channel 1
    repeat ($urandom_range(4000, 200)) @(posedge clk);
    @(negedge clk);
    upset_window = 1;
    dut.g_input[1].u_input.fifo_rd_ptr[2] = ~dut.g_input[1].u_input.fifo_rd_ptr[2];
    check_upset("symbol FIFO read pointer top bit flip", 2'b10);
    upset_window = 0;

    // output block count of channel 0
    repeat ($urandom_range(4000, 200)) @(posedge clk);
    wait (dut.out_count[0] > 7'd0 && dut.out_count[0] < 7'd64);
    @(negedge clk);
    upset_window = 1;
    dut.out_count[0][6] = ~dut.out_count[0][6];
    check_upset("output count flip", 2'b01);
    if (dut.out_count[0] !== 7'd0) begin
      $error("output count flip: channel 0 block not cleared");
      errors++;
    end
    upset_window = 0;

    wait (sym_sent[0] == sym_count[0] && sym_sent[1] == sym_count[1]);
    repeat (7) @(posedge clk);
    driving = 0;
    if (illegal_seen != 7) begin
      $error("%0d illegal states reported, 7 upsets injected", illegal_seen);
      errors++;
    end
  endtask

  bit use_abort = 0;
  longint busy_cycles = 0;
  longint phase_cycles = 0;

  always @(posedge clk) begin
    if (driving) begin
      phase_cycles <= phase_cycles + 1;
      if (dut.acs_busy) busy_cycles <= busy_cycles + 1;
    end
  end

  // restart by commit, or by an abort with its four-phase handshake
  task automatic restart_all();
    @(posedge clk);
    if (use_abort) begin
      seq_abort <= '1;
      wait (vit_abort_ack == '1);
      @(posedge clk);
      if (vit_node_lock != '0) begin
        $error("node lock still set during abort");
        errors++;
      end
      seq_abort <= '0;
      wait (vit_abort_ack == '0);
    end else begin
      reg_commit_apply <= '1;
      @(posedge clk);
      reg_commit_apply <= '0;
    end
    @(posedge clk);
    for (int c = 0; c < NCH; c++) got_count[c] = 0;
    busy_cycles  = 0;
    phase_cycles = 0;
  endtask

  // a stream cut off part way, to be dropped by the next restart
  task automatic partial_stream(input int symbols, input int seed);
    for (int c = 0; c < NCH; c++) begin
      void'(tb_vit_make(c, 2048, 500, seed + c, 0, 0));
      sym_count[c] = symbols + 37 * c;
      sym_sent[c] = 0;
      gap[c] = 40;
      wait_left[c] = 0;
    end
    driving = 1;
    wait (sym_sent[0] == sym_count[0] && sym_sent[1] == sym_count[1]);
    repeat (7) @(posedge clk);
    driving = 0;
  endtask

  // one phase: a stream per channel, decoded and compared bit for bit
  task automatic run_phase(input string name, input int bits, input int ebn0[NCH],
                           input int invert[NCH], input int lead[NCH], input int spacing[NCH],
                           input int seed, input int check_from, input real max_ber);
    int expected[NCH];
    int mismatches;
    int src_errors;
    int src_offset;
    int compared;
    restart_all();
    for (int c = 0; c < NCH; c++) begin
      sym_count[c] = tb_vit_make(c, bits, ebn0[c], seed + c, invert[c], lead[c]);
      expected[c] = tb_vit_decode(c);
      sym_sent[c] = 0;
      gap[c] = spacing[c];
      wait_left[c] = c * (spacing[c] / 3);
    end
    driving = 1;
    wait (sym_sent[0] == sym_count[0] && sym_sent[1] == sym_count[1]);
    driving = 0;
    wait (got_count[0] >= expected[0] && got_count[1] >= expected[1]);
    repeat (3000) @(posedge clk);
    if (spacing[0] >= 300) begin
      $display(
          "%s: add-compare-select busy %0d of %0d cycles (%0d.%01d %%) with symbols every %0d cycles",
          name, busy_cycles, phase_cycles, busy_cycles * 100 / phase_cycles,
          (busy_cycles * 1000 / phase_cycles) % 10, spacing[0]);
    end
    for (int c = 0; c < NCH; c++) begin
      mismatches = 0;
      src_errors = 0;
      compared   = 0;
      if (got_count[c] != expected[c]) begin
        $error("%s channel %0d: %0d bits out, model gives %0d", name, c, got_count[c], expected[c]);
        errors++;
      end
      for (int i = 0; i < expected[c] && i < got_count[c]; i++) begin
        if (got_bit[i][c] !== 1'(tb_vit_exp(c, i))) mismatches++;
      end
      // Pairing fixed by a slip lines decoder steps up with source bits again.
      src_offset = 0;
      for (int i = check_from; i < expected[c]; i++) begin
        if ((got_bit[i][c] ^ 1'(invert[c])) !== 1'(tb_vit_src(c, i + src_offset))) src_errors++;
        compared++;
      end
      $display(
          "%s channel %0d: Eb/N0 %0d.%02d dB, %0d bits, %0d model mismatches, %0d slips, lock %0d, BER %0d/%0d",
          name, c, ebn0[c] / 100, ebn0[c] % 100, got_count[c], mismatches, tb_vit_slips(c),
          vit_node_lock[c], src_errors, compared);
      if (mismatches != 0) begin
        $error("%s channel %0d: %0d decoded bits differ from the model", name, c, mismatches);
        errors++;
      end
      if (vit_node_lock[c] !== 1'(tb_vit_lock(c))) begin
        $error("%s channel %0d: node lock %0b, model %0d", name, c, vit_node_lock[c], tb_vit_lock(c
               ));
        errors++;
      end
      if (compared > 0 && real'(src_errors) > max_ber * real'(compared)) begin
        $error("%s channel %0d: bit error rate %0d/%0d above %f", name, c, src_errors, compared,
               max_ber);
        errors++;
      end
    end
  endtask

  initial begin
    int e  [NCH];
    int inv[NCH];
    int ld [NCH];
    int sp [NCH];
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // noise free at the top symbol rate, channel 1 starts one symbol late
    e   = '{NOISE_FREE, NOISE_FREE};
    inv = '{0, 0};
    ld  = '{0, 1};
    sp  = '{312, 312};
    run_phase("clean", 2048, e, inv, ld, sp, 11, 320, 0.0);

    // inverted symbols on both pairings
    inv = '{1, 1};
    ld  = '{1, 0};
    sp  = '{160, 170};
    run_phase("inverted", 2048, e, inv, ld, sp, 21, 320, 0.0);

    // noise, both channels at the design rate
    e   = '{600, 400};
    inv = '{0, 1};
    ld  = '{0, 1};
    sp  = '{160, 160};
    run_phase("noisy", 3072, e, inv, ld, sp, 31, 320, 0.003);

    e   = '{200, 300};
    inv = '{1, 0};
    ld  = '{1, 0};
    sp  = '{160, 161};
    run_phase("low snr", 3072, e, inv, ld, sp, 41, 576, 0.05);

    // abort in the middle of a stream, then a clean restart
    partial_stream(700, 51);
    use_abort = 1;
    e = '{500, NOISE_FREE};
    inv = '{0, 0};
    ld = '{1, 1};
    sp = '{150, 312};
    run_phase("after abort", 1536, e, inv, ld, sp, 61, 320, 0.003);
    partial_stream(333, 71);
    use_abort = 0;
    sp = '{200, 200};
    run_phase("after commit", 1024, e, inv, ld, sp, 81, 320, 0.003);

    // upsets in a stream, then a clean stream decoded bit for bit
    inject_upsets(91);
    sp = '{160, 170};
    run_phase("after upsets", 1024, e, inv, ld, sp, 101, 320, 0.003);

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
