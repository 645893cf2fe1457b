// Tracking channel against the model
module tb_trk_chan;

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
    input int load_req,
    input int abort_level
  );
  import "DPI-C" function void trk_model_load_end(input int cycle);
  import "DPI-C" function int trk_model_pending();
  import "DPI-C" function int trk_model_ready();
  import "DPI-C" function int trk_model_last_chips();
  import "DPI-C" function int trk_model_last_frac();
  import "DPI-C" function int trk_model_wraps_in(input int cycles);
  import "DPI-C" function int trk_model_strobe(input int grid);
  import "DPI-C" function int trk_model_owed(input int grid);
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

  localparam int WATCHDOG = 10000000;
  localparam int AGC_DELAY = 5;
  localparam int SETTLE = 320;
  localparam logic [31:0] CODE_FCW = 32'h0997_3333;
  localparam int LEN = 1023;
  localparam int SLEW_ALIGN = 352;
  localparam int AFTER_SLEW = 1500;
  localparam int STROBE_GAP = 4;
  localparam int SEQ_DELAY = 7;
  localparam int SUM_MAX = 2 ** 23 - 1;
  localparam int SUM_MIN = -(2 ** 23);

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
  logic [14:0] reg_sf = 15'd12;
  logic sym_lock = 1'b1;
  logic loop_code_valid = 1'b0;
  logic [31:0] loop_code_offset = '0;
  logic seq_slew_valid = 1'b0;
  logic [10:0] seq_slew_chips = '0;
  logic [7:0] seq_slew_frac = '0;
  logic seq_abort = 1'b0;
  logic sym_boundary = 1'b0;
  logic [2:0] agc_valid = '0;
  logic [3:0] agc_i[3];
  logic [3:0] agc_q[3];
  logic srch_code_req = 1'b0;
  logic [9:0] srch_code_start = '0;
  logic trk_early_stb, trk_prompt_stb, trk_late_stb;
  logic trk_chip_valid, trk_code_valid, trk_code_bit, trk_desp_valid, trk_dump_valid, trk_dump_half;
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
      .seq_abort(seq_abort),
      .sym_boundary(sym_boundary),
      .sym_lock(sym_lock),
      .reg_sf(reg_sf),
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
      .trk_dump_half(trk_dump_half),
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
    bit known;
  } chip_t;
  typedef struct {
    int due;
    int grid;
    chip_t chip;
  } arrival_t;
  typedef struct {
    int i;
    int q;
    bit known;
  } pair_t;

  chip_t current[3];
  arrival_t arrivals[$];
  int errors = 0;
  int cycle = 0;
  int unknown_until = 0;
  int strobe_skip = 0;
  int strobe_checks = 0;
  int desp_checks = 0;
  int dump_checks = 0;
  int dump_values = 0;
  int load_checks = 0;
  int wraps = 0;
  int last_epoch = 0;
  logic [31:0] offset_word = '0;

  // Expected streams
  bit desp_due = 0;
  int desp_index, desp_i, desp_q, chip_i_exp, chip_q_exp;
  bit desp_known;
  bit dump_due = 0;
  bit dump_half_exp = 0;
  pair_t dump_exp[3];

  // Correlator state of the specification
  pair_t early_acc, prompt_acc, late_acc, early_held, hold_early, hold_prompt;
  pair_t flip_acc;
  bit flip_on;
  int early_held_index;
  bit early_has_held;
  int late_last;
  bit late_seen, late_wait;
  int late_goal;
  bit prompt_seen;
  int prompt_count, prompt_last;
  bit count_req;
  bit half_next, half_req, hold_half, half_asked;
  int half_checks = 0;
  int half_model = 0;
  int half_joins = 0;

  // Prompt chips carrying data: the sign of I and of Q turns after chip
  // flip_i and flip_q of each symbol
  bit data_on = 0;
  int data_flip_i, data_flip_q, data_amp_i, data_amp_q;

  // Dumps after a half dump, by the sum that gave their prompt
  int flip_picks = 0;
  int flip_ties = 0;
  int flip_plain = 0;
  int flip_saturated = 0;
  int flip_least = -1;

  // Symbol boundaries
  int sf = 12;
  int symbol_chips = 0;
  int boundary_at = -1;
  int boundary_delay = -1;
  int boundaries = 0;
  bit lock_flips = 0;
  bit boundaries_on = 0;
  bit wrap_slew_due = 0;
  int wrap_slews = 0;

  // Directed requests for the next cycle, and the dumps checked after each slew
  bit next_slew = 0;
  int next_chips, next_frac;
  bit next_load = 0;
  bit next_offset = 0;
  logic [31:0] next_offset_word;
  bit quiet = 0;
  int last_effect = -AFTER_SLEW - 1;
  int dumps_after_slew = 0;
  int directed = 0;
  int directed_short = 0;
  int abort_left = 0;
  bit last_abort = 0;
  int aborts = 0;
  int cancels = 0;

  // Closest strobes of each grid since the last reset, and the strobes that
  // the model held back for the spacing
  int since_strobe[3] = '{1000, 1000, 1000};
  int closest[3] = '{1000, 1000, 1000};
  int held[3] = '{0, 0, 0};
  bit owed_before[3] = '{0, 0, 0};
  int window_closest[3];

  always @(posedge clk) begin
    logic [2:0] strobes;
    strobes = {trk_late_stb, trk_prompt_stb, trk_early_stb};
    for (int g = 0; g < 3; g++) begin
      if (!rst_n || reg_srst) since_strobe[g] = 1000;
      else if (strobes[g]) begin
        if (since_strobe[g] < closest[g]) closest[g] = since_strobe[g];
        if (since_strobe[g] < window_closest[g]) window_closest[g] = since_strobe[g];
        since_strobe[g] = 1;
      end else if (since_strobe[g] < 1000) since_strobe[g]++;
    end
  end

  // Search code loads
  int load_start = -1;
  int load_got = 0;
  int load_bits[$];

  function automatic int level(logic [3:0] code);
    return 2 * $signed(code) + 1;
  endfunction

  function automatic int saturate(longint x);
    return x > SUM_MAX ? SUM_MAX : x < SUM_MIN ? SUM_MIN : int'(x);
  endfunction

  function automatic pair_t add(pair_t a, pair_t b);
    pair_t r;
    r.i = saturate(longint'(a.i) + b.i);
    r.q = saturate(longint'(a.q) + b.q);
    r.known = a.known && b.known;
    return r;
  endfunction

  function automatic pair_t negate(pair_t a);
    pair_t r;
    r.i = -a.i;
    r.q = -a.q;
    r.known = a.known;
    return r;
  endfunction

  function automatic int size(pair_t a);
    return (a.i < 0 ? -a.i : a.i) + (a.q < 0 ? -a.q : a.q);
  endfunction

  // AGC code whose level is value, for an odd value
  function automatic logic [3:0] agc_code(int value);
    return 4'((value - 1) / 2);
  endfunction

  function automatic pair_t zero();
    pair_t r;
    r.i = 0;
    r.q = 0;
    r.known = 1;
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
    flip_acc = zero();
    flip_on = 0;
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
    half_next = 0;
    half_req = 0;
    hold_half = 0;
    half_asked = 0;
    desp_due = 0;
    dump_due = 0;
    dump_half_exp = 0;
    arrivals.delete();
    for (int g = 0; g < 3; g++) begin
      current[g].index = 0;
      current[g].code  = 0;
      current[g].known = 0;
    end
    symbol_chips = 0;
    boundary_at = -1;
    load_start = -1;
    cycle = 0;
    last_epoch = 0;
    unknown_until = 0;
    last_effect = -AFTER_SLEW - 1;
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
      if (desp_known) begin
        if ($signed(trk_desp_i) !== desp_i || $signed(trk_desp_q) !== desp_q) begin
          $error("cycle %0d: desp %0d,%0d, expected %0d,%0d", cycle, $signed(trk_desp_i),
                 $signed(trk_desp_q), desp_i, desp_q);
          errors++;
        end
        desp_checks++;
      end
    end

    if (trk_dump_valid !== dump_due) begin
      $error("cycle %0d: dump valid %b, expected %b", cycle, trk_dump_valid, dump_due);
      errors++;
    end else if (dump_due) begin
      dump_checks++;
      if (trk_dump_half !== dump_half_exp) begin
        $error("cycle %0d: dump half %b, expected %b", cycle, trk_dump_half, dump_half_exp);
        errors++;
      end
      if (dump_half_exp) half_checks++;
      if (dump_exp[0].known && dump_exp[1].known && dump_exp[2].known) begin
        dump_values++;
        if (cycle - last_effect <= AFTER_SLEW) dumps_after_slew++;
        if ($signed(
                trk_early_i
            ) !== dump_exp[0].i || $signed(
                trk_early_q
            ) !== dump_exp[0].q || $signed(
                trk_prompt_i
            ) !== dump_exp[1].i || $signed(
                trk_prompt_q
            ) !== dump_exp[1].q || $signed(
                trk_late_i
            ) !== dump_exp[2].i || $signed(
                trk_late_q
            ) !== dump_exp[2].q) begin
          $error(
              "cycle %0d: dump (half %b) E %0d,%0d P %0d,%0d L %0d,%0d, expected E %0d,%0d P %0d,%0d L %0d,%0d",
              cycle, trk_dump_half, $signed(trk_early_i), $signed(trk_early_q), $signed(trk_prompt_i),
              $signed(trk_prompt_q), $signed(trk_late_i), $signed(trk_late_q), dump_exp[0].i,
              dump_exp[0].q, dump_exp[1].i, dump_exp[1].q, dump_exp[2].i, dump_exp[2].q);
          errors++;
        end
      end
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
    bit known;
    delta = longint'(reg_spacing) * longint'(reg_code_fcw);
    frac = longint'(unsigned'(trk_model_frac()));
    n = trk_model_chip();
    early_index = wrap(n + int'((frac + delta) >> 32));
    late_index = (frac >= delta) ? n : wrap(n - 1);
    known = (cycle >= unknown_until);
    for (int g = 0; g < 3; g++) begin
      if (trk_model_strobe(g) != 0) begin
        arrival_t a;
        a.due  = cycle + AGC_DELAY;
        a.grid = g;
        a.chip = current[g];
        arrivals.push_back(a);
        current[g].index = (g == 0) ? early_index : (g == 1 ? n : late_index);
        current[g].code  = trk_model_ready() ? trk_model_code_bit(current[g].index) : 0;
        current[g].known = known;
      end
    end
  endtask

  function automatic int half_length();
    int clamped;
    clamped = int'(reg_sf) < 12 ? 12 : int'(reg_sf) > 30690 ? 30690 : int'(reg_sf);
    return clamped / 2;
  endfunction

  // Dump rules for the arrivals and request of this cycle. A half dump
  // closes early and late like a dump and leaves the prompt and the count.
  // A dump request in the cycle of a half dump replaces it, and one while
  // the half dump waits for its late chip joins it. At most one half dump
  // is asked for between two dumps, whatever reg_sf does meanwhile. The
  // flipped prompt sum turns the sign of the chips from the half request on,
  // and a dump gives it when its |I| + |Q| is the larger.
  task automatic correlate(bit [2:0] arrived, chip_t chips[3], pair_t products[3]);
    bit request, whole, joined, keep, ready, open, take, close, held_unknown, count_now;
    int target;
    pair_t early_close, early_rest, late_out;
    whole = (sym_boundary || count_req) && prompt_seen;
    request = whole || half_req;
    joined = whole && late_wait && hold_half;
    if (joined) half_joins++;
    dump_due = 0;

    // early
    keep = early_has_held && early_held_index == wrap(prompt_last + 1);
    early_close = early_has_held ? add(early_acc, early_held) : early_acc;
    if (keep) early_close = early_acc;
    // an unknown held chip may have another index, so keep is not known
    held_unknown = early_has_held && !early_held.known;
    if (held_unknown) early_close.known = 0;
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
    if (request && held_unknown) early_acc.known = 0;

    // late
    ready  = request && late_seen && late_last == prompt_last;
    open   = late_wait || (request && !ready);
    target = request ? prompt_last : late_goal;
    take   = open && arrived[2] && chips[2].index == target;
    close  = ready || (open && (arrived[2] || arrived[1]));
    if (request) begin
      hold_early  = joined ? add(hold_early, early_close) : early_close;
      hold_prompt = prompt_acc;
      hold_half   = !whole;
      late_goal   = prompt_last;
    end
    if (whole) pick_prompt();
    if (close) begin
      dump_due = 1;
      dump_half_exp = hold_half;
      if (hold_half) half_model++;
      dump_exp[0] = hold_early;
      dump_exp[1] = hold_prompt;
      late_out = take ? add(late_acc, products[2]) : late_acc;
      // an unknown chip may have another index, so take is not known
      if (arrived[2] && !products[2].known) late_out.known = 0;
      dump_exp[2] = late_out;
      late_acc = (arrived[2] && !take) ? products[2] : zero();
      if (arrived[2] && !products[2].known) late_acc.known = 0;
      late_wait = 0;
    end else begin
      if (open) late_wait = 1;
      if (arrived[2]) late_acc = add(late_acc, products[2]);
    end
    if (arrived[2]) begin
      late_last = chips[2].index;
      late_seen = 1;
    end

    // prompt and the dump counts
    if (request && !whole) flip_on = 1;
    if (whole) begin
      prompt_acc = arrived[1] ? products[1] : zero();
      flip_acc = prompt_acc;
      flip_on = 0;
    end else if (arrived[1]) begin
      prompt_acc = add(prompt_acc, products[1]);
      flip_acc   = add(flip_acc, flip_on ? negate(products[1]) : products[1]);
    end
    if (arrived[1]) prompt_last = chips[1].index;
    count_req = 0;
    if (whole) begin
      half_asked = 0;
      prompt_seen = arrived[1];
      prompt_count = arrived[1] ? 1 : 0;
      count_req = arrived[1] && reg_dump_len == 1;
    end else if (arrived[1]) begin
      prompt_seen = 1;
      prompt_count++;
      count_req = reg_dump_len != 0 && prompt_count == int'(reg_dump_len);
    end
    half_req = half_next;
    half_next = 0;
    count_now = arrived[1] && prompt_count == half_length();
    if (count_now && !sym_lock && !count_req && !half_asked) begin
      half_next  = 1;
      half_asked = 1;
    end
  endtask

  // The prompt of a dump, counted by the sum it comes from once a half dump
  // has split it
  task automatic pick_prompt();
    bit pick;
    pick = size(flip_acc) > size(prompt_acc);
    if (pick) hold_prompt = flip_acc;
    if (!flip_on || !prompt_acc.known) return;
    if (pick) flip_picks++;
    else if (size(flip_acc) == size(prompt_acc) && (flip_acc.i != prompt_acc.i || flip_acc.q != prompt_acc.q))
      flip_ties++;
    else flip_plain++;
    if (pick && (flip_acc.i == SUM_MAX || flip_acc.i == SUM_MIN)) flip_saturated++;
    if (data_on && (flip_least < 0 || size(hold_prompt) < flip_least)) flip_least = size(hold_prompt);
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
      if (arrived[g] && g == 1 && data_on) begin
        int sign_i = symbol_chips >= data_flip_i ? -1 : 1;
        int sign_q = symbol_chips >= data_flip_q ? -1 : 1;
        int code_sign = chips[g].code ? -1 : 1;
        agc_i[g] = agc_code(data_amp_i * sign_i * code_sign);
        agc_q[g] = agc_code(data_amp_q * sign_q * code_sign);
      end
      if (arrived[g]) begin
        int sign = chips[g].code ? -1 : 1;
        products[g].i = level(agc_i[g]) * sign;
        products[g].q = level(agc_q[g]) * sign;
        products[g].known = chips[g].known;
      end
    end

    // symbol boundaries a few cycles after a symbol's last despread chip
    sym_boundary = 1'b0;
    if (cycle == boundary_at) begin
      boundary_at = -1;
      if (!arrived[1]) sym_boundary = 1'b1;
      boundaries++;
    end
    if (lock_flips && $urandom_range(0, 24) == 0) sym_lock = !sym_lock;

    // aborts, slews, rate offsets and code loads
    if (allow_slew && !quiet && abort_left == 0 && $urandom_range(0, 1499) == 0) abort_left = $urandom_range(1, 40);
    seq_abort = abort_left > 0;
    if (abort_left > 0) abort_left--;
    if (seq_abort && !last_abort) aborts++;
    if (seq_abort && !last_abort && trk_model_pending() != 0) cancels++;
    last_abort = seq_abort;
    seq_slew_valid = 1'b0;
    loop_code_valid = 1'b0;
    srch_code_req = 1'b0;
    slew_chips = 0;
    slew_frac = 0;
    if (allow_slew && !quiet && !trk_model_pending() && $urandom_range(0, 599) == 0) begin
      seq_slew_valid = 1'b1;
      slew_chips = $urandom_range(0, 3) == 0 ? int'($urandom_range(0, 2047)) - 1024 :
          int'($urandom_range(0, 4)) - 2;
      slew_frac = $urandom_range(0, 255);
      seq_slew_chips = 11'(slew_chips);
      seq_slew_frac = 8'(slew_frac);
    end
    if (next_slew) begin
      next_slew = 0;
      seq_slew_valid = 1'b1;
      slew_chips = next_chips;
      slew_frac = next_frac;
      seq_slew_chips = 11'(slew_chips);
      seq_slew_frac = 8'(slew_frac);
    end
    if (!quiet && $urandom_range(0, 999) == 0) begin
      loop_code_valid = 1'b1;
      loop_code_offset = $urandom_range(0, 2) == 0 ? $urandom() % 32'h0040_0000 :
          32'(-int'($urandom_range(0, 1000000)));
    end
    if (next_offset) begin
      next_offset = 0;
      loop_code_valid = 1'b1;
      loop_code_offset = next_offset_word;
    end
    if (next_load || (!quiet && $urandom_range(0, 2999) == 0)) begin
      next_load = 0;
      srch_code_req   = 1'b1;
      srch_code_start = 10'($urandom_range(0, LEN - 1));
      if (load_start >= 0 && load_got != 256 && load_got != 0) begin
        $display("cycle %0d: load restarted after %0d bits", cycle, load_got);
      end
      load_start = int'(srch_code_start);
      load_got   = 0;
      load_bits.delete();
    end

    // the directed slew of +1,023 chips replaces any drawn one
    if (wrap_slew_due) begin
      wrap_slew_due = 0;
      seq_slew_valid = 1'b1;
      slew_chips = 1023;
      slew_frac = 0;
      seq_slew_chips = 11'(slew_chips);
      seq_slew_frac = 8'(slew_frac);
      wrap_slews++;
    end

    correlate(arrived, chips, products);
    desp_due = arrived[1];
    if (arrived[1]) begin
      desp_index = chips[1].index;
      desp_known = chips[1].known;
      desp_i = products[1].i;
      desp_q = products[1].q;
      chip_i_exp = int'(agc_i[1]);
      chip_q_exp = int'(agc_q[1]);
      symbol_chips++;
      if (boundaries_on && symbol_chips >= sf) begin
        int drawn;
        drawn = $urandom_range(1, 12);
        symbol_chips = 0;
        boundary_at  = cycle + 1 + (boundary_delay < 0 ? drawn : boundary_delay);
      end
    end

    if (trk_model_cycle(cycle, int'(seq_slew_valid), slew_chips, slew_frac, int'(srch_code_req), int'(seq_abort)) != 0)
      last_effect = cycle;
    for (int g = 0; g < 3; g++) begin
      if (trk_model_owed(g) != 0 && !owed_before[g]) held[g]++;
      owed_before[g] = trk_model_owed(g) != 0;
    end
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

  // One slew with none pending, then its effect and the dumps after it. A
  // load request goes load_after cycles after the slew request, or first
  // when load_after is negative.
  task automatic directed_slew(int chips, int frac, int load_after = -SLEW_ALIGN - 1);
    int start_count;
    int requested;
    bit plain;
    while (trk_model_pending() || load_start >= 0 && load_got < 256) step(0);
    quiet = 1;
    if (load_after < 0 && load_after > -SLEW_ALIGN) begin
      next_load = 1;
      run(-load_after, 0);
    end
    next_slew  = 1;
    next_chips = chips;
    next_frac  = frac;
    next_load  = load_after == 0;
    requested  = cycle;
    step(0);
    if (load_after > 0) begin
      run(load_after - 1, 0);
      next_load = 1;
    end
    while (trk_model_pending()) step(0);
    quiet = 0;
    plain = load_after <= -SLEW_ALIGN || load_after >= SLEW_ALIGN;
    if (plain && last_effect != requested + (chips == 0 ? 0 : SLEW_ALIGN)) begin
      $error("slew of %0d chips requested in cycle %0d took effect in cycle %0d", chips, requested, last_effect);
      errors++;
    end
    start_count = dumps_after_slew;
    run(AFTER_SLEW, 0);
    directed++;
    if (dumps_after_slew - start_count < 2) begin
      $error("slew of %0d chips and %0d/256: %0d dumps checked after it", chips, frac,
             dumps_after_slew - start_count);
      directed_short++;
    end
  endtask

  // whole-chip slews both ways, with and without a fraction, and fractional ones
  task automatic directed_set();
    int sizes[5] = '{1, 37, 300, 511, 1023};
    foreach (sizes[i]) begin
      directed_slew(sizes[i], 0);
      directed_slew(-sizes[i], 0);
      directed_slew(sizes[i], (83 * i + 19) % 256);
      directed_slew(-sizes[i], (83 * i + 141) % 256);
    end
    directed_slew(-1024, 255);
    directed_slew(0, 1);
    directed_slew(0, 128);
    directed_slew(0, 255);
  endtask

  // A slew request and an abort whose first cycle comes abort_after cycles
  // later, held for hold cycles, with a code load load_after cycles after the
  // request if load_after is positive. An abort before the slew is due leaves
  // a slew of 0 chips, and one in the due cycle or later leaves the slew alone.
  task automatic directed_abort(int chips, int frac, int abort_after, int hold, int load_after = -1);
    int requested;
    int aborted;
    while (trk_model_pending() || load_start >= 0 && load_got < 256) step(0);
    quiet = 1;
    next_slew = 1;
    next_chips = chips;
    next_frac = frac;
    requested = cycle;
    step(0);
    for (int k = 1; k < abort_after; k++) begin
      if (k == load_after) next_load = 1;
      step(0);
    end
    if (load_after == abort_after) next_load = 1;
    abort_left = hold;
    aborted = cycle;
    while (trk_model_pending() || abort_left > 0) step(0);
    quiet = 0;

    if (abort_after < SLEW_ALIGN || load_after > 0 && load_after < SLEW_ALIGN) begin
      if (trk_model_last_chips() != 0 || trk_model_last_frac() != 0) begin
        $error("slew of %0d chips aborted %0d cycles after its request moved the NCO by %0d and %0d/256", chips,
               abort_after, trk_model_last_chips(), trk_model_last_frac());
        errors++;
      end
      if (load_after < 0 && last_effect != aborted + SLEW_ALIGN) begin
        $error("slew aborted in cycle %0d: the slew of 0 chips took effect in cycle %0d", aborted, last_effect);
        errors++;
      end
    end else if (last_effect != requested + SLEW_ALIGN || trk_model_last_chips() != chips ||
                 trk_model_last_frac() != frac) begin
      $error("slew of %0d chips requested in cycle %0d, abort in cycle %0d: %0d chips in cycle %0d", chips, requested,
             aborted, trk_model_last_chips(), last_effect);
      errors++;
    end
    run(AFTER_SLEW, 0);
    directed++;
  endtask

  // a request in the first cycle of an abort with no slew pending, as at a handoff
  task automatic directed_handoff(int chips, int frac);
    int requested;
    while (trk_model_pending() || load_start >= 0 && load_got < 256) step(0);
    quiet = 1;
    abort_left = 30;
    next_slew = 1;
    next_chips = chips;
    next_frac = frac;
    requested = cycle;
    step(0);
    while (trk_model_pending() || abort_left > 0) step(0);
    quiet = 0;
    if (last_effect != requested + (chips == 0 ? 0 : SLEW_ALIGN) || trk_model_last_chips() != chips ||
        trk_model_last_frac() != frac) begin
      $error("slew of %0d chips in the first cycle of an abort: %0d chips in cycle %0d, requested in cycle %0d", chips,
             trk_model_last_chips(), last_effect, requested);
      errors++;
    end
    run(AFTER_SLEW, 0);
    directed++;
  endtask

  // a soft reset reset_after cycles after a slew request drops the slew
  task automatic directed_srst(int chips, int frac, int reset_after);
    while (trk_model_pending() || load_start >= 0 && load_got < 256) step(0);
    quiet = 1;
    next_slew = 1;
    next_chips = chips;
    next_frac = frac;
    step(0);
    run(reset_after - 1, 0);
    reg_srst = 1'b1;
    agc_valid = '0;
    sym_boundary = 1'b0;
    seq_slew_valid = 1'b0;
    seq_abort = 1'b0;
    loop_code_valid = 1'b0;
    srch_code_req = 1'b0;
    repeat (2) @(negedge clk);
    reg_srst = 1'b0;
    clear_model();
    strobe_skip = 8;
    while (trk_model_pending()) step(0);
    quiet = 0;
    if (last_effect != SLEW_ALIGN - 1 || trk_model_last_chips() != 0 || trk_model_last_frac() != 0) begin
      $error("soft reset %0d cycles after a slew of %0d chips: %0d chips in cycle %0d after the reset", reset_after,
             chips, trk_model_last_chips(), last_effect);
      errors++;
    end
    run(AFTER_SLEW, 0);
    directed++;
  endtask

  // A change of the spacing may give an extra early or late strobe in the
  // next three cycles, which ends the chip in progress early and starts one
  // with another index, and the hold-off after that strobe can hold the next
  // one until the seventh cycle. The chips in progress and those of the next
  // SETTLE cycles are therefore unknown, and so is every sum they may enter.
  task automatic set_spacing(int value);
    reg_spacing   = 5'(value);
    strobe_skip   = 8;
    unknown_until = cycle + SETTLE;
    current[0].known = 0;
    current[2].known = 0;
    trk_model_set_spacing(value);
  endtask

  // One slew requested after cycles after a prompt strobe, and the cycles
  // after it takes effect. The sequencer sends every slew it makes 7 cycles
  // after a prompt strobe, because the search's done and slew pulses come
  // with the chip sample of that strobe. With abort set the request comes in
  // the first cycle of an abort, as at a handoff. A named slew prints the
  // closest strobes of each grid from the request to the end of its settle
  // cycles.
  task automatic slew_after_strobe(int after, int chips, int frac, bit abort, int settle, string name = "");
    while (trk_model_pending() || abort_left > 0 || load_start >= 0 && load_got < 256) step(0);
    quiet = 1;
    while (!trk_prompt_stb) step(0);
    run(after, 0);
    if (abort) abort_left = 30;
    next_slew  = 1;
    next_chips = chips;
    next_frac  = frac;
    window_closest = '{1000, 1000, 1000};
    step(0);
    while (trk_model_pending() || abort_left > 0) step(0);
    run(settle, 0);
    quiet = 0;
    directed++;
    if (name != "")
      $display("%s (%0d chips and %0d/256, %0d cycles after a prompt strobe): closest strobes %0d, %0d and %0d cycles apart",
               name, chips, frac, after, window_closest[0], window_closest[1], window_closest[2]);
  endtask

  // Slews of every kind the sequencer makes, at the nominal rate: handoffs
  // from both searches, the sub-chip slews between search passes, and slews
  // at every offset from a prompt strobe with fractions that end the chip in
  // progress at once or leave it a few cycles short. The re-slews of 0 chips after an abort and a
  // soft reset are run by directed_abort and directed_srst.
  task automatic spacing_set();
    int fractions[4] = '{255, 250, 128, 20};
    // the nominal rate, as the searches run it
    next_offset = 1;
    next_offset_word = '0;
    step(0);
    slew_after_strobe(SEQ_DELAY, 401, 0, 1, 200, "N-segment handoff");
    slew_after_strobe(SEQ_DELAY, -37, 0, 1, 200, "N-segment handoff");
    // the prompt fraction at a strobe differs from strobe to strobe, and so
    // does the cycle in which the half chip carries
    for (int k = 0; k < 6; k++) slew_after_strobe(SEQ_DELAY, 5 - 61 * k, 128, 1, 200, "weak-search handoff");
    slew_after_strobe(SEQ_DELAY, 0, 128, 1, 200, "weak-search handoff");
    for (int k = 1; k <= 3; k++) slew_after_strobe(SEQ_DELAY, 0, 256 >> k, 0, 200, "sub-chip slew");
    for (int after = 0; after < 28; after++)
    foreach (fractions[i]) begin
      slew_after_strobe(after, 0, fractions[i], 0, 40);
      slew_after_strobe(after, i - 2, fractions[i], 0, 40);
    end
  endtask

  // Symbols of sf_chips chips with sym_lock low, reg_sf at sf_reg and the
  // given DUMP_LEN, starting just after a boundary. The registers change
  // while sym_lock is high, so that no chip meets a half-dump count of the
  // old and the new value.
  task automatic half_run(int sf_chips, int sf_reg, int dump_len, int symbols);
    int start_halves, start_boundaries, h;
    bit expect_halves;
    sym_lock = 1'b1;
    run(20, 0);
    reg_sf = 15'(sf_reg);
    reg_dump_len = 10'(dump_len);
    sf = sf_chips;
    run(20, 0);
    sym_lock = 1'b0;
    start_halves = half_model;
    start_boundaries = boundaries;
    while (boundaries - start_boundaries < symbols) step(0);
    h = half_length();
    expect_halves = (dump_len == 0 || dump_len > h) && h < sf_chips;
    $display("SF %0d (reg_sf %0d), DUMP_LEN %0d: %0d half dumps in %0d symbols", sf_chips, sf_reg, dump_len,
             half_model - start_halves, symbols);
    if (expect_halves ? half_model - start_halves < symbols : half_model != start_halves) begin
      $error("SF %0d (reg_sf %0d), DUMP_LEN %0d: model gave %0d half dumps in %0d symbols", sf_chips, sf_reg,
             dump_len, half_model - start_halves, symbols);
      errors++;
    end
  endtask

  // reg_sf changes after prompt chip at_chip of a symbol without lock, and
  // the symbol ends at the new SF. Growing from 12 to 24 after the half dump
  // at chip 6, the count meets the new H at chip 12 before the dump, and no
  // second half dump may come.
  task automatic half_sf_change(int from_sf, int to_sf, int at_chip, int halves_expected);
    int start, halves;
    sym_lock = 1'b1;
    reg_sf = 15'(from_sf);
    reg_dump_len = 10'd0;
    sf = from_sf;
    start = boundaries;
    while (boundaries - start < 2) step(0);
    sym_lock = 1'b0;
    halves = half_model;
    while (symbol_chips != at_chip) step(0);
    reg_sf = 15'(to_sf);
    sf = to_sf;
    start = boundaries;
    while (boundaries == start) step(0);
    $display("reg_sf %0d to %0d after chip %0d: %0d half dumps in the symbol", from_sf, to_sf, at_chip,
             half_model - halves);
    if (half_model - halves != halves_expected) begin
      $error("reg_sf %0d to %0d after chip %0d: model gave %0d half dumps, %0d expected", from_sf, to_sf, at_chip,
             half_model - halves, halves_expected);
      errors++;
    end
    sym_lock = 1'b1;
    run(20, 0);
  endtask

  // Half dumps at several SFs and dump lengths with the boundary two cycles
  // after the symbol's last prompt chip, as symbol sync puts it. At SF 13
  // with DUMP_LEN 7 a symbol ends H chips after a dump, and boundaries later
  // than that show the half dump and the dump apart and joined. Then
  // sym_lock rises between a half dump and its dump, and flips at random.
  task automatic half_set();
    int lengths[8] = '{0, 4, 6, 7, 8, 11, 12, 20};
    int long_lengths[7] = '{0, 4, 6, 7, 8, 11, 1023};
    int start;
    while (trk_model_pending() || load_start >= 0 && load_got < 256) step(0);
    quiet = 1;
    boundaries_on = 1;
    boundary_delay = 1;
    start = boundaries;
    while (boundaries == start) step(0);
    foreach (lengths[i]) begin
      half_run(12, 12, lengths[i], 4);
      half_run(13, 13, lengths[i] == 12 ? 13 : lengths[i], 4);
    end
    half_run(12, 0, 0, 3);
    half_run(12, 5, 8, 3);
    foreach (long_lengths[i]) half_run(2046, 2046, long_lengths[i], long_lengths[i] == 0 ? 3 : 1);
    half_run(30690, 30690, 0, 1);
    half_run(30690, 32767, 0, 1);
    for (int delay = 2; delay <= int'(reg_spacing) + 3; delay++) begin
      boundary_delay = delay;
      half_run(13, 13, 7, 2);
    end
    boundary_delay = -1;
    half_run(13, 13, 7, 20);
    half_run(12, 12, 0, 20);

    // narrow spacing, where the late chip is in before the half dump's
    // request and the half dump closes at once
    boundary_delay = 1;
    for (int spacing = 0; spacing <= 2; spacing++) begin
      set_spacing(spacing);
      run(SETTLE, 0);
      half_run(12, 12, 0, 4);
      half_run(13, 13, 7, 4);
    end
    set_spacing(10);
    run(SETTLE, 0);

    // reg_sf changes in mid-symbol, before and after the half count
    half_sf_change(12, 24, 7, 1);
    half_sf_change(12, 24, 3, 1);
    half_sf_change(13, 26, 8, 1);
    half_sf_change(24, 12, 8, 0);
    half_sf_change(24, 12, 4, 1);
    half_sf_change(12, 24, 6, 1);

    // sym_lock rises after a half dump and before its dump
    reg_dump_len = 10'd0;
    sf = 12;
    reg_sf = 15'd12;
    for (int k = 0; k < 4; k++) begin
      int halves;
      sym_lock = 1'b0;
      halves = half_model;
      while (half_model == halves) step(0);
      run(k * 20, 0);
      sym_lock = 1'b1;
      halves = half_model;
      start = boundaries;
      while (boundaries - start < 2) step(0);
      if (half_model != halves) begin
        $error("half dump %0d cycles after sym_lock rose", k * 20);
        errors++;
      end
    end

    // sym_lock flips at random, mid-symbol included, with DUMP_LEN 0 and 8
    lock_flips = 1;
    run(40000, 0);
    reg_dump_len = 10'd8;
    run(40000, 0);
    lock_flips = 0;
    boundary_delay = -1;
    quiet = 0;

    // no lock at all, with random slews, aborts, rate offsets and loads
    sym_lock = 1'b0;
    run(40000, 1);
    sym_lock = 1'b1;
    run(20, 1);
    sf = 13;
    reg_sf = 15'd13;
    reg_dump_len = 10'd7;
    run(20, 1);
    sym_lock = 1'b0;
    run(40000, 1);
    sym_lock = 1'b1;
    while (trk_model_pending() || abort_left > 0) step(0);
    sf = 12;
    reg_sf = 15'd12;
    reg_dump_len = 10'd0;
  endtask

  // Symbols of 12 chips without lock whose data turn after chip flip_i (I)
  // and flip_q (Q), starting at a boundary. The dumps after a half dump must
  // take their prompt from the flipped sum picks times and tie ties times,
  // and keep at least six chips of amplitude, as the specification promises.
  task automatic flip_run(int flip_i, int flip_q, int amp_i, int amp_q, int dump_len, int symbols, int picks, int ties);
    int start, picks_before, ties_before, plain_before, least;
    sym_lock = 1'b1;
    reg_sf = 15'd12;
    reg_dump_len = 10'(dump_len);
    sf = 12;
    start = boundaries;
    while (boundaries - start < 2) step(0);
    sym_lock = 1'b0;
    data_on = 1;
    data_flip_i = flip_i;
    data_flip_q = flip_q;
    data_amp_i = amp_i;
    data_amp_q = amp_q;
    flip_least = -1;
    picks_before = flip_picks;
    ties_before = flip_ties;
    plain_before = flip_plain;
    start = boundaries;
    while (boundaries - start < symbols) step(0);
    data_on = 0;
    sym_lock = 1'b1;
    least = 6 * ((amp_i < 0 ? -amp_i : amp_i) + (amp_q < 0 ? -amp_q : amp_q));
    $display("data turning after chips %0d and %0d, DUMP_LEN %0d: %0d flipped, %0d tied, %0d plain, least %0d",
             flip_i, flip_q, dump_len, flip_picks - picks_before, flip_ties - ties_before,
             flip_plain - plain_before, flip_least);
    if (flip_picks - picks_before != picks || flip_ties - ties_before != ties ||
        flip_plain - plain_before != symbols - picks - ties || flip_least < least) begin
      $error("data turning after chips %0d and %0d: %0d flipped and %0d tied, expected %0d and %0d of %0d", flip_i,
             flip_q, flip_picks - picks_before, flip_ties - ties_before, picks, ties, symbols);
      errors++;
    end
    run(20, 0);
  endtask

  // One dump of 570,000 chips at level 15 whose data turn at the half of SF
  // 30,690, so that the flipped I sum saturates and the plain one does not.
  // The rate offset puts a chip every 5 cycles to keep the run short.
  task automatic flip_saturation();
    int start, saturated;
    sym_lock = 1'b1;
    reg_sf = 15'd30690;
    reg_dump_len = 10'd0;
    sf = 12;
    start = boundaries;
    while (boundaries - start < 2) step(0);
    next_offset = 1;
    next_offset_word = 32'h3333_3333 - CODE_FCW;
    sf = 570000;
    sym_lock = 1'b0;
    data_on = 1;
    data_flip_i = 15345;
    data_flip_q = 15345;
    data_amp_i = 15;
    data_amp_q = 7;
    saturated = flip_saturated;
    start = boundaries;
    while (boundaries == start) step(0);
    data_on = 0;
    sym_lock = 1'b1;
    next_offset = 1;
    next_offset_word = '0;
    sf = 12;
    reg_sf = 15'd12;
    run(200, 0);
    $display("saturation: %0d dumps with the flipped I sum at its limit", flip_saturated - saturated);
    if (flip_saturated - saturated != 1) begin
      $error("the long dump did not take a saturated flipped prompt");
      errors++;
    end
  endtask

  task automatic flip_set();
    while (trk_model_pending() || abort_left > 0 || load_start >= 0 && load_got < 256) step(0);
    quiet = 1;
    boundaries_on = 1;
    boundary_delay = 1;
    flip_run(6, 6, 7, -5, 0, 4, 4, 0);
    flip_run(6, 6, -3, 9, 8, 4, 4, 0);
    flip_run(2, 2, 5, 3, 0, 4, 0, 0);
    flip_run(4, 4, 5, 3, 0, 4, 4, 0);
    flip_run(8, 8, -7, 1, 0, 4, 4, 0);
    flip_run(12, 12, 5, 3, 0, 4, 0, 0);
    flip_run(3, 3, 5, -3, 0, 4, 0, 4);
    flip_run(6, 12, 5, 5, 0, 4, 0, 4);
    flip_saturation();
    boundary_delay = -1;
    quiet = 0;
  endtask

  // Gold code properties from the model's generator, taken from full loads
  task automatic check_gold();
    int code[LEN];
    for (int i = 0; i < LEN; i++) code[i] = trk_model_code_bit(i);
    for (int shift = 0; shift < LEN; shift++) begin
      int sum = 0;
      for (int i = 0; i < LEN; i++) sum += (code[i] ^ code[(i+shift)%LEN]) ? -1 : 1;
      if (shift == 0 ? sum != LEN : !(sum == -1 || sum == -65 || sum == 63)) begin
        $error("Gold autocorrelation %0d at shift %0d", sum, shift);
        errors++;
      end
    end
  endtask

  initial begin
    void'($urandom(1));
    trk_model_code(int'(reg_g1_taps), int'(reg_g2_taps), int'(reg_g1_init), int'(reg_g2_init));
    check_gold();
    clear_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // the grid spacing reaches the crossing logic two cycles after reset
    strobe_skip = 8;

    // A fractional slew inside the alignment after the reset waits like a
    // whole-chip one, because the reset's slew is pending.
    boundaries_on = 1;
    run(50, 0);
    next_slew  = 1;
    next_chips = 0;
    next_frac  = 100;
    step(0);
    if (trk_model_pending() == 0) begin
      $error("the fractional slew after the reset was not held");
      errors++;
    end

    // steady tracking with symbol boundaries, then slews with dumps at the
    // boundaries as in TRACK
    run(30000, 0);
    directed_set();

    // slews with counted dumps and no boundaries yet, as early in PULL_IN.
    // The count dumps start while boundaries still clear the chip count,
    // because a count already past the new length gives no dump.
    reg_dump_len = 10'd5;
    run(2000, 0);
    boundaries_on = 0;
    run(3000, 0);
    directed_set();

    // slews against code loads: a load first, in the request cycle, breaking
    // the alignment off, and in the cycle in which the slew takes effect
    directed_slew(300, 40, -50);
    directed_slew(-37, 0, 0);
    directed_slew(511, 200, 100);
    directed_slew(-300, 7, SLEW_ALIGN - 1);
    directed_slew(37, 99, SLEW_ALIGN);

    // pending slews cancelled by aborts, and aborts that leave a slew alone
    directed_abort(401, 0, 1, 5);
    directed_abort(-300, 77, 200, 30);
    directed_abort(37, 5, SLEW_ALIGN - 1, 1);
    directed_abort(511, 9, SLEW_ALIGN, 10);
    directed_abort(-37, 0, 400, 10);
    directed_abort(300, 40, 150, 500);
    directed_abort(-511, 20, 120, 5, 60);
    directed_abort(200, 3, 100, 5, 100);
    directed_handoff(401, 0);
    directed_handoff(0, 100);

    // every kind of slew, with the strobes of each grid at least four cycles
    // apart and the hold-off taken on every grid
    spacing_set();

    // dump length and boundaries together, then random slews and loads
    boundaries_on = 1;
    sf = 17;
    run(20000, 0);
    run(40000, 1);

    // narrow and wide spacing
    reg_dump_len = 10'd0;
    set_spacing(0);
    run(15000, 0);
    set_spacing(26);
    run(15000, 1);

    // A slew of +1,023 chips in the cycle that carries out of chip 1,022 is
    // the one step that moves the index past two code lengths. It is
    // requested one alignment ahead, with no offset change or load meanwhile.
    while (trk_model_pending()) step(0);
    quiet = 1;
    repeat (60000) begin
      // assigned apart from the declaration, which would make it a static
      // variable set only once
      int epoch_now;
      epoch_now = trk_model_epoch();
      if (wrap_slews == 0 && !trk_model_pending() && trk_model_wraps_in(SLEW_ALIGN) != 0)
        wrap_slew_due = 1;
      step(0);
      if (wrap_slews != 0 && quiet && !trk_model_pending()) begin
        quiet = 0;
        if (trk_model_epoch() - epoch_now != 2) begin
          $error("the slew at the code wrap missed the carry out of chip 1,022");
          errors++;
        end
      end
    end
    if (wrap_slews != 1) begin
      $error("the slew at the code wrap was not applied");
      errors++;
    end

    // soft reset in mid-traffic with other taps
    reg_srst = 1'b1;
    agc_valid = '0;
    sym_boundary = 1'b0;
    seq_slew_valid = 1'b0;
    seq_abort = 1'b0;
    abort_left = 0;
    loop_code_valid = 1'b0;
    srch_code_req = 1'b0;
    reg_g2_taps = 10'h3A6;
    reg_g2_init = 10'h155;
    reg_spacing = 5'd10;
    repeat (2) @(negedge clk);
    reg_srst = 1'b0;
    trk_model_code(int'(reg_g1_taps), int'(reg_g2_taps), int'(reg_g1_init), int'(reg_g2_init));
    clear_model();
    strobe_skip = 8;
    sf = 12;

    // a slew inside the alignment after the reset replaces the reset's own
    run(100, 0);
    next_slew  = 1;
    next_chips = -300;
    next_frac  = 60;
    run(30000, 0);

    // soft resets with a slew pending, early and late in its alignment
    directed_srst(-300, 60, 10);
    directed_srst(700, 200, SLEW_ALIGN - 2);

    half_set();
    flip_set();

    $display("strobe checks %0d, desp %0d, dumps %0d (values %0d), load bits %0d, epochs %0d", strobe_checks,
             desp_checks, dump_checks, dump_values, load_checks, wraps);
    $display("%0d directed slews, %0d dumps checked within %0d cycles after a slew", directed, dumps_after_slew,
             AFTER_SLEW);
    $display("%0d aborts, %0d of them with a slew pending", aborts, cancels);
    $display("%0d half dumps checked of %0d, %0d joined by a dump", half_checks, half_model, half_joins);
    $display("dumps after a half dump: %0d flipped prompts, %0d ties, %0d plain", flip_picks, flip_ties, flip_plain);
    $display("closest strobes %0d, %0d and %0d cycles apart, %0d, %0d and %0d held (early, prompt, late)",
             closest[0], closest[1], closest[2], held[0], held[1], held[2]);
    for (int g = 0; g < 3; g++) begin
      if (closest[g] < STROBE_GAP) begin
        $error("grid %0d: strobes %0d cycles apart", g, closest[g]);
        errors++;
      end
      if (held[g] == 0) begin
        $error("grid %0d: no strobe held back", g);
        errors++;
      end
    end
    if (errors == 0 && directed_short == 0 && dump_values > 500 && load_checks > 2000 && desp_checks > 4000 &&
        half_checks == half_model && half_checks > 100 && half_joins > 0 && flip_picks > 100 && flip_ties > 0)
      $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
