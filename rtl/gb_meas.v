// Measurement latch. A periodic epoch, the synchronized external pulse and the
// register pulse are detected in one cycle, and in the next cycle every field
// of the record is registered at once from the inputs of that cycle. Records
// wait in a two-slot queue for the DMA, and the slot written last is also the
// APB snapshot. The sample counter, the sequence number, the drop count and
// the queue pointers are kept in three voted copies, and the queue's count is
// the distance of its pointers.
module gb_meas #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] reg_meas_ctrl,
    input wire [31:0] reg_meas_period,
    input wire reg_meas_trig,
    input wire core_meas_trig,
    input wire [NCH*32-1:0] trk_code_epoch,
    input wire [NCH*10-1:0] trk_code_chip,
    input wire [NCH*32-1:0] trk_code_frac,
    input wire [NCH*64-1:0] ddc_dop_phase,
    input wire [NCH*32-1:0] ddc_doppler_fcw,
    input wire [NCH*3-1:0] seq_state,
    input wire [NCH-1:0] seq_srst,
    input wire [NCH-1:0] loop_code_lock,
    input wire [NCH-1:0] loop_carr_lock,
    input wire [NCH-1:0] fsy_lock,
    input wire [9:0] tx_code_chip,
    input wire [31:0] tx_code_frac,
    input wire [31:0] tx_code_epoch,
    input wire tx_slaved,
    input wire [31:0] car_phase,
    input wire [31:0] car_src_word,
    input wire [11:0] car_residue,
    input wire car_follow,
    input wire car_pending,
    input wire reg_coh_en,
    input wire reg_coh_ch,
    output wire meas_rec_valid,
    output wire [607:0] meas_rec_data,
    input wire dma_meas_ready,
    output wire [607:0] meas_snapshot,
    output wire [15:0] meas_seq,
    output wire [31:0] meas_drop_count,
    output wire meas_evt_record,
    output wire meas_evt_drop,
    output wire meas_illegal
);

  // The shared headers are included whole, so most of their names are unused.
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam WORD_W = 32;
  localparam REC_W = MEAS_REC_W;
  localparam REC_CH_MAX = 2;
  localparam TIME_W = 48;
  localparam PERIOD_W = 32;
  localparam SEQ_W = 16;
  localparam DROP_W = 32;
  localparam DROP_FIELD_W = 16;
  localparam SRC_W = 3;
  localparam SRC_PERIODIC = 0;
  localparam SRC_EXTERNAL = 1;
  localparam SRC_REGISTER = 2;
  localparam FRAC_OUT_W = 8;
  localparam STATE_W = GB_SEQ_W;
  localparam [TIME_W-1:0] TIME_ONE = 48'd1;

  localparam QUEUE_W = 2;
  localparam [QUEUE_W-1:0] QUEUE_ONE = 2'd1;
  localparam [QUEUE_W-1:0] QUEUE_FULL = 2'd2;

  // Only the top byte of each code fraction goes into the record.
  // verilator lint_off UNUSEDSIGNAL
  wire meas_unused = &{1'b0, trk_code_frac, tx_code_frac};
  // verilator lint_on UNUSEDSIGNAL

  // Sample counter, voted
  wire [TIME_W-1:0] meas_time;
  wire [TIME_W-1:0] meas_time_next = meas_time + TIME_ONE;

  gb_vote_reg #(
      .W(TIME_W)
  ) u_meas_time (
      .clk  (clk),
      .rst_n(rst_n),
      .next (meas_time_next),
      .q    (meas_time)
  );

  // Periodic epoch
  // The register holds the cycle count plus one, so that the compare does not
  // wait for the increment.
  reg [PERIOD_W:0] meas_period_step;
  wire meas_periodic_en = reg_meas_ctrl[MEAS_CTRL_PERIODIC];
  wire meas_epoch = meas_periodic_en && (meas_period_step >= {1'b0, reg_meas_period});
  localparam [PERIOD_W:0] PERIOD_FIRST = {{PERIOD_W{1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_period_step <= PERIOD_FIRST;
    end else if (!meas_periodic_en || meas_epoch) begin
      meas_period_step <= PERIOD_FIRST;
    end else begin
      meas_period_step <= {1'b0, meas_period_step[PERIOD_W-1:0]} + PERIOD_FIRST;
    end
  end

  // External pulse, rising edge of the synchronized level
  reg  meas_ext_s1;
  wire meas_ext_edge = reg_meas_ctrl[MEAS_CTRL_EXTERNAL] && core_meas_trig && !meas_ext_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_ext_s1 <= 1'b0;
    end else begin
      meas_ext_s1 <= core_meas_trig;
    end
  end

  // Detect cycle to take cycle
  wire [SRC_W-1:0] meas_src;
  reg  [SRC_W-1:0] meas_src_s1;

  assign meas_src[SRC_PERIODIC] = meas_epoch;
  assign meas_src[SRC_EXTERNAL] = meas_ext_edge;
  assign meas_src[SRC_REGISTER] = reg_meas_trig;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_src_s1 <= {SRC_W{1'b0}};
    end else begin
      meas_src_s1 <= meas_src;
    end
  end

  wire meas_take = |meas_src_s1;

  // Queue pointers, voted
  // The pointers count modulo 4 over the two slots, so a full queue and an
  // empty one differ and the count is their distance. Only a distance of 3 is
  // illegal, and it empties the queue by moving the head to the tail, which
  // leaves the snapshot on the slot written last.
  wire [QUEUE_W-1:0] meas_queue_head;
  wire [QUEUE_W-1:0] meas_queue_tail;
  wire [QUEUE_W-1:0] meas_queue_count = meas_queue_tail - meas_queue_head;
  wire meas_queue_bad = (meas_queue_count > QUEUE_FULL);
  wire meas_queue_busy = (meas_queue_count >= QUEUE_FULL);
  wire meas_push = meas_take && !meas_queue_busy;
  wire meas_drop = meas_take && meas_queue_busy;
  wire meas_pop = meas_rec_valid && dma_meas_ready;
  wire meas_push_slot = meas_queue_tail[0];
  wire meas_pop_slot = meas_queue_head[0];
  wire meas_last_slot = !meas_queue_tail[0];

  assign meas_rec_valid = (meas_queue_count == QUEUE_ONE) || (meas_queue_count == QUEUE_FULL);

  reg [QUEUE_W-1:0] meas_queue_head_next;
  wire [QUEUE_W-1:0] meas_queue_tail_next = meas_push ? meas_queue_tail + QUEUE_ONE : meas_queue_tail;

  always @(*) begin
    if (meas_queue_bad) meas_queue_head_next = meas_queue_tail;
    else if (meas_pop) meas_queue_head_next = meas_queue_head + QUEUE_ONE;
    else meas_queue_head_next = meas_queue_head;
  end

  gb_vote_reg #(
      .W(QUEUE_W)
  ) u_meas_queue_head (
      .clk  (clk),
      .rst_n(rst_n),
      .next (meas_queue_head_next),
      .q    (meas_queue_head)
  );

  gb_vote_reg #(
      .W(QUEUE_W)
  ) u_meas_queue_tail (
      .clk  (clk),
      .rst_n(rst_n),
      .next (meas_queue_tail_next),
      .q    (meas_queue_tail)
  );

  // Sequence number and drop count, voted
  wire [SEQ_W-1:0] meas_seq_count;
  wire [DROP_W-1:0] meas_drop_total;
  wire [SEQ_W-1:0] meas_seq_next = meas_seq_count + {{(SEQ_W - 1) {1'b0}}, 1'b1};
  wire [SEQ_W-1:0] meas_seq_count_next = meas_push ? meas_seq_next : meas_seq_count;
  wire [DROP_W-1:0] meas_drop_total_next = meas_drop ?
      meas_drop_total + {{(DROP_W - 1) {1'b0}}, 1'b1} : meas_drop_total;

  gb_vote_reg #(
      .W(SEQ_W)
  ) u_meas_seq_count (
      .clk  (clk),
      .rst_n(rst_n),
      .next (meas_seq_count_next),
      .q    (meas_seq_count)
  );

  gb_vote_reg #(
      .W(DROP_W)
  ) u_meas_drop_total (
      .clk  (clk),
      .rst_n(rst_n),
      .next (meas_drop_total_next),
      .q    (meas_drop_total)
  );

  // Events
  reg meas_evt_record_s2;
  reg meas_evt_drop_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_evt_record_s2 <= 1'b0;
      meas_evt_drop_s2   <= 1'b0;
    end else begin
      meas_evt_record_s2 <= meas_push;
      meas_evt_drop_s2   <= meas_drop;
    end
  end

  // Record fields from the inputs of the take cycle
  wire [REC_W-1:0] meas_record;

  assign meas_record[MREC_TIME_LO*WORD_W+:WORD_W] = meas_time[WORD_W-1:0];
  assign meas_record[MREC_TIME_HI*WORD_W+:WORD_W] = {
    {(WORD_W - MREC_SRC_REGISTER - 1) {1'b0}},
    meas_src_s1[SRC_REGISTER],
    meas_src_s1[SRC_EXTERNAL],
    meas_src_s1[SRC_PERIODIC],
    meas_time[TIME_W-1:WORD_W]
  };

  genvar ch;
  generate
    for (ch = 0; ch < REC_CH_MAX; ch = ch + 1) begin : g_chan
      localparam BASE = (MREC_CH0 + MREC_CH_WORDS * ch) * WORD_W;
      if (ch < NCH) begin : g_present
        wire meas_srst = seq_srst[ch];
        wire [STATE_W-1:0] meas_state = seq_state[ch*STATE_W+:STATE_W];
        wire [FRAC_OUT_W-1:0] meas_frac = trk_code_frac[(ch+1)*GB_CODE_FRAC_W-FRAC_OUT_W+:FRAC_OUT_W];
        wire [GB_DPHASE_W-1:0] meas_phase = ddc_dop_phase[ch*GB_DPHASE_W+:GB_DPHASE_W];

        assign meas_record[BASE+MREC_CH_EPOCH*WORD_W+:WORD_W] = trk_code_epoch[ch*GB_EPOCH_W+:GB_EPOCH_W];
        assign meas_record[BASE+MREC_CH_PHASE*WORD_W+:WORD_W] = {
          1'b1,
          meas_srst,
          fsy_lock[ch] && !meas_srst,
          loop_carr_lock[ch] && !meas_srst,
          loop_code_lock[ch] && !meas_srst,
          meas_state,
          meas_frac,
          {(MREC_PH_FRAC_LSB - GB_CHIP_W) {1'b0}},
          trk_code_chip[ch*GB_CHIP_W+:GB_CHIP_W]
        };
        assign meas_record[BASE+MREC_CH_DPH_CYCLES*WORD_W+:WORD_W] = meas_phase[GB_DPHASE_W-1:WORD_W];
        assign meas_record[BASE+MREC_CH_DPH_FRAC*WORD_W+:WORD_W] = meas_phase[WORD_W-1:0];
        assign meas_record[BASE+MREC_CH_DOPPLER*WORD_W+:WORD_W] = ddc_doppler_fcw[ch*GB_DOP_W+:GB_DOP_W];
      end else begin : g_absent
        assign meas_record[BASE+:MREC_CH_WORDS*WORD_W] = {(MREC_CH_WORDS * WORD_W) {1'b0}};
      end
    end
  endgenerate

  assign meas_record[MREC_TX_PHASE*WORD_W+:WORD_W] = {
    tx_slaved,
    {(MREC_TX_SLAVED - MREC_PH_FRAC_LSB - FRAC_OUT_W) {1'b0}},
    tx_code_frac[31-:FRAC_OUT_W],
    {(MREC_PH_FRAC_LSB - GB_CHIP_W) {1'b0}},
    tx_code_chip
  };
  assign meas_record[MREC_TX_EPOCH*WORD_W+:WORD_W] = tx_code_epoch;
  assign meas_record[MREC_DROPS*WORD_W+:WORD_W] = {
    {(WORD_W - DROP_FIELD_W) {1'b0}}, meas_drop_total[DROP_FIELD_W-1:0]
  };
  assign meas_record[MREC_SEQ*WORD_W+:WORD_W] = {{(WORD_W - SEQ_W) {1'b0}}, meas_seq_next};

  // Return-link carrier. With one channel the carrier follows channel 0
  // whatever CH holds, so the record shows 0 there.
  wire meas_carr_ch = (NCH > 1) ? reg_coh_ch : 1'b0;

  assign meas_record[MREC_CARR_PHASE*WORD_W+:WORD_W] = car_phase;
  assign meas_record[MREC_CARR_WORD*WORD_W+:WORD_W] = car_src_word;
  assign meas_record[MREC_CARR_STATE*WORD_W+:WORD_W] = {
    reg_coh_en,
    car_follow,
    car_pending,
    meas_carr_ch,
    {(MREC_CARR_CH - MREC_CARR_RESIDUE_W) {1'b0}},
    car_residue
  };

  // Record slots
  reg [REC_W-1:0] meas_slot0;
  reg [REC_W-1:0] meas_slot1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_slot0 <= {REC_W{1'b0}};
      meas_slot1 <= {REC_W{1'b0}};
    end else if (meas_push) begin
      if (meas_push_slot) meas_slot1 <= meas_record;
      else meas_slot0 <= meas_record;
    end
  end

  assign meas_rec_data = meas_pop_slot ? meas_slot1 : meas_slot0;
  assign meas_snapshot = meas_last_slot ? meas_slot1 : meas_slot0;
  assign meas_seq = meas_seq_count;
  assign meas_drop_count = meas_drop_total;
  assign meas_evt_record = meas_evt_record_s2;
  assign meas_evt_drop = meas_evt_drop_s2;
  assign meas_illegal = meas_queue_bad;

endmodule
