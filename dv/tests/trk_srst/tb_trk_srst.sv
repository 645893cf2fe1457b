// Tracking channel soft reset
module tb_trk_srst;

  import "DPI-C" function void trk_model_init(
    input int fcw,
    input int spacing
  );
  import "DPI-C" function void trk_model_set_offset(input int offset);
  import "DPI-C" function void trk_model_set_spacing(input int spacing);
  import "DPI-C" function int trk_model_cycle(
    input int cycle,
    input int slew_valid,
    input int slew_chips,
    input int slew_frac,
    input int load_req
  );
  import "DPI-C" function void trk_model_load_end(input int cycle);
  import "DPI-C" function int trk_model_ready();
  import "DPI-C" function int trk_model_strobe(input int grid);
  import "DPI-C" function int trk_model_chip();
  import "DPI-C" function int trk_model_frac();
  import "DPI-C" function int trk_model_epoch();
  import "DPI-C" function void trk_model_code(
    input int g1_taps,
    input int g2_taps,
    input int g1_init,
    input int g2_init
  );
  import "DPI-C" function int trk_model_code_bit(input int index);

  localparam int WATCHDOG = 100000;
  localparam int AGC_DELAY = 5;
  localparam int RESETS = 24;
  localparam logic [31:0] CODE_FCW = 32'h0997_3333;
  localparam int LEN = 1023;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_srst = 1'b0;
  logic [31:0] reg_code_fcw = CODE_FCW;
  logic [9:0] reg_g1_taps = 10'h204;
  logic [9:0] reg_g2_taps = 10'h3A6;
  logic [9:0] reg_g1_init = 10'h3FF;
  logic [9:0] reg_g2_init = 10'h3FF;
  logic [4:0] reg_spacing = 5'd13;
  logic [9:0] reg_dump_len = 10'd0;
  logic loop_code_valid = 1'b0;
  logic [31:0] loop_code_offset = '0;
  logic seq_slew_valid = 1'b0;
  logic [10:0] seq_slew_chips = '0;
  logic [7:0] seq_slew_frac = '0;
  logic sym_boundary = 1'b0;
  logic [2:0] agc_valid = '0;
  logic [3:0] agc_i[3];
  logic [3:0] agc_q[3];
  logic srch_code_req = 1'b0;
  logic [9:0] srch_code_start = '0;
  logic trk_early_stb, trk_prompt_stb, trk_late_stb;
  logic trk_chip_valid, trk_code_valid, trk_code_bit, trk_desp_valid, trk_dump_valid;
  logic [3:0] trk_chip_i, trk_chip_q;
  logic [9:0] trk_chip_index, trk_code_chip;
  logic [4:0] trk_desp_i, trk_desp_q;
  logic [23:0] trk_early_i, trk_early_q, trk_prompt_i, trk_prompt_q, trk_late_i, trk_late_q;
  logic [31:0] trk_code_frac, trk_code_epoch;

  always #5 clk = ~clk;

  gb_trk_chan dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(reg_srst),
      .reg_code_fcw(reg_code_fcw),
      .reg_g1_taps(reg_g1_taps),
      .reg_g2_taps(reg_g2_taps),
      .reg_g1_init(reg_g1_init),
      .reg_g2_init(reg_g2_init),
      .reg_spacing(reg_spacing),
      .reg_dump_len(reg_dump_len),
      .seq_half_chip(1'b0),
      .loop_code_valid(loop_code_valid),
      .loop_code_offset(loop_code_offset),
      .seq_slew_valid(seq_slew_valid),
      .seq_slew_chips(seq_slew_chips),
      .seq_slew_frac(seq_slew_frac),
      .seq_abort(1'b0),
      .sym_boundary(sym_boundary),
      // no symbol sync, so no half dumps
      .sym_lock(1'b1),
      .reg_sf(15'd12),
      .agc_early_valid(agc_valid[0]),
      .agc_early_i(agc_i[0]),
      .agc_early_q(agc_q[0]),
      .agc_prompt_valid(agc_valid[1]),
      .agc_prompt_i(agc_i[1]),
      .agc_prompt_q(agc_q[1]),
      .agc_late_valid(agc_valid[2]),
      .agc_late_i(agc_i[2]),
      .agc_late_q(agc_q[2]),
      .srch_code_req(srch_code_req),
      .srch_code_start(srch_code_start),
      .trk_early_stb(trk_early_stb),
      .trk_prompt_stb(trk_prompt_stb),
      .trk_late_stb(trk_late_stb),
      .trk_chip_valid(trk_chip_valid),
      .trk_chip_i(trk_chip_i),
      .trk_chip_q(trk_chip_q),
      .trk_chip_index(trk_chip_index),
      .trk_code_valid(trk_code_valid),
      .trk_code_bit(trk_code_bit),
      .trk_desp_valid(trk_desp_valid),
      .trk_desp_i(trk_desp_i),
      .trk_desp_q(trk_desp_q),
      .trk_dump_valid(trk_dump_valid),
      .trk_dump_half(),
      .trk_early_i(trk_early_i),
      .trk_early_q(trk_early_q),
      .trk_prompt_i(trk_prompt_i),
      .trk_prompt_q(trk_prompt_q),
      .trk_late_i(trk_late_i),
      .trk_late_q(trk_late_q),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .trk_code_epoch(trk_code_epoch)
  );

  // Chips in flight
  typedef struct {
    int index;
    int code;
  } chip_t;
  typedef struct {
    int due;
    int grid;
    chip_t chip;
  } arrival_t;
  typedef struct {
    int i;
    int q;
  } pair_t;

  chip_t current[3];
  arrival_t arrivals[$];
  int errors = 0;
  int cycle = 0;
  int strobe_skip = 0;
  int strobe_checks = 0;
  int desp_checks = 0;
  int dump_checks = 0;
  int load_checks = 0;
  bit first_pending = 0;
  int first_checks = 0;
  int midump_resets = 0;
  int held_alignments = 0;
  int wraps = 0;
  int last_epoch = 0;
  logic [31:0] offset_word = '0;

  // Expected streams
  bit desp_due = 0;
  int desp_index, desp_i, desp_q, chip_i_exp, chip_q_exp;
  bit dump_due = 0;
  pair_t dump_exp[3];

  // Correlator state of the specification
  pair_t early_acc, prompt_acc, late_acc, early_held, hold_early, hold_prompt;
  int early_held_index;
  bit early_has_held;
  int late_last;
  bit late_seen, late_wait;
  int late_goal;
  bit prompt_seen;
  int prompt_count, prompt_last;
  bit count_req;

  // Symbol boundaries
  int sf = 12;
  int symbol_chips = 0;
  int boundary_at = -1;
  bit boundaries_on = 0;

  // Search code loads
  int load_start = -1;
  int load_got = 0;
  int load_bits[$];

  function automatic int level(logic [3:0] code);
    return 2 * $signed(code) + 1;
  endfunction

  function automatic pair_t add(pair_t a, pair_t b);
    pair_t r;
    r.i = a.i + b.i;
    r.q = a.q + b.q;
    return r;
  endfunction

  function automatic pair_t zero();
    pair_t r;
    r.i = 0;
    r.q = 0;
    return r;
  endfunction

  function automatic int wrap(int x);
    return ((x % LEN) + LEN) % LEN;
  endfunction

  task automatic clear_model();
    early_acc = zero();
    prompt_acc = zero();
    late_acc = zero();
    early_held = zero();
    hold_early = zero();
    hold_prompt = zero();
    early_held_index = 0;
    early_has_held = 0;
    late_last = 0;
    late_seen = 0;
    late_wait = 0;
    late_goal = 0;
    prompt_seen = 0;
    prompt_count = 0;
    prompt_last = 0;
    count_req = 0;
    desp_due = 0;
    dump_due = 0;
    arrivals.delete();
    for (int g = 0; g < 3; g++) begin
      current[g].index = 0;
      current[g].code  = 0;
    end
    first_pending = 1;
    symbol_chips = 0;
    boundary_at = -1;
    load_start = -1;
    cycle = 0;
    last_epoch = 0;
    trk_model_init(int'(reg_code_fcw), int'(reg_spacing));
    offset_word = '0;
  endtask

  // Checks of the cycle about to end
  task automatic check_outputs();
    logic [2:0] rtl_stb;
    rtl_stb = {trk_late_stb, trk_prompt_stb, trk_early_stb};
    if (strobe_skip == 0) begin
      for (int g = 0; g < 3; g++)
      if (rtl_stb[g] !== 1'(trk_model_strobe(g))) begin
        $error("cycle %0d grid %0d: strobe %b, expected %0d", cycle, g, rtl_stb[g],
               trk_model_strobe(g));
        errors++;
      end
      strobe_checks++;
    end
    if (trk_code_chip !== 10'(trk_model_chip()) || trk_code_frac !== 32'(trk_model_frac()) ||
        trk_code_epoch !== 32'(trk_model_epoch())) begin
      $error("cycle %0d: code phase %0d/%h/%0d, expected %0d/%h/%0d", cycle, trk_code_chip,
             trk_code_frac, trk_code_epoch, trk_model_chip(), trk_model_frac(), trk_model_epoch());
      errors++;
    end
    if (trk_model_epoch() != last_epoch) wraps++;
    last_epoch = trk_model_epoch();

    if (trk_desp_valid !== desp_due || trk_chip_valid !== desp_due) begin
      $error("cycle %0d: desp valid %b, expected %b", cycle, trk_desp_valid, desp_due);
      errors++;
    end else if (desp_due) begin
      if (trk_chip_index !== 10'(desp_index) || trk_chip_i !== 4'(chip_i_exp) || trk_chip_q !== 4'(chip_q_exp)) begin
        $error("cycle %0d: chip %0d %h %h, expected %0d %h %h", cycle, trk_chip_index, trk_chip_i,
               trk_chip_q, desp_index, 4'(chip_i_exp), 4'(chip_q_exp));
        errors++;
      end
      if ($signed(trk_desp_i) !== desp_i || $signed(trk_desp_q) !== desp_q) begin
        $error("cycle %0d: desp %0d,%0d, expected %0d,%0d", cycle, $signed(trk_desp_i),
               $signed(trk_desp_q), desp_i, desp_q);
        errors++;
      end
      desp_checks++;
    end

    if (trk_dump_valid !== dump_due) begin
      $error("cycle %0d: dump valid %b, expected %b", cycle, trk_dump_valid, dump_due);
      errors++;
    end else if (dump_due) begin
      dump_checks++;
      if (first_pending) first_checks++;
      if ($signed(trk_early_i) !== dump_exp[0].i || $signed(trk_early_q) !== dump_exp[0].q ||
          $signed(trk_prompt_i) !== dump_exp[1].i || $signed(trk_prompt_q) !== dump_exp[1].q ||
          $signed(trk_late_i) !== dump_exp[2].i || $signed(trk_late_q) !== dump_exp[2].q) begin
        $error("cycle %0d: dump E %0d,%0d P %0d,%0d L %0d,%0d, expected E %0d,%0d P %0d,%0d L %0d,%0d", cycle,
               $signed(trk_early_i), $signed(trk_early_q), $signed(trk_prompt_i), $signed(trk_prompt_q),
               $signed(trk_late_i), $signed(trk_late_q), dump_exp[0].i, dump_exp[0].q, dump_exp[1].i,
               dump_exp[1].q, dump_exp[2].i, dump_exp[2].q);
        errors++;
      end
      first_pending = 0;
    end

    if (trk_code_valid) begin
      if (load_start < 0 || load_got >= 256) begin
        $error("cycle %0d: code bit outside a load", cycle);
        errors++;
      end else begin
        if (trk_code_bit !== 1'(trk_model_code_bit(wrap(load_start + load_got)))) begin
          $error("cycle %0d: load bit %0d from %0d is %b", cycle, load_got, load_start,
                 trk_code_bit);
          errors++;
        end
        load_bits.push_back(int'(trk_code_bit));
        load_got++;
        load_checks++;
        if (load_got == 256) trk_model_load_end(cycle);
      end
    end
  endtask

  // New chips on the strobes of this cycle
  task automatic start_chips();
    longint unsigned delta, frac;
    int n, early_index, late_index;
    delta = longint'(reg_spacing) * longint'(reg_code_fcw);
    frac = longint'(unsigned'(trk_model_frac()));
    n = trk_model_chip();
    early_index = wrap(n + int'((frac + delta) >> 32));
    late_index = (frac >= delta) ? n : wrap(n - 1);
    for (int g = 0; g < 3; g++) begin
      if (trk_model_strobe(g) != 0) begin
        arrival_t a;
        a.due  = cycle + AGC_DELAY;
        a.grid = g;
        a.chip = current[g];
        arrivals.push_back(a);
        current[g].index = (g == 0) ? early_index : (g == 1 ? n : late_index);
        current[g].code  = trk_model_ready() ? trk_model_code_bit(current[g].index) : 0;
      end
    end
  endtask

  // Dump rules for the arrivals and request of this cycle
  task automatic correlate(bit [2:0] arrived, chip_t chips[3], pair_t products[3]);
    bit request, keep, ready, open, take, close;
    int target;
    pair_t early_close, early_rest, late_out;
    request = (sym_boundary || count_req) && prompt_seen;
    dump_due = 0;

    // early
    keep = early_has_held && early_held_index == wrap(prompt_last + 1);
    early_close = early_has_held ? add(early_acc, early_held) : early_acc;
    if (keep) early_close = early_acc;
    if (request) begin
      early_rest = keep ? early_held : zero();
      if (arrived[0]) begin
        early_acc = early_rest;
        early_held = products[0];
        early_held_index = chips[0].index;
        early_has_held = 1;
      end else begin
        early_acc = zero();
        early_has_held = keep;
      end
    end else if (arrived[0]) begin
      early_acc = early_has_held ? add(early_acc, early_held) : early_acc;
      early_held = products[0];
      early_held_index = chips[0].index;
      early_has_held = 1;
    end

    // late
    ready  = request && late_seen && late_last == prompt_last;
    open   = late_wait || (request && !ready);
    target = request ? prompt_last : late_goal;
    take   = open && arrived[2] && chips[2].index == target;
    close  = ready || (open && (arrived[2] || arrived[1]));
    if (request) begin
      hold_early  = early_close;
      hold_prompt = prompt_acc;
      late_goal   = prompt_last;
    end
    if (close) begin
      dump_due = 1;
      dump_exp[0] = hold_early;
      dump_exp[1] = hold_prompt;
      late_out = take ? add(late_acc, products[2]) : late_acc;
      dump_exp[2] = late_out;
      late_acc = (arrived[2] && !take) ? products[2] : zero();
      late_wait = 0;
    end else begin
      if (open) late_wait = 1;
      if (arrived[2]) late_acc = add(late_acc, products[2]);
    end
    if (arrived[2]) begin
      late_last = chips[2].index;
      late_seen = 1;
    end

    // prompt and the dump count
    if (request) prompt_acc = arrived[1] ? products[1] : zero();
    else if (arrived[1]) prompt_acc = add(prompt_acc, products[1]);
    if (arrived[1]) prompt_last = chips[1].index;
    count_req = 0;
    if (request) begin
      prompt_seen = arrived[1];
      prompt_count = arrived[1] ? 1 : 0;
      count_req = arrived[1] && reg_dump_len == 1;
    end else if (arrived[1]) begin
      prompt_seen = 1;
      prompt_count++;
      count_req = reg_dump_len != 0 && prompt_count == int'(reg_dump_len);
    end
  endtask

  // One cycle: checks, then inputs, then the models
  task automatic step(bit allow_slew);
    bit [2:0] arrived;
    chip_t chips[3];
    pair_t products[3];
    int slew_chips, slew_frac;

    check_outputs();
    if (strobe_skip > 0) strobe_skip--;
    start_chips();

    // AGC codes of the chips that end now
    arrived = '0;
    while (arrivals.size() > 0 && arrivals[0].due == cycle) begin
      arrival_t a = arrivals.pop_front();
      arrived[a.grid] = 1'b1;
      chips[a.grid]   = a.chip;
    end
    for (int g = 0; g < 3; g++) begin
      agc_valid[g] = arrived[g];
      agc_i[g] = 4'($urandom());
      agc_q[g] = 4'($urandom());
      if (arrived[g]) begin
        int sign = chips[g].code ? -1 : 1;
        products[g].i = level(agc_i[g]) * sign;
        products[g].q = level(agc_q[g]) * sign;
      end
    end

    // symbol boundaries a few cycles after a symbol's last despread chip
    sym_boundary = 1'b0;
    if (cycle == boundary_at) begin
      boundary_at = -1;
      if (!arrived[1]) sym_boundary = 1'b1;
    end

    // slews, rate offsets and code loads
    seq_slew_valid = 1'b0;
    loop_code_valid = 1'b0;
    srch_code_req = 1'b0;
    slew_chips = 0;
    slew_frac = 0;
    if (allow_slew && $urandom_range(0, 599) == 0) begin
      seq_slew_valid = 1'b1;
      slew_chips = $urandom_range(0, 3) == 0 ? int'($urandom_range(0, 2047)) - 1024 :
          int'($urandom_range(0, 4)) - 2;
      slew_frac = $urandom_range(0, 255);
      seq_slew_chips = 11'(slew_chips);
      seq_slew_frac = 8'(slew_frac);
    end
    if ($urandom_range(0, 999) == 0) begin
      loop_code_valid = 1'b1;
      loop_code_offset = $urandom_range(0, 2) == 0 ? $urandom() % 32'h0040_0000 :
          32'(-int'($urandom_range(0, 1000000)));
    end
    if ($urandom_range(0, 2999) == 0) begin
      srch_code_req   = 1'b1;
      srch_code_start = 10'($urandom_range(0, LEN - 1));
      if (load_start >= 0 && load_got != 256 && load_got != 0) begin
        $display("cycle %0d: load restarted after %0d bits", cycle, load_got);
      end
      if (trk_model_ready() == 0) held_alignments++;
      load_start = int'(srch_code_start);
      load_got   = 0;
      load_bits.delete();
    end

    correlate(arrived, chips, products);
    desp_due = arrived[1];
    if (arrived[1]) begin
      desp_index = chips[1].index;
      desp_i = products[1].i;
      desp_q = products[1].q;
      chip_i_exp = int'(agc_i[1]);
      chip_q_exp = int'(agc_q[1]);
      symbol_chips++;
      if (boundaries_on && symbol_chips >= sf) begin
        symbol_chips = 0;
        boundary_at  = cycle + 1 + $urandom_range(1, 12);
      end
    end

    void'(trk_model_cycle(cycle, int'(seq_slew_valid), slew_chips, slew_frac, int'(srch_code_req)));
    if (loop_code_valid) begin
      offset_word = loop_code_offset;
    end
    // the offset is used from the step out of the next cycle
    trk_model_set_offset(int'(offset_word));
    cycle++;
    @(negedge clk);
  endtask

  task automatic run(int count, bit allow_slew);
    repeat (count) step(allow_slew);
  endtask

  // Soft reset held for one to three cycles. The inputs are quiet meanwhile,
  // as the AGC and the sequencer are held in the same reset.
  task automatic soft_reset();
    reg_srst = 1'b1;
    agc_valid = '0;
    sym_boundary = 1'b0;
    seq_slew_valid = 1'b0;
    loop_code_valid = 1'b0;
    srch_code_req = 1'b0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    reg_srst = 1'b0;
    clear_model();
    strobe_skip = 4;
  endtask

  // run until the first dump after the reset has been checked
  task automatic run_first_dump();
    int limit = 0;
    while (first_pending && limit < 2000) begin
      step(0);
      limit++;
    end
    if (first_pending) begin
      $error("no dump within 2,000 cycles of a soft reset");
      errors++;
    end
  endtask

  initial begin
    void'($urandom(1));
    trk_model_code(int'(reg_g1_taps), int'(reg_g2_taps), int'(reg_g1_init), int'(reg_g2_init));
    clear_model();
    first_pending = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    strobe_skip = 4;

    // Six-chip symbols and 26.7 samples a chip put the first dump after a
    // reset inside the 352 cycles in which every chip takes code bit 0.
    boundaries_on = 1;
    sf = 6;
    run(3000, 0);

    for (int r = 0; r < RESETS; r++) begin
      // sums part way through a symbol
      run($urandom_range(1, 400), 0);
      if (r % 3 == 2) begin
        // mid-dump: the request is made and the late sum still waits
        int limit;
        limit = 0;
        while (!late_wait && limit < 2000) begin
          step(0);
          limit++;
        end
        if (!late_wait) begin
          $error("no dump request waiting for its late chip within 2,000 cycles");
          errors++;
        end
        midump_resets++;
      end
      if (r % 4 == 3) reg_dump_len = 10'($urandom_range(2, 5));
      else reg_dump_len = 10'd0;
      soft_reset();
      run_first_dump();
      run(600, 0);
    end

    $display("soft resets %0d (%0d mid-dump), first dumps checked %0d, dumps %0d, loads during alignment %0d",
             RESETS, midump_resets, first_checks, dump_checks, held_alignments);
    if (errors == 0 && first_checks == RESETS && midump_resets == RESETS / 3)
      $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
