// Symbol sync lock time and edge error at low chip SNR, against the model
module tb_symsync_snr;

  import "DPI-C" function void sss_open(int seed, real chip_snr_db, int sf, int true_edge);
  import "DPI-C" function int sss_chip();
  import "DPI-C" function real sss_step();
  import "DPI-C" function void sss_model_restart(int sf, int hist_log2);
  import "DPI-C" function int sss_model_chip(int value);
  import "DPI-C" function int sss_model_lock();
  import "DPI-C" function int sss_model_edge();
  import "DPI-C" function int sss_model_boundaries();
  import "DPI-C" function void sss_model_trials(int seed, real chip_snr_db, int sf, int hist_log2, int trials);

  // the design's histogram depth, not the shorter one of the other unit test
  localparam int HIST_LOG2 = 6;
  localparam int CHIP_GAP = 4;
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] PULL_IN = 3'd4;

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

  task automatic fail(string text);
    errors++;
    if (errors <= 10) $error("%s", text);
  endtask

  // one chip into the design and the model, outputs compared the cycles after
  task automatic chip(int value);
    int boundaries, out;
    @(negedge clk);
    trk_desp_valid = 1'b1;
    trk_desp_i = value[4:0];
    trk_desp_q = 5'd1;
    boundaries = sss_model_boundaries();
    out = sss_model_chip(value);
    @(negedge clk);
    trk_desp_valid = 1'b0;
    if (sym_boundary != (sss_model_boundaries() != boundaries))
      fail($sformatf("boundary %0d, model %0d", sym_boundary, sss_model_boundaries() != boundaries));
    @(negedge clk);
    if (sym_valid != (out >= 0)) fail($sformatf("soft valid %0d, model %0d", sym_valid, out));
    else if (sym_valid && sym_soft != out[2:0]) fail($sformatf("soft %0d, model %0d", sym_soft, out));
    repeat (CHIP_GAP - 2) @(negedge clk);
    if (sym_lock != (sss_model_lock() != 0)) fail($sformatf("lock %0d, model %0d", sym_lock, sss_model_lock()));
  endtask

  // One trial from a restart to lock. The edge error is the model's edge
  // against the true one, because the design's boundaries follow the model's.
  task automatic trial(int sf, real snr, int index, int limit_symbols);
    int true_edge, error, chips;
    true_edge = $urandom_range(0, sf - 1);
    reg_sf = sf[14:0];
    seq_state = IDLE;
    repeat (3) @(negedge clk);
    seq_state = PULL_IN;
    sss_open(index, snr, sf, true_edge);
    sss_model_restart(sf, HIST_LOG2);
    for (chips = 0; chips < limit_symbols * sf && !sym_lock; chips++) chip(sss_chip());
    if (!sym_lock) begin
      $display("TRIAL symsync sf %0d snr %0.1f index %0d symbols %0d edge_error none NOLOCK", sf, snr, index,
               chips / sf);
      return;
    end
    error = ((sss_model_edge() - true_edge) % sf + sf) % sf;
    if (error > sf / 2) error -= sf;
    $display("TRIAL symsync sf %0d snr %0.1f index %0d symbols %0d edge_error %0d LOCK", sf, snr, index, chips / sf,
             error);
  endtask

  int trials12 = 3;
  int trials2046 = 1;
  int model_trials = 200;
  int first = 0;
  string snr_list = "";
  real snrs[$];

  initial begin
    void'($value$plusargs("trials12=%d", trials12));
    void'($value$plusargs("trials2046=%d", trials2046));
    void'($value$plusargs("model_trials=%d", model_trials));
    void'($value$plusargs("first=%d", first));
    snrs = '{-18.0, -15.0, -10.0, 3.0};
    void'($urandom(1000 + first));

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    foreach (snrs[s]) begin
      for (int t = 0; t < trials12; t++) trial(12, snrs[s], first + t, 1000);
      for (int t = 0; t < trials2046; t++) trial(2046, snrs[s], first + t, 600);
      if (first == 0 && model_trials > 0) begin
        sss_model_trials(1, snrs[s], 12, HIST_LOG2, model_trials);
        if (trials2046 > 0) sss_model_trials(1, snrs[s], 2046, HIST_LOG2, model_trials / 10);
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d differences from the model", errors);
    $finish;
  end

endmodule
