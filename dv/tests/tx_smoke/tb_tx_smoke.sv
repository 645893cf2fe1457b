// Return-link smoke test: frames through the FIFO, despread chip levels, slaving
module tb_tx_smoke;

  localparam int WATCHDOG = 520000;
  localparam int RUN_CYCLES = 330000;
  localparam int SRST_CYCLES = 10;
  localparam int SECOND_RUN = 110000;
  localparam longint TWO32 = 64'h1_0000_0000;
  localparam longint MASK32 = 64'hFFFF_FFFF;
  localparam longint CODE_SPAN = 1023 * TWO32;
  localparam longint STEER = 65536;
  localparam longint FCW = 64'h0997_3333;
  localparam int SF = 12;
  localparam int LEN = 10;
  localparam int WORDS = (LEN + 3) / 4;
  localparam int DATA_FRAMES = 3;
  localparam bit [31:0] ASM = 32'h1ACF_FC1D;
  localparam bit [9:0] G1_TAPS = 10'h204;
  localparam bit [9:0] G2_TAPS = 10'h3A6;
  localparam bit [9:0] G1_INIT = 10'h3FF;
  localparam bit [9:0] G2_INIT = 10'h155;
  localparam int SLAVE_START = 40000;
  localparam int RATE_STEP_PERIOD = 4096;
  localparam int UNLOCK_START = 120000;
  localparam int SLEW_CYCLE = 125000;
  localparam int RELOCK_CYCLE = 135000;
  localparam int UPSET_CYCLE = 127000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT inputs
  logic [4:0] reg_tx_ctrl;
  logic [14:0] reg_tx_sf;
  logic [10:0] reg_tx_frame_len;
  logic [31:0] reg_tx_code_taps;
  logic [31:0] reg_tx_code_init;
  logic [31:0] reg_code_fcw;
  logic reg_tx_wr_valid;
  logic [31:0] reg_tx_wr_data;
  logic [9:0] trk_code_chip;
  logic [31:0] trk_code_frac;
  logic [31:0] trk_code_epoch;
  logic [31:0] loop_code_offset;
  logic seq_track;
  logic loop_code_lock;

  // DUT outputs
  wire tx_wr_ready;
  wire tx_frame_boundary;
  wire [31:0] tx_status;
  wire tx_evt_frame;
  wire tx_evt_idle;
  wire tx_evt_slot_free;
  wire tx_chip_on;
  wire tx_chip_neg;
  wire [9:0] tx_code_chip;
  wire [31:0] tx_code_frac;
  wire [31:0] tx_code_epoch;
  wire tx_slaved;
  wire tx_illegal;

  gb_tx_mod dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_tx_ctrl(reg_tx_ctrl),
      .reg_tx_sf(reg_tx_sf),
      .reg_tx_frame_len(reg_tx_frame_len),
      .reg_tx_code_taps(reg_tx_code_taps),
      .reg_tx_code_init(reg_tx_code_init),
      .reg_code_fcw(reg_code_fcw),
      .reg_tx_wr_valid(reg_tx_wr_valid),
      .reg_tx_wr_data(reg_tx_wr_data),
      .tx_wr_ready(tx_wr_ready),
      .trk_code_chip(trk_code_chip),
      .trk_code_frac(trk_code_frac),
      .trk_code_epoch(trk_code_epoch),
      .loop_code_offset(loop_code_offset),
      .seq_track(seq_track),
      .loop_code_lock(loop_code_lock),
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

  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Gold code of the return link, from the taps and initial states
  bit code_table[1023];

  function automatic bit [9:0] lfsr_next(input bit [9:0] state, input bit [9:0] taps);
    return {state[8:0], ^(state & taps)};
  endfunction

  function automatic void build_code();
    bit [9:0] g1 = G1_INIT;
    bit [9:0] g2 = G2_INIT;
    for (int m = 0; m < 1023; m++) begin
      code_table[m] = g1[9] ^ g2[9];
      g1 = lfsr_next(g1, G1_TAPS);
      g2 = lfsr_next(g2, G2_TAPS);
    end
  endfunction

  // Frames written by software and the expected symbol stream
  bit [7:0] frames[DATA_FRAMES][LEN];
  bit expect_bits[$];
  bit expect_symbols[$];

  function automatic bit [15:0] crc16(input bit [7:0] bytes[], input int count);
    bit [15:0] crc = 16'hFFFF;
    for (int k = 0; k < count; k++) begin
      for (int i = 7; i >= 0; i--) begin
        bit top = crc[15] ^ bytes[k][i];
        crc = {crc[14:0], 1'b0};
        if (top) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic void make_frames();
    bit [ 7:0] body [] = new[LEN];
    bit [15:0] fecf;
    for (int j = 0; j < DATA_FRAMES; j++) begin
      for (int k = 0; k < LEN - 2; k++) body[k] = 8'(37 * j + 11 * k + 5 + (k * k) % 7);
      body[0] = 8'h40 | 8'(j);
      fecf = crc16(body, LEN - 2);
      body[LEN-2] = fecf[15:8];
      body[LEN-1] = fecf[7:0];
      for (int k = 0; k < LEN; k++) frames[j][k] = body[k];
    end
  endfunction

  function automatic void push_frame_bits(input bit [7:0] bytes[]);
    for (int i = 31; i >= 0; i--) expect_bits.push_back(ASM[i]);
    for (int k = 0; k < LEN; k++) for (int i = 7; i >= 0; i--) expect_bits.push_back(bytes[k][i]);
  endfunction

  function automatic void make_expected(input int data_frames[$], input int idle_frames);
    bit [7:0] bytes[] = new[LEN];
    bit [15:0] fecf;
    bit [6:0] word;
    bit [5:0] state = 6'd0;
    expect_bits.delete();
    expect_symbols.delete();
    foreach (data_frames[j]) begin
      for (int k = 0; k < LEN; k++) bytes[k] = frames[data_frames[j]][k];
      push_frame_bits(bytes);
    end
    for (int k = 0; k < LEN; k++)
    bytes[k] = (k == 0) ? 8'h40 : (k == 1) ? 8'h3F : (k < 6) ? 8'h00 : 8'h55;
    fecf = crc16(bytes, LEN - 2);
    bytes[LEN-2] = fecf[15:8];
    bytes[LEN-1] = fecf[7:0];
    for (int j = 0; j < idle_frames; j++) push_frame_bits(bytes);
    foreach (expect_bits[i]) begin
      word = {expect_bits[i], state};
      expect_symbols.push_back(^(word & 7'h79));
      expect_symbols.push_back(~^(word & 7'h5B));
      state = word[6:1];
    end
  endfunction

  // Receive code phase of the slave channel
  longint rx_phase = 0;
  longint rx_rate = FCW + 40000;
  longint rx_hist[4];

  function automatic longint wrap_span(input longint value);
    longint x = value % CODE_SPAN;
    if (x < 0) x += CODE_SPAN;
    return x;
  endfunction

  // Return-link code NCO model, from the specification
  longint m_phase = 0;
  longint m_epoch = 0;
  longint m_corr = 0;
  longint m_hold = 0;
  bit m_hold_valid = 0;
  bit m_req1 = 0;
  bit m_req2 = 0;
  bit m_ch_prev = 0;
  longint m_s1 = 0;
  longint m_s2 = 0;
  bit m_slaved = 0;
  bit m_mode = 0;
  longint m_rate = 0;
  longint m_prev_phase = 0;

  always @(posedge clk) begin
    if (rst_n && reg_tx_ctrl[1]) begin
      m_phase = 0;
      m_epoch = 0;
      m_corr = 0;
      m_hold = 0;
      m_hold_valid = 0;
      m_req1 = 0;
      m_req2 = 0;
      m_ch_prev = reg_tx_ctrl[4];
      m_s1 = 0;
      m_s2 = 0;
      m_slaved = 0;
      m_mode = 0;
      m_prev_phase = 0;
    end else if (rst_n) begin
      bit req;
      longint rate;
      longint step;
      longint err;
      longint left;
      longint frac;
      longint chip;
      longint rate_next;
      req = reg_tx_ctrl[3] && seq_track && loop_code_lock && (reg_tx_ctrl[4] == m_ch_prev);
      m_mode = m_req1 && m_req2;
      rate = ((m_s1 & MASK32) - (m_s2 & MASK32)) & MASK32;
      m_rate = rate;
      if (m_mode) step = rate + m_corr;
      else if (m_hold_valid) step = m_hold;
      else step = longint'(reg_code_fcw);
      err = wrap_span(m_s2 - m_phase + 512 * TWO32) - 512 * TWO32;
      m_slaved = m_mode && (err == 0);
      rate_next = (longint'(trk_code_frac) - (m_s1 & MASK32)) & MASK32;
      if (req && m_req1 && rate_next >= STEER && rate_next <= MASK32 - STEER) begin
        left   = err - m_corr;
        m_corr = (left > STEER) ? STEER : (left < -STEER) ? -STEER : left;
      end else m_corr = 0;
      if (m_mode) begin
        m_hold = rate;
        m_hold_valid = 1;
      end
      m_prev_phase = m_phase;
      frac = (m_phase & MASK32) + step;
      chip = m_phase / TWO32;
      if (frac >= TWO32) begin
        if (chip == 1022) m_epoch = (m_epoch + 1) & MASK32;
        chip = (chip + 1) % 1023;
      end
      m_phase = chip * TWO32 + (frac & MASK32);
      m_req2 = m_req1;
      m_req1 = req;
      m_s2 = m_s1;
      m_s1 = {22'd0, trk_code_chip, trk_code_frac};
      m_ch_prev = reg_tx_ctrl[4];
    end
  end

  // Despreading of the chip levels
  bit started = 0;
  bit resetting = 0;
  bit chip_value;
  int chip_samples = 0;
  bit chip_list[$];
  int slaved_cycles = 0;
  int turn_checks = 0;
  int rx_epoch_cycle = -10;
  int frames_sent = 0;
  int idles_sent = 0;
  int slot_frees = 0;
  longint max_offset = 0;

  function automatic void check_chip();
    bit v;
    bit d;
    bit chip_start;
    if (resetting) return;
    if (!started) begin
      if (tx_chip_on !== 1'b1) return;
      started = 1;
      if (!(m_phase / TWO32 == 0 && m_prev_phase / TWO32 == 1022))
        fail("transmission did not start at a code epoch");
    end
    if (tx_chip_on !== 1'b1) begin
      fail("chip level off while frames are sent");
      return;
    end
    v = tx_chip_neg;
    d = v ^ code_table[m_phase/TWO32];
    chip_start = (m_phase / TWO32) != (m_prev_phase / TWO32);
    if (chip_start && chip_samples > 0) begin
      chip_list.push_back(chip_value);
      chip_samples = 0;
    end
    if (chip_samples > 0 && d != chip_value) fail("despread value changed inside a chip");
    chip_value = d;
    chip_samples++;
  endfunction

  // FIFO writes, one every other cycle as over APB
  task automatic write_frame(input int index, input int count = WORDS);
    for (int w = 0; w < count; w++) begin
      bit [31:0] word = 32'd0;
      for (int lane = 0; lane < 4; lane++)
      if (4 * w + lane < LEN) word[8*lane+:8] = frames[index][4*w+lane];
      while (!tx_wr_ready) @(negedge clk);
      reg_tx_wr_valid = 1'b1;
      reg_tx_wr_data  = word;
      @(negedge clk);
      reg_tx_wr_valid = 1'b0;
      @(negedge clk);
    end
  endtask

  // Per-cycle checks and receive stimulus, at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
      if (tx_code_chip !== 10'(m_phase / TWO32) || tx_code_frac !== 32'(m_phase & MASK32))
        fail($sformatf(
             "code phase %0d/%h, model %0d/%h",
             tx_code_chip,
             tx_code_frac,
             m_phase / TWO32,
             m_phase & MASK32
             ));
      if (tx_code_epoch !== 32'(m_epoch)) fail("code epoch count differs from the model");
      if (tx_slaved !== m_slaved) fail($sformatf("tx_slaved %0d, model %0d", tx_slaved, m_slaved));
      if (tx_illegal !== 1'b0) fail("tx_illegal without an upset");
      check_chip();

      // slaved phase is the receive phase two cycles back
      if (tx_slaved) begin
        slaved_cycles++;
        if (m_prev_phase != rx_hist[2]) fail("slaved phase is not the receive phase of s-3");
      end
      if (m_mode) begin
        longint offset;
        offset = wrap_span(m_phase - m_prev_phase + 512 * TWO32) - 512 * TWO32 - m_rate;
        if (offset < 0) offset = -offset;
        if (offset > max_offset) max_offset = offset;
      end

      // turnaround: transmit chip 0 two cycles after the receive epoch
      if (tx_slaved && cycle == rx_epoch_cycle + 2) begin
        turn_checks++;
        if (tx_code_chip != 10'd0 || m_prev_phase / TWO32 != 1022)
          fail("transmit epoch not two cycles after the receive epoch");
      end

      if (tx_evt_frame) frames_sent++;
      if (tx_evt_idle) idles_sent++;
      if (tx_evt_slot_free) slot_frees++;

      // receive phase for this cycle
      if (cycle == SLAVE_START) begin
        rx_phase = wrap_span(m_phase + 4 * TWO32 / 10);
        reg_tx_ctrl[3] = 1'b1;
        seq_track = 1'b1;
        loop_code_lock = 1'b1;
      end else if (cycle > SLAVE_START) begin
        longint previous;
        previous = rx_phase;
        rx_phase = wrap_span(rx_phase + rx_rate);
        if (previous / TWO32 == 1022 && rx_phase / TWO32 == 0) rx_epoch_cycle = cycle;
      end
      if (cycle > SLAVE_START && cycle % RATE_STEP_PERIOD == 0) rx_rate += 37;
      if (cycle == UNLOCK_START) loop_code_lock = 1'b0;
      if (cycle == SLEW_CYCLE) rx_phase = wrap_span(rx_phase - TWO32 / 4);
      if (cycle == RELOCK_CYCLE) loop_code_lock = 1'b1;

      // single upsets of the held rate while freewheeling, outvoted at once
      if (cycle == UPSET_CYCLE) dut.u_code.u_tx_hold_rate.copy1[20] = ~dut.u_code.u_tx_hold_rate.copy1[20];
      if (cycle == UPSET_CYCLE + 100) dut.u_code.u_tx_hold_rate.copy0[3] = ~dut.u_code.u_tx_hold_rate.copy0[3];
      if (cycle == UPSET_CYCLE + 200) dut.u_code.u_tx_hold_valid.copy2 = ~dut.u_code.u_tx_hold_valid.copy2;
      if (cycle == UPSET_CYCLE + 300) dut.u_code.u_tx_epoch.copy1[2] = ~dut.u_code.u_tx_epoch.copy1[2];
      trk_code_chip = 10'(rx_phase / TWO32);
      trk_code_frac = 32'(rx_phase & MASK32);
      rx_hist[3] = rx_hist[2];
      rx_hist[2] = rx_hist[1];
      rx_hist[1] = rx_hist[0];
      rx_hist[0] = rx_phase;
    end
  end

  // symbols from the despread chips against the expected stream
  function automatic int compare_symbols(input int data_frames[$]);
    int symbols = chip_list.size() / SF;
    int compared = 0;
    make_expected(data_frames, symbols / (2 * 8 * (LEN + 4)) + 1);
    for (int k = 0; k < symbols; k++) begin
      bit value;
      value = chip_list[k*SF];
      for (int j = 1; j < SF; j++)
      if (chip_list[k*SF+j] != value) begin
        fail($sformatf("symbol %0d: chip %0d differs", k, j));
        return compared;
      end
      if (value != expect_symbols[k]) begin
        fail($sformatf("symbol %0d is %0d, expected %0d", k, value, expect_symbols[k]));
        return compared;
      end
      compared++;
    end
    return compared;
  endfunction

  initial begin
    int compared;
    int idles_before;
    int second_start;
    reg_tx_ctrl = 5'b00001;
    reg_tx_sf = 15'(SF);
    reg_tx_frame_len = 11'(LEN);
    reg_tx_code_taps = {6'd0, G2_TAPS, 6'd0, G1_TAPS};
    reg_tx_code_init = {6'd0, G2_INIT, 6'd0, G1_INIT};
    reg_code_fcw = 32'(FCW);
    reg_tx_wr_valid = 1'b0;
    reg_tx_wr_data = 32'd0;
    trk_code_chip = 10'd0;
    trk_code_frac = 32'd0;
    trk_code_epoch = 32'd0;
    loop_code_offset = 32'd0;
    seq_track = 1'b0;
    loop_code_lock = 1'b0;
    build_code();
    make_frames();

    repeat (4) @(posedge clk);
    if (tx_wr_ready !== 1'b0) fail("tx_wr_ready high in reset");
    #1 rst_n = 1'b1;
    @(negedge clk);
    if (tx_wr_ready !== 1'b0) fail("tx_wr_ready high in the first cycle after reset");

    // two frames fill the FIFO
    repeat (8) @(negedge clk);
    write_frame(0);
    if (tx_status[24:16] !== 9'd0 || tx_status[5:4] !== 2'd1) fail("status after one frame");
    write_frame(1);
    if (tx_wr_ready !== 1'b0) fail("FIFO ready with both slots full");
    if (tx_status[5:4] !== 2'd2) fail("status does not show two frames");

    // the third frame once the first one is sent
    while (slot_frees == 0) @(negedge clk);
    write_frame(2);

    while (cycle < RUN_CYCLES) @(negedge clk);

    compared = compare_symbols('{0, 1, 2});

    $display("symbols %0d compared, frames %0d, idle frames %0d, slaved cycles %0d, epochs %0d",
             compared, frames_sent, idles_sent, slaved_cycles, turn_checks);
    $display("largest rate offset while slaved %0d", max_offset);
    if (compared < 2 * 8 * (LEN + 4) * (DATA_FRAMES + 1)) fail("fewer symbols than four frames");
    if (frames_sent != DATA_FRAMES || slot_frees != DATA_FRAMES) fail("data frame events");
    if (idles_sent < 1) fail("no idle frame event");
    if (slaved_cycles < 100000) fail("too few slaved cycles");
    if (turn_checks < 5) fail("too few turnaround epochs checked");
    if (max_offset > STEER || max_offset < STEER / 2) fail("steering offset not at its bound");

    // soft reset in the middle of an idle frame, with a frame waiting and
    // one partly written
    write_frame(0);
    write_frame(2, 1);
    if (tx_status[5:4] !== 2'd1 || tx_status[24:16] !== 9'd1) fail("status before the soft reset");
    reg_tx_ctrl[3] = 1'b0;
    reg_tx_ctrl[1] = 1'b1;
    idles_before = idles_sent;
    resetting = 1;
    @(negedge clk);
    if (tx_wr_ready !== 1'b0 || tx_status[2] !== 1'b1) fail("not in soft reset");
    repeat (SRST_CYCLES) @(negedge clk);
    if (tx_status[5:4] !== 2'd0 || tx_status[24:16] !== 9'd0 || tx_code_chip !== 10'd0 ||
        tx_code_frac !== 32'd0)
      fail("soft reset did not clear the FIFO and the code phase");
    reg_tx_ctrl[1] = 1'b0;
    started = 0;
    chip_samples = 0;
    chip_list.delete();
    resetting = 0;
    @(negedge clk);
    if (tx_wr_ready !== 1'b1) fail("FIFO not ready after the soft reset");
    write_frame(1);
    second_start = cycle;
    while (cycle < second_start + SECOND_RUN) @(negedge clk);
    compared = compare_symbols('{1});
    $display("after soft reset: symbols %0d compared", compared);
    if (compared < 2 * 8 * (LEN + 4) + 20) fail("too few symbols after the soft reset");
    if (frames_sent != DATA_FRAMES + 1) fail("data frame after the soft reset not sent once");
    if (idles_sent != idles_before) fail("idle frame cut by the reset was counted");

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
