// Return-link FIFO: refusal when full, the refusal count and the word order
module gb_tx_fifo_formal (
    input logic clk,
    input logic rst_n,
    input logic fifo_access,
    input logic [31:0] pwdata
);

  // The register map gives the control bits and the counter address.
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  `include "gb_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [10:0] FRAME_BYTES = 11'd8;
  localparam FRAME_WORDS = 2;

  logic [4:0] reg_tx_ctrl_unused;
  logic [14:0] reg_tx_sf_unused;
  logic [10:0] reg_tx_frame_len_unused;
  logic [31:0] reg_tx_code_taps_unused;
  logic [31:0] reg_tx_code_init_unused;
  logic [10:0] reg_tx_amp_unused;
  logic reg_tx_wr_valid;
  logic [31:0] reg_tx_wr_data;
  logic hit;
  logic [31:0] rdata;
  logic [31:0] write_mask;
  logic [7:0] par_fail;
  logic [7:0] par_write;
  logic tx_wr_ready;
  logic tx_frame_boundary;
  logic [31:0] tx_status;
  logic tx_evt_frame;
  logic tx_evt_idle;
  logic tx_evt_slot_free;
  logic [9:0] tx_code_chip;
  logic [31:0] tx_code_frac;
  logic [31:0] tx_code_epoch;
  logic tx_slaved;
  logic tx_illegal;

  // APB side: no register writes, the refusal counter on the read port
  gb_regs_tx u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb_write(1'b0),
      .word_addr(REG_TX_CNT_REFUSED),
      .pwdata(pwdata),
      .byte_mask(32'hFFFF_FFFF),
      .write_parity(1'b0),
      .fifo_access(fifo_access),
      .tx_wr_ready(tx_wr_ready),
      .tx_frame_boundary(tx_frame_boundary),
      .tx_status(tx_status),
      .tx_evt_frame(tx_evt_frame),
      .tx_evt_idle(tx_evt_idle),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .reg_tx_ctrl(reg_tx_ctrl_unused),
      .reg_tx_sf(reg_tx_sf_unused),
      .reg_tx_frame_len(reg_tx_frame_len_unused),
      .reg_tx_code_taps(reg_tx_code_taps_unused),
      .reg_tx_code_init(reg_tx_code_init_unused),
      .reg_tx_amp(reg_tx_amp_unused),
      .reg_tx_wr_valid(reg_tx_wr_valid),
      .reg_tx_wr_data(reg_tx_wr_data),
      .hit(hit),
      .rdata(rdata),
      .write_mask(write_mask),
      .par_fail(par_fail),
      .par_write(par_write)
  );

  // Modulator enabled at SF 12 with 8-byte frames, the code strobes free.
  gb_tx_mod u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .reg_tx_ctrl(5'd1 << TX_CTRL_ENABLE),
      .reg_tx_sf(15'd12),
      .reg_tx_frame_len(FRAME_BYTES),
      .reg_tx_code_taps(32'd0),
      .reg_tx_code_init(32'd0),
      .reg_code_fcw(32'd0),
      .reg_tx_wr_valid(reg_tx_wr_valid),
      .reg_tx_wr_data(reg_tx_wr_data),
      .tx_wr_ready(tx_wr_ready),
      .trk_code_chip(10'd0),
      .trk_code_frac(32'd0),
      .trk_code_epoch(32'd0),
      .loop_code_offset(32'd0),
      .seq_track(1'b0),
      .loop_code_lock(1'b0),
      .tx_frame_boundary(tx_frame_boundary),
      .tx_status(tx_status),
      .tx_evt_frame(tx_evt_frame),
      .tx_evt_idle(tx_evt_idle),
      .tx_evt_slot_free(tx_evt_slot_free),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .tx_illegal(tx_illegal)
  );

  logic started = 1'b0;
  logic live;
  logic [31:0] refused_q;
  logic refuse_q;
  logic [7:0] words;
  logic [7:0] frames_sent;
  wire take = fifo_access && tx_wr_ready;
  wire [7:0] frames_written = words >> 1;
  wire [7:0] frames_waiting = frames_written - frames_sent;

  always @(posedge clk) begin
    started <= 1'b1;
    refused_q <= rdata;
    refuse_q <= fifo_access && !tx_wr_ready;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      words <= 8'd0;
      frames_sent <= 8'd0;
    end else begin
      live <= 1'b1;
      words <= words + {7'd0, take};
      frames_sent <= frames_sent + {7'd0, tx_evt_frame};
    end
  end

  // one reset at the start, because the watched word of the memory model
  // does not see it
  always @(*) begin
    assume (rst_n == started);
  end

  always @(*) begin
    if (rst_n && live) begin
      // a word goes in exactly when the FIFO takes it
      assert (reg_tx_wr_valid == take);
      assert (reg_tx_wr_data == pwdata);
      // the FIFO holds at most two frames and refuses only when it has two
      assert (frames_waiting <= 8'd2);
      if (!tx_wr_ready) assert (frames_waiting == 8'd2 && !words[0]);
      assert (!tx_illegal);
    end
  end

  // every refused word is counted
  always @(posedge clk) begin
    if (rst_n && live && started) assert (rdata == refused_q + {31'd0, refuse_q});
  end

endmodule
