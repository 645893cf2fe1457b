// Measurement latch against the reference model
`timescale 1ns / 1ps
module tb_meas_latch;
  import gb_meas_ref_pkg::*;

  localparam int WATCHDOG = 200000;
  localparam real PERIOD_NS = 10.0;
  localparam real PIN_PHASES[9] = '{0.01, 0.5, 1.7, 3.3, 5.0, 6.1, 8.4, 9.5, 9.99};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] reg_meas_ctrl = 2'b00;
  logic [31:0] reg_meas_period = 32'd81920;
  logic reg_meas_trig = 1'b0;
  logic core_meas_trig = 1'b0;
  logic [63:0] trk_code_epoch = '0;
  logic [19:0] trk_code_chip = '0;
  logic [63:0] trk_code_frac = '0;
  logic [127:0] ddc_dop_phase = '0;
  logic [63:0] ddc_doppler_fcw = '0;
  logic [5:0] seq_state = '0;
  logic [1:0] seq_srst = '0;
  logic [1:0] loop_code_lock = '0;
  logic [1:0] loop_carr_lock = '0;
  logic [1:0] fsy_lock = '0;
  logic [9:0] tx_code_chip = '0;
  logic [31:0] tx_code_frac = '0;
  logic [31:0] tx_code_epoch = '0;
  logic tx_slaved = 1'b0;
  logic [31:0] car_phase = '0;
  logic [31:0] car_src_word = '0;
  logic [11:0] car_residue = '0;
  logic car_follow = 1'b0;
  logic car_pending = 1'b0;
  logic reg_coh_en = 1'b0;
  logic reg_coh_ch = 1'b0;
  logic dma_meas_ready = 1'b0;
  logic meas_pin = 1'b0;
  wire pin_sync;

  wire rec_valid[3];
  wire [32*WORDS-1:0] rec_data[3];
  wire [32*WORDS-1:0] snapshot[3];
  wire [15:0] seq[3];
  wire [31:0] drop_count[3];
  wire evt_record[3];
  wire evt_drop[3];
  wire illegal[3];

  longint unsigned cycle = 0;
  int unsigned rng = 32'h1234_5679;
  int unsigned errors = 0;

  always #(PERIOD_NS / 2) clk = ~clk;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // two channels, one channel, and one channel behind the pin synchronizer
  gb_meas #(
      .NCH(2)
  ) dut_two (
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
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .car_phase(car_phase),
      .car_src_word(car_src_word),
      .car_residue(car_residue),
      .car_follow(car_follow),
      .car_pending(car_pending),
      .reg_coh_en(reg_coh_en),
      .reg_coh_ch(reg_coh_ch),
      .meas_rec_valid(rec_valid[0]),
      .meas_rec_data(rec_data[0]),
      .dma_meas_ready(dma_meas_ready),
      .meas_snapshot(snapshot[0]),
      .meas_seq(seq[0]),
      .meas_drop_count(drop_count[0]),
      .meas_evt_record(evt_record[0]),
      .meas_evt_drop(evt_drop[0]),
      .meas_illegal(illegal[0])
  );

  gb_meas #(
      .NCH(1)
  ) dut_one (
      .clk(clk),
      .rst_n(rst_n),
      .reg_meas_ctrl(reg_meas_ctrl),
      .reg_meas_period(reg_meas_period),
      .reg_meas_trig(reg_meas_trig),
      .core_meas_trig(core_meas_trig),
      .trk_code_epoch(trk_code_epoch[31:0]),
      .trk_code_chip(trk_code_chip[9:0]),
      .trk_code_frac(trk_code_frac[31:0]),
      .ddc_dop_phase(ddc_dop_phase[63:0]),
      .ddc_doppler_fcw(ddc_doppler_fcw[31:0]),
      .seq_state(seq_state[2:0]),
      .seq_srst(seq_srst[0]),
      .loop_code_lock(loop_code_lock[0]),
      .loop_carr_lock(loop_carr_lock[0]),
      .fsy_lock(fsy_lock[0]),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .car_phase(car_phase),
      .car_src_word(car_src_word),
      .car_residue(car_residue),
      .car_follow(car_follow),
      .car_pending(car_pending),
      .reg_coh_en(reg_coh_en),
      .reg_coh_ch(reg_coh_ch),
      .meas_rec_valid(rec_valid[1]),
      .meas_rec_data(rec_data[1]),
      .dma_meas_ready(dma_meas_ready),
      .meas_snapshot(snapshot[1]),
      .meas_seq(seq[1]),
      .meas_drop_count(drop_count[1]),
      .meas_evt_record(evt_record[1]),
      .meas_evt_drop(evt_drop[1]),
      .meas_illegal(illegal[1])
  );

  gb_sync #(
      .WIDTH(1)
  ) pin_sync_flops (
      .clk(clk),
      .rst_n(rst_n),
      .sync_d(meas_pin),
      .sync_q(pin_sync)
  );

  gb_meas #(
      .NCH(1)
  ) dut_pin (
      .clk(clk),
      .rst_n(rst_n),
      .reg_meas_ctrl(2'b10),
      .reg_meas_period(32'd0),
      .reg_meas_trig(1'b0),
      .core_meas_trig(pin_sync),
      .trk_code_epoch(trk_code_epoch[31:0]),
      .trk_code_chip(trk_code_chip[9:0]),
      .trk_code_frac(trk_code_frac[31:0]),
      .ddc_dop_phase(ddc_dop_phase[63:0]),
      .ddc_doppler_fcw(ddc_doppler_fcw[31:0]),
      .seq_state(seq_state[2:0]),
      .seq_srst(seq_srst[0]),
      .loop_code_lock(loop_code_lock[0]),
      .loop_carr_lock(loop_carr_lock[0]),
      .fsy_lock(fsy_lock[0]),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .car_phase(car_phase),
      .car_src_word(car_src_word),
      .car_residue(car_residue),
      .car_follow(car_follow),
      .car_pending(car_pending),
      .reg_coh_en(reg_coh_en),
      .reg_coh_ch(reg_coh_ch),
      .meas_rec_valid(rec_valid[2]),
      .meas_rec_data(rec_data[2]),
      .dma_meas_ready(1'b1),
      .meas_snapshot(snapshot[2]),
      .meas_seq(seq[2]),
      .meas_drop_count(drop_count[2]),
      .meas_evt_record(evt_record[2]),
      .meas_evt_drop(evt_drop[2]),
      .meas_illegal(illegal[2])
  );

  // the model follows each instance from its own ports
  gb_meas_ref_probe #(
      .NCH(2)
  ) probe_two (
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
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .car_phase(car_phase),
      .car_src_word(car_src_word),
      .car_residue(car_residue),
      .car_follow(car_follow),
      .car_pending(car_pending),
      .reg_coh_en(reg_coh_en),
      .reg_coh_ch(reg_coh_ch),
      .meas_rec_valid(rec_valid[0]),
      .meas_rec_data(rec_data[0]),
      .dma_meas_ready(dma_meas_ready),
      .meas_snapshot(snapshot[0]),
      .meas_seq(seq[0]),
      .meas_drop_count(drop_count[0]),
      .meas_evt_record(evt_record[0]),
      .meas_evt_drop(evt_drop[0]),
      .meas_illegal(illegal[0])
  );

  gb_meas_ref_probe #(
      .NCH(1)
  ) probe_one (
      .clk(clk),
      .rst_n(rst_n),
      .reg_meas_ctrl(reg_meas_ctrl),
      .reg_meas_period(reg_meas_period),
      .reg_meas_trig(reg_meas_trig),
      .core_meas_trig(core_meas_trig),
      .trk_code_epoch(trk_code_epoch[31:0]),
      .trk_code_chip(trk_code_chip[9:0]),
      .trk_code_frac(trk_code_frac[31:0]),
      .ddc_dop_phase(ddc_dop_phase[63:0]),
      .ddc_doppler_fcw(ddc_doppler_fcw[31:0]),
      .seq_state(seq_state[2:0]),
      .seq_srst(seq_srst[0]),
      .loop_code_lock(loop_code_lock[0]),
      .loop_carr_lock(loop_carr_lock[0]),
      .fsy_lock(fsy_lock[0]),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .car_phase(car_phase),
      .car_src_word(car_src_word),
      .car_residue(car_residue),
      .car_follow(car_follow),
      .car_pending(car_pending),
      .reg_coh_en(reg_coh_en),
      .reg_coh_ch(reg_coh_ch),
      .meas_rec_valid(rec_valid[1]),
      .meas_rec_data(rec_data[1]),
      .dma_meas_ready(dma_meas_ready),
      .meas_snapshot(snapshot[1]),
      .meas_seq(seq[1]),
      .meas_drop_count(drop_count[1]),
      .meas_evt_record(evt_record[1]),
      .meas_evt_drop(evt_drop[1]),
      .meas_illegal(illegal[1])
  );

  gb_meas_ref_probe #(
      .NCH(1)
  ) probe_pin (
      .clk(clk),
      .rst_n(rst_n),
      .reg_meas_ctrl(2'b10),
      .reg_meas_period(32'd0),
      .reg_meas_trig(1'b0),
      .core_meas_trig(pin_sync),
      .trk_code_epoch(trk_code_epoch[31:0]),
      .trk_code_chip(trk_code_chip[9:0]),
      .trk_code_frac(trk_code_frac[31:0]),
      .ddc_dop_phase(ddc_dop_phase[63:0]),
      .ddc_doppler_fcw(ddc_doppler_fcw[31:0]),
      .seq_state(seq_state[2:0]),
      .seq_srst(seq_srst[0]),
      .loop_code_lock(loop_code_lock[0]),
      .loop_carr_lock(loop_carr_lock[0]),
      .fsy_lock(fsy_lock[0]),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .car_phase(car_phase),
      .car_src_word(car_src_word),
      .car_residue(car_residue),
      .car_follow(car_follow),
      .car_pending(car_pending),
      .reg_coh_en(reg_coh_en),
      .reg_coh_ch(reg_coh_ch),
      .meas_rec_valid(rec_valid[2]),
      .meas_rec_data(rec_data[2]),
      .dma_meas_ready(1'b1),
      .meas_snapshot(snapshot[2]),
      .meas_seq(seq[2]),
      .meas_drop_count(drop_count[2]),
      .meas_evt_record(evt_record[2]),
      .meas_evt_drop(evt_drop[2]),
      .meas_illegal(illegal[2])
  );

  // cycle s ends with the s-th rising edge at which rst_n is high
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // new random phases and flags every cycle, so a field latched one cycle
  // early or late never matches by chance
  int unsigned ready_percent = 100;
  int unsigned srst_percent = 0;
  bit random_locks = 1'b1;

  always @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      trk_code_epoch[32*c+:32] <= rnd();
      trk_code_chip[10*c+:10] <= 10'(rnd() % 1023);
      trk_code_frac[32*c+:32] <= rnd();
      ddc_dop_phase[64*c+:64] <= {rnd(), rnd()};
      ddc_doppler_fcw[32*c+:32] <= rnd();
      seq_state[3*c+:3] <= 3'(rnd() % 7);
      if (random_locks) begin
        loop_code_lock[c] <= chance(50);
        loop_carr_lock[c] <= chance(50);
        fsy_lock[c] <= chance(50);
      end
      if (srst_percent != 0 && chance(srst_percent)) seq_srst[c] <= ~seq_srst[c];
    end
    tx_code_chip <= 10'(rnd() % 1023);
    tx_code_frac <= rnd();
    tx_code_epoch <= rnd();
    tx_slaved <= chance(50);
    car_phase <= rnd();
    car_src_word <= rnd();
    car_residue <= 12'(rnd());
    car_follow <= chance(50);
    car_pending <= chance(50);
    reg_coh_en <= chance(50);
    reg_coh_ch <= chance(50);
    dma_meas_ready <= chance(ready_percent);
  end

  // Carrier words of the records of both register-trigger instances against
  // the carrier inputs of the take cycle, apart from the model. The channel
  // bit reads 0 in the one-channel latch.
  logic [31:0] car_take[3];
  int car_checked = 0;

  function automatic logic [31:0] car_state_word(bit two_channels);
    return {reg_coh_en, car_follow, car_pending, reg_coh_ch & two_channels, 16'd0, car_residue};
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < 2; d++) begin
        if (evt_record[d] === 1'b1) begin
          logic [31:0] state_word;
          car_checked++;
          state_word = d == 0 ? car_take[2] : {car_take[2][31:29], 1'b0, car_take[2][27:0]};
          if (snapshot[d][32*16+:32] !== car_take[0] || snapshot[d][32*17+:32] !== car_take[1] ||
              snapshot[d][32*18+:32] !== state_word)
            fail($sformatf("latch %0d, cycle %0d: carrier words %08h %08h %08h, take cycle %08h %08h %08h", d,
                           cycle, snapshot[d][32*16+:32], snapshot[d][32*17+:32], snapshot[d][32*18+:32],
                           car_take[0], car_take[1], state_word));
        end
      end
    end
    car_take[0] <= car_phase;
    car_take[1] <= car_src_word;
    car_take[2] <= car_state_word(1'b1);
  end

  // watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG);
  end

  task automatic hard_reset(int cycles);
    #(PERIOD_NS * 0.3);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(PERIOD_NS * 0.3);
    rst_n = 1'b1;
  endtask

  // register trigger pulses with the given chance per cycle
  task automatic random_register_triggers(int cycles, int unsigned percent);
    repeat (cycles) begin
      @(posedge clk);
      reg_meas_trig <= chance(percent);
    end
    @(posedge clk);
    reg_meas_trig <= 1'b0;
  endtask

  // the synchronized pin level held for runs of random length
  task automatic random_external_level(int cycles, int unsigned longest);
    int run = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (run == 0) begin
        core_meas_trig <= ~core_meas_trig;
        run = 1 + int'(rnd() % longest);
      end
      run--;
    end
  endtask

  // A pin pulse that rises at a fraction of the clock period before a
  // rising edge. The edge ending cycle m is the first to see it high, so
  // the record must latch sample m + 3.
  task automatic pin_pulse(real before_edge_ns, output bit checked);
    longint unsigned m;
    longint unsigned seen;
    @(posedge clk);
    #(PERIOD_NS - before_edge_ns);
    meas_pin = 1'b1;
    @(posedge clk);
    m = cycle;
    repeat (3) @(posedge clk);
    #(PERIOD_NS * 0.45);
    meas_pin = 1'b0;
    checked = 1'b0;
    repeat (8) begin
      @(posedge clk);
      if (evt_record[2] === 1'b1) begin
        seen = {16'(snapshot[2][47:32]), snapshot[2][31:0]};
        checked = 1'b1;
        if (seen != m + 3)
          fail($sformatf("pin rising %0.2f ns before the edge that ends cycle %0d: record of sample %0d, %0d expected",
                         before_edge_ns, m, seen, m + 3));
        if (!snapshot[2][32+17] || snapshot[2][32+16] || snapshot[2][32+18])
          fail($sformatf("pin record with sources 0x%0h", snapshot[2][32+16+:3]));
      end
    end
    if (!checked) fail($sformatf("pin rising %0.2f ns before an edge took no record", before_edge_ns));
    repeat (4) @(posedge clk);
  endtask

  // One bit of one copy of a voted register flipped between two edges, in
  // both register-trigger instances. The model knows nothing of it, so any
  // record, snapshot, count or event it changes is a mismatch.
  int upsets_done = 0;

  task automatic upset_copies(int count);
    int unsigned reg_pick;
    int unsigned copy;
    int unsigned bit_pick;
    repeat (count) begin
      repeat (2 + rnd() % 40) @(posedge clk);
      @(negedge clk);
      reg_pick = rnd() % 4;
      copy = rnd() % 3;
      bit_pick = rnd();
      case (reg_pick)
        0: begin
          bit_pick = bit_pick % 16;
          case (copy)
            0: dut_two.u_meas_seq_count.copy0[bit_pick] = ~dut_two.u_meas_seq_count.copy0[bit_pick];
            1: dut_two.u_meas_seq_count.copy1[bit_pick] = ~dut_two.u_meas_seq_count.copy1[bit_pick];
            default: dut_two.u_meas_seq_count.copy2[bit_pick] = ~dut_two.u_meas_seq_count.copy2[bit_pick];
          endcase
          dut_one.u_meas_seq_count.copy1[bit_pick] = ~dut_one.u_meas_seq_count.copy1[bit_pick];
        end
        1: begin
          bit_pick = bit_pick % 32;
          case (copy)
            0: dut_two.u_meas_drop_total.copy0[bit_pick] = ~dut_two.u_meas_drop_total.copy0[bit_pick];
            1: dut_two.u_meas_drop_total.copy1[bit_pick] = ~dut_two.u_meas_drop_total.copy1[bit_pick];
            default: dut_two.u_meas_drop_total.copy2[bit_pick] = ~dut_two.u_meas_drop_total.copy2[bit_pick];
          endcase
          dut_one.u_meas_drop_total.copy2[bit_pick] = ~dut_one.u_meas_drop_total.copy2[bit_pick];
        end
        2: begin
          bit_pick = bit_pick % 2;
          case (copy)
            0: dut_two.u_meas_queue_head.copy0[bit_pick] = ~dut_two.u_meas_queue_head.copy0[bit_pick];
            1: dut_two.u_meas_queue_head.copy1[bit_pick] = ~dut_two.u_meas_queue_head.copy1[bit_pick];
            default: dut_two.u_meas_queue_head.copy2[bit_pick] = ~dut_two.u_meas_queue_head.copy2[bit_pick];
          endcase
          dut_one.u_meas_queue_head.copy0[bit_pick] = ~dut_one.u_meas_queue_head.copy0[bit_pick];
        end
        default: begin
          bit_pick = bit_pick % 2;
          case (copy)
            0: dut_two.u_meas_queue_tail.copy0[bit_pick] = ~dut_two.u_meas_queue_tail.copy0[bit_pick];
            1: dut_two.u_meas_queue_tail.copy1[bit_pick] = ~dut_two.u_meas_queue_tail.copy1[bit_pick];
            default: dut_two.u_meas_queue_tail.copy2[bit_pick] = ~dut_two.u_meas_queue_tail.copy2[bit_pick];
          endcase
          dut_one.u_meas_queue_tail.copy1[bit_pick] = ~dut_one.u_meas_queue_tail.copy1[bit_pick];
        end
      endcase
      upsets_done++;
    end
  endtask

  initial begin
    bit checked;
    longint unsigned mark;
    int two;
    #1;
    two = probe_two.id;

    // first cycle after reset: a register trigger already waiting
    reg_meas_trig = 1'b1;
    hard_reset(5);
    @(posedge clk);
    @(negedge clk);
    reg_meas_trig = 1'b0;
    repeat (4) @(posedge clk);
    if (meas_records[two] != 1) fail($sformatf("%0d records after a trigger in cycle 0, 1 expected",
                                                meas_records[two]));

    // register triggers with the DMA ready most of the time
    ready_percent = 70;
    random_register_triggers(3000, 3);

    // periodic epochs, with a period lowered below the count and the
    // shortest periods, which fill the queue
    reg_meas_period <= 32'd37;
    reg_meas_ctrl <= 2'b01;
    repeat (2000) @(posedge clk);
    reg_meas_period <= 32'd100;
    repeat (70) @(posedge clk);
    reg_meas_period <= 32'd5;
    repeat (300) @(posedge clk);
    reg_meas_period <= 32'd1;
    repeat (300) @(posedge clk);
    reg_meas_period <= 32'd0;
    repeat (300) @(posedge clk);
    reg_meas_ctrl <= 2'b00;
    repeat (50) @(posedge clk);

    // external edges on the synchronized level, enabled part of the time
    reg_meas_ctrl <= 2'b10;
    random_external_level(3000, 6);
    reg_meas_ctrl <= 2'b00;
    random_external_level(500, 6);
    core_meas_trig <= 1'b1;
    repeat (3) @(posedge clk);
    reg_meas_ctrl <= 2'b10;
    repeat (20) @(posedge clk);
    core_meas_trig <= 1'b0;
    repeat (20) @(posedge clk);

    // all three sources at a high rate, so they meet in one cycle
    ready_percent = 100;
    reg_meas_period <= 32'd6;
    reg_meas_ctrl <= 2'b11;
    fork
      random_register_triggers(6000, 25);
      random_external_level(6000, 3);
    join
    if (meas_all_three[two] < 5)
      fail($sformatf("only %0d records with all three sources", meas_all_three[two]));

    // queue full: no DMA for a while, every trigger after two is dropped
    ready_percent = 0;
    mark = meas_drops[two];
    reg_meas_period <= 32'd10;
    reg_meas_ctrl <= 2'b01;
    repeat (400) @(posedge clk);
    if (meas_drops[two] - mark < 35) fail($sformatf("%0d drops with the queue full, 35 expected",
                                                   meas_drops[two] - mark));
    ready_percent = 30;
    repeat (2000) @(posedge clk);
    ready_percent = 100;

    // soft resets of either channel while triggers are taken
    srst_percent = 5;
    reg_meas_period <= 32'd3;
    repeat (3000) @(posedge clk);
    srst_percent = 0;
    seq_srst <= '0;
    if (meas_srst_records[two] < 50) fail($sformatf("only %0d records with a channel in soft reset",
                                                  meas_srst_records[two]));

    // upsets of the voted copies while records are taken, dropped and
    // taken by a DMA that is often not ready
    ready_percent = 40;
    reg_meas_period <= 32'd7;
    reg_meas_ctrl <= 2'b01;
    fork
      random_register_triggers(8000, 10);
      upset_copies(300);
    join
    ready_percent = 100;
    if (upsets_done != 300) fail($sformatf("%0d upsets injected, 300 expected", upsets_done));

    // all three copies of the head pointer one step past the tail of an
    // empty queue: the distance reads 3, which is flagged for one cycle, and
    // the head returns to the tail without a record or drop
    reg_meas_ctrl <= 2'b00;
    repeat (20) @(posedge clk);
    @(negedge clk);
    if (dut_two.meas_rec_valid !== 1'b0 || dut_two.meas_take !== 1'b0) fail("queue not idle before the pointer upset");
    begin
      logic [1:0] head;
      logic [1:0] tail;
      head = dut_two.u_meas_queue_head.copy0;
      tail = dut_two.u_meas_queue_tail.copy0;
      meas_illegal_expected[two] = 1;
      dut_two.u_meas_queue_head.copy0 = head + 2'd1;
      dut_two.u_meas_queue_head.copy1 = head + 2'd1;
      dut_two.u_meas_queue_head.copy2 = head + 2'd1;
      #1;
      if (illegal[0] !== 1'b1 || rec_valid[0] !== 1'b0) fail("pointer distance 3 not flagged");
      @(posedge clk);
      #1;
      if (illegal[0] !== 1'b0 || dut_two.u_meas_queue_head.copy0 !== tail || dut_two.meas_queue_count !== 2'd0)
        fail("queue not empty one cycle after the pointer distance 3");
      if (meas_illegal_expected[two] != 0) fail("the probe saw no illegal-state pulse");
    end
    reg_meas_ctrl <= 2'b01;

    // hard reset with records waiting, and the first cycles after it
    ready_percent = 0;
    repeat (40) @(posedge clk);
    hard_reset(3);
    ready_percent = 100;
    reg_meas_period <= 32'd4;
    repeat (500) @(posedge clk);
    reg_meas_ctrl <= 2'b00;

    // the pin at several phases before a rising edge, down to 10 ps
    foreach (PIN_PHASES[i]) pin_pulse(PIN_PHASES[i], checked);

    repeat (20) @(posedge clk);
    $display("carrier words checked in %0d records", car_checked);
    if (car_checked < 1000) fail($sformatf("carrier words checked in only %0d records", car_checked));
    for (int p = 0; p < meas_probes; p++) begin
      $display("meas probe %0d: %0d cycles, %0d records, %0d drops, %0d with several sources, %0d errors", p,
               meas_checked[p], meas_records[p], meas_drops[p], meas_multi[p], meas_errors[p]);
      if (meas_errors[p] != 0) fail($sformatf("meas probe %0d: %0d mismatches with the model", p, meas_errors[p]));
      if (meas_records[p] == 0) fail($sformatf("meas probe %0d saw no record", p));
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("test failed with %0d errors", errors);
    $finish;
  end
endmodule
