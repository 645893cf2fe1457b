// Symbol sync against the model, with the symbol edge at a random chip
module tb_symsync;

  import "DPI-C" function void tb_sym_restart(
    int sf,
    int hist_log2
  );
  import "DPI-C" function int tb_sym_chip(int value);
  import "DPI-C" function int tb_sym_lock();
  import "DPI-C" function int tb_sym_edge();
  import "DPI-C" function int tb_sym_boundaries();

  localparam int HIST_LOG2 = 4;
  localparam int CHIP_GAP = 4;
  localparam int WATCHDOG = 40_000_000;
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] PULL_IN = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_srst = 1'b0;
  logic reg_commit_apply = 1'b0;
  logic [14:0] reg_sf = 15'd12;
  logic [2:0] seq_state = IDLE;
  logic trk_desp_valid = 1'b0;
  logic [4:0] trk_desp_i = 5'd0;
  logic [4:0] trk_desp_q = 5'd0;
  wire sym_boundary;
  wire sym_valid;
  wire [2:0] sym_soft;
  wire sym_lock;

  gb_symsync #(
      .HIST_LOG2(HIST_LOG2)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(reg_srst),
      .reg_commit_apply(reg_commit_apply),
      .reg_sf(reg_sf),
      .seq_state(seq_state),
      .loop_carr_lock(1'b1),
      .trk_desp_valid(trk_desp_valid),
      .trk_desp_i(trk_desp_i),
      .trk_desp_q(trk_desp_q),
      .sym_boundary(sym_boundary),
      .sym_valid(sym_valid),
      .sym_soft(sym_soft),
      .sym_lock(sym_lock)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int expect_soft = -1;
  int expect_boundary = 0;
  int soft_count = 0;
  int soft_right = 0;
  int data_at_edge = 0;

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // One chip: drive it, feed the model, then check the boundary and the soft
  // symbol the cycles after.
  task automatic chip(int value, int data);
    int count_in, out;
    @(negedge clk);
    trk_desp_valid = 1'b1;
    trk_desp_i = value[4:0];
    trk_desp_q = 5'd1;
    count_in = tb_sym_boundaries();
    out = tb_sym_chip(value);
    @(negedge clk);
    trk_desp_valid = 1'b0;
    if (sym_boundary != (tb_sym_boundaries() != count_in))
      fail($sformatf("boundary %0d, model %0d", sym_boundary, tb_sym_boundaries() != count_in));
    @(negedge clk);
    if (sym_valid != (out >= 0)) fail($sformatf("soft valid %0d, model %0d", sym_valid, out));
    else if (sym_valid) begin
      soft_count++;
      if (sym_soft != out[2:0]) fail($sformatf("soft %0d, model %0d", sym_soft, out));
      if ((sym_soft >= 4) == (data_at_edge < 0)) soft_right++;
    end
    repeat (CHIP_GAP - 2) @(negedge clk);
    if (sym_lock != (tb_sym_lock() != 0))
      fail($sformatf("lock %0d, model %0d", sym_lock, tb_sym_lock()));
  endtask

  // Random data with the symbol edge at chip offset true_edge, amplitude amp and
  // even noise up to noise, for the given number of chips.
  task automatic run_case(int sf, int true_edge, int amp, int noise, int chips,
                          int stop_after_lock_symbols);
    int data, value, pos, n, locked_symbols;
    reg_sf = sf[14:0];
    seq_state = IDLE;
    repeat (3) @(negedge clk);
    seq_state = PULL_IN;
    tb_sym_restart(sf, HIST_LOG2);
    soft_count = 0;
    soft_right = 0;
    data = 1;
    locked_symbols = 0;
    for (n = 0; n < chips; n++) begin
      pos = (n + sf - true_edge) % sf;
      if (pos == 0) data = ($urandom_range(0, 1) != 0) ? 1 : -1;
      // the symbol just ended is the one the soft symbol belongs to
      if (pos == sf - 1) data_at_edge = data;
      value = data * amp + 2 * $signed($urandom_range(0, noise)) - noise;
      if (value > 15) value = 15;
      if (value < -15) value = -15;
      chip(value, data);
      if (sym_lock) begin
        if (pos == sf - 1) locked_symbols++;
        if (locked_symbols >= stop_after_lock_symbols) break;
      end
      if (errors > 10) break;
    end
    if (!sym_lock) fail($sformatf("SF %0d no symbol lock after %0d chips", sf, n));
    else if (tb_sym_edge() != true_edge % sf)
      fail($sformatf("SF %0d model true_edge %0d, true %0d", sf, tb_sym_edge(), true_edge));
    if (sym_lock && soft_right != soft_count)
      fail($sformatf(
           "SF %0d: %0d of %0d soft symbols have the data sign", sf, soft_right, soft_count));
    $display("SF %0d edge %0d: lock after %0d chips, %0d soft symbols", sf, true_edge, n,
             soft_count);
  endtask

  initial begin
    int true_edge;
    void'($urandom(7));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // every rule at the shortest symbol, with sign noise
    run_case(12, 5, 5, 6, 12 * 400, 200);

    // single refinement level
    run_case(100, 63, 5, 4, 100 * 120, 20);

    // long symbols, edge at a random chip
    true_edge = $urandom_range(0, 2045);
    run_case(2046, true_edge, 5, 4, 2046 * 90, 8);
    true_edge = $urandom_range(0, 30689);
    run_case(30690, true_edge, 5, 4, 30690 * 100, 3);

    // a commit restarts symbol sync
    @(negedge clk);
    reg_commit_apply = 1'b1;
    @(negedge clk);
    reg_commit_apply = 1'b0;
    if (sym_lock) fail("commit did not restart symbol sync");

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
