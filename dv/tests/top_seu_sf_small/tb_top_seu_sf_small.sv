// Top level, small build: the active CH_SF upset to 0 in TRACK, repaired by a commit
`timescale 1ns / 1ps
`define GB_WATCHDOG 9000000
`define GB_MEM_SEED 29
`define GB_SEU_SEED 29
module tb_top_seu_sf_small;
  `include "gb_top_env.svh"
  `include "gb_seu_env.svh"
  import gb_sf_probe_pkg::*;

  localparam int SF = 16;
  localparam int FRAME_LEN = 16;
  localparam int VCID = 6;
  localparam int FRAMES = 60;
  localparam int WORD_ACTIVE_SF = 12;
  localparam int SF_BIT = 4;
  localparam int REACTION = 3000;
  localparam int SCRUB_CYCLES = 35;
  localparam real CYCLES_PER_CHIP = 81.92 / 3.069;
  localparam logic [31:0] LOCKS = (32'h1 << CH_STATUS_CODE_LOCK) | (32'h1 << CH_STATUS_CARR_LOCK) |
      (32'h1 << CH_STATUS_SYM_LOCK) | (32'h1 << CH_STATUS_FRAME_LOCK) | (32'h1 << CH_STATUS_NODE_LOCK);

  // Bounds. The repair commit applies at the first boundary of the clamped
  // SF of 12, at most 13 chips after its access. The first frame after the
  // restart needs, in symbols of SF 16: two levels of the 64-pass edge search
  // and the symbol that moves the edge (130), one mispaired 256-step node
  // window before the slip (512), the 128-step traceback delay (256), and one
  // frame period to the next marker plus the marker and the 16-byte frame,
  // 2 x 160 coded bits (640).
  localparam int APPLY_BOUND = int'(13.0 * CYCLES_PER_CHIP * 1.001) + 6;
  localparam int FIRST_FRAME_SYMBOLS = 130 + 512 + 256 + 640;
  localparam int FRAME_SYMBOLS = 320;
  localparam int DMA_MARGIN = 10000;

  `define GB_REGS_CH0 dut.u_core.u_regs.g_ch[0].u_ch

  int link;

  always @(posedge clk) gb_sf_probe_pkg::probe_cycle = longint'(cycle);

  initial begin
    logic [31:0] status;
    logic [31:0] data;
    longint unsigned start;
    longint unsigned commit_at;
    longint unsigned applied_at;
    longint unsigned first_at;
    longint unsigned second_at;
    longint unsigned symbol_cycles;
    int applies_before;
    int matched_at_apply;
    int index;
    bit ready;

    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, VCID, 211, 40);
    gbm_link_frames(link, FRAMES);
    source[0] = make_source(link, 212, 3.0, 1700.0, 333.0, SF, 7);
    source_on[0] = 1'b1;
    mem.aw_stall = 15;
    mem.w_stall = 15;
    mem.b_delay_max = 4;
    symbol_cycles = longint'(real'(SF) * CYCLES_PER_CHIP) + 1;

    hard_reset();
    seu_ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0400, link);
    channel_config(0, SF, FRAME_LEN, VCID);
    apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_PARITY);
    dma_start();
    channel_start(0);

    // TRACK with every lock and frames coming
    start = cycle;
    do begin
      repeat (20000) @(posedge clk);
      seu_drain_all();
      apb.read(ch_reg(0, REG_CH_STATUS), status);
      if (status[13:0] !== last_status[0][13:0]) begin
        $display("cycle %0d: channel 0 status 0x%04h, state %0d", cycle, status[13:0], status[2:0]);
        last_status[0] = status;
      end
      ready = int'(status[2:0]) == SEU_SEQ_TRACK && (status & LOCKS) == LOCKS && gbm_sb_matched(link) >= 3;
    end while (!ready && cycle - start < 6000000);
    if (!ready) begin
      fail($sformatf("channel 0 not delivering with every lock, status 0x%04h", status[13:0]));
      finish_test();
    end
    seu_expect_clean("before the upset");
    $display("cycle %0d: %0d frames delivered, status 0x%04h", cycle, gbm_sb_matched(link), status[13:0]);

    // bit 4 of the active CH_SF takes 16 to 0
    seu_drain_all();
    seu_parity_allowed = 1'b1;
    @(negedge clk);
    index = SF_BIT;
    `SEU_FLIP(`GB_REGS_CH0.active_q, index);
    $display("cycle %0d: active CH_SF bit %0d flipped", cycle, SF_BIT);
    repeat (4) @(posedge clk);
    if (sf_now != 0) fail($sformatf("symbol sync sees SF %0d after the upset, 0 expected", sf_now));
    // the scrub reports the word within 35 cycles with the bus idle
    repeat (SCRUB_CYCLES - 4) @(posedge clk);
    apb.read(REG_SEU_PARITY, data);
    if (data !== (32'(1 << PAR_GROUP_CH0) | (32'(WORD_ACTIVE_SF) << SEU_PARITY_WORD_LSB) |
                  (32'(PAR_GROUP_CH0) << SEU_PARITY_FIRST_GROUP_LSB) | (32'h1 << SEU_PARITY_FIRST_VALID)))
      fail($sformatf("SEU_PARITY 0x%08h after the upset of the active CH_SF", data));
    if (!irq) fail("irq low after the upset, PARITY enabled");

    // software reacts a while later, and boundaries keep coming meanwhile
    repeat (REACTION) @(posedge clk);
    apb.read(ch_reg(0, REG_CH_STATUS), status);
    $display("cycle %0d: status 0x%04h with SF 0, longest run %0d chips, %0d cycles seen", cycle, status[13:0],
             longest_run, zero_sf_cycles);
    if (zero_sf_cycles < REACTION / 2) fail("the channel left TRACK right after the upset");

    // repair: the shadow written again, then a commit in TRACK
    applies_before = apply_cycle.size();
    apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_PARITY);
    apb.write(ch_reg(0, REG_CH_SF), sf_word(SF));
    commit_at = cycle;
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT));
    while (apply_cycle.size() == applies_before && cycle - commit_at < 20 * APPLY_BOUND) @(posedge clk);
    if (apply_cycle.size() == applies_before) begin
      fail($sformatf("repair commit not applied within %0d cycles", 20 * APPLY_BOUND));
      finish_test();
    end
    applied_at = apply_cycle[applies_before];
    $display("cycle %0d: repair commit applied %0d cycles after its write, SF %0d", applied_at,
             applied_at - commit_at, apply_sf[applies_before]);
    if (applied_at - commit_at > APPLY_BOUND)
      fail($sformatf("repair commit applied %0d cycles after its write, bound %0d", applied_at - commit_at,
                     APPLY_BOUND));
    if (apply_sf[applies_before] != SF) fail($sformatf("SF %0d after the repair commit", apply_sf[applies_before]));
    if (apply_cycle.size() != applies_before + 1)
      fail($sformatf("%0d apply pulses for one commit", apply_cycle.size() - applies_before));
    apb.read(ch_reg(0, REG_CH_STATUS), status);
    if (status[CH_STATUS_COMMIT_PENDING]) fail("COMMIT_PENDING still set after the apply pulse");
    apb.read(REG_SEU_PARITY, data);
    if (data !== 32'h0) fail($sformatf("SEU_PARITY 0x%08h after the repair commit", data));
    if (run_faults != 0) fail($sformatf("%0d symbols longer than 13 chips while SF was 0", run_faults));

    // frames again within the bound, counted from the apply pulse
    seu_drain_all();
    matched_at_apply = gbm_sb_matched(link);
    first_at = 0;
    second_at = 0;
    while (second_at == 0 && cycle - applied_at < (FIRST_FRAME_SYMBOLS + 2 * FRAME_SYMBOLS) * symbol_cycles) begin
      repeat (2000) @(posedge clk);
      seu_drain_all();
      if (first_at == 0 && gbm_sb_matched(link) > matched_at_apply) first_at = cycle;
      if (gbm_sb_matched(link) > matched_at_apply + 1) second_at = cycle;
    end
    apb.read(ch_reg(0, REG_CH_STATUS), status);
    $display("first frame %0d cycles and second %0d cycles after the apply (0: none), status 0x%04h",
             first_at == 0 ? 0 : first_at - applied_at, second_at == 0 ? 0 : second_at - applied_at, status[13:0]);
    if (first_at == 0 || first_at - applied_at > FIRST_FRAME_SYMBOLS * symbol_cycles + DMA_MARGIN)
      fail($sformatf("no frame within %0d symbols of the repair", FIRST_FRAME_SYMBOLS));
    if (second_at == 0 || second_at - applied_at > (FIRST_FRAME_SYMBOLS + FRAME_SYMBOLS) * symbol_cycles + DMA_MARGIN)
      fail($sformatf("no second frame within %0d symbols of the repair", FIRST_FRAME_SYMBOLS + FRAME_SYMBOLS));

    seu_check_no_repeat(0);
    apb.read(REG_SEU_PARITY, data);
    if (data !== 32'h0) fail($sformatf("SEU_PARITY 0x%08h at the end", data));
    apb.read(REG_SEU_ILLEGAL_CNT, data);
    if (data !== 32'h0) fail($sformatf("SEU_ILLEGAL_CNT %0d", data));
    finish_test();
  end
endmodule
