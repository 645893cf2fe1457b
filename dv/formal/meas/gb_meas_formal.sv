// Trigger accounting, record order and one-cycle fields of the measurement
// latch at its ports
module gb_meas_formal #(
    parameter PERIOD_MAX = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] reg_meas_ctrl,
    input logic [31:0] reg_meas_period,
    input logic reg_meas_trig,
    input logic core_meas_trig,
    input logic [7:0] tag,
    input logic dma_meas_ready
);

  localparam NCH = 2;
  localparam WORD_W = 32;

  // The record layout comes from the register map.
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  // Every field input carries the same free tag, so a record whose fields
  // come from more than one cycle shows two tags.
  logic [NCH*32-1:0] trk_code_epoch;
  logic [NCH*10-1:0] trk_code_chip;
  logic [NCH*32-1:0] trk_code_frac;
  logic [NCH*64-1:0] ddc_dop_phase;
  logic [NCH*32-1:0] ddc_doppler_fcw;
  logic [NCH*3-1:0] seq_state;
  logic [NCH-1:0] seq_srst;
  logic [NCH-1:0] loop_code_lock;
  logic [NCH-1:0] loop_carr_lock;
  logic [NCH-1:0] fsy_lock;

  assign trk_code_epoch = {2{tag, 8'h11, tag, 8'h22}};
  assign trk_code_chip = {2{2'b01, tag}};
  assign trk_code_frac = {2{tag, 24'h00_0000}};
  assign ddc_dop_phase = {2{tag, 24'h00_0000, 24'h00_0000, tag}};
  assign ddc_doppler_fcw = {2{8'h33, tag, 16'h0000}};
  assign seq_state = {2{tag[2:0]}};
  assign seq_srst = {tag[3], 1'b0};
  assign loop_code_lock = {2{tag[4]}};
  assign loop_carr_lock = {2{tag[5]}};
  assign fsy_lock = {2{tag[6]}};

  logic meas_rec_valid;
  logic [MEAS_REC_W-1:0] meas_rec_data;
  logic [MEAS_REC_W-1:0] meas_snapshot;
  logic [15:0] meas_seq;
  logic [31:0] meas_drop_count;
  logic meas_evt_record;
  logic meas_evt_drop;
  logic meas_illegal;

  gb_meas #(
      .NCH(NCH)
  ) u_meas (
      .clk(clk),
      .rst_n(rst_n),
      .reg_meas_ctrl(reg_meas_ctrl),
      .reg_meas_period(reg_meas_period),
      .reg_meas_trig(reg_meas_trig),
      .core_meas_trig(core_meas_trig),
      .trk_code_epoch(trk_code_epoch),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .ddc_dop_phase(ddc_dop_phase),
      .ddc_doppler_fcw(ddc_doppler_fcw),
      .seq_state(seq_state),
      .seq_srst(seq_srst),
      .loop_code_lock(loop_code_lock),
      .loop_carr_lock(loop_carr_lock),
      .fsy_lock(fsy_lock),
      .tx_code_chip({2'b10, tag}),
      .tx_code_frac({tag, 24'h00_0000}),
      .tx_code_epoch({8'h44, tag, 8'h55, tag}),
      .tx_slaved(tag[7]),
      .car_phase({8'h66, tag, 8'h77, tag}),
      .car_src_word({tag, 8'h88, tag, 8'h99}),
      .car_residue({4'hA, tag}),
      .car_follow(tag[0]),
      .car_pending(tag[1]),
      .reg_coh_en(tag[2]),
      .reg_coh_ch(tag[3]),
      .meas_rec_valid(meas_rec_valid),
      .meas_rec_data(meas_rec_data),
      .dma_meas_ready(dma_meas_ready),
      .meas_snapshot(meas_snapshot),
      .meas_seq(meas_seq),
      .meas_drop_count(meas_drop_count),
      .meas_evt_record(meas_evt_record),
      .meas_evt_drop(meas_evt_drop),
      .meas_illegal(meas_illegal)
  );

  // triggers as the specification defines them
  logic started = 1'b0;
  logic [7:0] period_count;
  logic ext_q;
  logic trig_s1;
  logic trig_s2;
  wire epoch = reg_meas_ctrl[MEAS_CTRL_PERIODIC] && ({24'd0, period_count} + 32'd1 >= reg_meas_period);
  wire ext_edge = reg_meas_ctrl[MEAS_CTRL_EXTERNAL] && core_meas_trig && !ext_q;
  wire trigger = epoch || ext_edge || reg_meas_trig;

  always @(posedge clk) started <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_count <= 8'd0;
      ext_q <= 1'b0;
      trig_s1 <= 1'b0;
      trig_s2 <= 1'b0;
    end else begin
      period_count <= (!reg_meas_ctrl[MEAS_CTRL_PERIODIC] || epoch) ? 8'd0 : period_count + 8'd1;
      ext_q <= core_meas_trig;
      trig_s1 <= trigger;
      trig_s2 <= trig_s1;
    end
  end

  // records, pops and drops seen so far
  logic [17:0] records;
  logic [17:0] pops;
  logic [31:0] drops;
  logic record_seen;
  wire pop = meas_rec_valid && dma_meas_ready;
  wire [17:0] queued = records + {17'd0, meas_evt_record} - pops;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records <= 18'd0;
      pops <= 18'd0;
      drops <= 32'd0;
      record_seen <= 1'b0;
    end else begin
      if (meas_evt_record) record_seen <= 1'b1;
      records <= records + {17'd0, meas_evt_record};
      pops <= pops + {17'd0, pop};
      drops <= drops + {31'd0, meas_evt_drop};
    end
  end

  // A short period, held for the whole trace, keeps the periodic epochs
  // inside the induction depth.
  logic [31:0] period_q;

  always @(posedge clk) period_q <= reg_meas_period;

  always @(*) begin
    if (!started) assume (!rst_n);
    assume (reg_meas_period <= PERIOD_MAX);
    if (started) assume (reg_meas_period == period_q);
    // While periodic records run, the other sources are off, so that a
    // periodic epoch cannot hide behind another trigger in the induction.
    if (reg_meas_ctrl[MEAS_CTRL_PERIODIC]) assume (!reg_meas_trig && !reg_meas_ctrl[MEAS_CTRL_EXTERNAL]);
  end

  // fields of the record at the head of the queue
  function automatic logic [WORD_W-1:0] rec_word(input logic [MEAS_REC_W-1:0] rec, input int index);
    return rec[index*WORD_W+:WORD_W];
  endfunction

  wire [WORD_W-1:0] head_ch0_epoch = rec_word(meas_rec_data, MREC_CH0 + MREC_CH_EPOCH);
  wire [7:0] head_tag = head_ch0_epoch[31:24];
  wire [WORD_W-1:0] head_seq = rec_word(meas_rec_data, MREC_SEQ);
  wire [WORD_W-1:0] snap_ch0_epoch = rec_word(meas_snapshot, MREC_CH0 + MREC_CH_EPOCH);
  wire [7:0] snap_tag = snap_ch0_epoch[31:24];
  wire [WORD_W-1:0] snap_seq = rec_word(meas_snapshot, MREC_SEQ);

  function automatic logic [WORD_W-1:0] phase_word(input logic [7:0] value, input logic srst);
    return {1'b1, srst, value[6] && !srst, value[5] && !srst, value[4] && !srst, value[2:0],
            value, 6'd0, 2'b01, value};
  endfunction

  function automatic logic fields_match(input logic [MEAS_REC_W-1:0] rec, input logic [7:0] value);
    logic match;
    int ch;
    int base;
    match = 1'b1;
    for (ch = 0; ch < NCH; ch = ch + 1) begin
      base = MREC_CH0 + MREC_CH_WORDS * ch;
      match = match && rec_word(rec, base + MREC_CH_EPOCH) == {value, 8'h11, value, 8'h22};
      match = match && rec_word(rec, base + MREC_CH_PHASE) == phase_word(value, ch == 1 && value[3]);
      match = match && rec_word(rec, base + MREC_CH_DPH_CYCLES) == {value, 24'h00_0000};
      match = match && rec_word(rec, base + MREC_CH_DPH_FRAC) == {24'h00_0000, value};
      match = match && rec_word(rec, base + MREC_CH_DOPPLER) == {8'h33, value, 16'h0000};
    end
    match = match && rec_word(rec, MREC_TX_PHASE) == {value[7], 7'd0, value, 6'd0, 2'b10, value};
    match = match && rec_word(rec, MREC_TX_EPOCH) == {8'h44, value, 8'h55, value};
    match = match && rec_word(rec, MREC_CARR_PHASE) == {8'h66, value, 8'h77, value};
    match = match && rec_word(rec, MREC_CARR_WORD) == {value, 8'h88, value, 8'h99};
    match = match && rec_word(rec, MREC_CARR_STATE) == {value[2], value[0], value[1], value[3],
                                                        16'd0, 4'hA, value};
    return match;
  endfunction

  always @(*) begin
    if (rst_n && started) begin
      // every trigger gives exactly one record or one drop, two cycles later
      assert (!(meas_evt_record && meas_evt_drop));
      assert ((meas_evt_record || meas_evt_drop) == trig_s2);
      assert (meas_drop_count == drops + {31'd0, meas_evt_drop});
      // the queue holds every record not yet taken, at most two
      assert (queued <= 18'd2);
      assert (meas_rec_valid == (queued != 18'd0));
      assert (!meas_illegal);
      // records leave in order, numbered from 1
      if (meas_rec_valid) assert (head_seq == {16'd0, pops[15:0] + 16'd1});
      // every field of a record comes from one cycle
      if (meas_rec_valid) assert (fields_match(meas_rec_data, head_tag));
      // the snapshot is the newest record
      assert (meas_seq == records[15:0] + {15'd0, meas_evt_record});
      if (!record_seen) assert (records == 18'd0 && pops == 18'd0);
      if (record_seen || meas_evt_record) begin
        assert (snap_seq == {16'd0, meas_seq});
        assert (fields_match(meas_snapshot, snap_tag));
      end
      if (queued == 18'd1) assert (snap_seq == head_seq);
      if (queued == 18'd2) begin
        assert (snap_seq[15:0] == head_seq[15:0] + 16'd1);
        assert (snap_seq[31:16] == 16'd0);
      end
    end
  end

endmodule
