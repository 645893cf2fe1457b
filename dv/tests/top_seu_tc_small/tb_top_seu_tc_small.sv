// Top level, small build: telecommand decoder upsets of the context state, the derandomizer copies, held codeblock bits and a piece in its slot
`timescale 1ns / 1ps
`define GB_WATCHDOG 18000000
`define GB_MEM_SEED 19
module tb_top_seu_tc_small;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"
  `include "gb_tc_env.svh"

  // the DMA's offers, to find the cycle a piece is handed over
  logic offered_q = 1'b0;
  always @(posedge clk) offered_q <= rst_n && dut.u_core.u_dma.fsy_frame_valid;

  // one bit of the next offered slot, in the cycle it is offered
  task automatic flip_offered_slot(int octet, int bit_index);
    int word;
    do @(posedge clk); while (!(dut.u_core.u_dma.fsy_frame_valid && !offered_q));
    @(negedge clk);
    word = (int'(dut.u_core.u_dma.fsy_frame_slot) << 8) | (octet / 4);
    `SEU_FLIP(dut.u_core.u_frame_sync.u_frame_buffer.g_flops.ram_array[word], 8 * (octet % 4) + bit_index);
    $display("cycle %0d: slot %0d octet %0d bit %0d flipped", cycle, dut.u_core.u_dma.fsy_frame_slot, octet,
             bit_index);
  endtask

  // one datapath upset of the decoder, made in the first cycle that suits it
  task automatic datapath_upset(int kind, int copy = 0, int bit_index = 0);
    int previous = gb_tc_upset_pkg::datapath_done;
    gb_tc_upset_pkg::derand_copy = copy;
    gb_tc_upset_pkg::derand_bit = bit_index;
    gb_tc_upset_pkg::datapath_request = kind;
    wait (gb_tc_upset_pkg::datapath_done != previous);
    case (kind)
      gb_tc_upset_pkg::HELD_BEFORE_B63:
        $display("cycle %0d: held bit flipped with %0d bits of the codeblock taken", cycle,
                 gb_tc_upset_pkg::flip_count);
      gb_tc_upset_pkg::HELD_IN_JOB:
        $display("cycle %0d: held bit flipped at step %0d of the second pass", cycle, gb_tc_upset_pkg::flip_step);
      default:
        $display("cycle %0d: derandomizer copy %0d bit %0d flipped at step %0d of the second pass", cycle, copy,
                 bit_index, gb_tc_upset_pkg::flip_step);
    endcase
  endtask

  // the upset status left by the slot upset, and nothing new
  task automatic expect_one_buffer_error(string when);
    seu_status_t status;
    seu_read(status);
    if (status.buf_err_count !== 32'd1 || status.illegal !== 32'h0 || status.parity !== 32'h0)
      fail($sformatf("%s: %s, only the earlier buffer error expected", when, seu_text(status)));
  endtask

  initial begin
    int stream;
    bit reached;
    int first[7];
    seu_status_t status;
    gb_tc_deliver_pkg::piece_t pieces[$];
    int state;
    bit left_track;

    stream = gbt_stream_new();
    source[0] = make_tc_source(0, stream, 81, 5.0, -900.0, 512.5, 12, 8);
    source_on[0] = 1'b1;
    mem.aw_stall = 20;
    mem.w_stall = 20;

    hard_reset();
    tc_ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_2000);
    seu_ring_on[RING_CH0] = 1'b1;
    tc_config(0, 12, 1'b1, 1'b1, 1'b0);
    dma_start();
    channel_start(0);
    wait_tc_lock(0, 6000000, reached);
    if (!reached) tc_finish();
    void'(extend_stream(0));
    first[0] = send_cltu(0, 28, 601, 1'b1);
    gbt_idle(stream, 40);
    wait_sent(0);
    seu_expect_clean("before the upset");

    // one bit of the context state, right after the 20th codeblock of a
    // 60-codeblock CLTU joined its piece
    void'(extend_stream(0));
    first[1] = send_cltu(0, 60 * 7, 602, 1'b1);
    gbt_idle(stream, 40);
    wait_accepted(0, 4 + 20);
    seu_allowed_units[SEU_UNIT_TC] = 1'b1;
    gb_tc_deliver_pkg::upset_allowed[0] = 1'b1;
    gb_tc_upset_pkg::state_bit = 0;
    gb_tc_upset_pkg::state_request = 0;
    wait (gb_tc_upset_pkg::done == 1);
    left_track = 1'b0;
    for (int k = 0; k < 30; k++) begin
      tc_run(1000, 1000);
      channel_state(0, state);
      if (state != TC_STATE_TRACK) left_track = 1'b1;
    end
    gb_tc_deliver_pkg::upset_allowed[0] = 1'b0;
    if (!left_track) fail("the channel stayed in TRACK after the decoder's fault");
    if (gb_tc_deliver_pkg::seen_faults[0] != 1)
      fail($sformatf("%0d cycles of tc_fault for one upset", gb_tc_deliver_pkg::seen_faults[0]));
    seu_expect_illegal(SEU_UNIT_TC, 1, "context state upset");
    expect_cltu(0, 1, first[1], 60, TC_END_UPSET, 0, 20);

    // the channel acquires again and decodes
    seu_clear_illegal("after the context upset");
    wait_tc_lock(0, 8000000, reached);
    void'(extend_stream(0));
    first[2] = send_cltu(0, 21, 603, 1'b1);
    gbt_flip(stream, codeblock_bit(0, first[2] + 1, 5));
    gbt_idle(stream, 40);
    wait_sent(0);
    expect_cltu(0, 0, first[0], 4, TC_END_TAIL);
    expect_cltu(0, 2, first[2], 3, TC_END_TAIL, 1);
    seu_expect_clean("after the recovery", 1);

    // An octet of a piece upset in its slot after the decoder formed the
    // CRC reaches memory with the buffer-error bit, never as good.
    seu_buf_err_allowed = 1'b1;
    gb_tc_deliver_pkg::buffer_error_allowed[0] = 1'b1;
    void'(extend_stream(0));
    first[3] = send_cltu(0, 21, 604, 1'b1);
    gbt_idle(stream, 40);
    flip_offered_slot(9, 3);
    wait_sent(0);
    seu_read(status);
    if (status.buf_err_count !== 32'd1 || !status.irq_status[IRQ_BUF_ERROR] || status.illegal !== 32'h0 ||
        status.parity !== 32'h0)
      fail($sformatf("after the slot upset: %s, one buffer error expected", seu_text(status)));
    if (gb_tc_deliver_pkg::cltu_records(0, 3, pieces) != 1 || !pieces[0].status[TC_STATUS_BUF_ERROR])
      fail("the piece upset in its slot did not reach memory with the buffer-error bit");
    else
      for (int k = 0; k < 21; k++)
        if (int'(pieces[0].octets[k]) != (gbt_sent_octet(stream, first[3] + k / 7, k % 7) ^ (k == 9 ? 8 : 0)))
          fail($sformatf("octet %0d of the upset piece is 0x%02h", k, pieces[0].octets[k]));
    expect_tc_counters(0, 4, 30, 1, 0, 0, 0);
    seu_buf_err_allowed = 1'b0;
    gb_tc_deliver_pkg::buffer_error_allowed[0] = 1'b0;

    // One bit of each derandomizer copy, in the second passes of codeblocks
    // 1, 3 and 5 of a CLTU. The vote hides each of them.
    void'(extend_stream(0));
    first[4] = send_cltu(0, 9 * 7, 605, 1'b1);
    gbt_idle(stream, 40);
    for (int copy = 0; copy < 3; copy++) begin
      wait_accepted(0, 30 + 2 * copy + 1);
      datapath_upset(gb_tc_upset_pkg::DERAND_COPY, copy, 3 * copy + 1);
    end
    wait_sent(0);
    if (gb_tc_upset_pkg::copies_left_apart != 0)
      fail($sformatf("derandomizer copies still apart one edge after %0d of the upsets",
                     gb_tc_upset_pkg::copies_left_apart));
    expect_cltu(0, 4, first[4], 9, TC_END_TAIL);
    expect_tc_counters(0, 5, 39, 1, 0, 0, 0);
    expect_one_buffer_error("after the derandomizer upsets");

    // A held bit flipped before the codeblock's last bit is a channel
    // error, which SEC mode corrects.
    void'(extend_stream(0));
    first[5] = send_cltu(0, 6 * 7, 606, 1'b1);
    gbt_idle(stream, 40);
    wait_accepted(0, 39 + 2);
    datapath_upset(gb_tc_upset_pkg::HELD_BEFORE_B63);
    wait_sent(0);
    expect_cltu(0, 5, first[5], 6, TC_END_TAIL, 1);
    expect_tc_counters(0, 6, 45, 2, 0, 0, 0);
    expect_one_buffer_error("after the held bit upset before b63");

    // A held bit flipped in the second pass makes the two syndromes differ,
    // so the check rejects codeblock 2 and ends the CLTU.
    void'(extend_stream(0));
    first[6] = send_cltu(0, 6 * 7, 607, 1'b1);
    gbt_idle(stream, 40);
    wait_accepted(0, 45 + 2);
    datapath_upset(gb_tc_upset_pkg::HELD_IN_JOB);
    wait_sent(0);
    if (gb_tc_deliver_pkg::check_rejects[0] != 1)
      fail($sformatf("%0d codeblocks rejected in the check after the held bit upset in the job",
                     gb_tc_deliver_pkg::check_rejects[0]));
    expect_cltu(0, 6, first[6], 6, TC_END_REJECT, 0, 2);
    expect_tc_counters(0, 7, 47, 2, 1, 0, 0);
    expect_one_buffer_error("after the held bit upset in the job");
    tc_finish();
  end
endmodule
