// Symbol sync recovery probe against its model and the stimulus
package gb_resync_probe_pkg;
  import "DPI-C" function real gb_stim_true_symbol_phase(chandle handle);
  import "DPI-C" function chandle gb_trk_sym_new(int hist_log2);
  import "DPI-C" function int gb_trk_sym_cycle(chandle handle, int restart, int hold, int sf, int sym_passes,
                                               int chip_valid, int chip_value, int count_hold, int valid_now,
                                               int limit, int frame_len);

  // stimulus of channel 0, set by the test
  chandle stim;
  int sf = 12;

  // one entry per symbol lock: cycle and edge error in chips, taken as the
  // most frequent offset over the first boundaries
  localparam int EDGE_BOUNDARIES = 16;
  longint unsigned lock_cycle[$];
  int lock_error[$];
  // sym_resync pulses, with the symbols sent in TRACK without frame lock
  // since the lock before
  longint unsigned resync_cycle[$];
  longint resync_symbols[$];
  int resync_limit[$];
  // cycles of the restarts by a commit
  longint unsigned commit_cycle[$];
  // cycles in which frame lock rose, and the cycles without frame lock and
  // its falls since reset
  longint unsigned frame_lock_rise[$];
  longint unsigned unlocked_cycles = 0;
  int frame_lock_falls = 0;
  longint unsigned probe_cycle = 0;
  longint model_checked = 0;
  longint model_errors = 0;
endpackage

