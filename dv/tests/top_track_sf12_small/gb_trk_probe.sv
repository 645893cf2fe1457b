// Probes on the tracking units' ports for the top-level tracking tests
package gb_trk_probe_pkg;
  import "DPI-C" function chandle gb_trk_sym_new(int hist_log2);
  import "DPI-C" function int gb_trk_sym_step(chandle handle, int restart, int hold, int sf, int sym_passes,
                                              int chip_valid, int chip_value);
  import "DPI-C" function int gb_trk_sym_cycle(chandle handle, int restart, int hold, int sf, int sym_passes,
                                               int chip_valid, int chip_value, int count_hold, int valid_now,
                                               int limit, int frame_len);
  import "DPI-C" function int gb_trk_symbol(int seed, int index);
  import "DPI-C" function real gb_stim_true_code_phase(chandle handle);

  localparam int PROBES = 4;

  // code NCO probes, one per channel, told apart by their G1 initial state
  int code_probes = 0;
  int code_key[PROBES];
  chandle truth_stim[int];
  bit truth_on = 1'b0;
  real truth_bound = 0.125;
  real truth_max[PROBES];
  real truth_last[PROBES];
  longint truth_samples[PROBES];
  longint truth_misses[PROBES];
  longint nco_checked[PROBES];
  longint nco_errors[PROBES];

  // symbol sync probes
  int sym_probes = 0;
  longint sym_checked[PROBES];
  longint sym_errors[PROBES];
  longint sym_boundaries[PROBES];
  int sym_soft_log[PROBES][$];
  longint sym_cycle_log[PROBES][$];
  longint commit_cycle[PROBES][$];
  int commit_sf[PROBES][$];
  int commit_passes[PROBES][$];
  // last cycle of a restart or a PULL_IN hold, after which the search runs
  longint search_start[PROBES];
  longint boundary_cycle[PROBES][$];
  bit log_boundaries = 1'b0;

  // Doppler phase probes
  int dop_probes = 0;
  longint dop_checked[PROBES];
  longint dop_errors[PROBES];

  longint probe_cycle = 0;

  function automatic int code_probe_of(int key);
    for (int i = 0; i < code_probes; i++) if (code_key[i] == key) return i;
    return -1;
  endfunction

  function automatic real wrap_chips(real x);
    while (x > 511.5) x -= 1023.0;
    while (x <= -511.5) x += 1023.0;
    return x;
  endfunction
endpackage

