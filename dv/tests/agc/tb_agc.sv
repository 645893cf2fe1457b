// AGC against the model's quantizer and gain rule
module tb_agc;

  import "DPI-C" function int agc_model_code(
    input int dump,
    input int gain
  );
  import "DPI-C" function int agc_model_next_gain(
    input int gain,
    input int m,
    input int window,
    input int target
  );

  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_srst = 1'b0;
  logic [3:0] reg_agc_window = 4'd3;
  logic reg_agc_freeze = 1'b0;
  logic reg_agc_manual = 1'b0;
  logic [3:0] reg_agc_target = 4'd0;
  logic [11:0] reg_agc_gain = 12'h100;
  logic [2:0] dump_valid = '0;
  logic [17:0] dump_i[3];
  logic [17:0] dump_q[3];
  logic [2:0] agc_valid;
  logic [3:0] agc_i[3];
  logic [3:0] agc_q[3];
  logic [11:0] agc_gain;

  always #5 clk = ~clk;

  gb_agc dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(reg_srst),
      .reg_agc_window(reg_agc_window),
      .reg_agc_freeze(reg_agc_freeze),
      .reg_agc_manual(reg_agc_manual),
      .reg_agc_target(reg_agc_target),
      .reg_agc_gain(reg_agc_gain),
      .ddc_early_valid(dump_valid[0]),
      .ddc_early_i(dump_i[0]),
      .ddc_early_q(dump_q[0]),
      .ddc_prompt_valid(dump_valid[1]),
      .ddc_prompt_i(dump_i[1]),
      .ddc_prompt_q(dump_q[1]),
      .ddc_late_valid(dump_valid[2]),
      .ddc_late_i(dump_i[2]),
      .ddc_late_q(dump_q[2]),
      .agc_early_valid(agc_valid[0]),
      .agc_early_i(agc_i[0]),
      .agc_early_q(agc_q[0]),
      .agc_prompt_valid(agc_valid[1]),
      .agc_prompt_i(agc_i[1]),
      .agc_prompt_q(agc_q[1]),
      .agc_late_valid(agc_valid[2]),
      .agc_late_i(agc_i[2]),
      .agc_late_q(agc_q[2]),
      .agc_gain(agc_gain)
  );

  int errors = 0;
  int codes_checked = 0;
  int gain_changes = 0;
  int cycle = 0;
  int gain = 256;
  int count = 0;
  int sum = 0;
  bit window_end = 0;
  int window_sum = 0;
  int window_log2 = 0;
  int window_target = 0;
  bit [2:0] due = '0;
  int due_i[3];
  int due_q[3];
  int sigma = 3000;
  int chip_left[3];

  function automatic int level_mag(int code);
    return code < 0 ? -(2 * code + 1) : 2 * code + 1;
  endfunction

  function automatic int draw(int s);
    int x = 0;
    for (int k = 0; k < 4; k++) x += $urandom_range(0, 2 * s) - s;
    if ($urandom_range(0, 199) == 0) x = $urandom_range(0, 1) ? 131071 : -131072;
    if (x > 131071) x = 131071;
    if (x < -131072) x = -131072;
    return x;
  endfunction

  task automatic step();
    int last_gain;

    // outputs of the cycle about to end
    for (int g = 0; g < 3; g++) begin
      if (agc_valid[g] !== due[g]) begin
        $error("cycle %0d grid %0d: valid %b, expected %b", cycle, g, agc_valid[g], due[g]);
        errors++;
      end else if (due[g]) begin
        if ($signed(agc_i[g]) !== due_i[g] || $signed(agc_q[g]) !== due_q[g]) begin
          $error("cycle %0d grid %0d: codes %0d,%0d, expected %0d,%0d", cycle, g,
                 $signed(agc_i[g]), $signed(agc_q[g]), due_i[g], due_q[g]);
          errors++;
        end
        codes_checked++;
      end
    end
    if (agc_gain !== 12'(gain)) begin
      $error("cycle %0d: gain %0d, expected %0d", cycle, agc_gain, gain);
      errors++;
    end

    // dumps of this cycle
    for (int g = 0; g < 3; g++) begin
      chip_left[g]--;
      dump_valid[g] = 1'b0;
      if (chip_left[g] <= 0) begin
        dump_valid[g] = 1'b1;
        chip_left[g] = $urandom_range(0, 9) == 0 ? $urandom_range(1, 3) : $urandom_range(26, 27);
        dump_i[g] = 18'(draw(sigma));
        dump_q[g] = 18'(draw(sigma));
      end
    end
    due = dump_valid;
    for (int g = 0; g < 3; g++)
      if (dump_valid[g]) begin
        due_i[g] = agc_model_code($signed(dump_i[g]), gain);
        due_q[g] = agc_model_code($signed(dump_q[g]), gain);
      end

    // gain of the next cycle: a window that ended last cycle, or by hand
    last_gain = gain;
    if (reg_agc_manual) gain = int'(reg_agc_gain);
    else if (window_end && !reg_agc_freeze)
      gain = agc_model_next_gain(gain, window_sum, window_log2, window_target);
    if (gain != last_gain) gain_changes++;
    window_end = 0;
    if (dump_valid[1]) begin
      sum += level_mag(due_i[1]) + level_mag(due_q[1]);
      count++;
      if (count >= (1 << reg_agc_window)) begin
        window_end = 1;
        window_sum = sum;
        window_log2 = int'(reg_agc_window);
        window_target = int'(reg_agc_target);
        count = 0;
        sum = 0;
      end
    end
    cycle++;
    @(negedge clk);
  endtask

  task automatic restart();
    gain = 256;
    count = 0;
    sum = 0;
    window_end = 0;
    due = '0;
    for (int g = 0; g < 3; g++) chip_left[g] = 5 + 7 * g;
  endtask

  initial begin
    void'($urandom(1));
    restart();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // the gain follows the level up and down
    repeat (20000) step();
    sigma = 300;
    repeat (20000) step();
    sigma = 20000;
    reg_agc_target = 4'd6;
    repeat (20000) step();

    // freeze, manual and window changes
    reg_agc_freeze = 1'b1;
    sigma = 1000;
    repeat (5000) step();
    reg_agc_manual = 1'b1;
    reg_agc_gain   = 12'd0;
    repeat (2000) step();
    reg_agc_gain = 12'd777;
    repeat (2000) step();
    reg_agc_manual = 1'b0;
    reg_agc_freeze = 1'b0;
    reg_agc_window = 4'd0;
    repeat (5000) step();
    reg_agc_window = 4'd6;
    repeat (20000) step();
    reg_agc_window = 4'd1;
    repeat (5000) step();

    // soft reset in mid-traffic
    reg_srst   = 1'b1;
    dump_valid = '0;
    repeat (2) @(negedge clk);
    reg_srst = 1'b0;
    restart();
    repeat (10000) step();

    $display("codes checked %0d, gain changes %0d", codes_checked, gain_changes);
    if (errors == 0 && codes_checked > 10000 && gain_changes > 20) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
