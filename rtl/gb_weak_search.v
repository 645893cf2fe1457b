// Shared weak-signal search of the large build. One channel's search runs at
// a time as a sequence of visits, one hypothesis block at one Doppler
// sub-band each. A visit collects dwells of Q stored bits through the PMF bank
// and the FFT engine, decides on the accumulated cells and verifies a
// detection, and the search hands the code phase and Doppler word to the
// channel's sequencer or fails after the last visit.
module gb_weak_search #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH*96-1:0] reg_weak_cfg,
    input wire [NCH*15-1:0] reg_sf,
    input wire [NCH*16-1:0] reg_aid_ratio,
    input wire [NCH*32-1:0] reg_dop_centre,
    input wire [NCH-1:0] seq_weak_req,
    input wire [NCH-1:0] seq_abort,
    input wire [NCH-1:0] agc_prompt_valid,
    input wire [NCH-1:0] agc_early_valid,
    input wire [NCH*4-1:0] agc_prompt_i,
    input wire [NCH*4-1:0] agc_prompt_q,
    input wire [NCH*4-1:0] agc_early_i,
    input wire [NCH*4-1:0] agc_early_q,
    input wire [NCH-1:0] trk_code_valid,
    input wire [NCH-1:0] trk_code_bit,
    output wire [NCH-1:0] weak_code_req,
    output wire [9:0] weak_code_start,
    output wire weak_req,
    output wire weak_release,
    output wire weak_wr_valid,
    output wire [13:0] weak_wr_addr,
    output wire [31:0] weak_wr_data,
    output wire weak_start,
    output wire [3:0] weak_log2n,
    output wire [13:0] weak_base,
    output wire weak_scale_fixed,
    output wire [13:0] weak_sched,
    output wire weak_rd_valid,
    output wire [13:0] weak_rd_addr,
    input wire fft_weak_grant,
    // Writes are taken whenever the job is held, and the fixed schedule always
    // gives an exponent of 7, so neither response is needed.
    // verilator lint_off UNUSEDSIGNAL
    input wire fft_wr_ready,
    input wire [4:0] fft_exponent,
    // verilator lint_on UNUSEDSIGNAL
    input wire fft_done,
    input wire fft_rd_ready,
    input wire fft_rd_data_valid,
    input wire [31:0] fft_rd_data,
    output wire [NCH-1:0] weak_grant,
    output wire [NCH-1:0] weak_done,
    output reg weak_found,
    output reg [9:0] weak_target_chip,
    output reg [7:0] weak_target_frac,
    output reg [31:0] weak_dop_word,
    output wire [NCH-1:0] weak_dop_set_valid,
    output wire [31:0] weak_dop_set_word,
    output wire [NCH*128-1:0] weak_stat,
    output wire weak_illegal,
    output wire [NCH-1:0] weak_fault,
    output wire [NCH-1:0] weak_abort_ack
);

  // shared headers, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam CH_W = (NCH > 1) ? $clog2(NCH) : 1;
  localparam SF_W = GB_SF_W;
  localparam D_W = 39;
  localparam PA_W = 23;
  localparam SER_W = 48;
  localparam [SF_W-1:0] SF_MIN = 15'd2046;
  localparam [10:0] HALF_PERIOD = 11'd2046;
  localparam [9:0] CODE_LEN = 10'd1023;
  localparam [13:0] SCHED_ALL = 14'h007F;
  localparam [3:0] LOG2N = 4'd7;

  localparam ST_IDLE = 4'd0;
  localparam ST_CLEAR = 4'd1;
  localparam ST_LATCH = 4'd2;
  localparam ST_WORD = 4'd3;
  localparam ST_RATE = 4'd4;
  localparam ST_DWELL = 4'd5;
  localparam ST_DECIDE = 4'd6;
  localparam ST_NEXT = 4'd7;
  localparam ST_STEP = 4'd8;
  localparam ST_FIRST = 4'd9;
  localparam ST_DRIFT = 4'd10;
  localparam ST_FOLD = 4'd11;
  localparam ST_SECOND = 4'd12;
  localparam ST_END = 4'd13;

  function [CH_W-1:0] ch_entry;
    input [CH_W-1:0] ch;
    begin
      ch_entry = (NCH > 1) ? ch : {CH_W{1'b0}};
    end
  endfunction

  function [2:0] msb_shift;
    input [3:0] sf_top;
    begin
      if (sf_top[3]) msb_shift = 3'd4;
      else if (sf_top[2]) msb_shift = 3'd3;
      else if (sf_top[1]) msb_shift = 3'd2;
      else if (sf_top[0]) msb_shift = 3'd1;
      else msb_shift = 3'd0;
    end
  endfunction

  // search state
  reg [3:0] ws_state;
  reg [CH_W-1:0] ws_cur;
  wire ws_busy = (ws_state != ST_IDLE);

  // legal values
  wire ws_state_known = (ws_state <= ST_END);
  wire ws_cur_known = ({1'b0, ws_cur} < NCH[CH_W:0]);
  wire ws_last_known;
  wire acc_bad;
  wire pmf_bad;
  wire ws_hold_bad;
  wire ws_bad = !ws_state_known || !ws_cur_known || !ws_last_known || ws_hold_bad || acc_bad || pmf_bad;

  // served channel
  wire [CH_W-1:0] cur = ch_entry(ws_cur);
  wire ws_stop_cur = ws_busy && (seq_abort[cur] || !seq_weak_req[cur]);
  wire ws_stop = ws_stop_cur || ws_bad;

  // picked channel, from gb_weak_chan below
  wire [CH_W-1:0] pick_chan;
  wire pick_pending;

  // Only the search-wide fields of the picked channel are read here.
  // verilator lint_off UNUSEDSIGNAL
  wire [95:0] pick_cfg = reg_weak_cfg[ch_entry(pick_chan)*96+:96];
  // verilator lint_on UNUSEDSIGNAL
  wire [5:0] pick_blocks = pick_cfg[32+WEAK1_BLOCKS_LSB+:WEAK1_BLOCKS_W];
  wire [5:0] pick_block_start = pick_cfg[32+WEAK1_BLOCK_START_LSB+:WEAK1_BLOCK_START_W];
  wire [5:0] pick_subbands = pick_cfg[32+WEAK1_SUBBANDS_LSB+:WEAK1_SUBBANDS_W];

  // settings of the served channel
  // The search-wide fields are taken from the picked channel above.
  // verilator lint_off UNUSEDSIGNAL
  wire [95:0] cfg_now = reg_weak_cfg[cur*96+:96];
  // verilator lint_on UNUSEDSIGNAL
  wire [7:0] cfg_parts = cfg_now[WEAK0_PARTS_LSB+:WEAK0_PARTS_W];
  wire [7:0] cfg_bits = cfg_now[WEAK0_BITS_LSB+:WEAK0_BITS_W];
  wire [15:0] cfg_alpha = cfg_now[WEAK0_ALPHA_LSB+:WEAK0_ALPHA_W];
  wire [3:0] cfg_verify = cfg_now[32+WEAK1_VERIFY_LSB+:WEAK1_VERIFY_W];
  wire [31:0] cfg_step = cfg_now[95:64];

  // latched per search
  reg [6:0] ws_blocks;
  reg [5:0] ws_block_start;
  reg [6:0] ws_bands;
  reg [31:0] ws_centre;
  reg [6:0] ws_band;
  reg [6:0] ws_block;

  // latched per visit
  reg [SF_W-1:0] ws_sf;
  reg [7:0] ws_parts;
  reg [8:0] ws_bits;
  reg [15:0] ws_alpha;
  reg [3:0] ws_verify;
  reg [31:0] ws_step;
  reg [15:0] ws_aid;
  reg [2:0] ws_psh;
  reg [9:0] ws_base;
  reg [31:0] ws_word;
  reg [PA_W-1:0] ws_pa;

  wire [5:0] ws_block_now = ws_block_start + ws_block[5:0];
  wire [6:0] ws_band_mag = (ws_band + 7'd1) >> 1;
  wire [8:0] ws_sigma = ws_band[0] ? {2'b00, ws_band_mag} : -{2'b00, ws_band_mag};

  // serial multiplier
  // The top bit of the product is never read.
  // verilator lint_off UNUSEDSIGNAL
  wire [SER_W-1:0] ser_acc;
  // verilator lint_on UNUSEDSIGNAL
  wire ser_run;
  reg ser_go;
  reg [SER_W-1:0] ser_go_mcand;
  reg [8:0] ser_go_mplier;

  gb_weak_serial #(
      .W(SER_W)
  ) u_serial (
      .clk(clk),
      .rst_n(rst_n),
      .ser_go(ser_go),
      .ser_go_mcand(ser_go_mcand),
      .ser_go_mplier(ser_go_mplier),
      .ser_acc(ser_acc),
      .ser_run(ser_run)
  );

  wire ser_busy = ser_run || ser_go;

  // PMF bank
  wire pmf_pair;
  wire pmf_bit_start;
  wire pmf_bit_done;
  wire pmf_done_half;
  wire pmf_code_req;
  wire pmf_wr_valid;
  reg  pmf_visit_start;
  wire ws_hold;
  wire ws_store_set;
  wire ws_store_half;

  gb_weak_pmf u_pmf (
      .clk(clk),
      .rst_n(rst_n),
      .pmf_clear(ws_stop || !ws_busy),
      .pmf_visit_start(pmf_visit_start),
      .pmf_code_base(ws_base),
      .pmf_sf(ws_sf),
      .pmf_parts(ws_parts),
      .pmf_prompt_valid(agc_prompt_valid[cur]),
      .pmf_prompt_i(agc_prompt_i[cur*4+:4]),
      .pmf_prompt_q(agc_prompt_q[cur*4+:4]),
      .pmf_early_valid(agc_early_valid[cur]),
      .pmf_early_i(agc_early_i[cur*4+:4]),
      .pmf_early_q(agc_early_q[cur*4+:4]),
      .pmf_code_valid(trk_code_valid[cur]),
      .pmf_code_bit(trk_code_bit[cur]),
      .pmf_store_set(ws_store_set),
      .pmf_store_half(ws_store_half),
      .pmf_wr_block(!ws_hold || ws_stop),
      .pmf_code_req(pmf_code_req),
      .pmf_code_start(weak_code_start),
      .pmf_pair(pmf_pair),
      .pmf_bit_start(pmf_bit_start),
      .pmf_bit_done(pmf_bit_done),
      .pmf_done_half(pmf_done_half),
      .pmf_wr_valid(pmf_wr_valid),
      .pmf_wr_addr(weak_wr_addr),
      .pmf_wr_data(weak_wr_data),
      .pmf_bad(pmf_bad)
  );

  assign weak_wr_valid = pmf_wr_valid && ws_hold && !ws_stop;

  // transforms and accumulator
  reg acc_clear_go;
  reg acc_decide_go;
  wire acc_bit_go;
  wire ws_rdy_half;
  wire [D_W-1:0] ws_rdy_drift;
  wire acc_idle;
  wire acc_bit_end;
  wire acc_clear_end;
  wire acc_decide_end;
  wire acc_pass;
  wire [15:0] acc_peak;
  wire [11:0] acc_peak_cell;
  wire [15:0] acc_mean;
  wire [15:0] acc_spread;
  wire acc_start;

  gb_weak_acc u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .acc_stop(ws_stop || !ws_busy),
      .acc_clear_go(acc_clear_go),
      .acc_bit_go(acc_bit_go),
      .acc_bit_half(ws_rdy_half),
      .acc_drift(ws_rdy_drift),
      .acc_psh(ws_psh),
      .acc_decide_go(acc_decide_go),
      .acc_alpha(ws_alpha),
      .acc_start(acc_start),
      .acc_base(weak_base),
      .acc_rd_valid(weak_rd_valid),
      .acc_rd_addr(weak_rd_addr),
      .fft_done(fft_done),
      .fft_rd_ready(fft_rd_ready),
      .fft_rd_data_valid(fft_rd_data_valid),
      .fft_rd_data(fft_rd_data),
      .acc_idle(acc_idle),
      .acc_bit_end(acc_bit_end),
      .acc_clear_end(acc_clear_end),
      .acc_decide_end(acc_decide_end),
      .acc_pass(acc_pass),
      .acc_peak(acc_peak),
      .acc_peak_cell(acc_peak_cell),
      .acc_mean(acc_mean),
      .acc_spread(acc_spread),
      .acc_bad(acc_bad)
  );

  assign weak_start = acc_start && ws_hold;
  assign weak_log2n = LOG2N;
  assign weak_scale_fixed = 1'b1;
  assign weak_sched = SCHED_ALL;

  // bits of the visit and the FFT jobs
  reg [9:0] ws_phase;
  wire [D_W-1:0] ws_drift;
  wire ws_job_release;
  wire ws_job_empty;
  wire ws_visit_go;
  wire ws_dwell_again;

  gb_weak_job u_job (
      .clk(clk),
      .rst_n(rst_n),
      .job_stop(ws_stop || !ws_busy),
      .job_visit(ws_visit_go),
      .job_dwell_start(ws_dwell_again),
      .job_dwell_on(ws_state == ST_DWELL),
      .job_bits(ws_bits),
      .job_pa(ws_pa),
      .pmf_bit_start(pmf_bit_start),
      .pmf_bit_done(pmf_bit_done),
      .pmf_done_half(pmf_done_half),
      .acc_idle(acc_idle),
      .acc_bit_end(acc_bit_end),
      .fft_weak_grant(fft_weak_grant),
      .weak_req(weak_req),
      .job_hold(ws_hold),
      .job_store_set(ws_store_set),
      .job_store_half(ws_store_half),
      .job_bit_go(acc_bit_go),
      .job_ready_half(ws_rdy_half),
      .job_ready_drift(ws_rdy_drift),
      .job_drift(ws_drift),
      .job_release(ws_job_release),
      .job_empty(ws_job_empty)
  );

  assign ws_hold_bad  = ws_hold && !ws_busy;
  // A stop releases even without a job, so that the arbiter drops the
  // waiting mark of a refused bit.
  assign weak_release = ws_job_release || ws_stop;
  assign ws_visit_go  = (ws_state == ST_RATE) && !ser_busy && (ws_sf >= SF_MIN) && !ws_stop;

  // decision
  reg [4:0] ws_det_hyp;
  reg [6:0] ws_det_bin;
  reg [3:0] ws_verify_left;
  reg ws_verifying;
  reg [4:0] ws_fin_hyp;
  reg [6:0] ws_fin_bin;
  reg ws_found_r;

  wire [4:0] dec_hyp = acc_peak_cell[11:7];
  wire [6:0] dec_bin = acc_peak_cell[6:0];
  wire [5:0] dec_hyp_diff = {1'b0, dec_hyp} - {1'b0, ws_det_hyp};
  wire dec_hyp_near = (dec_hyp_diff[5] ? (-dec_hyp_diff <= 6'd2) : (dec_hyp_diff <= 6'd2));
  wire [6:0] dec_bin_diff = dec_bin - ws_det_bin;
  wire dec_bin_near = (dec_bin_diff == 7'd0) || (dec_bin_diff == 7'd1) || (dec_bin_diff == 7'd127);
  wire dec_pass = acc_pass && (!ws_verifying || (dec_hyp_near && dec_bin_near));
  wire dec_again = dec_pass && (ws_verifying ? (ws_verify_left != 4'd1) : (ws_verify != 4'd0));
  assign ws_dwell_again = (ws_state == ST_DECIDE) && acc_decide_end && dec_again && !ws_stop;
  wire [10:0] dec_chip_sum = {1'b0, ws_base} + {7'd0, dec_hyp[4:1]};
  wire [9:0] dec_chip = (dec_chip_sum >= {1'b0, CODE_LEN}) ? dec_chip_sum[9:0] - CODE_LEN : dec_chip_sum[9:0];

  // handoff
  reg ws_ser_started;
  reg [17:0] ws_fold_val;
  reg [2:0] ws_fold_step;
  wire ws_strobe = agc_prompt_valid[cur] && !ws_stop;
  wire [9:0] ws_phase_next = (ws_phase == CODE_LEN - 1'b1) ? 10'd0 : ws_phase + 1'b1;
  wire [16:0] ser_shift = ser_acc[46:30] + {16'd0, ser_acc[29]};
  wire [17:0] ws_fold_sub = ws_fold_val - ({7'd0, HALF_PERIOD} << ws_fold_step);
  wire [12:0] ws_t2_sum = {2'b00, ws_phase_next, 1'b0} + {8'd0, ws_fin_hyp} +
                          ({2'b00, HALF_PERIOD} - {2'b00, ws_fold_val[10:0]});
  wire [12:0] ws_t2_once = (ws_t2_sum >= {2'b00, HALF_PERIOD}) ? ws_t2_sum - {2'b00, HALF_PERIOD} :
                           ws_t2_sum;
  // The folded value is below 2,046, so its top bits are zero.
  // verilator lint_off UNUSEDSIGNAL
  wire [12:0] ws_t2 = (ws_t2_once >= {2'b00, HALF_PERIOD}) ? ws_t2_once - {2'b00, HALF_PERIOD} :
                      ws_t2_once;
  // verilator lint_on UNUSEDSIGNAL

  // Doppler set at each visit start
  reg ws_dop_set;
  assign weak_dop_set_word = ws_word;

  // done
  reg ws_done;

  always @(*) begin
    ser_go = 1'b0;
    ser_go_mcand = {SER_W{1'b0}};
    ser_go_mplier = 9'd0;
    case (ws_state)
      ST_LATCH: begin
        ser_go = 1'b1;
        ser_go_mcand = {16'd0, cfg_step};
        ser_go_mplier = ws_sigma;
      end
      ST_WORD: begin
        ser_go = !ser_run;
        ser_go_mcand = {{(SER_W - 16) {1'b0}}, ws_aid};
        ser_go_mplier = {1'b0, ws_parts};
      end
      ST_NEXT: begin
        ser_go = ws_found_r && !ws_ser_started;
        ser_go_mcand = {16'd0, ws_step};
        ser_go_mplier = {{2{ws_fin_bin[6]}}, ws_fin_bin};
      end
      ST_DRIFT: begin
        ser_go = !ws_ser_started;
        ser_go_mcand = {{(SER_W - D_W) {1'b0}}, ws_drift};
        ser_go_mplier = {{2{ws_fin_bin[6]}}, ws_fin_bin};
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_state <= ST_IDLE;
      ws_cur <= {CH_W{1'b0}};
      ws_blocks <= 7'd0;
      ws_block_start <= 6'd0;
      ws_bands <= 7'd0;
      ws_centre <= 32'd0;
      ws_band <= 7'd0;
      ws_block <= 7'd0;
      ws_sf <= SF_MIN;
      ws_parts <= 8'd128;
      ws_bits <= 9'd0;
      ws_alpha <= 16'd0;
      ws_verify <= 4'd0;
      ws_step <= 32'd0;
      ws_aid <= 16'd0;
      ws_psh <= 3'd0;
      ws_base <= 10'd0;
      ws_word <= 32'd0;
      ws_pa <= {PA_W{1'b0}};
      pmf_visit_start <= 1'b0;
      acc_clear_go <= 1'b0;
      acc_decide_go <= 1'b0;
      ws_phase <= 10'd0;
      ws_det_hyp <= 5'd0;
      ws_det_bin <= 7'd0;
      ws_verify_left <= 4'd0;
      ws_verifying <= 1'b0;
      ws_fin_hyp <= 5'd0;
      ws_fin_bin <= 7'd0;
      ws_found_r <= 1'b0;
      ws_ser_started <= 1'b0;
      ws_fold_val <= 18'd0;
      ws_fold_step <= 3'd0;
      ws_dop_set <= 1'b0;
      ws_done <= 1'b0;
      weak_found <= 1'b0;
      weak_target_chip <= 10'd0;
      weak_target_frac <= 8'd0;
      weak_dop_word <= 32'd0;
    end else begin
      pmf_visit_start <= 1'b0;
      acc_clear_go <= 1'b0;
      acc_decide_go <= 1'b0;
      ws_dop_set <= 1'b0;
      ws_done <= 1'b0;

      if (ws_stop) begin
        ws_state <= ST_IDLE;
        ws_ser_started <= 1'b0;
        if (ws_bad) ws_cur <= {CH_W{1'b0}};
      end else begin
        if (pmf_pair) ws_phase <= ws_phase_next;

        case (ws_state)
          ST_IDLE: begin
            if (pick_pending) begin
              ws_state <= ST_CLEAR;
              ws_cur <= pick_chan;
              acc_clear_go <= 1'b1;
              ws_blocks <= (pick_blocks == 6'd0) ? 7'd64 : {1'b0, pick_blocks};
              ws_block_start <= pick_block_start;
              ws_bands <= {pick_subbands, 1'b1};
              ws_centre <= reg_dop_centre[ch_entry(pick_chan)*32+:32];
              ws_band <= 7'd0;
              ws_block <= 7'd0;
            end
          end
          ST_CLEAR: begin
            if (acc_clear_end) ws_state <= ST_LATCH;
          end
          ST_LATCH: begin
            ws_sf <= reg_sf[cur*SF_W+:SF_W];
            ws_parts <= ((cfg_parts == 8'd0) || (cfg_parts > 8'd128)) ? 8'd128 : cfg_parts;
            ws_bits <= (cfg_bits == 8'd0) ? 9'd256 : {1'b0, cfg_bits};
            ws_alpha <= cfg_alpha;
            ws_verify <= cfg_verify;
            ws_step <= cfg_step;
            ws_aid <= reg_aid_ratio[cur*16+:16];
            ws_psh <= msb_shift(reg_sf[cur*SF_W+11+:4]);
            ws_base <= {ws_block_now, 4'd0};
            ws_state <= ST_WORD;
          end
          ST_WORD: begin
            if (!ser_run) begin
              ws_word  <= ws_centre + ser_acc[31:0];
              ws_state <= ST_RATE;
            end
          end
          ST_RATE: begin
            if (!ser_busy) begin
              ws_pa <= ser_acc[PA_W-1:0];
              if (ws_sf < SF_MIN) begin
                ws_found_r <= 1'b0;
                ws_state <= ST_NEXT;
                ws_ser_started <= 1'b0;
              end else begin
                ws_dop_set <= 1'b1;
                pmf_visit_start <= 1'b1;
                ws_verifying <= 1'b0;
                ws_phase <= ws_base;
                ws_state <= ST_DWELL;
              end
            end
          end
          ST_DWELL: begin
            if (ws_job_empty) begin
              ws_state <= ST_DECIDE;
              acc_decide_go <= 1'b1;
            end
          end
          ST_DECIDE: begin
            if (acc_decide_end) begin
              ws_fin_hyp <= dec_hyp;
              ws_fin_bin <= dec_bin;
              if (dec_pass && !ws_verifying && (ws_verify != 4'd0)) begin
                ws_verifying <= 1'b1;
                ws_verify_left <= ws_verify;
                ws_det_hyp <= dec_hyp;
                ws_det_bin <= dec_bin;
                ws_state <= ST_DWELL;
              end else if (dec_pass && ws_verifying && (ws_verify_left != 4'd1)) begin
                ws_verify_left <= ws_verify_left - 1'b1;
                ws_state <= ST_DWELL;
              end else if (dec_pass) begin
                ws_found_r <= 1'b1;
                ws_ser_started <= 1'b0;
                ws_state <= ST_NEXT;
              end else begin
                ws_state <= ST_STEP;
              end
            end
          end
          ST_STEP: begin
            if (ws_block + 1'b1 != ws_blocks) begin
              ws_block <= ws_block + 1'b1;
              ws_state <= ST_LATCH;
            end else if (ws_band + 1'b1 != ws_bands) begin
              ws_block <= 7'd0;
              ws_band  <= ws_band + 1'b1;
              ws_state <= ST_LATCH;
            end else begin
              ws_found_r <= 1'b0;
              ws_ser_started <= 1'b0;
              ws_state <= ST_NEXT;
            end
          end
          ST_NEXT: begin
            // k times STEP for the Doppler word, then wait for pair u_c
            if (!ws_found_r) begin
              ws_state <= ST_FIRST;
            end else if (!ws_ser_started) begin
              ws_ser_started <= 1'b1;
            end else if (!ser_run) begin
              weak_dop_word <= ws_word + ser_acc[38:7] + {31'd0, ser_acc[6]};
              ws_state <= ST_FIRST;
            end
          end
          ST_FIRST: begin
            ws_ser_started <= 1'b0;
            if (ws_strobe) ws_state <= ws_found_r ? ST_DRIFT : ST_SECOND;
          end
          ST_DRIFT: begin
            // the drift of the bit of pair u_c, taken after its bit start
            ws_ser_started <= 1'b1;
            if (ws_ser_started && !ser_run) begin
              ws_fold_val <= {ser_shift[16], ser_shift} + 18'd65472;
              ws_fold_step <= 3'd5;
              ws_state <= ST_FOLD;
            end
          end
          ST_FOLD: begin
            if (!ws_fold_sub[17]) ws_fold_val <= ws_fold_sub;
            if (ws_fold_step == 3'd0) begin
              ws_state <= ST_SECOND;
            end else begin
              ws_fold_step <= ws_fold_step - 1'b1;
            end
          end
          ST_SECOND: begin
            if (ws_strobe) begin
              ws_done <= 1'b1;
              weak_found <= ws_found_r;
              weak_target_chip <= ws_found_r ? ws_t2[10:1] : 10'd0;
              weak_target_frac <= (ws_found_r && ws_t2[0]) ? 8'd128 : 8'd0;
              if (!ws_found_r) weak_dop_word <= 32'd0;
              ws_state <= ST_END;
            end
          end
          ST_END: begin
            ws_state <= ST_IDLE;
          end
          default: ws_state <= ST_IDLE;
        endcase
      end
    end
  end

  // per-channel outputs
  wire chan_take = (ws_state == ST_IDLE) && pick_pending && !ws_stop;
  wire stat_write = (ws_state == ST_DECIDE) && acc_decide_end && !ws_stop;
  wire [31:0] stat_result_in = {dec_pass, dec_bin, dec_hyp[0], 7'd0, 6'd0, dec_chip};

  gb_weak_chan #(
      .NCH (NCH),
      .CH_W(CH_W)
  ) u_chan (
      .clk(clk),
      .rst_n(rst_n),
      .seq_weak_req(seq_weak_req),
      .seq_abort(seq_abort),
      .chan_take(chan_take),
      .chan_reset(ws_bad),
      .ws_cur(ws_cur),
      .ws_cur_known(ws_cur_known),
      .ws_busy(ws_busy),
      .ws_stop(ws_stop),
      .ws_bad(ws_bad),
      .ws_done(ws_done),
      .pmf_code_req(pmf_code_req),
      .ws_dop_set(ws_dop_set),
      .stat_write(stat_write),
      .stat_chan(cur),
      .stat_result_in(stat_result_in),
      .stat_peak_in(acc_peak),
      .stat_mean_in(acc_mean),
      .stat_spread_in(acc_spread),
      .pick_chan(pick_chan),
      .pick_pending(pick_pending),
      .ws_last_known(ws_last_known),
      .weak_grant(weak_grant),
      .weak_done(weak_done),
      .weak_code_req(weak_code_req),
      .weak_dop_set_valid(weak_dop_set_valid),
      .weak_fault(weak_fault),
      .weak_stat(weak_stat),
      .weak_abort_ack(weak_abort_ack)
  );

  assign weak_illegal = ws_bad;

endmodule
