// Shared N-segment code search. One channel's job runs at a time. It loads
// 256 code chips and then runs passes of 1,279 chips, each scanning 1,023
// hypotheses and verifying the largest crossing on later code periods, with a
// 1/K chip slew between passes. The correlator and chain produce R_N per chip,
// and this level keeps the job, the normalizer, the peak and the verification.
module gb_code_search #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH*3-1:0] reg_srch_nlog2,
    input wire [NCH*2-1:0] reg_srch_klog2,
    input wire [NCH*4-1:0] reg_srch_dwells,
    input wire [NCH*4-1:0] reg_srch_accept,
    input wire [NCH*8-1:0] reg_srch_passes,
    input wire [NCH*16-1:0] reg_srch_theta,
    input wire [NCH*10-1:0] reg_srch_code_start,
    input wire [NCH-1:0] seq_srch_req,
    input wire [NCH-1:0] seq_abort,
    input wire [NCH-1:0] trk_chip_valid,
    input wire [NCH*4-1:0] trk_chip_i,
    input wire [NCH*4-1:0] trk_chip_q,
    input wire [NCH*10-1:0] trk_chip_index,
    input wire [NCH-1:0] trk_code_valid,
    input wire [NCH-1:0] trk_code_bit,
    output wire [NCH-1:0] srch_grant,
    output wire [NCH-1:0] srch_code_req,
    output wire [9:0] srch_code_start,
    output wire [NCH-1:0] srch_slew_valid,
    output wire [7:0] srch_slew_frac,
    output wire [NCH-1:0] srch_done,
    output wire srch_found,
    output wire [9:0] srch_target_chip,
    output wire [7:0] srch_target_frac,
    output wire [31:0] srch_peak_metric,
    output wire srch_obs_valid,
    output wire [9:0] srch_obs_index,
    output wire [31:0] srch_obs_rn,
    output wire [15:0] srch_obs_amag,
    output wire srch_obs_hit,
    output wire [NCH-1:0] srch_abort_ack,
    output wire srch_illegal,
    output wire [NCH-1:0] srch_fault
);
  // shared header, most names unused
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam CH_W = (NCH > 1) ? $clog2(NCH) : 1;
  localparam P_W = 15;
  localparam RN_W = 23;
  localparam A_W = 14;
  localparam A2_W = 27;
  localparam PROD_W = 50;
  localparam CMP_W = 43;
  localparam THETA_W = GB_THETA_W;
  localparam CHIP_W = GB_CHIP_W;

  localparam ST_IDLE = 3'd0;
  localparam ST_LOAD = 3'd1;
  localparam ST_FIRST = 3'd2;
  localparam ST_PASS = 3'd3;
  localparam ST_GAP = 3'd5;

  localparam PH_SCAN = 2'd0;
  localparam PH_CAND = 2'd1;
  localparam PH_VERIFY = 2'd2;
  localparam PH_END = 2'd3;

  localparam [P_W-1:0] FIRST_HYP = 15'd256;
  localparam [P_W-1:0] LAST_SCAN = 15'd1278;
  localparam [P_W-1:0] CODE_PERIOD = 15'd1023;
  localparam [10:0] TARGET_LEAD = 11'd258;
  localparam [10:0] CODE_LEN = 11'd1023;

  // Per-channel reads index through this function. With one channel it folds
  // to a constant zero, which keeps synthesis from reading past the one-entry
  // vectors with a one-bit index.
  function [CH_W-1:0] ch_entry;
    input [CH_W-1:0] ch;
    begin
      ch_entry = (NCH > 1) ? ch : {CH_W{1'b0}};
    end
  endfunction

  // job state
  reg [2:0] srch_state;
  reg [CH_W-1:0] srch_cur;
  reg [CH_W-1:0] srch_last;
  reg srch_busy;

  reg [2:0] srch_cfg_nlog2;
  reg [1:0] srch_cfg_klog2;
  reg [3:0] srch_cfg_dwells;
  reg [3:0] srch_cfg_accept;
  reg [7:0] srch_cfg_passes;
  reg [THETA_W-1:0] srch_cfg_theta;
  reg [CHIP_W-1:0] srch_cfg_start;

  // Legal-value check. The busy flag must agree with the state, because a
  // busy flag lost in a pass stops the chip strobes and the pass never ends.
  // The phase takes every value of its two bits, and the correlator and chain
  // are cleared at every job start, so neither needs a check.
  wire srch_state_serving = (srch_state == ST_LOAD) || (srch_state == ST_FIRST) ||
                            (srch_state == ST_PASS);
  wire srch_state_known = srch_state_serving || (srch_state == ST_IDLE) || (srch_state == ST_GAP);
  wire srch_cur_known = ({1'b0, srch_cur} < NCH[CH_W:0]);
  wire srch_last_known = ({1'b0, srch_last} < NCH[CH_W:0]);
  wire srch_state_bad = !srch_state_known || (srch_busy != srch_state_serving) ||
                        !srch_cur_known || !srch_last_known;

  // served channel
  wire srch_abort_cur = srch_busy && seq_abort[ch_entry(srch_cur)];
  wire srch_stop = srch_abort_cur || srch_state_bad;
  wire srch_chip_strobe = srch_busy && trk_chip_valid[ch_entry(srch_cur)] && !srch_stop;
  wire [3:0] srch_chip_i = trk_chip_i[ch_entry(srch_cur)*4+:4];
  wire [3:0] srch_chip_q = trk_chip_q[ch_entry(srch_cur)*4+:4];
  wire [CHIP_W-1:0] srch_chip_index = trk_chip_index[ch_entry(srch_cur)*CHIP_W+:CHIP_W];
  wire srch_code_strobe = (srch_state == ST_LOAD) && trk_code_valid[ch_entry(
      srch_cur
  )] && !srch_stop;

  // round-robin pick
  reg srch_pick;
  reg [CH_W-1:0] srch_pick_ch;
  reg [CH_W:0] srch_cand;
  integer offset;

  always @* begin
    srch_pick = 1'b0;
    srch_pick_ch = {CH_W{1'b0}};
    srch_cand = {(CH_W + 1) {1'b0}};
    for (offset = 1; offset <= NCH; offset = offset + 1) begin
      srch_cand = {1'b0, srch_last} + offset[CH_W:0];
      if (srch_cand >= NCH[CH_W:0]) srch_cand = srch_cand - NCH[CH_W:0];
      if (!srch_pick && seq_srch_req[ch_entry(
              srch_cand[CH_W-1:0]
          )] && !seq_abort[ch_entry(
              srch_cand[CH_W-1:0]
          )]) begin
        srch_pick = 1'b1;
        srch_pick_ch = srch_cand[CH_W-1:0];
      end
    end
    if (srch_state != ST_IDLE) srch_pick = 1'b0;
  end

  wire srch_clear = srch_pick || srch_stop;
  wire [2:0] srch_pick_nlog2 = reg_srch_nlog2[ch_entry(srch_pick_ch)*3+:3];

  // correlator and chain
  reg [8:0] srch_code_count;
  reg [P_W-1:0] srch_chip_no;
  reg [1:0] srch_phase;
  wire srch_run_start = srch_chip_strobe && (srch_state == ST_PASS) &&
                        (srch_chip_no != {P_W{1'b0}}) && (srch_phase != PH_END);
  wire srch_pass_start = srch_chip_strobe && (srch_state == ST_FIRST);

  wire [A_W-1:0] srch_amag;
  wire srch_row_read;
  wire srch_q_valid;
  wire [6:0] srch_q_seg;
  wire [1:0] srch_q_count;
  wire [68:0] srch_q_sum;
  wire srch_rn_valid;
  wire [RN_W-1:0] srch_rn;
  // only the bound checker reads the run flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire srch_run_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  gb_srch_corr u_corr (
      .clk            (clk),
      .rst_n          (rst_n),
      .srch_clear     (srch_clear),
      .srch_nlog2     (srch_cfg_nlog2),
      .srch_code_shift(srch_code_strobe),
      .srch_code_bit  (trk_code_bit[ch_entry(srch_cur)]),
      .srch_chip_valid(srch_chip_strobe),
      .srch_chip_i    (srch_chip_i),
      .srch_chip_q    (srch_chip_q),
      .srch_run_start (srch_run_start),
      .srch_amag      (srch_amag),
      .srch_run_busy  (srch_run_busy),
      .srch_row_read  (srch_row_read),
      .srch_q_valid   (srch_q_valid),
      .srch_q_seg     (srch_q_seg),
      .srch_q_count   (srch_q_count),
      .srch_q_sum     (srch_q_sum)
  );

  gb_srch_chain u_chain (
      .clk            (clk),
      .rst_n          (rst_n),
      .srch_clear     (srch_clear),
      .srch_ram_block (srch_abort_cur),
      .srch_nlog2     (srch_cfg_nlog2),
      .srch_pass_start(srch_pass_start),
      .srch_row_read  (srch_row_read),
      .srch_q_valid   (srch_q_valid),
      .srch_q_seg     (srch_q_seg),
      .srch_q_count   (srch_q_count),
      .srch_q_sum     (srch_q_sum),
      .srch_rn_valid  (srch_rn_valid),
      .srch_rn        (srch_rn)
  );

  // Hypothesis tag, taken at the strobe and moved on at the row read. A only
  // changes at a chip strobe, so it is still A(t) at the row read and needs no
  // first copy.
  reg [P_W-1:0] srch_tag_p_s;
  reg [CHIP_W-1:0] srch_tag_index_s;
  reg [P_W-1:0] srch_tag_p_h;
  reg [CHIP_W-1:0] srch_tag_index_h;
  reg [A_W-1:0] srch_tag_a_h;

  always @(posedge clk) begin
    if (srch_run_start) begin
      srch_tag_p_s <= srch_chip_no;
      srch_tag_index_s <= srch_chip_index;
    end
    if (srch_row_read) begin
      srch_tag_p_h <= srch_tag_p_s;
      srch_tag_index_h <= srch_tag_index_s;
      srch_tag_a_h <= srch_amag;
    end
  end

  // Normalizer, one 27 x 8 multiplier and an accumulator in ten steps. The
  // seven after the row read form A^2 and theta*A^2 and leave -R_N(ref)*A^2,
  // and the three from R_N valid add R_N*A(ref)^2, so the sign of the sum
  // gives the comparison. The decision reads R_N, A^2 and the tag straight
  // from their registers, because the next chip reaches them only later.
  localparam ACC_W = PROD_W + 1;
  localparam SLICE_W = 8;
  localparam PART_W = A2_W + SLICE_W;
  localparam KEY_W = CMP_W - 20 + 1;
  localparam STEPS = 7;

  reg srch_valid_x1;
  reg srch_valid_x2;
  reg srch_valid_x3;
  reg [STEPS-1:0] srch_pre_step;
  reg [ACC_W-1:0] srch_acc;
  reg [A2_W-1:0] srch_a2;
  reg [KEY_W-1:0] srch_thr_key;
  reg srch_hit_x3;

  reg [RN_W-1:0] srch_ref_rn;
  reg [A2_W-1:0] srch_ref_a2;
  reg [P_W-1:0] srch_ref_p;

  // step operands
  wire srch_pre_run = |srch_pre_step;
  wire srch_mac_post = srch_rn_valid || srch_valid_x1 || srch_valid_x2;
  wire srch_mac_on = srch_pre_run || srch_mac_post;
  wire srch_step_a = srch_pre_step[0] || srch_pre_step[1];
  wire srch_mac_first = srch_pre_step[0] || srch_pre_step[2] || srch_pre_step[4];
  wire srch_mac_sub = srch_pre_step[4] || srch_pre_step[5] || srch_pre_step[6];
  wire srch_mac_k1 = srch_pre_step[1] || srch_pre_step[3] || srch_pre_step[5] || srch_valid_x1;
  wire srch_mac_k2 = srch_pre_step[6] || srch_valid_x2;

  wire [A2_W-1:0] srch_mac_x = srch_mac_post ? srch_ref_a2 :
                               srch_step_a ? {{(A2_W - A_W) {1'b0}}, srch_tag_a_h} : srch_a2;
  wire [SLICE_W-1:0] srch_mac_s =
      ({SLICE_W{srch_pre_step[0]}} & srch_tag_a_h[7:0]) |
      ({SLICE_W{srch_pre_step[1]}} & {2'b00, srch_tag_a_h[13:8]}) |
      ({SLICE_W{srch_pre_step[2]}} & srch_cfg_theta[7:0]) |
      ({SLICE_W{srch_pre_step[3]}} & srch_cfg_theta[15:8]) |
      ({SLICE_W{srch_pre_step[4]}} & srch_ref_rn[7:0]) |
      ({SLICE_W{srch_pre_step[5]}} & srch_ref_rn[15:8]) |
      ({SLICE_W{srch_pre_step[6]}} & {1'b0, srch_ref_rn[22:16]}) |
      ({SLICE_W{srch_rn_valid}} & srch_rn[7:0]) |
      ({SLICE_W{srch_valid_x1}} & srch_rn[15:8]) |
      ({SLICE_W{srch_valid_x2}} & {1'b0, srch_rn[22:16]});

  wire [PART_W-1:0] srch_part = srch_mac_x * srch_mac_s;
  wire [ACC_W-1:0] srch_part_at = srch_mac_k2 ? {srch_part, {(2 * SLICE_W) {1'b0}}} :
                                  srch_mac_k1 ? {{SLICE_W{1'b0}}, srch_part, {SLICE_W{1'b0}}} :
                                  {{(2 * SLICE_W) {1'b0}}, srch_part};
  wire [ACC_W-1:0] srch_acc_base = srch_mac_first ? {ACC_W{1'b0}} : srch_acc;
  wire [ACC_W-1:0] srch_acc_next = srch_mac_sub ? srch_acc_base - srch_part_at :
                                   srch_acc_base + srch_part_at;

  // theta*A^2 is kept as its bits from 2^20 up plus a flag for a nonzero rest
  wire srch_thr_rest = |srch_acc_next[19:0];
  wire [RN_W-1:0] srch_lhs = srch_rn << srch_cfg_nlog2;
  wire srch_hit_x2 = ({srch_lhs, 1'b0} >= srch_thr_key);
  wire srch_better_x3 = !srch_acc[ACC_W-1] && (srch_acc[ACC_W-2:0] != {(ACC_W - 1) {1'b0}});

  always @(posedge clk) begin
    if (srch_mac_on) srch_acc <= srch_acc_next;
    if (srch_pre_step[1]) srch_a2 <= srch_acc_next[A2_W-1:0];
    if (srch_pre_step[3]) srch_thr_key <= {srch_acc_next[CMP_W-1:20], srch_thr_rest};
    if (srch_valid_x2) srch_hit_x3 <= srch_hit_x2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_valid_x1 <= 1'b0;
      srch_valid_x2 <= 1'b0;
      srch_valid_x3 <= 1'b0;
      srch_pre_step <= {STEPS{1'b0}};
    end else begin
      srch_valid_x1 <= srch_rn_valid && !srch_clear;
      srch_valid_x2 <= srch_valid_x1 && !srch_clear;
      srch_valid_x3 <= srch_valid_x2 && !srch_clear;
      if (srch_clear) srch_pre_step <= {STEPS{1'b0}};
      else srch_pre_step <= {srch_pre_step[STEPS-2:0], srch_row_read};
    end
  end

  // candidate, verification and pass end
  reg [P_W-1:0] srch_verify_p;
  reg [3:0] srch_crossings;
  reg [3:0] srch_dwells_left;
  reg [P_W-1:0] srch_end_p;
  reg srch_end_found;
  reg [CHIP_W-1:0] srch_end_e;
  reg [7:0] srch_pass_count;
  reg [RN_W-1:0] srch_peak;

  wire srch_hyp = srch_valid_x3 && (srch_state == ST_PASS) && (srch_phase != PH_END) &&
                  (srch_tag_p_h >= FIRST_HYP);

  // A strong signal also crosses theta at sidelobes of the code piece, and
  // they repeat on every code period, so the whole scan runs and the largest
  // crossing is verified. PH_CAND marks a scan that holds a candidate.
  wire srch_take = srch_hit_x3 && ((srch_phase == PH_SCAN) || srch_better_x3);
  wire srch_any = srch_hit_x3 || (srch_phase == PH_CAND);
  wire [P_W-1:0] srch_best_p = srch_take ? srch_tag_p_h : srch_ref_p;
  wire [RN_W-1:0] srch_best_rn = srch_take ? srch_rn : srch_ref_rn;
  // the candidate lies within the scan, so the gap is below 1,023
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P_W-1:0] srch_best_gap = LAST_SCAN - srch_best_p;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] srch_cross_next = {1'b0, srch_crossings} + {4'd0, srch_hit_x3};
  wire [3:0] srch_left_next = srch_dwells_left - 4'd1;
  wire srch_accept_now = (srch_cfg_accept == 4'd0);
  wire srch_reject_now = (srch_cfg_accept > srch_cfg_dwells);
  wire srch_dwell = (srch_phase == PH_VERIFY) && (srch_tag_p_h == srch_verify_p);
  wire srch_dwell_pass = srch_dwell && (srch_cross_next >= {1'b0, srch_cfg_accept});
  wire srch_dwell_fail = srch_dwell && !srch_dwell_pass &&
                         (srch_cross_next + {1'b0, srch_left_next} < {1'b0, srch_cfg_accept});

  // end-of-pass action on the strobe of chip h_d + 2
  wire srch_end_strobe = srch_chip_strobe && (srch_state == ST_PASS) && (srch_phase == PH_END) &&
                         (srch_chip_no == srch_end_p);
  wire srch_last_pass = (srch_pass_count + 8'd1 == srch_cfg_passes);
  wire srch_no_pass = srch_pass_start && (srch_cfg_passes == 8'd0);
  wire srch_finish = (srch_end_strobe && (srch_end_found || srch_last_pass)) || srch_no_pass;
  wire srch_slew_now = srch_end_strobe && !srch_end_found && !srch_last_pass &&
                       (srch_cfg_klog2 != 2'd0);

  // target chip
  wire [10:0] srch_lead_sum = TARGET_LEAD + {1'b0, srch_end_e};
  wire [10:0] srch_lead = (srch_lead_sum >= CODE_LEN) ? srch_lead_sum - CODE_LEN : srch_lead_sum;
  wire [10:0] srch_target_sum = {1'b0, srch_cfg_start} + srch_lead;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] srch_target_wrap = (srch_target_sum >= CODE_LEN) ? srch_target_sum - CODE_LEN :
                                 srch_target_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  reg srch_code_req_r;
  reg srch_obs_valid_r;
  reg [CHIP_W-1:0] srch_obs_index_r;
  reg [RN_W-1:0] srch_obs_rn_r;
  reg [A_W-1:0] srch_obs_amag_r;
  reg srch_obs_hit_r;
  reg [NCH-1:0] srch_ack_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_state <= ST_IDLE;
      srch_cur <= {CH_W{1'b0}};
      srch_last <= NCH[CH_W-1:0] - 1'b1;
      srch_busy <= 1'b0;
      srch_cfg_nlog2 <= 3'd0;
      srch_cfg_klog2 <= 2'd0;
      srch_cfg_dwells <= 4'd0;
      srch_cfg_accept <= 4'd0;
      srch_cfg_passes <= 8'd0;
      srch_cfg_theta <= {THETA_W{1'b0}};
      srch_cfg_start <= {CHIP_W{1'b0}};
      srch_code_count <= 9'd0;
      srch_chip_no <= {P_W{1'b0}};
      srch_phase <= PH_SCAN;
      srch_pass_count <= 8'd0;
      srch_ref_rn <= {RN_W{1'b0}};
      srch_ref_a2 <= {A2_W{1'b0}};
      srch_ref_p <= {P_W{1'b0}};
      srch_verify_p <= {P_W{1'b0}};
      srch_crossings <= 4'd0;
      srch_dwells_left <= 4'd0;
      srch_end_p <= {P_W{1'b0}};
      srch_end_found <= 1'b0;
      srch_end_e <= {CHIP_W{1'b0}};
      srch_peak <= {RN_W{1'b0}};
      srch_code_req_r <= 1'b0;
      srch_obs_valid_r <= 1'b0;
      srch_obs_index_r <= {CHIP_W{1'b0}};
      srch_obs_rn_r <= {RN_W{1'b0}};
      srch_obs_amag_r <= {A_W{1'b0}};
      srch_obs_hit_r <= 1'b0;
    end else begin
      srch_code_req_r  <= 1'b0;
      srch_obs_valid_r <= 1'b0;

      if (srch_stop) begin
        srch_state <= ST_IDLE;
        srch_busy  <= 1'b0;
        srch_phase <= PH_SCAN;
        if (!srch_cur_known) srch_cur <= {CH_W{1'b0}};
        if (!srch_last_known) srch_last <= NCH[CH_W-1:0] - 1'b1;
      end else begin
        case (srch_state)
          ST_IDLE: begin
            if (srch_pick) begin
              srch_state <= ST_LOAD;
              srch_cur <= srch_pick_ch;
              srch_last <= srch_pick_ch;
              srch_busy <= 1'b1;
              srch_code_req_r <= 1'b1;
              srch_cfg_nlog2 <= (srch_pick_nlog2 > 3'd6) ? 3'd6 : srch_pick_nlog2;
              srch_cfg_klog2 <= reg_srch_klog2[ch_entry(srch_pick_ch)*2+:2];
              srch_cfg_dwells <= reg_srch_dwells[ch_entry(srch_pick_ch)*4+:4];
              srch_cfg_accept <= reg_srch_accept[ch_entry(srch_pick_ch)*4+:4];
              srch_cfg_passes <= reg_srch_passes[ch_entry(srch_pick_ch)*8+:8];
              srch_cfg_theta <= reg_srch_theta[ch_entry(srch_pick_ch)*THETA_W+:THETA_W];
              srch_cfg_start <= reg_srch_code_start[ch_entry(srch_pick_ch)*CHIP_W+:CHIP_W];
              srch_code_count <= 9'd0;
              srch_pass_count <= 8'd0;
              srch_peak <= {RN_W{1'b0}};
              srch_phase <= PH_SCAN;
            end
          end
          ST_LOAD: begin
            if (srch_code_strobe) begin
              srch_code_count <= srch_code_count + 9'd1;
              if (srch_code_count == 9'd255) srch_state <= ST_FIRST;
            end
          end
          ST_FIRST: begin
            if (srch_pass_start) begin
              srch_chip_no <= {{(P_W - 1) {1'b0}}, 1'b1};
              srch_phase <= PH_SCAN;
              if (srch_no_pass) begin
                srch_state <= ST_GAP;
                srch_busy  <= 1'b0;
              end else begin
                srch_state <= ST_PASS;
              end
            end
          end
          ST_PASS: begin
            if (srch_chip_strobe) srch_chip_no <= srch_chip_no + 1'b1;
            if (srch_end_strobe) begin
              if (srch_finish) begin
                srch_state <= ST_GAP;
                srch_busy  <= 1'b0;
              end else begin
                srch_state <= ST_FIRST;
                srch_pass_count <= srch_pass_count + 8'd1;
              end
            end
          end
          default: begin
            srch_state <= ST_IDLE;
          end
        endcase


        // hypothesis results
        if (srch_hyp) begin
          srch_obs_valid_r <= 1'b1;
          srch_obs_index_r <= srch_tag_index_h;
          srch_obs_rn_r <= srch_rn;
          srch_obs_amag_r <= srch_tag_a_h;
          srch_obs_hit_r <= srch_hit_x3;
          case (srch_phase)
            PH_SCAN, PH_CAND: begin
              if (srch_take) begin
                srch_phase <= PH_CAND;
                srch_ref_rn <= srch_rn;
                srch_ref_a2 <= srch_a2;
                srch_ref_p <= srch_tag_p_h;
              end
              if (srch_tag_p_h == LAST_SCAN) begin
                if (srch_any) srch_peak <= srch_best_rn;
                srch_verify_p <= srch_best_p + CODE_PERIOD;
                srch_crossings <= 4'd0;
                srch_dwells_left <= srch_cfg_dwells;
                if (!srch_any || srch_accept_now || srch_reject_now) begin
                  srch_phase <= PH_END;
                  srch_end_p <= srch_tag_p_h + 15'd2;
                  srch_end_found <= srch_any && srch_accept_now;
                  srch_end_e <= srch_best_gap[CHIP_W-1:0];
                end else begin
                  srch_phase <= PH_VERIFY;
                end
              end
            end
            PH_VERIFY: begin
              if (srch_dwell) begin
                srch_crossings <= srch_cross_next[3:0];
                srch_dwells_left <= srch_left_next;
                srch_verify_p <= srch_verify_p + CODE_PERIOD;
                if (srch_dwell_pass || srch_dwell_fail) begin
                  srch_phase <= PH_END;
                  srch_end_p <= srch_tag_p_h + 15'd2;
                  srch_end_found <= srch_dwell_pass;
                  srch_end_e <= {CHIP_W{1'b0}};
                end
              end
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) srch_ack_r <= {NCH{1'b0}};
    else srch_ack_r <= seq_abort;
  end

  // outputs
  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_out
      wire srch_is_cur = (srch_cur == ch[CH_W-1:0]);
      assign srch_grant[ch] = srch_busy && srch_is_cur;
      assign srch_code_req[ch] = srch_code_req_r && srch_is_cur;
      assign srch_slew_valid[ch] = srch_slew_now && srch_is_cur;
      assign srch_done[ch] = srch_finish && srch_is_cur;
      assign srch_fault[ch] = srch_state_bad && (srch_is_cur || !srch_cur_known) && seq_srch_req[ch];
    end
  endgenerate

  assign srch_illegal = srch_state_bad;

  assign srch_abort_ack = srch_ack_r;
  assign srch_code_start = srch_cfg_start;
  assign srch_slew_frac = (srch_cfg_klog2 == 2'd0) ? 8'd0 : (8'd128 >> (srch_cfg_klog2 - 2'd1));
  // done, slew and target are valid in the strobe cycle of chip h_d + 2
  assign srch_found = srch_end_found && !srch_no_pass;
  assign srch_target_chip = srch_found ? srch_target_wrap[CHIP_W-1:0] : {CHIP_W{1'b0}};
  assign srch_target_frac = 8'd0;
  assign srch_peak_metric = {{(32 - RN_W) {1'b0}}, srch_peak};
  assign srch_obs_valid = srch_obs_valid_r;
  assign srch_obs_index = srch_obs_index_r;
  assign srch_obs_rn = {{(32 - RN_W) {1'b0}}, srch_obs_rn_r};
  assign srch_obs_amag = {{(16 - A_W) {1'b0}}, srch_obs_amag_r};
  assign srch_obs_hit = srch_obs_hit_r;

endmodule
