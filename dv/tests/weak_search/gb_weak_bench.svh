// Shared body of the weak-search unit testbenches, included inside each tb module

localparam int NCH = 2;
localparam int TAPS = 32'h03A6_0204;
localparam int INIT = 32'h03FF_03FF;
localparam int AID_2G2 = 23404;
localparam real RF_HZ = 2.2e9;

reg clk = 1'b0;
reg rst_n = 1'b0;
always #5 clk = ~clk;

longint cycle = 0;
always @(posedge clk) cycle <= cycle + 1;

int errors = 0;
int transforms_at_search = 0;

function automatic void fail(string text);
  errors++;
  $error("%s", text);
endfunction

// settings
reg [31:0] cfg0[NCH];
reg [31:0] cfg1[NCH];
reg [31:0] cfg2[NCH];
reg [14:0] sf_reg[NCH];
reg [15:0] aid_reg[NCH];
reg [31:0] centre_reg[NCH];
wire [NCH*96-1:0] reg_weak_cfg;
wire [NCH*15-1:0] reg_sf;
wire [NCH*16-1:0] reg_aid_ratio;
wire [NCH*32-1:0] reg_dop_centre;
for (genvar c = 0; c < NCH; c++) begin : g_regs
  assign reg_weak_cfg[c*96+:96] = {cfg2[c], cfg1[c], cfg0[c]};
  assign reg_sf[c*15+:15] = sf_reg[c];
  assign reg_aid_ratio[c*16+:16] = aid_reg[c];
  assign reg_dop_centre[c*32+:32] = centre_reg[c];
end

reg [NCH-1:0] seq_weak_req = '0;
reg [NCH-1:0] seq_abort = '0;
reg [NCH-1:0] seq_fll_req = '0;
wire [NCH-1:0] arb_fll_req;

// the channels' search code generators: after a request, 256 code bits
// from the start chip once the generator has stepped there, 4 chips a cycle
reg [NCH-1:0] trk_code_valid = '0;
reg [NCH-1:0] trk_code_bit = '0;
int code_wait[NCH];
int code_left[NCH];
int code_index[NCH];
int code_loads[NCH];
wire [NCH-1:0] weak_code_req;
wire [9:0] weak_code_start;

always @(posedge clk) begin
  for (int c = 0; c < NCH; c++) begin
    trk_code_valid[c] <= 1'b0;
    if (weak_code_req[c]) begin
      code_wait[c] = 2 + int'(weak_code_start) / 4;
      code_left[c] = 256;
      code_index[c] = int'(weak_code_start);
      code_loads[c]++;
    end else if (code_wait[c] > 0) begin
      code_wait[c]--;
    end else if (code_left[c] > 0) begin
      trk_code_valid[c] <= 1'b1;
      trk_code_bit[c] <= 1'(gb_code_chip(code_taps[c], code_init[c], code_index[c]));
      code_index[c] = (code_index[c] + 1) % 1023;
      code_left[c]--;
    end
  end
end

import "DPI-C" function int gb_code_chip(input int taps, input int init, input int index);

// unit and engine
wire weak_req;
wire weak_release;
wire weak_wr_valid;
wire [13:0] weak_wr_addr;
wire [31:0] weak_wr_data;
wire weak_start;
wire [3:0] weak_log2n;
wire [13:0] weak_base;
wire weak_scale_fixed;
wire [13:0] weak_sched;
wire weak_rd_valid;
wire [13:0] weak_rd_addr;
wire [NCH-1:0] weak_grant;
wire [NCH-1:0] weak_done;
wire weak_found;
wire [9:0] weak_target_chip;
wire [7:0] weak_target_frac;
wire [31:0] weak_dop_word;
wire [NCH-1:0] weak_dop_set_valid;
wire [31:0] weak_dop_set_word;
wire [NCH*128-1:0] weak_stat;
wire weak_illegal;
wire [NCH-1:0] weak_fault;
wire [NCH-1:0] weak_abort_ack;

wire fft_fll_grant;
wire [0:0] fft_grant_chan;
wire fft_weak_grant;
wire fft_busy;
wire fft_wr_ready;
wire fft_done;
wire [4:0] fft_exponent;
wire fft_rd_ready;
wire fft_rd_data_valid;
wire [31:0] fft_rd_data;
wire [NCH-1:0] fft_abort_ack;
wire fft_illegal;
wire [NCH-1:0] fft_fault;

reg fqa_release = 1'b0;
reg fqa_wr_valid = 1'b0;
reg [13:0] fqa_wr_addr = '0;
reg [31:0] fqa_wr_data = '0;
reg fqa_start = 1'b0;