module gb_resync_probe (
    input logic clk,
    input logic rst_n,
    input logic reg_srst,
    input logic reg_commit_apply,
    input logic [14:0] reg_sf,
    input logic [2:0] reg_sym_passes,
    input logic [10:0] reg_frame_len,
    input logic [3:0] reg_resync,
    input logic [2:0] seq_state,
    input logic loop_carr_lock,
    input logic fsy_lock,
    input logic trk_desp_valid,
    input logic [4:0] trk_desp_i,
    input logic sym_boundary,
    input logic sym_valid,
    input logic [2:0] sym_soft,
    input logic sym_lock,
    input logic sym_resync
);
  import gb_resync_probe_pkg::*;

  localparam logic [2:0] PULL_IN = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;

  chandle model;
  bit boundary_next = 1'b0;
  bit valid_next = 1'b0;
  bit valid_after = 1'b0;
  int soft_next = 0;
  int soft_after = 0;

  logic lock_before = 1'b0;
  logic frame_lock_before = 1'b0;
  longint counted = 0;
  int measured = 0;
  int votes[int];

  initial model = gb_trk_sym_new(6);

  function automatic void mismatch(string text);
    model_errors++;
    if (model_errors <= 8) $error("symbol sync probe: %s at cycle %0d", text, probe_cycle);
  endfunction

  // The boundary follows the last chip of a symbol by the despreading
  // latency, well under one chip, so with the right edge the stimulus is a
  // fraction of a chip into the next symbol.
  function automatic int symbol_offset(real phase);
    int whole = int'($floor(phase));
    if (whole > sf / 2) whole -= sf;
    return whole;
  endfunction

  function automatic void measure_edge();
    real phase = gb_stim_true_symbol_phase(stim);
    int offset = symbol_offset(phase);
    if (votes.exists(offset)) votes[offset]++;
    else votes[offset] = 1;
    measured++;
    if (measured == EDGE_BOUNDARIES) begin
      int best = 0;
      int best_votes = -1;
      foreach (votes[k])
        if (votes[k] > best_votes) begin
          best = k;
          best_votes = votes[k];
        end
      lock_error.push_back(best);
      $display("cycle %0d: symbol lock of cycle %0d is %0d chips off the stimulus (%0d of %0d boundaries)",
               probe_cycle, lock_cycle[$], best, best_votes, EDGE_BOUNDARIES);
    end
  endfunction

  always @(posedge clk) begin
    probe_cycle++;
    if (!rst_n) begin
      boundary_next = 1'b0;
      valid_next = 1'b0;
      valid_after = 1'b0;
      lock_before = 1'b0;
      frame_lock_before = 1'b0;
    end else begin
      int result;
      bit restart;
      bit hold;
      bit count_hold;

      // outputs of this cycle against the model
      model_checked++;
      if (sym_boundary !== boundary_next) mismatch($sformatf("sym_boundary %b, model %b", sym_boundary, boundary_next));
      if (sym_valid !== valid_after || (valid_after && int'(sym_soft) != soft_after))
        mismatch($sformatf("sym_valid %b soft %0d, model %b soft %0d", sym_valid, sym_soft, valid_after, soft_after));

      // model step of this cycle
      restart = reg_srst || reg_commit_apply || !(seq_state == PULL_IN || seq_state == TRACK);
      hold = !restart && seq_state == PULL_IN && loop_carr_lock !== 1'b1;
      count_hold = restart || seq_state != TRACK || fsy_lock === 1'b1 || reg_resync == 4'd0;
      result = gb_trk_sym_cycle(model, int'(restart), int'(hold), int'(reg_sf), int'(reg_sym_passes),
                                int'(trk_desp_valid === 1'b1),
                                int'($signed(trk_desp_i)), int'(count_hold), int'(valid_after), int'(reg_resync),
                                int'(reg_frame_len));
      if (sym_resync !== result[10]) mismatch($sformatf("sym_resync %b, model %b", sym_resync, result[10]));
      valid_after = valid_next;
      soft_after = soft_next;
      boundary_next = result[8];
      valid_next = result[9];
      soft_next = result & 7;

      // symbols the recovery counts, as the design sends them
      if (sym_lock === 1'b1 && lock_before !== 1'b1) begin
        lock_cycle.push_back(probe_cycle);
        counted = 0;
        measured = 0;
        votes.delete();
      end
      if (sym_valid === 1'b1 && seq_state == TRACK && fsy_lock !== 1'b1) counted++;
      if (fsy_lock === 1'b1 || reg_srst === 1'b1 || reg_commit_apply === 1'b1) counted = 0;
      if (reg_commit_apply === 1'b1) commit_cycle.push_back(probe_cycle);
      if (sym_resync === 1'b1) begin
        resync_cycle.push_back(probe_cycle);
        resync_symbols.push_back(counted);
        resync_limit.push_back(int'(reg_resync));
        $display("cycle %0d: sym_resync after %0d symbols in TRACK without frame lock", probe_cycle, counted);
        counted = 0;
      end
      if (sym_lock === 1'b1 && sym_boundary === 1'b1 && measured < EDGE_BOUNDARIES && stim != null) measure_edge();
      if (fsy_lock === 1'b1 && frame_lock_before !== 1'b1) frame_lock_rise.push_back(probe_cycle);
      if (fsy_lock !== 1'b1) begin
        unlocked_cycles++;
        if (frame_lock_before === 1'b1) frame_lock_falls++;
      end
      lock_before = sym_lock;
      frame_lock_before = fsy_lock;
    end
  end
endmodule

bind gb_symsync gb_resync_probe u_resync_probe (
    .clk(clk),
    .rst_n(rst_n),
    .reg_srst(reg_srst),
    .reg_commit_apply(reg_commit_apply),
    .reg_sf(reg_sf),
    .reg_sym_passes(reg_sym_passes),
    .reg_frame_len(reg_frame_len),
    .reg_resync(reg_resync),
    .seq_state(seq_state),
    .loop_carr_lock(loop_carr_lock),
    .fsy_lock(fsy_lock),
    .trk_desp_valid(trk_desp_valid),
    .trk_desp_i(trk_desp_i),
    .sym_boundary(sym_boundary),
    .sym_valid(sym_valid),
    .sym_soft(sym_soft),
    .sym_lock(sym_lock),
    .sym_resync(sym_resync)
);
