// Code search chain memory and aggregate. The N-1 FIFOs of M entries live in
// one single-port RAM, six 21-bit entries per word. Each chip reads every word
// of one row, adds the arriving segments (Z_j = Z_(j-1) + q_j) and writes it
// back under a lane mask, carrying the old top entry of a word into the next.
module gb_srch_chain (
    input wire clk,
    input wire rst_n,
    input wire srch_clear,
    input wire srch_ram_block,
    input wire [2:0] srch_nlog2,
    input wire srch_pass_start,
    input wire srch_row_read,
    input wire srch_q_valid,
    input wire [6:0] srch_q_seg,
    input wire [1:0] srch_q_count,
    input wire [68:0] srch_q_sum,
    output wire srch_rn_valid,
    output wire [22:0] srch_rn
);
  localparam LANES = 6;
  localparam Z_W = 21;
  localparam Q_W = 23;
  localparam WORD_W = LANES * Z_W;
  localparam DEPTH = 64;
  localparam ADDR_W = 6;
  localparam SEG_W = 7;
  localparam ROW_W = 8;
  localparam NLOG2_N2 = 3'd1;
  localparam NLOG2_N4 = 3'd2;

  wire [SEG_W-1:0] srch_nseg = 7'd1 << srch_nlog2;
  wire [ROW_W-1:0] srch_row_last = 8'd255 >> srch_nlog2;
  wire srch_single = (srch_nlog2 == 3'd0);

  reg [ADDR_W-1:0] srch_row_words;
  reg [2:0] srch_wide_last_lane;

  always @* begin
    case (srch_nlog2)
      3'd3: begin
        srch_row_words = 6'd2;
        srch_wide_last_lane = 3'd0;
      end
      3'd4: begin
        srch_row_words = 6'd3;
        srch_wide_last_lane = 3'd2;
      end
      3'd5: begin
        srch_row_words = 6'd6;
        srch_wide_last_lane = 3'd0;
      end
      default: begin
        srch_row_words = 6'd11;
        srch_wide_last_lane = 3'd2;
      end
    endcase
  end

  // row position of the next chip
  reg [ROW_W-1:0] srch_row;
  reg [ADDR_W-1:0] srch_row_word;
  reg [2:0] srch_row_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_row <= {ROW_W{1'b0}};
      srch_row_word <= {ADDR_W{1'b0}};
      srch_row_lane <= 3'd0;
    end else if (srch_clear || srch_pass_start) begin
      srch_row <= {ROW_W{1'b0}};
      srch_row_word <= {ADDR_W{1'b0}};
      srch_row_lane <= 3'd0;
    end else if (srch_row_read) begin
      if (srch_row == srch_row_last) begin
        srch_row <= {ROW_W{1'b0}};
        srch_row_word <= {ADDR_W{1'b0}};
        srch_row_lane <= 3'd0;
      end else begin
        srch_row <= srch_row + 1'b1;
        if (srch_nlog2 == NLOG2_N2) begin
          if (srch_row_lane == 3'd5) begin
            srch_row_lane <= 3'd0;
            srch_row_word <= srch_row_word + 1'b1;
          end else begin
            srch_row_lane <= srch_row_lane + 1'b1;
          end
        end else if (srch_nlog2 == NLOG2_N4) begin
          if (srch_row_lane == 3'd3) begin
            srch_row_lane <= 3'd0;
            srch_row_word <= srch_row_word + 1'b1;
          end else begin
            srch_row_lane <= 3'd3;
          end
        end else begin
          srch_row_word <= srch_row_word + srch_row_words;
        end
      end
    end
  end

  // read data, fresh from the RAM or held
  wire [WORD_W-1:0] srch_ram_rdata;
  reg srch_rd_fresh;
  reg [WORD_W-1:0] srch_rd_hold;
  wire [WORD_W-1:0] srch_rd_cur = srch_rd_fresh ? srch_ram_rdata : srch_rd_hold;

  // word being updated
  reg [ADDR_W-1:0] srch_cur_word;
  reg [2:0] srch_lane;
  reg [2:0] srch_last_lane;
  reg [Z_W-1:0] srch_carry;
  reg [WORD_W-1:0] srch_wr_word;
  reg [LANES-1:0] srch_wr_mask;
  reg srch_wr_pend;
  reg [ADDR_W-1:0] srch_wr_addr;

  // lane pick, lanes 6 and 7 never occur
  function [Z_W-1:0] srch_lane_of;
    input [WORD_W-1:0] word;
    input [2:0] lane;
    begin
      case (lane)
        3'd0: srch_lane_of = word[0+:Z_W];
        3'd1: srch_lane_of = word[Z_W+:Z_W];
        3'd2: srch_lane_of = word[2*Z_W+:Z_W];
        3'd3: srch_lane_of = word[3*Z_W+:Z_W];
        3'd4: srch_lane_of = word[4*Z_W+:Z_W];
        default: srch_lane_of = word[5*Z_W+:Z_W];
      endcase
    end
  endfunction

  // slots of the arriving group
  reg [Z_W-1:0] srch_lane_new[0:LANES-1];
  reg [LANES-1:0] srch_lane_hit;
  reg [2:0] srch_written;
  reg srch_row_done;
  reg srch_rn_hit;
  reg [Q_W-1:0] srch_rn_next;
  reg [Z_W-1:0] srch_old;
  reg [SEG_W-1:0] srch_slot_seg;
  reg [2:0] srch_slot_lane;
  reg [2:0] srch_prev_lane;
  reg [Q_W-1:0] srch_slot_q;
  integer slot;
  integer lane_index;

  always @* begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1)
    srch_lane_new[lane_index] = srch_wr_word[lane_index*Z_W+:Z_W];
    srch_lane_hit = {LANES{1'b0}};
    srch_written = 3'd0;
    srch_row_done = 1'b0;
    srch_rn_hit = 1'b0;
    srch_rn_next = {Q_W{1'b0}};
    srch_old = {Z_W{1'b0}};
    srch_slot_seg = {SEG_W{1'b0}};
    srch_slot_lane = 3'd0;
    srch_prev_lane = 3'd0;
    srch_slot_q = {Q_W{1'b0}};
    for (slot = 0; slot < 3; slot = slot + 1) begin
      srch_slot_seg = srch_q_seg + slot[SEG_W-1:0];
      srch_slot_lane = srch_lane + slot[2:0];
      srch_slot_q = srch_q_sum[slot*Q_W+:Q_W];
      if (srch_q_valid && (slot[1:0] < srch_q_count)) begin
        if (srch_slot_seg == srch_nseg) begin
          srch_rn_hit = 1'b1;
          srch_rn_next = (srch_single ? {Q_W{1'b0}} :
                          {2'b00, srch_lane_of(srch_rd_cur, srch_last_lane)}) + srch_slot_q;
        end else if (srch_slot_seg < srch_nseg) begin
          if (srch_slot_seg == 7'd1) srch_old = {Z_W{1'b0}};
          else if (srch_slot_lane == 3'd0) srch_old = srch_carry;
          else begin
            srch_prev_lane = srch_slot_lane - 3'd1;
            srch_old = srch_lane_of(srch_rd_cur, srch_prev_lane);
          end
          for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1)
          if (srch_slot_lane == lane_index[2:0]) begin
            srch_lane_new[lane_index] = srch_old + srch_slot_q[Z_W-1:0];
            srch_lane_hit[lane_index] = 1'b1;
          end
          srch_written = srch_written + 3'd1;
          if (srch_slot_seg == srch_nseg - 7'd1) srch_row_done = 1'b1;
        end
      end
    end
  end

  wire srch_word_full = (srch_lane + srch_written == 3'd6) && !srch_row_done;
  wire srch_rd_first = srch_row_read && !srch_single;
  wire srch_rd_req = srch_rd_first || (srch_q_valid && srch_word_full);
  wire [ADDR_W-1:0] srch_rd_addr = srch_rd_first ? srch_row_word : srch_cur_word + 1'b1;

  reg [WORD_W-1:0] srch_wr_word_next;

  always @* begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1)
    srch_wr_word_next[lane_index*Z_W+:Z_W] = srch_lane_new[lane_index];
  end

  always @(posedge clk) begin
    srch_wr_word <= srch_wr_word_next;
    if (srch_rd_fresh) srch_rd_hold <= srch_ram_rdata;
    if (srch_q_valid && srch_word_full) srch_carry <= srch_rd_cur[(LANES-1)*Z_W+:Z_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_rd_fresh <= 1'b0;
      srch_cur_word <= {ADDR_W{1'b0}};
      srch_lane <= 3'd0;
      srch_last_lane <= 3'd0;
      srch_wr_mask <= {LANES{1'b0}};
      srch_wr_pend <= 1'b0;
      srch_wr_addr <= {ADDR_W{1'b0}};
    end else if (srch_clear) begin
      srch_rd_fresh <= 1'b0;
      srch_cur_word <= {ADDR_W{1'b0}};
      srch_lane <= 3'd0;
      srch_last_lane <= 3'd0;
      srch_wr_mask <= {LANES{1'b0}};
      srch_wr_pend <= 1'b0;
      srch_wr_addr <= {ADDR_W{1'b0}};
    end else begin
      srch_rd_fresh <= srch_rd_req && !srch_ram_block;
      srch_wr_mask  <= (srch_wr_pend ? {LANES{1'b0}} : srch_wr_mask) | srch_lane_hit;
      srch_wr_pend  <= srch_q_valid && (srch_row_done || srch_word_full);
      if (srch_q_valid && (srch_row_done || srch_word_full)) srch_wr_addr <= srch_cur_word;
      if (srch_rd_first) begin
        srch_cur_word <= srch_row_word;
        srch_lane <= srch_row_lane;
        srch_last_lane <= (srch_nlog2 == NLOG2_N2) ? srch_row_lane :
                          (srch_nlog2 == NLOG2_N4) ? srch_row_lane + 3'd2 : srch_wide_last_lane;
      end else if (srch_q_valid && srch_word_full) begin
        srch_cur_word <= srch_cur_word + 1'b1;
        srch_lane <= 3'd0;
      end else if (srch_q_valid) begin
        srch_lane <= srch_lane + srch_written;
      end
    end
  end

  // aggregate out
  reg srch_rn_valid_r;
  reg [Q_W-1:0] srch_rn_r;

  always @(posedge clk) begin
    if (srch_rn_hit) srch_rn_r <= srch_rn_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) srch_rn_valid_r <= 1'b0;
    else srch_rn_valid_r <= srch_rn_hit && !srch_clear;
  end

  assign srch_rn_valid = srch_rn_valid_r;
  assign srch_rn = srch_rn_r;

  // RAM port, one access per cycle
  wire [WORD_W-1:0] srch_ram_wmask;
  genvar mask_lane;
  generate
    for (mask_lane = 0; mask_lane < LANES; mask_lane = mask_lane + 1) begin : g_mask
      assign srch_ram_wmask[mask_lane*Z_W+:Z_W] = {Z_W{srch_wr_mask[mask_lane]}};
    end
  endgenerate

  gb_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WORD_W),
      .ADDR_W(ADDR_W)
  ) u_chain_ram (
      .clk      (clk),
      .ram_cs   ((srch_rd_req || srch_wr_pend) && !srch_ram_block),
      .ram_we   (srch_wr_pend),
      .ram_addr (srch_wr_pend ? srch_wr_addr : srch_rd_addr),
      .ram_wdata(srch_wr_word),
      .ram_wmask(srch_ram_wmask),
      .ram_rdata(srch_ram_rdata)
  );

endmodule