// one deliberate write into the half being transformed, in a cycle the search does not write
reg inject_armed = 1'b0;
reg xform_run = 1'b0;
reg xform_half = 1'b0;
int injected = 0;
wire inject = inject_armed && xform_run && !weak_wr_valid;
wire fft_in_wr_valid = inject ? 1'b1 : weak_wr_valid;
wire [13:0] fft_in_wr_addr = inject ? {xform_half, 13'h0155} : weak_wr_addr;
wire [31:0] fft_in_wr_data = inject ? 32'h7FFF_8001 : weak_wr_data;

`include "gb_weak_chips.svh"

gb_weak_search #(
    .NCH(NCH)
) u_weak (
    .clk(clk),
    .rst_n(rst_n),
    .reg_weak_cfg(reg_weak_cfg),
    .reg_sf(reg_sf),
    .reg_aid_ratio(reg_aid_ratio),
    .reg_dop_centre(reg_dop_centre),
    .seq_weak_req(seq_weak_req),
    .seq_abort(seq_abort),
    .agc_prompt_valid(agc_prompt_valid),
    .agc_early_valid(agc_early_valid),
    .agc_prompt_i(agc_prompt_i),
    .agc_prompt_q(agc_prompt_q),
    .agc_early_i(agc_early_i),
    .agc_early_q(agc_early_q),
    .trk_code_valid(trk_code_valid),
    .trk_code_bit(trk_code_bit),
    .weak_code_req(weak_code_req),
    .weak_code_start(weak_code_start),
    .weak_req(weak_req),
    .weak_release(weak_release),
    .weak_wr_valid(weak_wr_valid),
    .weak_wr_addr(weak_wr_addr),
    .weak_wr_data(weak_wr_data),
    .weak_start(weak_start),
    .weak_log2n(weak_log2n),
    .weak_base(weak_base),
    .weak_scale_fixed(weak_scale_fixed),
    .weak_sched(weak_sched),
    .weak_rd_valid(weak_rd_valid),
    .weak_rd_addr(weak_rd_addr),
    .fft_weak_grant(fft_weak_grant),
    .fft_wr_ready(fft_wr_ready),
    .fft_exponent(fft_exponent),
    .fft_done(fft_done),
    .fft_rd_ready(fft_rd_ready),
    .fft_rd_data_valid(fft_rd_data_valid),
    .fft_rd_data(fft_rd_data),
    .weak_grant(weak_grant),
    .weak_done(weak_done),
    .weak_found(weak_found),
    .weak_target_chip(weak_target_chip),
    .weak_target_frac(weak_target_frac),
    .weak_dop_word(weak_dop_word),
    .weak_dop_set_valid(weak_dop_set_valid),
    .weak_dop_set_word(weak_dop_set_word),
    .weak_stat(weak_stat),
    .weak_illegal(weak_illegal),
    .weak_fault(weak_fault),
    .weak_abort_ack(weak_abort_ack)
);

gb_fft #(
    .NCH(NCH),
    .WEAK_EN(1)
) u_fft (
    .clk(clk),
    .rst_n(rst_n),
    .seq_fll_req(arb_fll_req),
    .weak_req(weak_req),
    .seq_abort(seq_abort),
    .fft_fll_grant(fft_fll_grant),
    .fft_grant_chan(fft_grant_chan),
    .fft_weak_grant(fft_weak_grant),
    .fft_busy(fft_busy),
    .fqa_release(fqa_release),
    .fqa_wr_valid(fqa_wr_valid),
    .fqa_wr_addr(fqa_wr_addr),
    .fqa_wr_data(fqa_wr_data),
    .fqa_start(fqa_start),
    .fqa_log2n(4'd7),
    .fqa_scale_fixed(1'b0),
    .fqa_sched(14'd0),
    .fqa_rd_valid(1'b0),
    .fqa_rd_addr(14'd0),
    .weak_release(weak_release),
    .weak_wr_valid(fft_in_wr_valid),
    .weak_wr_addr(fft_in_wr_addr),
    .weak_wr_data(fft_in_wr_data),
    .weak_start(weak_start),
    .weak_log2n(weak_log2n),
    .weak_base(weak_base),
    .weak_scale_fixed(weak_scale_fixed),
    .weak_sched(weak_sched),
    .weak_rd_valid(weak_rd_valid),
    .weak_rd_addr(weak_rd_addr),
    .fft_wr_ready(fft_wr_ready),
    .fft_done(fft_done),
    .fft_exponent(fft_exponent),
    .fft_rd_ready(fft_rd_ready),
    .fft_rd_data_valid(fft_rd_data_valid),
    .fft_rd_data(fft_rd_data),
    .fft_abort_ack(fft_abort_ack),
    .fft_illegal(fft_illegal),
    .fft_fault(fft_fault)
);

gb_weak_mon #(
    .NCH(NCH)
) mon (
    .clk(clk),
    .rst_n(rst_n),
    .reg_weak_cfg(reg_weak_cfg),
    .reg_sf(reg_sf),
    .reg_aid_ratio(reg_aid_ratio),
    .reg_dop_centre(reg_dop_centre),
    .seq_weak_req(seq_weak_req),
    .seq_abort(seq_abort),
    .agc_prompt_valid(agc_prompt_valid),
    .agc_early_valid(agc_early_valid),
    .agc_prompt_i(agc_prompt_i),
    .agc_prompt_q(agc_prompt_q),
    .agc_early_i(agc_early_i),
    .agc_early_q(agc_early_q),
    .trk_code_valid(trk_code_valid),
    .trk_code_bit(trk_code_bit),
    .weak_code_req(weak_code_req),
    .weak_code_start(weak_code_start),
    .weak_req(weak_req),
    .weak_release(weak_release),
    .weak_wr_valid(weak_wr_valid),
    .weak_wr_addr(weak_wr_addr),
    .weak_wr_data(weak_wr_data),
    .weak_start(weak_start),
    .weak_log2n(weak_log2n),
    .weak_base(weak_base),
    .weak_scale_fixed(weak_scale_fixed),
    .weak_sched(weak_sched),
    .weak_rd_valid(weak_rd_valid),
    .weak_rd_addr(weak_rd_addr),
    .fft_weak_grant(fft_weak_grant),
    .fft_wr_ready(fft_wr_ready),
    .fft_done(fft_done),
    .fft_exponent(fft_exponent),
    .fft_rd_ready(fft_rd_ready),
    .fft_rd_data_valid(fft_rd_data_valid),
    .fft_rd_data(fft_rd_data),
    .weak_grant(weak_grant),
    .weak_done(weak_done),
    .weak_found(weak_found),
    .weak_target_chip(weak_target_chip),
    .weak_target_frac(weak_target_frac),
    .weak_dop_word(weak_dop_word),
    .weak_dop_set_valid(weak_dop_set_valid),
    .weak_dop_set_word(weak_dop_set_word),
    .weak_stat(weak_stat),
    .weak_illegal(weak_illegal),
    .weak_fault(weak_fault),
    .weak_abort_ack(weak_abort_ack)
);

// FLL clients: a whole-memory capture, one short transform, a hold. A
// channel's request falls at its grant unless it is kept continuous.
int fll_jobs = 0;
int fll_jobs_ch[NCH];
int fll_hold = 60000;
bit fll_continuous[NCH];
reg fll_active = 1'b0;
longint fll_grant_cycle = -1;
longint fll_release_cycle = -1;

task automatic fll_job(int chan);
  int n = 0;
  fll_active = 1'b1;
  while (n < 16384) begin
    fqa_wr_valid <= 1'b1;
    fqa_wr_addr <= 14'(n);
    fqa_wr_data <= {16'h3A5A ^ 16'(n), 16'(16'h1234 + chan)};
    @(posedge clk);
    if (fft_wr_ready) n++;
  end
  fqa_wr_valid <= 1'b0;
  fqa_start <= 1'b1;
  @(posedge clk);
  fqa_start <= 1'b0;
  while (!fft_done) @(posedge clk);
  repeat (fll_hold) @(posedge clk);
  fqa_release <= 1'b1;
  @(posedge clk);
  fqa_release <= 1'b0;
  fll_release_cycle = cycle;
  fll_jobs++;
  fll_jobs_ch[chan]++;
  fll_active = 1'b0;
endtask

always @(posedge clk) begin
  if (fft_fll_grant) begin
    fll_grant_cycle = cycle;
    if (!fll_continuous[fft_grant_chan]) seq_fll_req[fft_grant_chan] <= 1'b0;
    fork
      fll_job(int'(fft_grant_chan));
    join_none
  end
end

// weak transforms seen from outside, for the deliberate write
always @(posedge clk) begin
  if (inject) begin
    inject_armed <= 1'b0;
    injected++;
  end
  if (weak_start && fft_wr_ready) begin
    xform_run <= 1'b1;
    xform_half <= weak_base[13];
  end else if (fft_done) begin
    xform_run <= 1'b0;
  end
end

// the local chip of every prompt strobe that reaches the unit, for the truth at handoff
longint prompt_chip[NCH] = '{-1, -1};
always @(posedge clk) for (int c = 0; c < NCH; c++) if (agc_prompt_valid[c]) prompt_chip[c]++;

// channel set-up
task automatic set_weak(int c, int parts, int bits, int alpha, int blocks, int block_start, int subbands,
                        int verify, int sf = 2046, int aid = AID_2G2, int centre = 0);
  cfg0[c] <= 32'(parts & 255) | (32'(bits & 255) << 8) | (32'(alpha & 16'hFFFF) << 16);
  cfg1[c] <= 32'(blocks & 63) | (32'(block_start & 63) << 8) | (32'(subbands & 63) << 16) |
      (32'(verify & 15) << 24);
  cfg2[c] <= (64'(parts) * 64'h0997_3333 + 64'(sf / 2)) / 64'(sf);
  sf_reg[c] <= 15'(sf);
  aid_reg[c] <= 16'(aid);
  centre_reg[c] <= 32'(centre);
endtask

// a new generator; the received code is put target chips into the block at every visit
// The code runs at the rate that carrier aiding at 2.2 GHz leaves for the
// residual carrier, so that the drift shift has a real drift to follow.
task automatic chips_start(int c, int seed, real snr_db, real target, real doppler_hz, real step = 0.6);
  chip_rate[c] = -doppler_hz / RF_HZ;
  chip_src[c] = gb_wchip_new(seed, snr_db, 0.0, doppler_hz, chip_rate[c], 2046, 333, TAPS, INIT, step);
  rephase_target[c] = target;
  chip_offset[c] = 0.0;
  chip_count[c] = 0;
  prompt_wait[c] = 0;
  prompt_chip[c] = -1;
  chip_acc[c] = 64'h8000_0000 + 64'(c) * 64'h3000_0000;
  chip_on[c] = 1'b1;
endtask

task automatic wait_done(int c, longint limit, output bit seen);
  longint start = cycle;
  seen = 1'b0;
  while (cycle - start < limit) begin
    @(posedge clk);
    if (weak_done[c]) begin
      seen = 1'b1;
      return;
    end
  end
endtask

// The handoff names the received chip that starts at the end of the last
// pair's prompt window, within half a chip of the truth.
task automatic check_truth(int c, string what);
  real truth = chip_offset[c] + (real'(prompt_chip[c]) + 1.0) * (1.0 + chip_rate[c]);
  real got = real'(weak_target_chip) + real'(weak_target_frac) / 256.0;
  real diff;
  truth = truth - 1023.0 * $floor(truth / 1023.0);
  diff = got - truth;
  if (diff > 511.5) diff -= 1023.0;
  if (diff < -511.5) diff += 1023.0;
  $display("%s: handoff at chip %0.2f, truth %0.2f", what, got, truth);
  if (diff > 0.5 || diff < -0.5) fail($sformatf("%s: handoff %0.2f chips from the truth", what, diff));
endtask

task automatic abort_channel(int c);
  seq_weak_req[c] <= 1'b0;
  seq_abort[c] <= 1'b1;
  @(posedge clk);
  while (!weak_abort_ack[c]) @(posedge clk);
  repeat (3) @(posedge clk);
  seq_abort[c] <= 1'b0;
  @(posedge clk);
  while (weak_abort_ack[c]) @(posedge clk);
endtask

// no accumulator write from an aborted search before the next search starts
int acc_writes_at_abort;
task automatic check_quiet_after_abort(int c, int other);
  int writes = acc_writes;
  longint start = cycle;
  while (!weak_grant[other] && cycle - start < 200000) begin
    @(posedge clk);
    if (weak_wr_valid || weak_start || weak_rd_valid) begin
      fail($sformatf("FFT access after the abort of channel %0d with no search served", c));
      break;
    end
  end
  if (acc_writes != writes && !weak_grant[other])
    fail($sformatf("accumulator written after the abort of channel %0d", c));
endtask

task automatic wait_phase(int c, int phase);
  // 0 storing, 1 transforming, 2 accumulating, 3 deciding
  longint start = cycle;
  int decisions = gb_wk_decisions(c);
  case (phase)
    0: begin
      while (!(mon_pairs[c] > 700 && mon_transforms == transforms_at_search)) @(posedge clk);
    end
    1: begin
      while (!(weak_start && fft_wr_ready)) @(posedge clk);
      repeat (300) @(posedge clk);
    end
    2: begin
      while (!weak_rd_valid) @(posedge clk);
      repeat (100) @(posedge clk);
    end
    default: begin
      while (gb_wk_decisions(c) == decisions) @(posedge clk);
      begin
        int idle = 0;
        while (idle < 600) begin
          @(posedge clk);
          idle = weak_rd_valid ? 0 : idle + 1;
        end
      end
    end
  endcase
  $display("channel %0d: abort in phase %0d at cycle %0d", c, phase, cycle);
endtask

reg [NCH-1:0] grant_prev = '0;
always @(posedge clk) begin
  if (weak_grant != '0 && grant_prev == '0) transforms_at_search = mon_transforms;
  grant_prev <= weak_grant;
end

