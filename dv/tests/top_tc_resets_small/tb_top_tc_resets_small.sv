// Top level, small build: telecommand through a soft reset and a hard reset in mid-CLTU and a long AXI stall
`timescale 1ns / 1ps
`define GB_WATCHDOG 26000000
`define GB_MEM_SEED 18
module tb_top_tc_resets_small;
  `include "gb_top_env.svh"
  `include "gb_tc_env.svh"

  localparam logic [31:0] CH_ON = 32'h1 << CH_CTRL_ENABLE;
  localparam logic [31:0] CH_SRST = (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_SRST);

  // APB phases driven here, so that a transfer can follow a write without
  // an idle cycle and its wait states can be counted
  task automatic drive_setup(bit write, logic [11:0] addr, logic [31:0] wdata);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= write;
    apb.paddr <= addr;
    apb.pwdata <= write ? wdata : 32'h0;
    apb.pstrb <= write ? 4'hF : 4'h0;
    apb.pprot <= 3'b000;
  endtask

  task automatic access_phase(output logic [31:0] rdata, output bit slverr, output int waits);
    apb.penable <= 1'b1;
    waits = 0;
    @(posedge clk);
    while (apb.pready !== 1'b1 && waits < 100) begin
      waits++;
      @(posedge clk);
    end
    if (apb.pready !== 1'b1) fail($sformatf("no PREADY within 100 cycles at 0x%03h", apb.paddr));
    rdata = apb.prdata;
    slverr = apb.pslverr === 1'b1;
    apb.psel <= 1'b0;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b0;
  endtask

  // one transfer whose setup cycle starts at the next rising edge
  task automatic timed_transfer(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                                output bit slverr, output int waits);
    @(posedge clk);
    drive_setup(write, addr, wdata);
    @(posedge clk);
    access_phase(rdata, slverr, waits);
  endtask

  // a write, then a transfer whose setup cycle is the first cycle after the write's access cycle
  task automatic write_then_transfer(logic [11:0] first_addr, logic [31:0] first_data, bit write,
                                     logic [11:0] addr, output logic [31:0] rdata, output bit slverr,
                                     output int waits);
    logic [31:0] unused;
    bit first_error;
    int first_waits;
    timed_transfer(1'b1, first_addr, first_data, unused, first_error, first_waits);
    if (first_error || first_waits != 0)
      fail($sformatf("write of 0x%03h: PSLVERR %0b, %0d wait states", first_addr, first_error, first_waits));
    drive_setup(write, addr, 32'h0);
    @(posedge clk);
    access_phase(rdata, slverr, waits);
  endtask

  task automatic expect_wptr(logic [31:0] expected, string when);
    logic [31:0] wptr;
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), wptr);
    if (wptr != expected) fail($sformatf("%s: ring 0 write pointer 0x%0h, 0x%0h expected", when, wptr, expected));
  endtask

  initial begin
    int stream;
    bit reached;
    int first[8];
    logic [31:0] data;
    bit slverr;
    int waits;
    longint unsigned start;
    gb_tc_deliver_pkg::piece_t pieces[$];

    stream = gbt_stream_new();
    source[0] = make_tc_source(0, stream, 71, 5.0, 1700.0, 40.0, 12, 5);
    source_on[0] = 1'b1;
    mem.aw_stall = 20;
    mem.w_stall = 20;
    mem.b_delay_max = 6;

    hard_reset();
    tc_ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_2000);
    tc_config(0, 12, 1'b1, 1'b1, 1'b0);
    dma_start();
    channel_start(0);
    wait_tc_lock(0, 6000000, reached);
    if (!reached) tc_finish();

    // Soft reset just after piece 0 of a 200-codeblock CLTU is offered,
    // with the AXI slave stalled, so both slots are held: the open piece of
    // one codeblock closes with ABORT and the soft reset is acknowledged.
    void'(extend_stream(0));
    first[0] = send_cltu(0, 200 * 7, 501, 1'b1);
    gbt_idle(stream, 40);
    wait_accepted(0, 140);
    tc_poll_once();
    mem.aw_stall = 100;
    wait_accepted(0, 147);
    apb.write(ch_reg(0, REG_CH_CTRL), CH_SRST);
    start = cycle;
    do apb.read(ch_reg(0, REG_CH_STATUS), data); while (!data[CH_STATUS_SRST_ACK] && cycle - start < 1000);
    if (!data[CH_STATUS_SRST_ACK]) fail("no soft reset acknowledge within 1,000 cycles with the AXI slave stalled");
    $display("cycle %0d: soft reset acknowledged %0d cycles after the write, AXI stalled", cycle, cycle - start);
    repeat (20000) @(posedge clk);
    expect_wptr(ring_rptr[RING_CH0], "AXI stalled");
    mem.aw_stall = 20;
    tc_run(100000);

    // a read in the first cycle after the release takes no wait state
    write_then_transfer(ch_reg(0, REG_CH_CTRL), CH_ON, 1'b0, ch_reg(0, REG_CH_STATUS), data, slverr, waits);
    if (slverr || waits != 0)
      fail($sformatf("CH_STATUS read in the first cycle after the soft reset: PSLVERR %0b, %0d waits", slverr, waits));
    expect_cltu(0, 0, first[0], 200, TC_END_ABORT, 0, 147);
    if (gb_tc_deliver_pkg::cltu_model_cause(0, 0) != TC_END_ABORT)
      fail($sformatf("the model ends CLTU 0 with cause %0d in the soft reset, ABORT expected",
                     gb_tc_deliver_pkg::cltu_model_cause(0, 0)));
    expect_tc_counters(0, 1, 147, 0, 0, 0, 0);

    // A long AXI stall: the DMA reads the first CLTU's slot into its own
    // buffer and then waits, the next two CLTUs hold both slots, and the
    // three after them are abandoned at their first codeblock. The next
    // record shows the jump of the CLTU sequence number.
    wait_tc_lock(0, 8000000, reached);
    mem.aw_stall = 100;
    void'(extend_stream(0));
    first[1] = send_cltu(0, 14, 502, 1'b1);
    gbt_idle(stream, 40);
    first[2] = send_cltu(0, 14, 503, 1'b1);
    gbt_idle(stream, 40);
    first[3] = send_cltu(0, 7, 504, 1'b1);
    for (int k = 0; k < 3; k++) begin
      gbt_idle(stream, 40);
      void'(send_cltu(0, 7, 505 + k, 1'b1));
    end
    gbt_idle(stream, 40);
    apb.write(REG_IRQ_STATUS, 32'hFF_FFFF);
    wait_sent(0);
    expect_wptr(ring_rptr[RING_CH0], "a long AXI stall");
    apb.read(REG_IRQ_STATUS, data);
    if (!data[IRQ_DROP]) fail("no DROP interrupt for the abandoned CLTUs");
    expect_tc_counters(0, 7, 155, 0, 0, 3, 0);
    mem.aw_stall = 20;
    tc_run(100000);
    void'(extend_stream(0));
    first[4] = send_cltu(0, 21, 508, 1'b1);
    gbt_idle(stream, 40);
    wait_sent(0);
    expect_cltu(0, 1, first[1], 2, TC_END_TAIL);
    expect_cltu(0, 2, first[2], 2, TC_END_TAIL);
    expect_cltu(0, 3, first[3], 1, TC_END_TAIL);
    expect_cltu(0, 7, first[4], 3, TC_END_TAIL);
    if (gb_tc_deliver_pkg::cltu_records(0, 7, pieces) != 0 && pieces[0].status[TC_STATUS_CLTU_LSB+:4] != 4'd7)
      fail($sformatf("record after the abandoned CLTUs has status 0x%08h, CLTU number 7 expected", pieces[0].status));
    expect_tc_counters(0, 8, 158, 0, 0, 3, 0);

    // hard reset with a piece open
    void'(extend_stream(0));
    first[5] = send_cltu(0, 30 * 7, 509, 1'b1);
    gbt_idle(stream, 40);
    wait_accepted(0, 168);
    tc_check_now();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    timed_transfer(1'b0, REG_ID, 32'h0, data, slverr, waits);
    if (data !== REG_ID_VALUE || slverr || waits != 1)
      fail($sformatf("ID read in the first cycle after the hard reset: 0x%08h, PSLVERR %0b, %0d waits (1 expected)",
                     data, slverr, waits));
    expect_tc_counters(0, 0, 0, 0, 0, 0, 0);
    apb.expect_read(ch_reg(0, REG_CH_STATUS), 32'h0, 32'h0000_C007);

    // the decoder starts again from CLTU 0, on a new uplink
    stream = gbt_stream_new();
    source[0] = make_tc_source(0, stream, 73, 5.0, -2200.0, 800.0, 12, 9);
    tc_ring_setup(RING_CH0, 32'h9000_0000, 32'h0000_2000);
    tc_config(0, 12, 1'b1, 1'b1, 1'b0);
    dma_start();
    channel_start(0);
    wait_tc_lock(0, 8000000, reached);
    void'(extend_stream(0));
    first[6] = send_cltu(0, 14, 510, 1'b1);
    gbt_idle(stream, 40);
    wait_sent(0);
    expect_cltu(0, 0, first[6], 2, TC_END_TAIL);
    expect_tc_counters(0, 1, 2, 0, 0, 0, 0);
    tc_finish();
  end
endmodule
