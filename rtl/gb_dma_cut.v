// Burst cutting of the DMA. From the ring offset and the words left of the
// record, it gives the length of the next burst, cut at 16 beats, at a 4 KB
// boundary, at the end of the ring and, for a frame, at the end of the
// payload run, then checks the burst against the ring and gives the offset
// of the burst after it. After a frame's payload run that offset is the
// record start, where the two header words go.
module gb_dma_cut (
    input wire [29:0] aw_offset_q,
    input wire [8:0] aw_words_left,
    input wire rec_is_frame,
    input wire [31:0] rec_record_bytes,
    input wire [31:0] aw_base,
    input wire [31:0] aw_size,
    input wire [31:0] aw_record_end,
    output reg [4:0] aw_pick,
    output wire aw_in_range,
    output wire [29:0] aw_addr_words,
    output wire [29:0] aw_offset_step
);

  localparam ADDR_W = 32;
  localparam PTR_W = 30;
  localparam WORDS_W = 9;
  localparam LEN_W = 5;
  localparam BURST_MAX = 16;
  localparam [WORDS_W-1:0] HEADER_WORDS = 9'd2;

  wire [ADDR_W-1:0] aw_offset = {aw_offset_q, 2'b00};
  wire [ADDR_W-1:0] aw_next_addr = aw_base + aw_offset;
  wire [10:0] aw_to_page = 11'd1024 - {1'b0, aw_next_addr[11:2]};
  wire [ADDR_W-1:0] aw_to_end = (aw_size - aw_offset) >> 2;

  // the run of the record that the next burst belongs to
  wire aw_payload = rec_is_frame && aw_words_left > HEADER_WORDS;
  wire [WORDS_W-1:0] aw_span = aw_payload ? aw_words_left - HEADER_WORDS : aw_words_left;

  always @(*) begin
    aw_pick = BURST_MAX[LEN_W-1:0];
    if ({{(ADDR_W - WORDS_W) {1'b0}}, aw_span} < {{(ADDR_W - LEN_W) {1'b0}}, aw_pick}) begin
      aw_pick = aw_span[LEN_W-1:0];
    end
    if ({21'd0, aw_to_page} < {{(ADDR_W - LEN_W) {1'b0}}, aw_pick}) begin
      aw_pick = aw_to_page[LEN_W-1:0];
    end
    if (aw_to_end < {{(ADDR_W - LEN_W) {1'b0}}, aw_pick}) begin
      aw_pick = aw_to_end[LEN_W-1:0];
    end
  end

  // range check of the burst against its ring, before AW
  wire [ADDR_W:0] aw_burst_end = {1'b0, aw_offset} + {{(ADDR_W - LEN_W - 1) {1'b0}}, aw_pick, 2'b00};
  assign aw_in_range = aw_pick != {LEN_W{1'b0}} && aw_offset < aw_size &&
      aw_burst_end <= {1'b0, aw_size};

  // offset of the next burst: on in the run, wrapped at the ring end, or the
  // record start once a frame's payload run is issued
  wire [ADDR_W-1:0] aw_offset_after = aw_offset + {{(ADDR_W - LEN_W - 2) {1'b0}}, aw_pick, 2'b00};
  wire [ADDR_W:0] aw_head_diff = {1'b0, aw_record_end} - {1'b0, rec_record_bytes};
  wire [ADDR_W-1:0] aw_head_offset = aw_head_diff[ADDR_W] ? aw_head_diff[ADDR_W-1:0] + aw_size :
      aw_head_diff[ADDR_W-1:0];
  wire aw_to_head = aw_payload && (aw_words_left - {{(WORDS_W - LEN_W) {1'b0}}, aw_pick} == HEADER_WORDS);

  assign aw_addr_words = aw_next_addr[ADDR_W-1:2];
  assign aw_offset_step = aw_to_head ? aw_head_offset[ADDR_W-1:2] :
      (aw_offset_after == aw_size) ? {PTR_W{1'b0}} : aw_offset_after[ADDR_W-1:2];

  // Offsets and addresses are word aligned, so their two low bits are dropped.
  // verilator lint_off UNUSEDSIGNAL
  wire [3:0] word_low_unused = {aw_next_addr[1:0], aw_head_offset[1:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