// code NCO: exact step check and distance from the stimulus truth
module gb_trk_code_probe (
    input logic clk,
    input logic rst_n,
    input logic reg_srst,
    input logic [31:0] reg_code_fcw,
    input logic [9:0] reg_g1_init,
    input logic loop_code_valid,
    input logic [31:0] loop_code_offset,
    input logic seq_slew_valid,
    input logic [10:0] seq_slew_chips,
    input logic [7:0] seq_slew_frac,
    input logic srch_code_req,
    input logic trk_code_valid,
    input logic [9:0] trk_code_chip,
    input logic [31:0] trk_code_frac,
    input logic [31:0] trk_code_epoch
);
  import gb_trk_probe_pkg::*;

  int id;
  logic [31:0] offset_used = '0;
  logic [9:0] next_chip;
  logic [31:0] next_frac;
  logic [31:0] next_epoch;
  bit predicted = 1'b0;

  // Slew timing: a slew waits SLEW_ALIGN cycles for the replay generator, or
  // longer while a search code load holds it. A reset leaves a slew of 0 pending.
  localparam int SLEW_ALIGN = 352;
  localparam int LOAD_BITS = 256;
  longint since_reset = 0;
  bit pending = 1'b0;
  int pending_chips = 0;
  int pending_frac = 0;
  longint due = 0;
  bit holding = 1'b0;
  int load_bits = 0;

  initial begin
    id = code_probes;
    code_probes++;
    truth_max[id] = 0.0;
    truth_samples[id] = 0;
    truth_misses[id] = 0;
    nco_checked[id] = 0;
    nco_errors[id] = 0;
  end

  // exact NCO step
  always @(posedge clk) begin
    code_key[id] = int'(reg_g1_init);
    if (!rst_n || reg_srst) begin
      predicted = 1'b0;
      offset_used = '0;
      since_reset = 0;
      pending = 1'b1;
      pending_chips = 0;
      pending_frac = 0;
      due = SLEW_ALIGN - 1;
      holding = 1'b0;
    end else begin
      logic [33:0] sum;
      int t;
      int carry;
      int slew_chips;
      int slew_frac;
      bit apply;

      if (predicted) begin
        nco_checked[id]++;
        if (trk_code_chip !== next_chip || trk_code_frac !== next_frac || trk_code_epoch !== next_epoch) begin
          nco_errors[id]++;
          if (nco_errors[id] <= 5)
            $error("code NCO probe %0d: phase %0d/%08h epoch %0d, expected %0d/%08h epoch %0d", id,
                   trk_code_chip, trk_code_frac, trk_code_epoch, next_chip, next_frac, next_epoch);
        end
      end

      // the slew that takes effect in this cycle
      if (trk_code_valid === 1'b1 && holding) begin
        load_bits++;
        if (load_bits == LOAD_BITS) begin
          holding = 1'b0;
          if (pending && due < 0) due = since_reset - 1 + SLEW_ALIGN;
        end
      end
      if (srch_code_req === 1'b1) begin
        holding = 1'b1;
        load_bits = 0;
        if (pending && due != since_reset) due = -1;
      end
      apply = 1'b0;
      slew_chips = 0;
      slew_frac = 0;
      if (pending && due == since_reset) begin
        apply = 1'b1;
        slew_chips = pending_chips;
        slew_frac = pending_frac;
        pending = 1'b0;
      end
      if (seq_slew_valid === 1'b1) begin
        if (!apply && !pending && seq_slew_chips == 11'd0) begin
          apply = 1'b1;
          slew_frac = int'(seq_slew_frac);
        end else begin
          pending = 1'b1;
          pending_chips = int'($signed(seq_slew_chips));
          pending_frac = int'(seq_slew_frac);
          due = holding ? -1 : since_reset + SLEW_ALIGN;
        end
      end
      since_reset++;

      sum = 34'(trk_code_frac) + 34'(32'(reg_code_fcw + offset_used)) +
            (apply ? 34'(slew_frac) << 24 : 34'd0);
      carry = int'(sum[33:32]);
      t = int'(trk_code_chip) + carry + slew_chips;
      next_frac = sum[31:0];
      if (t >= 0) begin
        next_chip = 10'(t % 1023);
        next_epoch = trk_code_epoch + 32'(t / 1023);
      end else begin
        next_chip = 10'(((t % 1023) + 1023) % 1023);
        next_epoch = trk_code_epoch - 32'((1022 - t) / 1023);
      end
      predicted = 1'b1;
      if (loop_code_valid) offset_used = loop_code_offset;
    end
  end

  // distance from the truth, sampled mid-cycle with the sample now at the pins
  always @(negedge clk) begin
    if (truth_on && rst_n && truth_stim.exists(code_key[id])) begin
      real err;
      err = wrap_chips(real'(trk_code_chip) + real'(trk_code_frac) / 4294967296.0 -
                       gb_stim_true_code_phase(truth_stim[code_key[id]]));
      truth_last[id] = err;
      truth_samples[id]++;
      if (err < 0.0) err = -err;
      if (err > truth_max[id]) truth_max[id] = err;
      if (err > truth_bound) begin
        truth_misses[id]++;
        if (truth_misses[id] <= 3)
          $display("code probe %0d: code phase %0.4f chip from the stimulus at cycle %0d", id, truth_last[id],
                   probe_cycle);
      end
    end
  end
endmodule

// symbol sync against the model, fed with the chips the design despreads
module gb_trk_sym_probe (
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
    input logic sym_resync
);
  import gb_trk_probe_pkg::*;

  int id;
  chandle model;
  bit boundary_next = 1'b0;
  bit valid_next = 1'b0;
  bit valid_after = 1'b0;
  int soft_next = 0;
  int soft_after = 0;

  initial begin
    id = sym_probes;
    sym_probes++;
    model = gb_trk_sym_new(6);
    sym_checked[id] = 0;
    sym_errors[id] = 0;
    sym_boundaries[id] = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      boundary_next = 1'b0;
      valid_next = 1'b0;
      valid_after = 1'b0;
    end else begin
      int result;
      bit restart;
      bit hold;

      // outputs of this cycle against the model
      if (sym_boundary !== boundary_next) begin
        sym_errors[id]++;
        if (sym_errors[id] <= 5)
          $error("symbol probe %0d: sym_boundary %b, model %b at cycle %0d", id, sym_boundary, boundary_next,
                 probe_cycle);
      end
      if (sym_valid !== valid_after || (valid_after && int'(sym_soft) != soft_after)) begin
        sym_errors[id]++;
        if (sym_errors[id] <= 5)
          $error("symbol probe %0d: sym_valid %b soft %0d, model %b soft %0d at cycle %0d", id, sym_valid,
                 sym_soft, valid_after, soft_after, probe_cycle);
      end
      if (sym_valid === 1'b1) begin
        sym_checked[id]++;
        sym_soft_log[id].push_back(int'(sym_soft));
        sym_cycle_log[id].push_back(probe_cycle);
      end
      if (sym_boundary === 1'b1) begin
        sym_boundaries[id]++;
        if (log_boundaries) boundary_cycle[id].push_back(probe_cycle);
      end
      if (reg_commit_apply === 1'b1) begin
        commit_cycle[id].push_back(probe_cycle);
        commit_sf[id].push_back(int'(reg_sf));
        commit_passes[id].push_back(int'(reg_sym_passes));
      end

      // model step of this cycle, with the recovery count of every cycle
      restart = reg_srst || reg_commit_apply || !(seq_state == 3'd4 || seq_state == 3'd5);
      hold = !restart && seq_state == 3'd4 && loop_carr_lock !== 1'b1;
      if (restart || hold) search_start[id] = probe_cycle;
      result = gb_trk_sym_cycle(model, int'(restart), int'(hold), int'(reg_sf), int'(reg_sym_passes),
                                int'(trk_desp_valid === 1'b1),
                                int'($signed(trk_desp_i)),
                                int'(restart || seq_state != 3'd5 || fsy_lock === 1'b1 || reg_resync == 4'd0),
                                int'(valid_after), int'(reg_resync), int'(reg_frame_len));
      if (sym_resync !== result[10]) begin
        sym_errors[id]++;
        if (sym_errors[id] <= 5)
          $error("symbol probe %0d: sym_resync %b, model %b at cycle %0d", id, sym_resync, result[10], probe_cycle);
      end
      valid_after = valid_next;
      soft_after = soft_next;
      boundary_next = result[8];
      valid_next = result[9];
      soft_next = result & 7;
    end
  end
endmodule

// Doppler phase accumulates the Doppler word and is never reloaded
module gb_trk_dop_probe (
    input logic clk,
    input logic rst_n,
    input logic reg_srst,
    input logic [31:0] ddc_doppler_fcw,
    input logic [63:0] ddc_dop_phase
);
  import gb_trk_probe_pkg::*;

  int id;
  logic [63:0] next_phase;
  bit predicted = 1'b0;

  initial begin
    id = dop_probes;
    dop_probes++;
    dop_checked[id] = 0;
    dop_errors[id] = 0;
  end

  always @(posedge clk) begin
    if (!rst_n || reg_srst) begin
      predicted = 1'b0;
    end else begin
      if (predicted) begin
        dop_checked[id]++;
        if (ddc_dop_phase !== next_phase) begin
          dop_errors[id]++;
          if (dop_errors[id] <= 5)
            $error("Doppler phase probe %0d: 0x%016h, expected 0x%016h", id, ddc_dop_phase, next_phase);
        end
      end
      next_phase = ddc_dop_phase + {{32{ddc_doppler_fcw[31]}}, ddc_doppler_fcw};
      predicted = 1'b1;
    end
  end
endmodule

bind gb_trk_chan gb_trk_code_probe u_trk_code_probe (
    .clk(clk),
    .rst_n(rst_n),
    .reg_srst(reg_srst),
    .reg_code_fcw(reg_code_fcw),
    .reg_g1_init(reg_g1_init),
    .loop_code_valid(loop_code_valid),
    .loop_code_offset(loop_code_offset),
    .seq_slew_valid(seq_slew_valid),
    .seq_slew_chips(seq_slew_chips),
    .seq_slew_frac(seq_slew_frac),
    .srch_code_req(srch_code_req),
    .trk_code_valid(trk_code_valid),
    .trk_code_chip(trk_code_chip),
    .trk_code_frac(trk_code_frac),
    .trk_code_epoch(trk_code_epoch)
);

bind gb_symsync gb_trk_sym_probe u_trk_sym_probe (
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
    .sym_resync(sym_resync)
);

bind gb_ddc gb_trk_dop_probe u_trk_dop_probe (
    .clk(clk),
    .rst_n(rst_n),
    .reg_srst(reg_srst),
    .ddc_doppler_fcw(ddc_doppler_fcw),
    .ddc_dop_phase(ddc_dop_phase)
);
