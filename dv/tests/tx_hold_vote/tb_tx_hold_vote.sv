// Upsets of the return link's held-rate copies while it freewheels before any slaving
`timescale 1ns / 1ps
module tb_tx_hold_vote;

  localparam int WATCHDOG = 200000;
  localparam logic [31:0] CODE_FCW = 32'h0997_3333;
  localparam logic [63:0] FRAC_ONE = 64'h1_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.1 clk = ~clk;

  logic [4:0] reg_tx_ctrl = 5'b00001;
  logic [31:0] tx_status;
  logic tx_wr_ready, tx_frame_boundary, tx_evt_frame, tx_evt_idle, tx_evt_slot_free;
  logic tx_chip_on, tx_chip_neg;
  logic [9:0] tx_code_chip;
  logic [31:0] tx_code_frac, tx_code_epoch;
  logic tx_slaved, tx_illegal;
  int errors = 0;
  int checks = 0;

  gb_tx_mod dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_tx_ctrl(reg_tx_ctrl),
      .reg_tx_sf(15'd12),
      .reg_tx_frame_len(11'd16),
      .reg_tx_code_taps(32'h03A6_0204),
      .reg_tx_code_init(32'h0155_03FF),
      .reg_code_fcw(CODE_FCW),
      .reg_tx_wr_valid(1'b0),
      .reg_tx_wr_data(32'd0),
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
      .tx_chip_on(tx_chip_on),
      .tx_chip_neg(tx_chip_neg),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .tx_illegal(tx_illegal)
  );

  // freewheel at the nominal rate: the phase moves by exactly the code FCW
  task automatic check_steps(int count);
    logic [63:0] phase_before, phase_after, expected;
    repeat (count) begin
      phase_before = {22'd0, tx_code_chip, tx_code_frac};
      @(negedge clk);
      phase_after = {22'd0, tx_code_chip, tx_code_frac};
      expected = phase_before + {32'd0, CODE_FCW};
      if (expected >= 64'd1023 * FRAC_ONE) expected -= 64'd1023 * FRAC_ONE;
      checks++;
      if (phase_after !== expected) begin
        errors++;
        if (errors < 10) $error("code phase %h, expected %h", phase_after, expected);
      end
    end
  endtask

  // one copy of the held valid flag set between two clock edges
  task automatic flip_valid(int copy);
    case (copy)
      0: dut.u_code.u_tx_hold_valid.copy0 = 1'b1;
      1: dut.u_code.u_tx_hold_valid.copy1 = 1'b1;
      default: dut.u_code.u_tx_hold_valid.copy2 = 1'b1;
    endcase
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    check_steps(2000);
    for (int copy = 0; copy < 3; copy++) begin
      flip_valid(copy);
      check_steps(3000);
      if (tx_slaved) begin
        errors++;
        $error("slaved flag set without a slave channel");
      end
    end
    $display("phase steps checked %0d", checks);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
