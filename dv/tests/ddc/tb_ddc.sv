// DDC against the reference model: dumps, frequency path, Doppler word and phase
module tb_ddc;

  import "DPI-C" function void ddc_model_init(input int if_fcw);
  import "DPI-C" function void ddc_model_set_dop(input int dop);
  import "DPI-C" function void ddc_model_step(
    input int x,
    input int early,
    input int prompt,
    input int late
  );
  import "DPI-C" function int ddc_model_dump_valid(input int grid);
  import "DPI-C" function int ddc_model_dump_i(input int grid);
  import "DPI-C" function int ddc_model_dump_q(input int grid);
  import "DPI-C" function int ddc_model_fq_valid();
  import "DPI-C" function int ddc_model_fq_i();
  import "DPI-C" function int ddc_model_fq_q();
  import "DPI-C" function longint ddc_model_dop_phase();

  localparam int CYCLES = 60000;
  localparam int WATCHDOG = 200000;
  localparam int LATENCY = 4;
  localparam logic [31:0] IF_FCW = 32'h4A80_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_srst = 1'b0;
  logic [9:0] adc_data = '0;
  logic [31:0] reg_if_fcw = IF_FCW;
  logic [1:0] seq_dop_owner = 2'd0;
  logic fqa_dop_add_valid = 1'b0;
  logic [31:0] fqa_dop_delta = '0;
  logic loop_dop_wr_valid = 1'b0;
  logic [31:0] loop_dop_word = '0;
  logic seq_dop_set_valid = 1'b0;
  logic [31:0] seq_dop_set_word = '0;
  logic [2:0] stb = '0;
  logic ddc_early_valid, ddc_prompt_valid, ddc_late_valid, ddc_fq_valid;
  logic [17:0] ddc_early_i, ddc_early_q, ddc_prompt_i, ddc_prompt_q, ddc_late_i, ddc_late_q;
  logic [15:0] ddc_fq_i, ddc_fq_q;
  logic [31:0] ddc_doppler_fcw;
  logic [63:0] ddc_dop_phase;

  always #5 clk = ~clk;

  gb_ddc dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(reg_srst),
      .adc_data(adc_data),
      .reg_if_fcw(reg_if_fcw),
      .seq_dop_owner(seq_dop_owner),
      .fqa_dop_add_valid(fqa_dop_add_valid),
      .fqa_dop_delta(fqa_dop_delta),
      .loop_dop_wr_valid(loop_dop_wr_valid),
      .loop_dop_word(loop_dop_word),
      .seq_dop_set_valid(seq_dop_set_valid),
      .seq_dop_set_word(seq_dop_set_word),
      .weak_dop_set_valid(1'b0),
      .weak_dop_set_word(32'd0),
      .trk_early_stb(stb[0]),
      .trk_prompt_stb(stb[1]),
      .trk_late_stb(stb[2]),
      .ddc_early_valid(ddc_early_valid),
      .ddc_early_i(ddc_early_i),
      .ddc_early_q(ddc_early_q),
      .ddc_prompt_valid(ddc_prompt_valid),
      .ddc_prompt_i(ddc_prompt_i),
      .ddc_prompt_q(ddc_prompt_q),
      .ddc_late_valid(ddc_late_valid),
      .ddc_late_i(ddc_late_i),
      .ddc_late_q(ddc_late_q),
      .ddc_fq_valid(ddc_fq_valid),
      .ddc_fq_i(ddc_fq_i),
      .ddc_fq_q(ddc_fq_q),
      .ddc_doppler_fcw(ddc_doppler_fcw),
      .ddc_dop_phase(ddc_dop_phase)
  );

  // Expected dumps, due LATENCY cycles after their strobe
  typedef struct {
    int due;
    int grid;
    int i;
    int q;
  } dump_t;
  dump_t dumps[$];
  int fq_i_exp[$];
  int fq_q_exp[$];
  int errors = 0;
  int dump_checks = 0;
  int fq_checks = 0;
  int saturations = 0;
  int first_fq_cycle = -1;
  int cycle = 0;
  logic [31:0] dop_exp = '0;
  logic [31:0] dop_next;
  int chip_left[3];
  logic [31:0] tone_phase = '0;

  function automatic logic [17:0] grid_i(int g);
    return g == 0 ? ddc_early_i : (g == 1 ? ddc_prompt_i : ddc_late_i);
  endfunction
  function automatic logic [17:0] grid_q(int g);
    return g == 0 ? ddc_early_q : (g == 1 ? ddc_prompt_q : ddc_late_q);
  endfunction
  function automatic logic grid_valid(int g);
    return g == 0 ? ddc_early_valid : (g == 1 ? ddc_prompt_valid : ddc_late_valid);
  endfunction

  // Output checks for the cycle that is about to end
  task automatic check_outputs();
    for (int g = 0; g < 3; g++) begin
      logic want = 1'b0;
      foreach (dumps[k]) if (dumps[k].due == cycle && dumps[k].grid == g) want = 1'b1;
      if (grid_valid(g) !== want) begin
        $error("cycle %0d grid %0d: valid %b, expected %b", cycle, g, grid_valid(g), want);
        errors++;
      end
    end
    while (dumps.size() > 0 && dumps[0].due == cycle) begin
      dump_t d = dumps.pop_front();
      if ($signed(grid_i(d.grid)) !== d.i || $signed(grid_q(d.grid)) !== d.q) begin
        $error("cycle %0d grid %0d: dump %0d,%0d, expected %0d,%0d", cycle, d.grid,
               $signed(grid_i(d.grid)), $signed(grid_q(d.grid)), d.i, d.q);
        errors++;
      end
      if (d.i == 131071 || d.i == -131072 || d.q == 131071 || d.q == -131072) saturations++;
      dump_checks++;
    end
    if (ddc_fq_valid) begin
      if (first_fq_cycle < 0) first_fq_cycle = cycle;
      if (fq_i_exp.size() == 0) begin
        $error("cycle %0d: frequency path output without a model output", cycle);
        errors++;
      end else begin
        int ei = fq_i_exp.pop_front();
        int eq = fq_q_exp.pop_front();
        if ($signed(ddc_fq_i) !== ei || $signed(ddc_fq_q) !== eq) begin
          $error("cycle %0d: fq %0d,%0d, expected %0d,%0d", cycle, $signed(ddc_fq_i),
                 $signed(ddc_fq_q), ei, eq);
          errors++;
        end
        fq_checks++;
      end
    end
    if (ddc_doppler_fcw !== dop_exp) begin
      $error("cycle %0d: Doppler word %h, expected %h", cycle, ddc_doppler_fcw, dop_exp);
      errors++;
    end
    if (ddc_dop_phase !== 64'(ddc_model_dop_phase())) begin
      $error("cycle %0d: Doppler phase %h, expected %h", cycle, ddc_dop_phase,
             ddc_model_dop_phase());
      errors++;
    end
  endtask

  // Stimulus: noise, full-scale stretches and a tone
  function automatic int next_sample(int n);
    int x;
    if ((n / 5000) % 4 == 2) x = ($urandom_range(0, 1) == 1) ? 511 : -512;
    else if ((n / 5000) % 4 == 3) begin
      // a tone at the IF, so long chips reach the dump saturation
      tone_phase += IF_FCW + dop_exp;
      x = int'(511.0 * $cos(2.0 * 3.14159265358979 * real'(tone_phase) / 4294967296.0));
    end else x = $urandom_range(0, 400) - 200;
    return x;
  endfunction

  task automatic run(int count);
    for (int n = 0; n < count; n++) begin
      int x;
      check_outputs();
      x = next_sample(n);
      adc_data = 10'(x);
      for (int g = 0; g < 3; g++) begin
        stb[g] = 1'b0;
        chip_left[g]--;
        if (chip_left[g] <= 0) begin
          stb[g] = 1'b1;
          chip_left[g] = ((n / 5000) % 4 == 3) ?
              $urandom_range(100, 900) : ($urandom_range(0, 19) == 0) ? $urandom_range(1, 4) :
              ($urandom_range(0, 9) == 0) ? $urandom_range(200, 900) : $urandom_range(26, 27);
        end
      end

      // Doppler writes, owner changes and the model's word for this cycle
      fqa_dop_add_valid = 1'b0;
      loop_dop_wr_valid = 1'b0;
      seq_dop_set_valid = 1'b0;
      if ($urandom_range(0, 2999) == 0) seq_dop_owner = 2'($urandom_range(0, 2));
      dop_next = dop_exp;
      if ($urandom_range(0, 499) == 0) begin
        // a sequencer set under any owner
        seq_dop_set_valid = 1'b1;
        seq_dop_set_word = $urandom();
        dop_next = seq_dop_set_word;
      end else if (seq_dop_owner == 2'd1 && $urandom_range(0, 99) == 0) begin
        fqa_dop_add_valid = 1'b1;
        fqa_dop_delta = $urandom();
        dop_next = dop_exp + fqa_dop_delta;
      end else if (seq_dop_owner == 2'd2 && $urandom_range(0, 99) == 0) begin
        loop_dop_wr_valid = 1'b1;
        loop_dop_word = $urandom();
        dop_next = loop_dop_word;
      end

      ddc_model_set_dop(int'(dop_exp));
      ddc_model_step(x, int'(stb[0]), int'(stb[1]), int'(stb[2]));
      for (int g = 0; g < 3; g++)
      if (ddc_model_dump_valid(g) != 0)
        dumps.push_back('{cycle + LATENCY, g, ddc_model_dump_i(g), ddc_model_dump_q(g)});
      if (ddc_model_fq_valid() != 0) begin
        fq_i_exp.push_back(ddc_model_fq_i());
        fq_q_exp.push_back(ddc_model_fq_q());
      end
      dop_exp = dop_next;
      cycle++;
      @(negedge clk);
    end
  endtask

  task automatic restart();
    dumps.delete();
    fq_i_exp.delete();
    fq_q_exp.delete();
    dop_exp = '0;
    cycle   = 0;
    ddc_model_init(int'(IF_FCW));
    for (int g = 0; g < 3; g++) chip_left[g] = 3 + g * 9;
  endtask

  initial begin
    void'($urandom(1));
    restart();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run(CYCLES / 2);

    // Soft reset in mid-traffic, then sample 0 again
    reg_srst = 1'b1;
    fqa_dop_add_valid = 1'b0;
    loop_dop_wr_valid = 1'b0;
    stb = '0;
    repeat (3) @(negedge clk);
    reg_srst = 1'b0;
    restart();
    run(CYCLES / 2);
    // The model gives output n in cycle 16n + 15 and the DDC in 16n + 32, so
    // two outputs can be on their way.
    if (dumps.size() > 1 || fq_i_exp.size() > 2) begin
      $error("outputs still expected at the end: %0d dumps, %0d fq", dumps.size(), fq_i_exp.size());
      errors++;
    end
    if (first_fq_cycle != 32) begin
      $error("first frequency path output in cycle %0d, specified in cycle 32", first_fq_cycle);
      errors++;
    end
    $display("dumps checked %0d (saturated %0d), fq outputs checked %0d, first fq in cycle %0d",
             dump_checks, saturations, fq_checks, first_fq_cycle);
    if (errors == 0 && dump_checks > 1000 && fq_checks > 1000 && saturations > 0)
      $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
