// Top level, small build: frame slot bits flipped after the CRC check and before the DMA reads the slot
`timescale 1ns / 1ps
`define GB_WATCHDOG 9000000
`define GB_MEM_SEED 16
`define GB_SEU_SEED 16
module tb_top_seu_buf_err_small;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"

  localparam int FRAME_LEN = 20;
  localparam int FLIPS = 3;

  // Flip one bit of the next offered frame's slot in the cycle it is offered.
  // Flips go to a header byte, a data byte and an FECF byte in turn.
  int flip_byte[FLIPS];
  logic [7:0] flip_mask[FLIPS];
  int flips_done = 0;
  int flips_checked = 0;
  bit arm = 1'b0;
  logic offered_q = 1'b0;

  always @(posedge clk) offered_q <= rst_n && dut.u_core.u_dma.fsy_frame_valid;

  task automatic flip_next_frame(int byte_index, int bit_index);
    int word;
    do @(posedge clk); while (!(dut.u_core.u_dma.fsy_frame_valid && !offered_q));
    @(negedge clk);
    word = (int'(dut.u_core.u_dma.fsy_frame_slot) << 8) | (byte_index / 4);
    `SEU_FLIP(dut.u_core.u_frame_sync.u_frame_buffer.g_flops.ram_array[word], 8 * (byte_index % 4) + bit_index);
    flip_byte[flips_done] = byte_index;
    flip_mask[flips_done] = 8'h1 << bit_index;
    $display("cycle %0d: slot %0d byte %0d bit %0d flipped", cycle, dut.u_core.u_dma.fsy_frame_slot, byte_index,
             bit_index);
    flips_done++;
  endtask

  // Drain the ring. A record with the buffer-error bit must be the next
  // flipped frame: the testbench puts its byte and status bit back and checks
  // it as any other record.
  task automatic drain_flipped(int ring);
    logic [31:0] wptr;
    apb.read(ring_reg(ring, REG_RING_WPTR), wptr);
    while (ring_rptr[ring] != wptr) begin
      logic [31:0] offset = ring_rptr[ring];
      logic [31:0] status = ring_word(ring, offset + 4);
      int len = int'(ring_word(ring, offset) & 32'hFFFF);
      if (status[FRAME_STATUS_BUF_ERROR]) begin
        if (flips_checked >= flips_done) begin
          fail($sformatf("record %0d has the buffer-error bit without a flip", ring_records[ring]));
        end else begin
          logic [31:0] status_addr = ring_base[ring] + ((offset + 4) % ring_size[ring]);
          logic [31:0] byte_addr = ring_base[ring] + ((offset + 8 + 32'(flip_byte[flips_checked])) % ring_size[ring]);
          mem.mem[status_addr+1] = mem.peek(status_addr + 1) & ~8'(1 << (FRAME_STATUS_BUF_ERROR - 8));
          mem.mem[byte_addr] = mem.peek(byte_addr) ^ flip_mask[flips_checked];
          $display("record %0d: buffer error for flip %0d", ring_records[ring], flips_checked);
          flips_checked++;
        end
      end
      check_record(ring, offset, ring);
      if (len < 8 || len > 1024) begin
        ring_rptr[ring] = wptr;
        break;
      end
      ring_rptr[ring] = (ring_rptr[ring] + 32'(gbm_rec_size(len))) % ring_size[ring];
    end
    apb.write(ring_reg(ring, REG_RING_RPTR), ring_rptr[ring]);
  endtask

  initial begin
    int link;
    int picks[FLIPS];
    logic [31:0] crc_before;
    logic [31:0] data;
    seu_status_t status;

    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 6, 161, 0);
    gbm_link_frames(link, 70);
    source[0] = make_source(link, 162, 3.0, -900.0, 515.0, 12, 6);
    source_on[0] = 1'b1;
    mem.aw_stall = 10;
    mem.w_stall = 10;

    hard_reset();
    seu_ring_setup(RING_CH0, 32'h4000_0000, 32'h0000_0200, link);
    channel_config(0, 12, FRAME_LEN, 6);
    apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_BUF_ERROR);
    dma_start();
    channel_start(0);
    collect(1, 2, 5000000);
    seu_expect_clean("before the flips");
    if (irq) fail("irq high before any buffer error");
    apb.read(ch_reg(0, REG_CH_CNT_CRC_FAIL), crc_before);
    seu_buf_err_allowed = 1'b1;

    picks[0] = int'(seu_rand(6));
    picks[1] = 6 + int'(seu_rand(FRAME_LEN - 8));
    picks[2] = FRAME_LEN - 2 + int'(seu_rand(2));
    for (int i = 0; i < FLIPS; i++) begin
      flip_next_frame(picks[i], int'(seu_rand(8)));
      repeat (3000) @(posedge clk);
      seu_read(status);
      if (status.buf_err_count !== 32'(i + 1))
        fail($sformatf("SEU_BUF_ERR_CNT %0d after flip %0d", status.buf_err_count, i));
      if (!status.irq_status[IRQ_BUF_ERROR]) fail($sformatf("no BUF_ERROR interrupt after flip %0d", i));
      if (!irq) fail($sformatf("irq low with BUF_ERROR enabled after flip %0d", i));
      if (status.parity !== 32'h0 || status.illegal !== 32'h0)
        fail($sformatf("other upset events after flip %0d, %s", i, seu_text(status)));
      apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_BUF_ERROR);
      repeat (20) @(posedge clk);
      if (irq) fail("irq stays high after the BUF_ERROR clear");
      drain_flipped(RING_CH0);
    end

    // later frames are clean, and frame sync saw no CRC failure
    repeat (300000) @(posedge clk);
    drain_flipped(RING_CH0);
    if (flips_checked != FLIPS)
      fail($sformatf("%0d of %0d flipped frames came with the buffer-error bit", flips_checked, FLIPS));
    apb.read(ch_reg(0, REG_CH_CNT_CRC_FAIL), data);
    if (data !== crc_before) fail("frame sync counted a CRC failure for a slot flipped after its check");
    check_gaps(0);
    seu_read(status);
    if (status.buf_err_count !== 32'(FLIPS)) fail($sformatf("SEU_BUF_ERR_CNT %0d at the end", status.buf_err_count));
    finish_test();
  end
endmodule
