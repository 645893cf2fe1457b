// Register block and interrupt unit test, run on the large and small builds
`timescale 1ns / 1ps

module tb_regs;

  import "DPI-C" function int regs_table_build(
    input int nch,
    input int weak_en
  );
  import "DPI-C" function void regs_table_entry(
    input  int i,
    output int addr,
    output int kind,
    output int reset,
    output int mask,
    output int unit,
    output int index
  );
  import "DPI-C" function int regs_par_count();
  import "DPI-C" function void regs_par_entry(
    input  int i,
    output int addr,
    output int active,
    output int group,
    output int word
  );
  import "DPI-C" function int regs_tx_commit_bit();
  import "DPI-C" function int regs_tx_enable_bit();
  import "DPI-C" function int regs_tx_pending_bit();
  import "DPI-C" function int regs_tx_status();
  import "DPI-C" function int regs_coh_pending_bit();
  import "DPI-C" function int regs_coh_follow_lsb();
  import "DPI-C" function int regs_coh_ctrl();
  import "DPI-C" function int regs_tx_carr_phase();
  import "DPI-C" function int regs_meas_snap16();
  import "DPI-C" function int regs_unit_carrier();
  import "DPI-C" function int regs_unit_tc();
  import "DPI-C" function int regs_tx_ctrl();
  import "DPI-C" function int regs_tx_fifo();
  import "DPI-C" function int regs_tx_cnt_refused();
  import "DPI-C" function int regs_seu_parity();
  import "DPI-C" function int regs_seu_illegal();
  import "DPI-C" function int regs_meas_trig();
  import "DPI-C" function int regs_irq_parity();
  import "DPI-C" function int regs_seu_word_lsb();
  import "DPI-C" function int regs_seu_group_lsb();
  import "DPI-C" function int regs_seu_valid_bit();
  import "DPI-C" function int regs_dma_range_lsb();
  import "DPI-C" function int regs_dma_parity_lsb();
  import "DPI-C" function int regs_group_rings();
  import "DPI-C" function int regs_commit_bit();
  import "DPI-C" function int regs_pending_bit();
  import "DPI-C" function int regs_ch_addr(
    input int ch,
    input int ofs
  );
  import "DPI-C" function int regs_ofs_ctrl();
  import "DPI-C" function int regs_ofs_status();
  import "DPI-C" function int regs_ofs_sf();
  import "DPI-C" function int regs_ofs_srch();
  import "DPI-C" function int regs_ofs_agc();
  import "DPI-C" function int regs_ofs_cnt_frames();
  import "DPI-C" function int regs_irq_status();
  import "DPI-C" function int regs_ch_enable();
  import "DPI-C" function int regs_version();
  import "DPI-C" function int regs_enable_mask();
  import "DPI-C" function int regs_group_ch0();
  import "DPI-C" function int regs_group_ch1();
  import "DPI-C" function int regs_irq_enable();
  import "DPI-C" function int regs_srst_bit();
  import "DPI-C" function int regs_seq_track();
  import "DPI-C" function int regs_seq_idle();
  import "DPI-C" function int regs_ring_reg(
    input int ring,
    input int which
  );

  localparam int DUTS = 2;
  localparam int MAXCH = 2;
  localparam int WORDS = 1024;
  localparam int WATCHDOG = 400000;
  localparam real PERIOD = 12.207;

  localparam int KIND_NONE = 0;
  localparam int KIND_RW = 1;
  localparam int KIND_SHADOW = 2;
  localparam int KIND_CTRL = 3;
  localparam int KIND_CONST = 4;
  localparam int KIND_W1C = 5;
  localparam int KIND_CH_RO = 6;
  localparam int KIND_COUNTER = 7;
  localparam int KIND_RING_WPTR = 8;
  localparam int KIND_RING_DROP = 9;
  localparam int KIND_DMA_STATUS = 10;
  localparam int KIND_SEU_PARITY = 11;
  localparam int KIND_ILLEGAL = 12;
  localparam int KIND_ILLEGAL_CNT = 13;
  localparam int KIND_BUF_CNT = 14;
  localparam int KIND_W1P = 15;
  localparam int KIND_HW = 16;
  localparam int KIND_TX_CTRL = 17;
  localparam int KIND_TX_SHADOW = 18;
  localparam int KIND_FIFO = 19;
  localparam int KIND_TX_CNT = 20;
  localparam int KIND_TX_STATUS = 21;
  localparam int KIND_CH_ENABLE = 22;
  localparam int KIND_COH = 23;
  // channel words are checked by the scrub, one word number a cycle
  localparam int SCRUB_WORDS = 34;
  localparam int SHADOWS = 14;
  localparam int PARS = 128;
  localparam int ILLEGAL_W = 15;
  // cycles from a carrier commit to the load pulse of the carrier's stand-in
  localparam int COH_APPLY_DELAY = 60;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(PERIOD / 2.0) clk = ~clk;

  // APB buses, index 0 large and 1 small
  logic                   psel            [DUTS];
  logic                   penable         [DUTS];
  logic                   pwrite          [DUTS];
  logic [           11:0] paddr           [DUTS];
  logic [           31:0] pwdata          [DUTS];
  logic [            3:0] pstrb           [DUTS];
  logic [            2:0] pprot           [DUTS];
  wire  [           31:0] prdata          [DUTS];
  wire                    pready          [DUTS];
  wire                    pslverr         [DUTS];

  // hardware side, driven by the testbench
  logic [    MAXCH*3-1:0] seq_state       [DUTS];
  logic [      MAXCH-1:0] sym_boundary    [DUTS];
  logic [ MAXCH*6*32-1:0] core_ch_ro      [DUTS];
  logic [   MAXCH*13-1:0] core_ch_cnt_evt [DUTS];
  logic [       3*32-1:0] dma_ring_wptr   [DUTS];
  logic [            2:0] dma_ring_halted [DUTS];
  logic                   dma_idle        [DUTS];
  logic [            2:0] dma_evt_drop    [DUTS];
  logic [           23:0] core_irq_evt    [DUTS];
  logic [    MAXCH*128-1:0] weak_stat     [DUTS];
  logic [          607:0] meas_snapshot   [DUTS];
  logic [           15:0] meas_seq        [DUTS];
  logic [           31:0] meas_drop_count [DUTS];
  logic                   tx_wr_ready     [DUTS];
  logic                   tx_frame_boundary[DUTS];
  logic [           31:0] tx_status       [DUTS];
  logic                   tx_evt_frame    [DUTS];
  logic                   tx_evt_idle     [DUTS];
  logic [            9:0] tx_code_chip    [DUTS];
  logic [           31:0] tx_code_frac    [DUTS];
  logic [           31:0] tx_code_epoch   [DUTS];
  logic                   tx_slaved       [DUTS];
  logic [ILLEGAL_W-1:0] core_illegal    [DUTS];
  logic                   car_apply       [DUTS];
  logic [           31:0] car_phase       [DUTS];
  logic                   car_follow      [DUTS];
  logic                   car_hold        [DUTS];
  logic                   car_n_zero      [DUTS];
  logic                   dma_evt_buf_err [DUTS];
  logic [            2:0] dma_ring_range_halt[DUTS];
  logic [            2:0] dma_ring_par_halt[DUTS];
  wire  [           23:0] irq_evt_all     [DUTS];

  // outputs
  wire  [           31:0] reg_if_fcw      [DUTS];
  wire  [           31:0] reg_code_fcw    [DUTS];
  wire  [    MAXCH*8-1:0] reg_ch_ctrl     [DUTS];
  wire  [      MAXCH-1:0] reg_commit_apply[DUTS];
  wire  [MAXCH*11*32-1:0] active_out      [DUTS];
  wire  [ MAXCH*5*32-1:0] direct_out      [DUTS];
  wire                    reg_dma_enable  [DUTS];
  wire                    reg_dma_stop    [DUTS];
  wire  [       3*32-1:0] reg_ring_base   [DUTS];
  wire  [       3*32-1:0] reg_ring_size   [DUTS];
  wire  [       3*32-1:0] reg_ring_rptr   [DUTS];
  wire  [            2:0] reg_ring_init   [DUTS];
  wire  [           23:0] reg_irq_enable  [DUTS];
  wire  [           23:0] reg_irq_clear   [DUTS];
  wire  [           23:0] irq_status      [DUTS];
  wire                    irq             [DUTS];
  wire  [     MAXCH*96-1:0] reg_weak_cfg    [DUTS];
  wire  [            2:0] reg_ring_par_err[DUTS];
  wire  [            1:0] reg_meas_ctrl   [DUTS];
  wire  [           31:0] reg_meas_period [DUTS];
  wire                    reg_meas_trig   [DUTS];
  wire  [            4:0] reg_tx_ctrl     [DUTS];
  wire  [           14:0] reg_tx_sf       [DUTS];
  wire  [           10:0] reg_tx_frame_len[DUTS];
  wire  [           31:0] reg_tx_code_taps[DUTS];
  wire  [           31:0] reg_tx_code_init[DUTS];
  wire  [           10:0] reg_tx_amp      [DUTS];
  wire                    reg_tx_wr_valid [DUTS];
  wire  [           31:0] reg_tx_wr_data  [DUTS];
  wire                    reg_evt_parity  [DUTS];
  wire                    reg_coh_en      [DUTS];
  wire                    reg_coh_sign    [DUTS];
  wire                    reg_coh_ch      [DUTS];
  wire  [           11:0] reg_coh_m       [DUTS];
  wire  [           11:0] reg_coh_n       [DUTS];
  wire  [           11:0] reg_coh_cnum    [DUTS];
  wire  [           31:0] reg_coh_cword   [DUTS];
  wire                    reg_coh_en_shadow[DUTS];
  wire                    reg_coh_sign_shadow[DUTS];
  wire                    reg_coh_ch_shadow[DUTS];
  wire  [           11:0] reg_coh_m_shadow[DUTS];
  wire  [           11:0] reg_coh_n_shadow[DUTS];
  wire  [           11:0] reg_coh_cnum_shadow[DUTS];
  wire                    reg_coh_pending [DUTS];

  // large build
  wire [2*32-1:0] l_sf, l_srch, l_theta, l_srch_code, l_fll, l_loop0, l_loop1, l_loop2;
  wire [2*32-1:0] l_trk, l_frame, l_aos, l_code_taps, l_code_init, l_agc, l_limits, l_dop_centre;

  gb_regs #(
      .NCH(2),
      .WEAK_EN(1)
  ) u_regs_large (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel[0]),
      .penable(penable[0]),
      .pwrite(pwrite[0]),
      .paddr(paddr[0]),
      .pwdata(pwdata[0]),
      .pstrb(pstrb[0]),
      .pprot(pprot[0]),
      .prdata(prdata[0]),
      .pready(pready[0]),
      .pslverr(pslverr[0]),
      .reg_if_fcw(reg_if_fcw[0]),
      .reg_code_fcw(reg_code_fcw[0]),
      .reg_ch_ctrl(reg_ch_ctrl[0]),
      .reg_commit_apply(reg_commit_apply[0]),
      .reg_ch_sf(l_sf),
      .reg_ch_srch(l_srch),
      .reg_ch_theta(l_theta),
      .reg_ch_srch_code(l_srch_code),
      .reg_ch_code_taps(l_code_taps),
      .reg_ch_code_init(l_code_init),
      .reg_ch_fll(l_fll),
      .reg_ch_loop0(l_loop0),
      .reg_ch_loop1(l_loop1),
      .reg_ch_loop2(l_loop2),
      .reg_ch_agc(l_agc),
      .reg_ch_trk(l_trk),
      .reg_ch_limits(l_limits),
      .reg_ch_dop_centre(l_dop_centre),
      .reg_ch_frame(l_frame),
      .reg_ch_aos(l_aos),
      .seq_state(seq_state[0]),
      .sym_boundary(sym_boundary[0]),
      .core_ch_ro(core_ch_ro[0]),
      .core_ch_cnt_evt(core_ch_cnt_evt[0]),
      .reg_dma_enable(reg_dma_enable[0]),
      .reg_dma_stop(reg_dma_stop[0]),
      .reg_ring_base(reg_ring_base[0]),
      .reg_ring_size(reg_ring_size[0]),
      .reg_ring_rptr(reg_ring_rptr[0]),
      .reg_ring_init(reg_ring_init[0]),
      .dma_ring_wptr(dma_ring_wptr[0]),
      .dma_ring_halted(dma_ring_halted[0]),
      .dma_idle(dma_idle[0]),
      .dma_evt_drop(dma_evt_drop[0]),
      .reg_weak_cfg(reg_weak_cfg[0]),
      .weak_stat(weak_stat[0]),
      .reg_ring_par_err(reg_ring_par_err[0]),
      .dma_ring_range_halt(dma_ring_range_halt[0]),
      .dma_ring_par_halt(dma_ring_par_halt[0]),
      .dma_evt_buf_err(dma_evt_buf_err[0]),
      .reg_meas_ctrl(reg_meas_ctrl[0]),
      .reg_meas_period(reg_meas_period[0]),
      .reg_meas_trig(reg_meas_trig[0]),
      .meas_snapshot(meas_snapshot[0]),
      .meas_seq(meas_seq[0]),
      .meas_drop_count(meas_drop_count[0]),
      .reg_tx_ctrl(reg_tx_ctrl[0]),
      .reg_tx_sf(reg_tx_sf[0]),
      .reg_tx_frame_len(reg_tx_frame_len[0]),
      .reg_tx_code_taps(reg_tx_code_taps[0]),
      .reg_tx_code_init(reg_tx_code_init[0]),
      .reg_tx_amp(reg_tx_amp[0]),
      .reg_tx_wr_valid(reg_tx_wr_valid[0]),
      .reg_tx_wr_data(reg_tx_wr_data[0]),
      .tx_wr_ready(tx_wr_ready[0]),
      .tx_frame_boundary(tx_frame_boundary[0]),
      .tx_status(tx_status[0]),
      .tx_evt_frame(tx_evt_frame[0]),
      .tx_evt_idle(tx_evt_idle[0]),
      .tx_code_chip(tx_code_chip[0]),
      .tx_code_frac(tx_code_frac[0]),
      .tx_code_epoch(tx_code_epoch[0]),
      .tx_slaved(tx_slaved[0]),
      .car_apply(car_apply[0]),
      .car_phase(car_phase[0]),
      .car_follow(car_follow[0]),
      .car_hold(car_hold[0]),
      .car_n_zero(car_n_zero[0]),
      .reg_coh_en(reg_coh_en[0]),
      .reg_coh_sign(reg_coh_sign[0]),
      .reg_coh_ch(reg_coh_ch[0]),
      .reg_coh_m(reg_coh_m[0]),
      .reg_coh_n(reg_coh_n[0]),
      .reg_coh_cnum(reg_coh_cnum[0]),
      .reg_coh_cword(reg_coh_cword[0]),
      .reg_coh_en_shadow(reg_coh_en_shadow[0]),
      .reg_coh_sign_shadow(reg_coh_sign_shadow[0]),
      .reg_coh_ch_shadow(reg_coh_ch_shadow[0]),
      .reg_coh_m_shadow(reg_coh_m_shadow[0]),
      .reg_coh_n_shadow(reg_coh_n_shadow[0]),
      .reg_coh_cnum_shadow(reg_coh_cnum_shadow[0]),
      .reg_coh_pending(reg_coh_pending[0]),
      .core_illegal(core_illegal[0]),
      .reg_evt_parity(reg_evt_parity[0]),
      .reg_irq_enable(reg_irq_enable[0]),
      .reg_irq_clear(reg_irq_clear[0]),
      .irq_status(irq_status[0])
  );

  gb_irq u_irq_large (
      .clk(clk),
      .rst_n(rst_n),
      .core_irq_evt(irq_evt_all[0]),
      .reg_irq_enable(reg_irq_enable[0]),
      .reg_irq_clear(reg_irq_clear[0]),
      .irq_status(irq_status[0]),
      .irq(irq[0])
  );

  // small build
  wire [31:0] s_sf, s_srch, s_theta, s_srch_code, s_fll, s_loop0, s_loop1, s_loop2;
  wire [31:0] s_trk, s_frame, s_aos, s_code_taps, s_code_init, s_agc, s_limits, s_dop_centre;
  wire [7:0] s_ctrl;
  wire s_apply;
  wire [95:0] s_weak_cfg;

  gb_regs #(
      .NCH(1),
      .WEAK_EN(0)
  ) u_regs_small (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel[1]),
      .penable(penable[1]),
      .pwrite(pwrite[1]),
      .paddr(paddr[1]),
      .pwdata(pwdata[1]),
      .pstrb(pstrb[1]),
      .pprot(pprot[1]),
      .prdata(prdata[1]),
      .pready(pready[1]),
      .pslverr(pslverr[1]),
      .reg_if_fcw(reg_if_fcw[1]),
      .reg_code_fcw(reg_code_fcw[1]),
      .reg_ch_ctrl(s_ctrl),
      .reg_commit_apply(s_apply),
      .reg_ch_sf(s_sf),
      .reg_ch_srch(s_srch),
      .reg_ch_theta(s_theta),
      .reg_ch_srch_code(s_srch_code),
      .reg_ch_code_taps(s_code_taps),
      .reg_ch_code_init(s_code_init),
      .reg_ch_fll(s_fll),
      .reg_ch_loop0(s_loop0),
      .reg_ch_loop1(s_loop1),
      .reg_ch_loop2(s_loop2),
      .reg_ch_agc(s_agc),
      .reg_ch_trk(s_trk),
      .reg_ch_limits(s_limits),
      .reg_ch_dop_centre(s_dop_centre),
      .reg_ch_frame(s_frame),
      .reg_ch_aos(s_aos),
      .seq_state(seq_state[1][2:0]),
      .sym_boundary(sym_boundary[1][0]),
      .core_ch_ro(core_ch_ro[1][6*32-1:0]),
      .core_ch_cnt_evt(core_ch_cnt_evt[1][12:0]),
      .reg_dma_enable(reg_dma_enable[1]),
      .reg_dma_stop(reg_dma_stop[1]),
      .reg_ring_base(reg_ring_base[1]),
      .reg_ring_size(reg_ring_size[1]),
      .reg_ring_rptr(reg_ring_rptr[1]),
      .reg_ring_init(reg_ring_init[1]),
      .dma_ring_wptr(dma_ring_wptr[1]),
      .dma_ring_halted(dma_ring_halted[1]),
      .dma_idle(dma_idle[1]),
      .dma_evt_drop(dma_evt_drop[1]),
      .reg_weak_cfg(s_weak_cfg),
      .weak_stat(weak_stat[1][127:0]),
      .reg_ring_par_err(reg_ring_par_err[1]),
      .dma_ring_range_halt(dma_ring_range_halt[1]),
      .dma_ring_par_halt(dma_ring_par_halt[1]),
      .dma_evt_buf_err(dma_evt_buf_err[1]),
      .reg_meas_ctrl(reg_meas_ctrl[1]),
      .reg_meas_period(reg_meas_period[1]),
      .reg_meas_trig(reg_meas_trig[1]),
      .meas_snapshot(meas_snapshot[1]),
      .meas_seq(meas_seq[1]),
      .meas_drop_count(meas_drop_count[1]),
      .reg_tx_ctrl(reg_tx_ctrl[1]),
      .reg_tx_sf(reg_tx_sf[1]),
      .reg_tx_frame_len(reg_tx_frame_len[1]),
      .reg_tx_code_taps(reg_tx_code_taps[1]),
      .reg_tx_code_init(reg_tx_code_init[1]),
      .reg_tx_amp(reg_tx_amp[1]),
      .reg_tx_wr_valid(reg_tx_wr_valid[1]),
      .reg_tx_wr_data(reg_tx_wr_data[1]),
      .tx_wr_ready(tx_wr_ready[1]),
      .tx_frame_boundary(tx_frame_boundary[1]),
      .tx_status(tx_status[1]),
      .tx_evt_frame(tx_evt_frame[1]),
      .tx_evt_idle(tx_evt_idle[1]),
      .tx_code_chip(tx_code_chip[1]),
      .tx_code_frac(tx_code_frac[1]),
      .tx_code_epoch(tx_code_epoch[1]),
      .tx_slaved(tx_slaved[1]),
      .car_apply(car_apply[1]),
      .car_phase(car_phase[1]),
      .car_follow(car_follow[1]),
      .car_hold(car_hold[1]),
      .car_n_zero(car_n_zero[1]),
      .reg_coh_en(reg_coh_en[1]),
      .reg_coh_sign(reg_coh_sign[1]),
      .reg_coh_ch(reg_coh_ch[1]),
      .reg_coh_m(reg_coh_m[1]),
      .reg_coh_n(reg_coh_n[1]),
      .reg_coh_cnum(reg_coh_cnum[1]),
      .reg_coh_cword(reg_coh_cword[1]),
      .reg_coh_en_shadow(reg_coh_en_shadow[1]),
      .reg_coh_sign_shadow(reg_coh_sign_shadow[1]),
      .reg_coh_ch_shadow(reg_coh_ch_shadow[1]),
      .reg_coh_m_shadow(reg_coh_m_shadow[1]),
      .reg_coh_n_shadow(reg_coh_n_shadow[1]),
      .reg_coh_cnum_shadow(reg_coh_cnum_shadow[1]),
      .reg_coh_pending(reg_coh_pending[1]),
      .core_illegal(core_illegal[1]),
      .reg_evt_parity(reg_evt_parity[1]),
      .reg_irq_enable(reg_irq_enable[1]),
      .reg_irq_clear(reg_irq_clear[1]),
      .irq_status(irq_status[1])
  );

  gb_irq u_irq_small (
      .clk(clk),
      .rst_n(rst_n),
      .core_irq_evt(irq_evt_all[1]),
      .reg_irq_enable(reg_irq_enable[1]),
      .reg_irq_clear(reg_irq_clear[1]),
      .irq_status(irq_status[1]),
      .irq(irq[1])
  );

  // outputs gathered per build, channel-major, in the table's index order
  assign active_out[0] = {
    l_aos[63:32],
    l_frame[63:32],
    l_trk[63:32],
    l_loop2[63:32],
    l_loop1[63:32],
    l_loop0[63:32],
    l_fll[63:32],
    l_srch_code[63:32],
    l_theta[63:32],
    l_srch[63:32],
    l_sf[63:32],
    l_aos[31:0],
    l_frame[31:0],
    l_trk[31:0],
    l_loop2[31:0],
    l_loop1[31:0],
    l_loop0[31:0],
    l_fll[31:0],
    l_srch_code[31:0],
    l_theta[31:0],
    l_srch[31:0],
    l_sf[31:0]
  };
  assign direct_out[0] = {
    l_dop_centre[63:32],
    l_limits[63:32],
    l_agc[63:32],
    l_code_init[63:32],
    l_code_taps[63:32],
    l_dop_centre[31:0],
    l_limits[31:0],
    l_agc[31:0],
    l_code_init[31:0],
    l_code_taps[31:0]
  };
  assign active_out[1] = {
    {(11 * 32) {1'b0}},
    s_aos,
    s_frame,
    s_trk,
    s_loop2,
    s_loop1,
    s_loop0,
    s_fll,
    s_srch_code,
    s_theta,
    s_srch,
    s_sf
  };
  assign direct_out[1] = {
    {(5 * 32) {1'b0}}, s_dop_centre, s_limits, s_agc, s_code_init, s_code_taps
  };
  assign reg_ch_ctrl[1] = {8'h00, s_ctrl};
  assign reg_weak_cfg[1] = {96'd0, s_weak_cfg};
  assign irq_evt_all[0] = core_irq_evt[0] | (24'(reg_evt_parity[0]) << regs_irq_parity());
  assign irq_evt_all[1] = core_irq_evt[1] | (24'(reg_evt_parity[1]) << regs_irq_parity());
  assign reg_commit_apply[1] = {1'b0, s_apply};

  // register table from the header
  int        tab_kind   [DUTS] [WORDS];
  int        tab_reset  [DUTS] [WORDS];
  int        tab_mask   [DUTS] [WORDS];
  int        tab_unit   [DUTS] [WORDS];
  int        tab_index  [DUTS] [WORDS];
  int        nch_of     [DUTS];

  // expected state
  bit [31:0] exp_val    [DUTS] [WORDS];
  bit [31:0] exp_active [DUTS] [MAXCH] [SHADOWS];
  bit [31:0] exp_tx_active[DUTS] [2];
  bit [31:0] exp_tx_count[DUTS] [3];
  bit        exp_tx_pending[DUTS];
  bit [31:0] exp_coh_active[DUTS] [4];
  bit        exp_coh_pending[DUTS];
  int        coh_applies[DUTS];
  bit [ILLEGAL_W-1:0] exp_illegal[DUTS];
  bit [31:0] exp_illegal_count[DUTS];
  bit [31:0] exp_buf_count[DUTS];
  bit        exp_par_err[DUTS] [PARS];
  int        exp_first[DUTS];
  int        par_n      [DUTS];
  int        par_addr   [DUTS] [PARS];
  int        par_active [DUTS] [PARS];
  int        par_group  [DUTS] [PARS];
  int        par_word   [DUTS] [PARS];
  bit [31:0] exp_count  [DUTS] [MAXCH] [13];
  bit [31:0] exp_drop   [DUTS] [    3];
  bit [23:0] exp_irq    [DUTS];

  int        errors = 0;
  int        checks = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic check32(input string what, input bit [31:0] got, input bit [31:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got %08h, expected %08h", what, got, want));
  endtask

  task automatic load_table();
    int count, i, addr, kind, reset, mask, unit, index;
    for (int d = 0; d < DUTS; d++) begin
      nch_of[d] = (d == 0) ? 2 : 1;
      for (int w = 0; w < WORDS; w++) tab_kind[d][w] = KIND_NONE;
      count = regs_table_build(nch_of[d], (d == 0) ? 1 : 0);
      for (i = 0; i < count; i++) begin
        regs_table_entry(i, addr, kind, reset, mask, unit, index);
        tab_kind[d][addr/4]  = kind;
        tab_reset[d][addr/4] = reset;
        tab_mask[d][addr/4]  = mask;
        tab_unit[d][addr/4]  = unit;
        tab_index[d][addr/4] = index;
      end
      par_n[d] = regs_par_count();
      for (i = 0; i < par_n[d]; i++)
        regs_par_entry(i, par_addr[d][i], par_active[d][i], par_group[d][i], par_word[d][i]);
    end
  endtask

  // expected state after a hard reset
  task automatic model_reset();
    for (int d = 0; d < DUTS; d++) begin
      for (int w = 0; w < WORDS; w++) begin
        exp_val[d][w] = tab_reset[d][w];
        if (tab_kind[d][w] == KIND_SHADOW)
          exp_active[d][tab_unit[d][w]][tab_index[d][w]] = tab_reset[d][w];
      end
      for (int c = 0; c < MAXCH; c++) for (int n = 0; n < 13; n++) exp_count[d][c][n] = 0;
      for (int r = 0; r < 3; r++) exp_drop[d][r] = 0;
      exp_irq[d] = 0;
      exp_tx_active[d][0] = exp_val[d][regs_tx_ctrl()/4+2];
      exp_tx_active[d][1] = exp_val[d][regs_tx_ctrl()/4+3];
      for (int n = 0; n < 3; n++) exp_tx_count[d][n] = 0;
      exp_tx_pending[d] = 0;
      for (int k = 0; k < 4; k++) exp_coh_active[d][k] = exp_val[d][regs_coh_ctrl()/4+k];
      exp_coh_pending[d] = 0;
      exp_illegal[d] = 0;
      exp_illegal_count[d] = 0;
      exp_buf_count[d] = 0;
      for (int i = 0; i < PARS; i++) exp_par_err[d][i] = 0;
      exp_first[d] = -1;
    end
  endtask

  function automatic bit [31:0] merge(input bit [31:0] old, input bit [31:0] data,
                                      input bit [3:0] strb);
    bit [31:0] result = old;
    for (int lane = 0; lane < 4; lane++) if (strb[lane]) result[lane*8+:8] = data[lane*8+:8];
    return result;
  endfunction

  // a commit copies every shadow word of the channel
  function automatic void copy_active(input int d, input int unit);
    for (int w = 0; w < WORDS; w++)
    if (tab_kind[d][w] == KIND_SHADOW && tab_unit[d][w] == unit)
      exp_active[d][unit][tab_index[d][w]] = exp_val[d][w];
  endfunction

  function automatic void copy_tx_active(input int d);
    exp_tx_active[d][0] = exp_val[d][regs_tx_ctrl()/4+2];
    exp_tx_active[d][1] = exp_val[d][regs_tx_ctrl()/4+3];
    exp_tx_pending[d] = 0;
  endfunction

  // SEU_PARITY from the words whose errors are expected
  function automatic bit [31:0] expect_parity(input int d);
    bit [31:0] value = 0;
    for (int i = 0; i < par_n[d]; i++) if (exp_par_err[d][i]) value[par_group[d][i]] = 1'b1;
    if (exp_first[d] >= 0) begin
      value[regs_seu_word_lsb()+:6] = 6'(par_word[d][exp_first[d]]);
      value[regs_seu_group_lsb()+:3] = 3'(par_group[d][exp_first[d]]);
      value[regs_seu_valid_bit()] = 1'b1;
    end
    return value;
  endfunction

  function automatic bit [31:0] expect_hw(input int d, input int index);
    if (index == 0) return meas_drop_count[d];
    if (index == 1) return {16'd0, meas_seq[d]};
    if (index < 18) return meas_snapshot[d][(index-2)*32+:32];
    if (index == 18) return {tx_slaved[d], 7'd0, tx_code_frac[d][31:24], 6'd0, tx_code_chip[d]};
    if (index == 19) return tx_code_epoch[d];
    if (index >= 28 && index <= 30) return meas_snapshot[d][(index-12)*32+:32];
    if (index == 31) return car_phase[d];
    return weak_stat[d][(index-20)*32+:32];
  endfunction

  // expected read data of a mapped word
  function automatic bit [31:0] expect_read(input int d, input int w);
    int unit = tab_unit[d][w];
    int index = tab_index[d][w];
    case (tab_kind[d][w])
      KIND_RW, KIND_SHADOW, KIND_CTRL, KIND_CONST: return exp_val[d][w];
      KIND_W1C: return {8'h00, exp_irq[d]};
      KIND_CH_RO: return core_ch_ro[d][(unit*6+index)*32+:32];
      KIND_COUNTER: return exp_count[d][unit][index];
      KIND_RING_WPTR: return dma_ring_wptr[d][unit*32+:32];
      KIND_RING_DROP: return exp_drop[d][unit];
      KIND_DMA_STATUS: begin
        bit [31:0] value = {25'd0, dma_ring_halted[d], 3'd0, dma_idle[d]};
        value[regs_dma_range_lsb()+:3] = dma_ring_range_halt[d];
        value[regs_dma_parity_lsb()+:3] = dma_ring_par_halt[d];
        return value;
      end
      KIND_SEU_PARITY: return expect_parity(d);
      KIND_ILLEGAL: return 32'(exp_illegal[d]);
      KIND_ILLEGAL_CNT: return exp_illegal_count[d];
      KIND_BUF_CNT: return exp_buf_count[d];
      KIND_HW: return expect_hw(d, index);
      KIND_TX_CTRL, KIND_TX_SHADOW, KIND_COH: return exp_val[d][w];
      KIND_TX_CNT: return exp_tx_count[d][index];
      KIND_TX_STATUS: begin
        bit [31:0] value = tx_status[d];
        value |= {car_n_zero[d], car_hold[d], car_follow[d]} << regs_coh_follow_lsb();
        if (exp_coh_pending[d]) value |= regs_coh_pending_bit() | regs_tx_pending_bit();
        if (exp_tx_pending[d]) value |= regs_tx_pending_bit();
        return value;
      end
      KIND_CH_ENABLE: begin
        bit [31:0] value = 0;
        for (int c = 0; c < nch_of[d]; c++)
          value[c] = (exp_val[d][regs_ch_addr(c, regs_ofs_ctrl())/4] & regs_enable_mask()) != 0;
        return value;
      end
      default: return 32'h0;
    endcase
  endfunction

  // expected effect of a completed write
  function automatic void model_write(input int d, input int w, input bit [31:0] data,
                                      input bit [3:0] strb);
    int unit = tab_unit[d][w];
    bit [31:0] merged = merge(exp_val[d][w], data, strb) & tab_mask[d][w];
    bit refused = tab_kind[d][w] == KIND_COH && exp_coh_pending[d];
    case (tab_kind[d][w])
      KIND_RW, KIND_SHADOW, KIND_CTRL, KIND_TX_CTRL, KIND_TX_SHADOW: exp_val[d][w] = merged;
      KIND_W1C: exp_irq[d] = exp_irq[d] & ~merge(32'h0, data, strb);
      KIND_COH: if (!exp_coh_pending[d]) exp_val[d][w] = merged;
      KIND_ILLEGAL: exp_illegal[d] = exp_illegal[d] & ~ILLEGAL_W'(merge(32'h0, data, strb));
      KIND_FIFO: if (!tx_wr_ready[d]) exp_tx_count[d][2]++;
      KIND_CH_ENABLE: begin
        for (int c = 0; c < nch_of[d]; c++) begin
          automatic int ctrl = regs_ch_addr(c, regs_ofs_ctrl()) / 4;
          if (strb[0])
            exp_val[d][ctrl] = data[c] ? (exp_val[d][ctrl] | regs_enable_mask()) :
                (exp_val[d][ctrl] & ~regs_enable_mask());
        end
      end
      default: ;
    endcase
    if (tab_kind[d][w] == KIND_CTRL && strb[0] && data[$clog2(
            regs_commit_bit()
        )] && seq_state[d][unit*3+:3] != regs_seq_track())
      copy_active(d, unit);
    if (tab_kind[d][w] == KIND_TX_CTRL && strb[0] && (data & regs_tx_commit_bit()) != 0) begin
      if (tx_frame_boundary[d]) copy_tx_active(d);
      else exp_tx_pending[d] = 1;
      exp_coh_pending[d] = 1;
    end
    // a rewrite clears a parity error, and a commit rewrites the active copy
    for (int i = 0; i < par_n[d]; i++) begin
      if (par_addr[d][i] / 4 != w) continue;
      if (par_active[d][i] == 0 && tab_kind[d][w] != KIND_FIFO && !(tab_kind[d][w] == KIND_COH && refused))
        exp_par_err[d][i] = 0;
    end
    if (tab_kind[d][w] == KIND_CTRL && strb[0] && data[$clog2(regs_commit_bit())] &&
        seq_state[d][unit*3+:3] != regs_seq_track())
      clear_active_errors(d, regs_ch_addr(unit, 0), regs_ch_addr(unit, 'hFC));
    if (tab_kind[d][w] == KIND_TX_CTRL && strb[0] && (data & regs_tx_commit_bit()) != 0 &&
        tx_frame_boundary[d])
      clear_active_errors(d, regs_tx_ctrl(), regs_tx_ctrl() + 'h0C);
    if (!has_errors(d)) exp_first[d] = -1;
  endfunction

  // Active copies take the shadow's stored parity, so they fail again if
  // their shadow still fails.
  function automatic void clear_active_errors(input int d, input int lo, input int hi);
    for (int i = 0; i < par_n[d]; i++) begin
      if (par_active[d][i] == 0 || par_addr[d][i] < lo || par_addr[d][i] > hi) continue;
      exp_par_err[d][i] = shadow_error(d, par_addr[d][i]);
    end
  endfunction

  function automatic bit shadow_error(input int d, input int addr);
    for (int i = 0; i < par_n[d]; i++)
    if (par_active[d][i] == 0 && par_addr[d][i] == addr) return exp_par_err[d][i];
    return 0;
  endfunction

  function automatic bit has_errors(input int d);
    for (int i = 0; i < par_n[d]; i++) if (exp_par_err[d][i]) return 1;
    return 0;
  endfunction

  function automatic int table_ofs(input int d, input int unit, input int k);
    for (int w = 0; w < WORDS; w++)
    if (tab_kind[d][w] == KIND_SHADOW && tab_unit[d][w] == unit && tab_index[d][w] == k)
      return w * 4 - regs_ch_addr(unit, 0);
    return 0;
  endfunction

  // one stored bit of a register word inverted from the testbench
  localparam int DUT_OF_FLIP_LARGE = 0;
  localparam int DUT_OF_FLIP_SMALL = 1;

  task automatic flip_large(input int addr, input int active, input int b);
    int ofs = addr & 'hFF;
    int kind = tab_kind[DUT_OF_FLIP_LARGE][addr/4];
    int index = tab_index[DUT_OF_FLIP_LARGE][addr/4];
    case (addr)
      'h008: u_regs_large.if_fcw_q[b] = ~u_regs_large.if_fcw_q[b];
      'h00C: u_regs_large.code_fcw_q[b] = ~u_regs_large.code_fcw_q[b];
      'h014: u_regs_large.irq_enable_q[b] = ~u_regs_large.irq_enable_q[b];
      'h080: u_regs_large.meas_ctrl_q[b] = ~u_regs_large.meas_ctrl_q[b];
      'h084: u_regs_large.meas_period_q[b] = ~u_regs_large.meas_period_q[b];
      'h020: if (b == 0) u_regs_large.dma_enable_q = ~u_regs_large.dma_enable_q;
        else u_regs_large.dma_stop_q = ~u_regs_large.dma_stop_q;
      'h040: u_regs_large.g_ring[0].g_on.base_q[b] = ~u_regs_large.g_ring[0].g_on.base_q[b];
      'h044: u_regs_large.g_ring[0].g_on.size_q[b] = ~u_regs_large.g_ring[0].g_on.size_q[b];
      'h04C: u_regs_large.g_ring[0].g_on.rptr_q[b] = ~u_regs_large.g_ring[0].g_on.rptr_q[b];
      'h050: u_regs_large.g_ring[1].g_on.base_q[b] = ~u_regs_large.g_ring[1].g_on.base_q[b];
      'h054: u_regs_large.g_ring[1].g_on.size_q[b] = ~u_regs_large.g_ring[1].g_on.size_q[b];
      'h05C: u_regs_large.g_ring[1].g_on.rptr_q[b] = ~u_regs_large.g_ring[1].g_on.rptr_q[b];
      'h060: u_regs_large.g_ring[2].g_on.base_q[b] = ~u_regs_large.g_ring[2].g_on.base_q[b];
      'h064: u_regs_large.g_ring[2].g_on.size_q[b] = ~u_regs_large.g_ring[2].g_on.size_q[b];
      'h06C: u_regs_large.g_ring[2].g_on.rptr_q[b] = ~u_regs_large.g_ring[2].g_on.rptr_q[b];
      'h300: u_regs_large.u_tx.ctrl_q[b] = ~u_regs_large.u_tx.ctrl_q[b];
      'h308: if (active) u_regs_large.u_tx.sf_active_q[b] = ~u_regs_large.u_tx.sf_active_q[b];
        else u_regs_large.u_tx.sf_q[b] = ~u_regs_large.u_tx.sf_q[b];
      'h30C: if (active) u_regs_large.u_tx.frame_active_q[b] = ~u_regs_large.u_tx.frame_active_q[b];
        else u_regs_large.u_tx.frame_q[b] = ~u_regs_large.u_tx.frame_q[b];
      'h310: u_regs_large.u_tx.code_taps_q[b] = ~u_regs_large.u_tx.code_taps_q[b];
      'h314: u_regs_large.u_tx.code_init_q[b] = ~u_regs_large.u_tx.code_init_q[b];
      'h318: u_regs_large.u_tx.amp_q[b] = ~u_regs_large.u_tx.amp_q[b];
      'h334: if (active) u_regs_large.u_tx.coh_ctrl_active_q[b] = ~u_regs_large.u_tx.coh_ctrl_active_q[b];
        else u_regs_large.u_tx.coh_ctrl_q[b] = ~u_regs_large.u_tx.coh_ctrl_q[b];
      'h338: if (active) u_regs_large.u_tx.coh_ratio_active_q[b] = ~u_regs_large.u_tx.coh_ratio_active_q[b];
        else u_regs_large.u_tx.coh_ratio_q[b] = ~u_regs_large.u_tx.coh_ratio_q[b];
      'h33C: if (active) u_regs_large.u_tx.coh_cword_active_q[b] = ~u_regs_large.u_tx.coh_cword_active_q[b];
        else u_regs_large.u_tx.coh_cword_q[b] = ~u_regs_large.u_tx.coh_cword_q[b];
      'h340: if (active) u_regs_large.u_tx.coh_cnum_active_q[b] = ~u_regs_large.u_tx.coh_cnum_active_q[b];
        else u_regs_large.u_tx.coh_cnum_q[b] = ~u_regs_large.u_tx.coh_cnum_q[b];
      default: begin
        if (addr >> 8 == 1) begin
          if (ofs == 0) u_regs_large.g_ch[0].u_ch.ctrl_q[b] = ~u_regs_large.g_ch[0].u_ch.ctrl_q[b];
          else if (kind == KIND_SHADOW && index < 11 && active)
            u_regs_large.g_ch[0].u_ch.active_q[index*32+b] = ~u_regs_large.g_ch[0].u_ch.active_q[index*32+b];
          else if (kind == KIND_SHADOW && index < 11)
            u_regs_large.g_ch[0].u_ch.shadow_q[index*32+b] = ~u_regs_large.g_ch[0].u_ch.shadow_q[index*32+b];
          else if (kind == KIND_SHADOW && active)
            u_regs_large.g_ch[0].u_ch.g_weak.weak_active_q[(index-11)*32+b] =
                ~u_regs_large.g_ch[0].u_ch.g_weak.weak_active_q[(index-11)*32+b];
          else if (kind == KIND_SHADOW)
            u_regs_large.g_ch[0].u_ch.g_weak.weak_shadow_q[(index-11)*32+b] =
                ~u_regs_large.g_ch[0].u_ch.g_weak.weak_shadow_q[(index-11)*32+b];
          else u_regs_large.g_ch[0].u_ch.direct_q[(index-10)*32+b] = ~u_regs_large.g_ch[0].u_ch.direct_q[(index-10)*32+b];
        end
        if (addr >> 8 == 2) begin
          if (ofs == 0) u_regs_large.g_ch[1].u_ch.ctrl_q[b] = ~u_regs_large.g_ch[1].u_ch.ctrl_q[b];
          else if (kind == KIND_SHADOW && index < 11 && active)
            u_regs_large.g_ch[1].u_ch.active_q[index*32+b] = ~u_regs_large.g_ch[1].u_ch.active_q[index*32+b];
          else if (kind == KIND_SHADOW && index < 11)
            u_regs_large.g_ch[1].u_ch.shadow_q[index*32+b] = ~u_regs_large.g_ch[1].u_ch.shadow_q[index*32+b];
          else if (kind == KIND_SHADOW && active)
            u_regs_large.g_ch[1].u_ch.g_weak.weak_active_q[(index-11)*32+b] =
                ~u_regs_large.g_ch[1].u_ch.g_weak.weak_active_q[(index-11)*32+b];
          else if (kind == KIND_SHADOW)
            u_regs_large.g_ch[1].u_ch.g_weak.weak_shadow_q[(index-11)*32+b] =
                ~u_regs_large.g_ch[1].u_ch.g_weak.weak_shadow_q[(index-11)*32+b];
          else u_regs_large.g_ch[1].u_ch.direct_q[(index-10)*32+b] = ~u_regs_large.g_ch[1].u_ch.direct_q[(index-10)*32+b];
        end
      end
    endcase
  endtask

  task automatic flip_small(input int addr, input int active, input int b);
    int ofs = addr & 'hFF;
    int kind = tab_kind[DUT_OF_FLIP_SMALL][addr/4];
    int index = tab_index[DUT_OF_FLIP_SMALL][addr/4];
    case (addr)
      'h008: u_regs_small.if_fcw_q[b] = ~u_regs_small.if_fcw_q[b];
      'h00C: u_regs_small.code_fcw_q[b] = ~u_regs_small.code_fcw_q[b];
      'h014: u_regs_small.irq_enable_q[b] = ~u_regs_small.irq_enable_q[b];
      'h080: u_regs_small.meas_ctrl_q[b] = ~u_regs_small.meas_ctrl_q[b];
      'h084: u_regs_small.meas_period_q[b] = ~u_regs_small.meas_period_q[b];
      'h020: if (b == 0) u_regs_small.dma_enable_q = ~u_regs_small.dma_enable_q;
        else u_regs_small.dma_stop_q = ~u_regs_small.dma_stop_q;
      'h040: u_regs_small.g_ring[0].g_on.base_q[b] = ~u_regs_small.g_ring[0].g_on.base_q[b];
      'h044: u_regs_small.g_ring[0].g_on.size_q[b] = ~u_regs_small.g_ring[0].g_on.size_q[b];
      'h04C: u_regs_small.g_ring[0].g_on.rptr_q[b] = ~u_regs_small.g_ring[0].g_on.rptr_q[b];
      'h060: u_regs_small.g_ring[2].g_on.base_q[b] = ~u_regs_small.g_ring[2].g_on.base_q[b];
      'h064: u_regs_small.g_ring[2].g_on.size_q[b] = ~u_regs_small.g_ring[2].g_on.size_q[b];
      'h06C: u_regs_small.g_ring[2].g_on.rptr_q[b] = ~u_regs_small.g_ring[2].g_on.rptr_q[b];
      'h300: u_regs_small.u_tx.ctrl_q[b] = ~u_regs_small.u_tx.ctrl_q[b];
      'h308: if (active) u_regs_small.u_tx.sf_active_q[b] = ~u_regs_small.u_tx.sf_active_q[b];
        else u_regs_small.u_tx.sf_q[b] = ~u_regs_small.u_tx.sf_q[b];
      'h30C: if (active) u_regs_small.u_tx.frame_active_q[b] = ~u_regs_small.u_tx.frame_active_q[b];
        else u_regs_small.u_tx.frame_q[b] = ~u_regs_small.u_tx.frame_q[b];
      'h310: u_regs_small.u_tx.code_taps_q[b] = ~u_regs_small.u_tx.code_taps_q[b];
      'h314: u_regs_small.u_tx.code_init_q[b] = ~u_regs_small.u_tx.code_init_q[b];
      'h318: u_regs_small.u_tx.amp_q[b] = ~u_regs_small.u_tx.amp_q[b];
      'h334: if (active) u_regs_small.u_tx.coh_ctrl_active_q[b] = ~u_regs_small.u_tx.coh_ctrl_active_q[b];
        else u_regs_small.u_tx.coh_ctrl_q[b] = ~u_regs_small.u_tx.coh_ctrl_q[b];
      'h338: if (active) u_regs_small.u_tx.coh_ratio_active_q[b] = ~u_regs_small.u_tx.coh_ratio_active_q[b];
        else u_regs_small.u_tx.coh_ratio_q[b] = ~u_regs_small.u_tx.coh_ratio_q[b];
      'h33C: if (active) u_regs_small.u_tx.coh_cword_active_q[b] = ~u_regs_small.u_tx.coh_cword_active_q[b];
        else u_regs_small.u_tx.coh_cword_q[b] = ~u_regs_small.u_tx.coh_cword_q[b];
      'h340: if (active) u_regs_small.u_tx.coh_cnum_active_q[b] = ~u_regs_small.u_tx.coh_cnum_active_q[b];
        else u_regs_small.u_tx.coh_cnum_q[b] = ~u_regs_small.u_tx.coh_cnum_q[b];
      default: begin
        if (addr >> 8 == 1) begin
          if (ofs == 0) u_regs_small.g_ch[0].u_ch.ctrl_q[b] = ~u_regs_small.g_ch[0].u_ch.ctrl_q[b];
          else if (kind == KIND_SHADOW && index < 11 && active)
            u_regs_small.g_ch[0].u_ch.active_q[index*32+b] = ~u_regs_small.g_ch[0].u_ch.active_q[index*32+b];
          else if (kind == KIND_SHADOW && index < 11)
            u_regs_small.g_ch[0].u_ch.shadow_q[index*32+b] = ~u_regs_small.g_ch[0].u_ch.shadow_q[index*32+b];
          else u_regs_small.g_ch[0].u_ch.direct_q[(index-10)*32+b] = ~u_regs_small.g_ch[0].u_ch.direct_q[(index-10)*32+b];
        end
      end
    endcase
  endtask

  task automatic flip(input int d, input int addr, input int active, input int b);
    if (d == 0) flip_large(addr, active, b);
    else flip_small(addr, active, b);
  endtask

  // scrub position of a build, and the parity entry of a word
  function automatic int scrub_at(input int d);
    return (d == 0) ? int'(u_regs_large.scrub_q) : int'(u_regs_small.scrub_q);
  endfunction

  function automatic bit scrubbed(input int d, input int i);
    return par_group[d][i] == regs_group_ch0() || par_group[d][i] == regs_group_ch1();
  endfunction

  function automatic int par_index(input int d, input int addr, input int active);
    for (int i = 0; i < par_n[d]; i++) if (par_addr[d][i] == addr && par_active[d][i] == active) return i;
    return -1;
  endfunction

  // stored CH_CTRL word and parity bit of a channel, as the scrub sees them
  function automatic bit ctrl_fails(input int d, input int c);
    if (d == 1) return ^{u_regs_small.g_ch[0].u_ch.ctrl_q, u_regs_small.g_ch[0].u_ch.ctrl_par_q};
    if (c == 0) return ^{u_regs_large.g_ch[0].u_ch.ctrl_q, u_regs_large.g_ch[0].u_ch.ctrl_par_q};
    return ^{u_regs_large.g_ch[1].u_ch.ctrl_q, u_regs_large.g_ch[1].u_ch.ctrl_par_q};
  endfunction

  task automatic flip_ctrl_parity(input int d, input int c);
    if (d == 1) u_regs_small.g_ch[0].u_ch.ctrl_par_q = ~u_regs_small.g_ch[0].u_ch.ctrl_par_q;
    else if (c == 0) u_regs_large.g_ch[0].u_ch.ctrl_par_q = ~u_regs_large.g_ch[0].u_ch.ctrl_par_q;
    else u_regs_large.g_ch[1].u_ch.ctrl_par_q = ~u_regs_large.g_ch[1].u_ch.ctrl_par_q;
  endtask

  function automatic bit scrub_turn_of(input int d);
    return (d == 0) ? u_regs_large.scrub_turn : u_regs_small.scrub_turn;
  endfunction

  // Back-to-back pairs of a write of IF_FCW with its own value and a read of
  // ID, the heaviest load the bus can put on the read mux.
  task automatic bus_pairs(input int d, input int pairs);
    for (int k = 0; k < pairs; k++) begin
      @(posedge clk);
      #1;
      psel[d] = 1'b1;
      penable[d] = 1'b0;
      pwrite[d] = 1'b1;
      paddr[d] = 12'h008;
      pwdata[d] = exp_val[d]['h008/4];
      pstrb[d] = 4'hF;
      @(posedge clk);
      #1 penable[d] = 1'b1;
      @(posedge clk);
      #1;
      penable[d] = 1'b0;
      pwrite[d] = 1'b0;
      paddr[d] = 12'h000;
      pstrb[d] = 4'h0;
      @(posedge clk);
      #1 penable[d] = 1'b1;
    end
    @(posedge clk);
    #1;
    psel[d] = 1'b0;
    penable[d] = 1'b0;
  endtask

  // wait until the scrub position reads target after an edge
  task automatic wait_scrub(input int d, input int target);
    do begin
      @(posedge clk);
      #1;
    end while (scrub_at(d) != target);
  endtask

  // The parity event of an upset must come exactly delay + 1 edges after the
  // upset, and only then.
  task automatic expect_parity_event(input int d, input int delay, input string what);
    for (int k = 1; k <= delay + 2; k++) begin
      @(posedge clk);
      #1;
      checks++;
      if (reg_evt_parity[d] !== (k == delay + 1))
        fail($sformatf("build %0d %s: parity event %0b on edge %0d after the upset, expected on edge %0d only", d,
                       what, reg_evt_parity[d], k, delay + 1));
    end
  endtask

  // APB transfers
  task automatic apb_transfer(input int d, input bit write, input bit [11:0] addr,
                              input bit [31:0] data, input bit [3:0] strb, output bit [31:0] rdata,
                              output bit err, output int waits, output bit aborted);
    @(posedge clk);
    #1;
    psel[d] = 1'b1;
    penable[d] = 1'b0;
    pwrite[d] = write;
    paddr[d] = addr;
    pwdata[d] = data;
    pstrb[d] = write ? strb : 4'h0;
    pprot[d] = $urandom_range(0, 7);
    @(posedge clk);
    #1;
    penable[d] = 1'b1;
    waits = 0;
    aborted = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1;
        break;
      end
      if (pready[d]) break;
      waits++;
    end
    rdata = prdata[d];
    err   = pslverr[d];
    #1;
    psel[d] = 1'b0;
    penable[d] = 1'b0;
    pwrite[d] = 1'b0;
    paddr[d] = $urandom;
    pwdata[d] = $urandom;
  endtask

  task automatic apb_write(input int d, input bit [11:0] addr, input bit [31:0] data,
                           input bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit err;
    int waits;
    bit aborted;
    apb_transfer(d, 1'b1, addr, data, strb, rdata, err, waits, aborted);
    if (aborted) return;
    checks++;
    if (err !== (tab_kind[d][addr/4] == KIND_NONE ||
                 (tab_kind[d][addr/4] == KIND_FIFO && !tx_wr_ready[d]) ||
                 (tab_kind[d][addr/4] == KIND_COH && exp_coh_pending[d])))
      fail($sformatf("build %0d write %03h: PSLVERR %0b", d, addr, err));
    model_write(d, addr / 4, data, strb);
  endtask

  task automatic apb_read_check(input int d, input bit [11:0] addr);
    bit [31:0] rdata;
    bit err;
    int waits;
    bit [31:0] want;
    bit aborted;
    apb_transfer(d, 1'b0, addr, 32'h0, 4'h0, rdata, err, waits, aborted);
    if (aborted) return;
    want = expect_read(d, addr / 4);
    checks++;
    if (err !== (tab_kind[d][addr/4] == KIND_NONE))
      fail($sformatf("build %0d read %03h: PSLVERR %0b", d, addr, err));
    check32($sformatf("build %0d read %03h", d, addr), rdata, want);
  endtask

  task automatic read_all(input int d);
    for (int w = 0; w < WORDS; w++) apb_read_check(d, w * 4);
  endtask

  // every output port against the expected register state
  task automatic check_outputs(input int d);
    for (int w = 0; w < WORDS; w++) begin
      int unit = tab_unit[d][w];
      int index = tab_index[d][w];
      string name = $sformatf("build %0d output of %03h", d, w * 4);
      if (tab_kind[d][w] == KIND_RW) begin
        case (index)
          0: check32(name, reg_if_fcw[d], exp_val[d][w]);
          1: check32(name, reg_code_fcw[d], exp_val[d][w]);
          2: check32(name, {8'h00, reg_irq_enable[d]}, exp_val[d][w]);
          3: check32(name, {30'd0, reg_dma_stop[d], reg_dma_enable[d]}, exp_val[d][w]);
          4: check32(name, reg_ring_base[d][unit*32+:32], exp_val[d][w]);
          5: check32(name, reg_ring_size[d][unit*32+:32], exp_val[d][w]);
          6: check32(name, reg_ring_rptr[d][unit*32+:32], exp_val[d][w]);
          7: check32(name, {30'd0, reg_meas_ctrl[d]}, exp_val[d][w]);
          8: check32(name, reg_meas_period[d], exp_val[d][w]);
          20: check32(name, reg_tx_code_taps[d], exp_val[d][w]);
          21: check32(name, reg_tx_code_init[d], exp_val[d][w]);
          22: check32(name, {21'd0, reg_tx_amp[d]}, exp_val[d][w]);
          default: check32(name, direct_out[d][(unit*5+index-10)*32+:32], exp_val[d][w]);
        endcase
      end else if (tab_kind[d][w] == KIND_CTRL) begin
        check32(name, {24'd0, reg_ch_ctrl[d][unit*8+:8]}, exp_val[d][w]);
      end else if (tab_kind[d][w] == KIND_SHADOW && index < 11) begin
        check32(name, active_out[d][(unit*11+index)*32+:32], exp_active[d][unit][index]);
      end else if (tab_kind[d][w] == KIND_SHADOW) begin
        check32(name, reg_weak_cfg[d][(unit*3+index-11)*32+:32], exp_active[d][unit][index]);
      end else if (tab_kind[d][w] == KIND_TX_CTRL) begin
        check32(name, {27'd0, reg_tx_ctrl[d]}, exp_val[d][w]);
      end else if (tab_kind[d][w] == KIND_TX_SHADOW && index == 0) begin
        check32(name, {17'd0, reg_tx_sf[d]}, exp_tx_active[d][0]);
      end else if (tab_kind[d][w] == KIND_TX_SHADOW) begin
        check32(name, {21'd0, reg_tx_frame_len[d]}, exp_tx_active[d][1]);
      end
    end
    check_coh_outputs(d);
  endtask

  // carrier words: active and shadow copies on their ports, and the pending flag
  task automatic check_coh_outputs(input int d);
    int base = regs_coh_ctrl() / 4;
    string name = $sformatf("build %0d carrier", d);
    check32({name, " active TX_COH_CTRL"}, {29'd0, reg_coh_ch[d], reg_coh_sign[d], reg_coh_en[d]},
            exp_coh_active[d][0]);
    check32({name, " active TX_COH_RATIO"}, {4'd0, reg_coh_n[d], 4'd0, reg_coh_m[d]}, exp_coh_active[d][1]);
    check32({name, " active TX_COH_CWORD"}, reg_coh_cword[d], exp_coh_active[d][2]);
    check32({name, " active TX_COH_CNUM"}, {20'd0, reg_coh_cnum[d]}, exp_coh_active[d][3]);
    check32({name, " shadow TX_COH_CTRL"},
            {29'd0, reg_coh_ch_shadow[d], reg_coh_sign_shadow[d], reg_coh_en_shadow[d]}, exp_val[d][base]);
    check32({name, " shadow TX_COH_RATIO"}, {4'd0, reg_coh_n_shadow[d], 4'd0, reg_coh_m_shadow[d]},
            exp_val[d][base+1]);
    check32({name, " shadow TX_COH_CNUM"}, {20'd0, reg_coh_cnum_shadow[d]}, exp_val[d][base+3]);
    check32({name, " COH_PENDING"}, 32'(reg_coh_pending[d]), 32'(exp_coh_pending[d]));
  endtask

  // The carrier's load pulse, as the carrier gives it in a commit job's
  // load cycle. It is held off while a transfer is on the bus, so that a
  // refused write never meets the load in its access cycle.
  always @(posedge clk) begin
    for (int d = 0; d < DUTS; d++) begin
      if (rst_n && car_apply[d] === 1'b1) begin
        for (int k = 0; k < 4; k++) exp_coh_active[d][k] = exp_val[d][regs_coh_ctrl()/4+k];
        clear_active_errors(d, regs_coh_ctrl(), regs_coh_ctrl() + 'h0C);
        if (!has_errors(d)) exp_first[d] = -1;
        exp_coh_pending[d] = 0;
        coh_applies[d]++;
      end
    end
  end

  int coh_wait[DUTS];
  bit coh_apply_on = 1'b1;
  always @(posedge clk or negedge rst_n) begin
    for (int d = 0; d < DUTS; d++) begin
      if (!rst_n) begin
        coh_wait[d] = 0;
        car_apply[d] <= 1'b0;
      end else if (car_apply[d] === 1'b1) begin
        car_apply[d] <= 1'b0;
        coh_wait[d] = 0;
      end else if (reg_coh_pending[d] === 1'b1 && coh_apply_on) begin
        coh_wait[d]++;
        if (coh_wait[d] >= COH_APPLY_DELAY && !psel[d]) car_apply[d] <= 1'b1;
      end
    end
  end

  // wait for the stand-in to apply a pending carrier commit
  task automatic coh_settle(input int d);
    int limit = 4 * COH_APPLY_DELAY;
    while (exp_coh_pending[d] && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    #1;
    if (exp_coh_pending[d]) fail($sformatf("build %0d: carrier commit never applied", d));
  endtask

  // reset values on the outputs while the reset is still asserted
  task automatic read_idle_check(input int d);
    check_outputs(d);
  endtask

  // one-cycle hardware pulses
  task automatic pulse_counters(input int d, input bit [25:0] mask);
    @(posedge clk);
    #1;
    core_ch_cnt_evt[d] = mask;
    for (int c = 0; c < nch_of[d]; c++)
      for (int n = 0; n < 13; n++) if (mask[c*13+n]) exp_count[d][c][n]++;
    @(posedge clk);
    #1;
    core_ch_cnt_evt[d] = '0;
  endtask

  task automatic pulse_drops(input int d, input bit [2:0] mask);
    @(posedge clk);
    #1;
    dma_evt_drop[d] = mask;
    for (int r = 0; r < 3; r++) if (mask[r] && !(d == 1 && r == 1)) exp_drop[d][r]++;
    @(posedge clk);
    #1;
    dma_evt_drop[d] = '0;
  endtask

  task automatic pulse_irq(input int d, input bit [23:0] mask);
    @(posedge clk);
    #1;
    core_irq_evt[d] = mask;
    exp_irq[d] |= mask;
    @(posedge clk);
    #1;
    core_irq_evt[d] = '0;
  endtask

  // pulses towards the measurement latch and the TX FIFO
  int        trig_pulses [DUTS];
  int        fifo_words  [DUTS];
  bit [31:0] fifo_want   [DUTS];
  always @(posedge clk) begin
    for (int d = 0; d < DUTS; d++) begin
      if (reg_meas_trig[d]) trig_pulses[d]++;
      if (reg_tx_wr_valid[d]) begin
        fifo_words[d]++;
        if (!tx_wr_ready[d]) fail("TX FIFO write passed on while the FIFO was not ready");
        if (reg_tx_wr_data[d] !== fifo_want[d]) fail("TX FIFO word changed on its way");
      end
    end
  end

  // PREADY is never high while the internal reset is asserted
  always @(posedge clk) begin
    for (int d = 0; d < DUTS; d++) if (!rst_n && pready[d]) fail("PREADY high during reset");
  end

  // ring init pulses follow BASE and SIZE writes
  int ring_inits[DUTS][3];
  always @(posedge clk) begin
    for (int d = 0; d < DUTS; d++)
    for (int r = 0; r < 3; r++) if (reg_ring_init[d][r]) ring_inits[d][r]++;
  end

  // read-only hardware inputs, with TX_STATUS bit 3 kept clear as in the core
  task automatic randomize_hw(input int d);
    for (int k = 0; k < MAXCH * 4; k++) weak_stat[d][k*32+:32] = $urandom;
    for (int k = 0; k < 19; k++) meas_snapshot[d][k*32+:32] = $urandom;
    meas_seq[d] = 16'($urandom);
    meas_drop_count[d] = $urandom;
    tx_status[d] = $urandom & ~32'(regs_tx_pending_bit()) & ~(32'hF << regs_coh_follow_lsb());
    car_phase[d] = $urandom;
    {car_n_zero[d], car_hold[d], car_follow[d]} = 3'($urandom);
    tx_code_chip[d] = 10'($urandom);
    tx_code_frac[d] = $urandom;
    tx_code_epoch[d] = $urandom;
    tx_slaved[d] = 1'($urandom);
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  // test sequence
  initial begin
    bit [31:0] value;
    bit [31:0] rdata;
    bit err;
    bit aborted;
    int waits;
    int w;
    int c;

    for (int d = 0; d < DUTS; d++) begin
      psel[d] = 0;
      penable[d] = 0;
      pwrite[d] = 0;
      paddr[d] = 0;
      pwdata[d] = 0;
      pstrb[d] = 0;
      pprot[d] = 0;
      seq_state[d] = {MAXCH{3'(regs_seq_idle())}};
      sym_boundary[d] = 0;
      core_ch_cnt_evt[d] = 0;
      dma_evt_drop[d] = 0;
      core_irq_evt[d] = 0;
      dma_idle[d] = 1;
      dma_ring_halted[d] = 3'b000;
      for (int k = 0; k < MAXCH * 6; k++) begin
        // keep the core's COMMIT_PENDING bit clear, as the core does
        core_ch_ro[d][k*32+:32] = $urandom & ~((k % 6 == 0) ? 32'(regs_pending_bit()) : 32'h0);
      end
      for (int r = 0; r < 3; r++) dma_ring_wptr[d][r*32+:32] = $urandom;
      for (int r = 0; r < 3; r++) ring_inits[d][r] = 0;
      randomize_hw(d);
      tx_wr_ready[d] = 1;
      tx_frame_boundary[d] = 0;
      tx_evt_frame[d] = 0;
      tx_evt_idle[d] = 0;
      core_illegal[d] = 0;
      coh_applies[d] = 0;
      dma_evt_buf_err[d] = 0;
      dma_ring_range_halt[d] = 0;
      dma_ring_par_halt[d] = 0;
      trig_pulses[d] = 0;
      fifo_words[d] = 0;
    end

    load_table();
    model_reset();
    #2 rst_n = 1'b0;

    // reset, with PREADY checked low throughout
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // reset values of every word and of every output
    $display("reset values");
    for (int d = 0; d < DUTS; d++) begin
      check_outputs(d);
      read_all(d);
    end

    // read-write access with every strobe pattern
    $display("access and byte strobes");
    for (int d = 0; d < DUTS; d++) begin
      for (w = 0; w < WORDS; w++) begin
        if (tab_kind[d][w] inside {KIND_NONE, KIND_W1C, KIND_CTRL, KIND_ILLEGAL, KIND_W1P, KIND_FIFO,
                                   KIND_TX_CTRL})
          continue;
        apb_write(d, w * 4, $urandom, 4'hF);
        apb_read_check(d, w * 4);
        apb_write(d, w * 4, $urandom, 4'(1 + $urandom_range(0, 14)));
        apb_read_check(d, w * 4);
        apb_write(d, w * 4, $urandom, 4'h0);
        apb_read_check(d, w * 4);
      end
      check_outputs(d);
    end

    // CH_CTRL fields, COMMIT reads as zero
    $display("channel control");
    for (int d = 0; d < DUTS; d++) begin
      for (c = 0; c < nch_of[d]; c++) begin
        w = regs_ch_addr(c, regs_ofs_ctrl()) / 4;
        apb_write(d, w * 4, 32'hFFFF_FFFF & ~32'(regs_commit_bit()));
        apb_read_check(d, w * 4);
        apb_write(d, w * 4, 32'h0000_00A1, 4'h1);
        apb_read_check(d, w * 4);
      end
      check_outputs(d);
    end

    // commit outside TRACK applies at once
    $display("commit outside tracking");
    for (int d = 0; d < DUTS; d++) begin
      for (c = 0; c < nch_of[d]; c++) begin
        apb_write(d, regs_ch_addr(c, regs_ofs_sf()), $urandom);
        apb_write(d, regs_ch_addr(c, regs_ofs_ctrl()), 32'(regs_commit_bit()) | 32'h1, 4'h1);
        apb_read_check(d, regs_ch_addr(c, regs_ofs_status()));
        apb_read_check(d, regs_ch_addr(c, regs_ofs_ctrl()));
      end
      check_outputs(d);
    end

    // commit while tracking waits for the symbol boundary
    $display("commit while tracking");
    for (int d = 0; d < DUTS; d++) begin
      for (c = 0; c < nch_of[d]; c++) begin
        automatic int sf_word = regs_ch_addr(c, regs_ofs_sf()) / 4;
        automatic int srch_word = regs_ch_addr(c, regs_ofs_srch()) / 4;
        automatic int status_word = regs_ch_addr(c, regs_ofs_status()) / 4;
        seq_state[d][c*3+:3] = 3'(regs_seq_track());
        apb_write(d, sf_word * 4, $urandom);
        apb_write(d, srch_word * 4, $urandom);
        apb_write(d, regs_ch_addr(c, regs_ofs_ctrl()), 32'(regs_commit_bit()), 4'h1);
        apb_transfer(d, 1'b0, status_word * 4, 0, 0, rdata, err, waits, aborted);
        checks++;
        if (!rdata[$clog2(regs_pending_bit())]) fail("COMMIT_PENDING not set while tracking");
        repeat (20) @(posedge clk);
        #1;
        check_outputs(d);
        checks++;
        if (reg_commit_apply[d][c]) fail("commit applied inits_before the symbol boundary");

        // boundary in cycle B, new values and the apply pulse in cycle B+1
        sym_boundary[d][c] = 1'b1;
        @(posedge clk);
        #1;
        sym_boundary[d][c] = 1'b0;
        copy_active(d, c);
        checks++;
        if (!reg_commit_apply[d][c]) fail("no apply pulse after the symbol boundary");
        check_outputs(d);
        @(posedge clk);
        #1;
        checks++;
        if (reg_commit_apply[d][c]) fail("apply pulse longer than one cycle");
        apb_transfer(d, 1'b0, status_word * 4, 0, 0, rdata, err, waits, aborted);
        checks++;
        if (rdata[$clog2(regs_pending_bit())]) fail("COMMIT_PENDING still set after apply");

        // a shadow write in the apply cycle reaches the shadow only
        value = exp_val[d][sf_word];
        apb_write(d, regs_ch_addr(c, regs_ofs_ctrl()), 32'(regs_commit_bit()), 4'h1);
        fork
          apb_write(d, sf_word * 4, $urandom);
          begin
            @(posedge penable[d]);
            sym_boundary[d][c] = 1'b1;
            @(posedge clk);
            #1 sym_boundary[d][c] = 1'b0;
          end
        join
        exp_active[d][c][0] = value;
        #1;
        check_outputs(d);
        apb_read_check(d, sf_word * 4);

        // a commit write in the apply cycle leaves a new commit pending
        apb_write(d, regs_ch_addr(c, regs_ofs_ctrl()), 32'(regs_commit_bit()), 4'h1);
        fork
          apb_write(d, regs_ch_addr(c, regs_ofs_ctrl()), 32'(regs_commit_bit()), 4'h1);
          begin
            @(posedge penable[d]);
            sym_boundary[d][c] = 1'b1;
            @(posedge clk);
            #1 sym_boundary[d][c] = 1'b0;
          end
        join
        apb_transfer(d, 1'b0, status_word * 4, 0, 0, rdata, err, waits, aborted);
        checks++;
        if (!rdata[$clog2(regs_pending_bit())]) fail("commit in the apply cycle was lost");
        copy_active(d, c);
        check_outputs(d);
        sym_boundary[d][c] = 1'b1;
        @(posedge clk);
        #1 sym_boundary[d][c] = 1'b0;
        exp_active[d][c][0] = exp_val[d][sf_word];
        check_outputs(d);

        // leaving TRACK applies a pending commit at once
        apb_write(d, sf_word * 4, $urandom);
        apb_write(d, regs_ch_addr(c, regs_ofs_ctrl()), 32'(regs_commit_bit()), 4'h1);
        repeat (3) @(posedge clk);
        #1;
        check_outputs(d);
        seq_state[d][c*3+:3] = 3'(regs_seq_idle());
        repeat (2) @(posedge clk);
        #1;
        exp_active[d][c][0] = exp_val[d][sf_word];
        check_outputs(d);
      end
    end

    // counters and ring drops, read-only and wrapping upward
    $display("counters");
    for (int d = 0; d < DUTS; d++) begin
      for (int i = 0; i < 40; i++) begin
        pulse_counters(d, 26'($urandom));
        pulse_drops(d, 3'($urandom));
      end
      for (w = 0; w < WORDS; w++) begin
        if (tab_kind[d][w] == KIND_COUNTER || tab_kind[d][w] == KIND_RING_DROP) begin
          apb_write(d, w * 4, 32'hFFFF_FFFF);
          apb_read_check(d, w * 4);
        end
      end
      // a read in the same cycle as an event returns the count before it
      w = regs_ch_addr(0, regs_ofs_cnt_frames()) / 4;
      value = exp_count[d][0][0];
      fork
        apb_transfer(d, 1'b0, w * 4, 0, 0, rdata, err, waits, aborted);
        begin
          @(posedge penable[d]);
          core_ch_cnt_evt[d][0] = 1'b1;
          exp_count[d][0][0]++;
          @(posedge clk);
          #1 core_ch_cnt_evt[d][0] = 1'b0;
        end
      join
      check32("count read against a same-cycle event", rdata, value);
      apb_read_check(d, w * 4);
      // counters survive a channel soft reset
      apb_write(d, regs_ch_addr(0, regs_ofs_ctrl()), 32'(regs_srst_bit()));
      for (w = 0; w < WORDS; w++) if (tab_kind[d][w] == KIND_COUNTER) apb_read_check(d, w * 4);
      apb_write(d, regs_ch_addr(0, regs_ofs_ctrl()), 32'h0);
    end

    // read-only inputs follow the hardware
    $display("read-only words");
    for (int d = 0; d < DUTS; d++) begin
      for (int k = 0; k < MAXCH * 6; k++)
      core_ch_ro[d][k*32+:32] = $urandom & ~((k % 6 == 0) ? 32'(regs_pending_bit()) : 32'h0);
      for (int r = 0; r < 3; r++) dma_ring_wptr[d][r*32+:32] = $urandom;
      dma_idle[d] = 0;
      dma_ring_halted[d] = 3'b101;
      dma_ring_range_halt[d] = 3'b001;
      dma_ring_par_halt[d] = 3'b100;
      randomize_hw(d);
      for (w = 0; w < WORDS; w++) if (tab_kind[d][w] != KIND_NONE) apb_read_check(d, w * 4);
    end

    // ring init pulses, one per BASE or SIZE write
    $display("ring init");
    for (int d = 0; d < DUTS; d++) begin
      for (int r = 0; r < 3; r++) begin
        automatic int inits_before = ring_inits[d][r];
        if (d == 1 && r == 1) continue;
        apb_write(d, regs_ring_reg(r, 0), $urandom);
        apb_write(d, regs_ring_reg(r, 1), $urandom, 4'h2);
        apb_write(d, regs_ring_reg(r, 3), $urandom);
        @(posedge clk);
        checks++;
        if (ring_inits[d][r] != inits_before + 2)
          fail($sformatf(
               "build %0d ring %0d: %0d init pulses", d, r, ring_inits[d][r] - inits_before));
      end
      checks++;
      if (d == 1 && ring_inits[1][1] != 0) fail("small build pulsed ring 1 init");
      check_outputs(d);
    end

    // interrupts: set, enable, clear by writing one, event against clear
    $display("interrupts");
    for (int d = 0; d < DUTS; d++) begin
      automatic int status_addr = regs_irq_status();
      apb_write(d, regs_irq_enable(), 32'h0);
      pulse_irq(d, 24'h0A_5A5A);
      apb_read_check(d, status_addr);
      #1;
      checks++;
      if (irq[d]) fail("irq high with every source disabled");
      apb_write(d, regs_irq_enable(), 32'h0000_0002);
      #1;
      checks++;
      if (!irq[d]) fail("irq low with an enabled source set");
      apb_write(d, status_addr, 32'h0000_0002);
      apb_read_check(d, status_addr);
      #1;
      checks++;
      if (irq[d]) fail("irq high after its source was cleared");
      apb_write(d, status_addr, 32'hFFFF_FFFF, 4'h2);
      apb_read_check(d, status_addr);
      // the event wins against a same-cycle clear
      pulse_irq(d, 24'h00_0010);
      fork
        apb_write(d, status_addr, 32'h0000_0010);
        begin
          @(posedge penable[d]);
          core_irq_evt[d] = 24'h00_0010;
          @(posedge clk);
          #1 core_irq_evt[d] = 24'h0;
        end
      join
      exp_irq[d] |= 24'h00_0010;
      apb_read_check(d, status_addr);
      apb_write(d, regs_irq_enable(), 32'h00FF_FFFF);
      #1;
      checks++;
      if (irq[d] !== (|exp_irq[d])) fail("irq level mismatch");
      apb_write(d, status_addr, 32'hFFFF_FFFF);
      apb_read_check(d, status_addr);
      #1;
      checks++;
      if (irq[d]) fail("irq high with no status bit set");
    end

    // return-link commit: at once while disabled, at a frame boundary while enabled
    $display("return-link commit");
    for (int d = 0; d < DUTS; d++) begin
      automatic int ctrl = regs_tx_ctrl();
      apb_write(d, ctrl, 32'h0);
      apb_write(d, ctrl + 8, $urandom);
      apb_write(d, ctrl + 12, $urandom);
      apb_write(d, ctrl, regs_tx_commit_bit());
      repeat (2) @(posedge clk);
      #1;
      check_outputs(d);
      apb_read_check(d, ctrl + 4);
      apb_write(d, ctrl, regs_tx_enable_bit());
      apb_write(d, ctrl + 8, $urandom);
      apb_write(d, ctrl + 12, $urandom);
      apb_write(d, ctrl, regs_tx_enable_bit() | regs_tx_commit_bit());
      repeat (10) @(posedge clk);
      #1;
      check_outputs(d);
      apb_read_check(d, ctrl + 4);
      checks++;
      if (!exp_tx_pending[d]) fail("TX commit not pending while enabled");
      tx_frame_boundary[d] = 1'b1;
      @(posedge clk);
      #1 tx_frame_boundary[d] = 1'b0;
      copy_tx_active(d);
      check_outputs(d);
      apb_read_check(d, ctrl + 4);
      apb_write(d, ctrl, 32'h0);
    end

    // TX FIFO words pass only while the FIFO is ready, and refused ones are counted
    $display("TX FIFO");
    for (int d = 0; d < DUTS; d++) begin
      automatic int words_before = fifo_words[d];
      for (int i = 0; i < 20; i++) begin
        tx_wr_ready[d] = 1'($urandom);
        fifo_want[d] = $urandom;
        if (tx_wr_ready[d]) words_before++;
        apb_write(d, regs_tx_fifo(), fifo_want[d], 4'($urandom));
        apb_read_check(d, regs_tx_fifo());
      end
      tx_wr_ready[d] = 1'b1;
      checks++;
      if (fifo_words[d] != words_before) fail($sformatf("%0d TX FIFO words passed on", fifo_words[d]));
      apb_read_check(d, regs_tx_cnt_refused());
      for (int i = 0; i < 30; i++) begin
        @(posedge clk);
        #1;
        tx_evt_frame[d] = 1'($urandom);
        tx_evt_idle[d]  = 1'($urandom);
        exp_tx_count[d][0] += tx_evt_frame[d];
        exp_tx_count[d][1] += tx_evt_idle[d];
      end
      @(posedge clk);
      #1;
      tx_evt_frame[d] = 1'b0;
      tx_evt_idle[d]  = 1'b0;
      for (int k = 0; k < 3; k++) apb_read_check(d, regs_tx_cnt_refused() - 8 + 4 * k);
    end

    // register trigger, one pulse per write of one with strobe 0
    $display("measurement trigger");
    for (int d = 0; d < DUTS; d++) begin
      automatic int pulses_before = trig_pulses[d];
      apb_write(d, regs_meas_trig(), 32'h1);
      apb_write(d, regs_meas_trig(), 32'h1, 4'h2);
      apb_write(d, regs_meas_trig(), 32'hFFFF_FFFE);
      apb_write(d, regs_meas_trig(), 32'h1);
      repeat (2) @(posedge clk);
      #1;
      checks++;
      if (trig_pulses[d] != pulses_before + 2)
        fail($sformatf("%0d trigger pulses for two triggers", trig_pulses[d] - pulses_before));
      apb_read_check(d, regs_meas_trig());
    end

    // illegal-state events: sticky W1C bits, a count of every event, and buffer errors
    $display("illegal states and buffer errors");
    for (int d = 0; d < DUTS; d++) begin
      for (int i = 0; i < 30; i++) begin
        @(posedge clk);
        #1;
        core_illegal[d] = ($urandom_range(0, 3) == 0) ? ILLEGAL_W'($urandom) : '0;
        dma_evt_buf_err[d] = 1'($urandom);
        exp_illegal[d] |= core_illegal[d];
        exp_illegal_count[d] += $countones(core_illegal[d]);
        exp_buf_count[d] += dma_evt_buf_err[d];
      end
      @(posedge clk);
      #1;
      core_illegal[d] = '0;
      dma_evt_buf_err[d] = 1'b0;
      for (w = regs_seu_illegal() / 4; w < regs_seu_illegal() / 4 + 3; w++) apb_read_check(d, w * 4);
      apb_write(d, regs_seu_illegal(), 32'h0000_0F0F);
      apb_read_check(d, regs_seu_illegal());
      // the event wins against a same-cycle clear
      fork
        apb_write(d, regs_seu_illegal(), 32'h0000_1FFF);
        begin
          @(posedge penable[d]);
          core_illegal[d] = ILLEGAL_W'(13'h0200);
          @(posedge clk);
          #1 core_illegal[d] = '0;
        end
      join
      exp_illegal[d] |= ILLEGAL_W'(13'h0200);
      exp_illegal_count[d] += 1;
      apb_read_check(d, regs_seu_illegal());
      apb_read_check(d, regs_seu_illegal() + 4);

      // the carrier's bit alone, counted and cleared by its own W1C
      @(posedge clk);
      #1 core_illegal[d] = ILLEGAL_W'(1) << regs_unit_carrier();
      @(posedge clk);
      #1 core_illegal[d] = '0;
      exp_illegal[d][regs_unit_carrier()] = 1'b1;
      exp_illegal_count[d] += 1;
      apb_read_check(d, regs_seu_illegal());
      apb_read_check(d, regs_seu_illegal() + 4);
      apb_write(d, regs_seu_illegal(), 32'h1 << regs_unit_carrier());
      apb_read_check(d, regs_seu_illegal());

      // the telecommand decoder's bit, the highest of the register
      @(posedge clk);
      #1 core_illegal[d] = ILLEGAL_W'(1) << regs_unit_tc();
      @(posedge clk);
      #1 core_illegal[d] = '0;
      exp_illegal[d][regs_unit_tc()] = 1'b1;
      exp_illegal_count[d] += 1;
      apb_read_check(d, regs_seu_illegal());
      apb_read_check(d, regs_seu_illegal() + 4);
      apb_write(d, regs_seu_illegal(), 32'h1 << regs_unit_tc());
      apb_read_check(d, regs_seu_illegal());
    end

    // A COMMIT sets COH_PENDING, and until the carrier's load pulse every
    // TX_COH_* write ends in PSLVERR and leaves its word alone. The load
    // copies all four words together.
    $display("carrier commit");
    for (int d = 0; d < DUTS; d++) begin
      automatic int base = regs_coh_ctrl();
      automatic int applies = coh_applies[d];
      coh_apply_on = 1'b0;
      for (int k = 0; k < 4; k++) apb_write(d, 12'(base + 4 * k), $urandom);
      check_outputs(d);
      apb_write(d, regs_tx_ctrl(), exp_val[d][regs_tx_ctrl()/4] | regs_tx_commit_bit());
      apb_read_check(d, regs_tx_status());
      for (int k = 0; k < 4; k++) begin
        apb_write(d, 12'(base + 4 * k), ~exp_val[d][base/4+k]);
        apb_read_check(d, 12'(base + 4 * k));
      end
      apb_write(d, regs_tx_ctrl(), exp_val[d][regs_tx_ctrl()/4] | regs_tx_commit_bit());
      repeat (200) @(posedge clk);
      #1;
      check_outputs(d);
      apb_read_check(d, regs_tx_status());
      coh_apply_on = 1'b1;
      coh_settle(d);
      @(posedge clk);
      #1;
      check_outputs(d);
      checks++;
      if (coh_applies[d] != applies + 1) fail($sformatf("build %0d: %0d carrier loads for one pending commit", d,
                                                        coh_applies[d] - applies));
      apb_read_check(d, regs_tx_status());
      for (int k = 0; k < 4; k++) apb_write(d, 12'(base + 4 * k), tab_reset[d][base/4+k]);
      apb_write(d, regs_tx_ctrl(), exp_val[d][regs_tx_ctrl()/4] | regs_tx_commit_bit());
      coh_settle(d);

      // carrier status bits, carrier phase and the last snapshot words
      for (int k = 0; k < 8; k++) begin
        @(negedge clk);
        {car_n_zero[d], car_hold[d], car_follow[d]} = 3'(k);
        car_phase[d] = $urandom;
        apb_read_check(d, regs_tx_status());
        apb_read_check(d, regs_tx_carr_phase());
      end
      for (int k = 0; k < 3; k++) apb_read_check(d, 12'(regs_meas_snap16() + 4 * k));
      check_outputs(d);
    end

    // CH_ENABLE: both channels change in one cycle, the parity follows
    $display("channel enable view");
    for (int d = 0; d < DUTS; d++) begin
      automatic bit [7:0] ctrl_before = 0;
      automatic int edges = 0;
      automatic int ctrl_entry = par_index(d, regs_ch_addr(0, regs_ofs_ctrl()), 0);
      apb_read_check(d, regs_version());
      apb_write(d, regs_version(), 32'hFFFF_FFFF);
      apb_read_check(d, regs_version());
      for (c = 0; c < nch_of[d]; c++)
        apb_write(d, regs_ch_addr(c, regs_ofs_ctrl()), (c == 0) ? 32'h0000_00F0 : 32'h0000_0050);
      apb_write(d, regs_ch_enable(), 32'h0);
      apb_read_check(d, regs_ch_enable());

      // every ENABLE bit that the write sets rises on the same edge
      fork
        apb_write(d, regs_ch_enable(), 32'hFFFF_FFFF);
        begin
          ctrl_before = reg_ch_ctrl[d][0+:8];
          while (reg_ch_ctrl[d][0] === 1'b0 && edges < 10) begin
            @(posedge clk);
            #1;
            edges++;
          end
          checks++;
          for (c = 0; c < nch_of[d]; c++)
            if (reg_ch_ctrl[d][c*8] !== 1'b1)
              fail($sformatf("build %0d: ENABLE of channel %0d not set on the edge of channel 0", d, c));
          if (reg_ch_ctrl[d][7:1] !== ctrl_before[7:1])
            fail($sformatf("build %0d: CH_ENABLE write changed CH_CTRL bits other than ENABLE", d));
        end
      join
      apb_read_check(d, regs_ch_enable());
      for (c = 0; c < nch_of[d]; c++) apb_read_check(d, regs_ch_addr(c, regs_ofs_ctrl()));
      check_outputs(d);

      // the stored parity follows ENABLE in both directions and in one lane only
      apb_write(d, regs_ch_enable(), 32'h0000_0002);
      apb_write(d, regs_ch_enable(), 32'h0000_0001, 4'hE);
      apb_write(d, regs_ch_enable(), 32'h0000_0001);
      for (c = 0; c < nch_of[d]; c++) begin
        checks++;
        if (ctrl_fails(d, c)) fail($sformatf("build %0d channel %0d: CH_CTRL fails its parity after CH_ENABLE writes",
                                             d, c));
      end
      repeat (SCRUB_WORDS + 2) @(posedge clk);
      apb_read_check(d, regs_seu_parity());
      apb_read_check(d, regs_ch_enable());
      check_outputs(d);

      // A CH_CTRL parity bit upset just after its check, then a CH_ENABLE
      // write that moves ENABLE before the scrub comes back: the word still
      // fails and is reported on time.
      wait_scrub(d, 1);
      flip_ctrl_parity(d, 0);
      apb_write(d, regs_ch_enable(), 32'h0);
      checks++;
      if (!ctrl_fails(d, 0)) fail($sformatf("build %0d: CH_ENABLE write hid the CH_CTRL parity upset", d));
      wait_scrub(d, 2);
      if (exp_first[d] < 0) exp_first[d] = ctrl_entry;
      exp_par_err[d][ctrl_entry] = 1'b1;
      exp_irq[d][regs_irq_parity()] = 1'b1;
      apb_read_check(d, regs_seu_parity());

      // a CH_ENABLE write after the report keeps the error and sends no new event
      fork
        apb_write(d, regs_ch_enable(), 32'h0000_0003);
        begin
          for (int k = 0; k < SCRUB_WORDS + 8; k++) begin
            @(posedge clk);
            #1;
            checks++;
            if (reg_evt_parity[d]) fail($sformatf("build %0d: second parity event for one CH_CTRL upset", d));
          end
        end
      join
      checks++;
      if (!ctrl_fails(d, 0)) fail($sformatf("build %0d: CH_ENABLE write repaired a failing CH_CTRL word", d));
      apb_read_check(d, regs_seu_parity());
      apb_read_check(d, regs_ch_enable());

      // only a CH_CTRL write repairs it
      apb_write(d, regs_ch_addr(0, regs_ofs_ctrl()), exp_val[d][regs_ch_addr(0, regs_ofs_ctrl())/4]);
      apb_read_check(d, regs_seu_parity());
      repeat (SCRUB_WORDS + 2) @(posedge clk);
      apb_read_check(d, regs_seu_parity());
      for (c = 0; c < nch_of[d]; c++) apb_write(d, regs_ch_addr(c, regs_ofs_ctrl()), 32'h0);
      apb_write(d, regs_irq_status(), 32'hFFFF_FFFF);
      apb_read_check(d, regs_irq_status());
      check_outputs(d);
    end

    // parity: one stored bit of every checked word inverted, then rewritten
    $display("parity");
    for (int d = 0; d < DUTS; d++) begin
      automatic int status_addr = regs_irq_status();
      apb_write(d, status_addr, 32'hFFFF_FFFF);
      for (int i = 0; i < par_n[d]; i++) begin
        automatic int addr = par_addr[d][i];
        automatic int active = par_active[d][i];
        automatic int word = addr / 4;
        automatic bit [31:0] mask = tab_mask[d][word];
        automatic int b;
        automatic bit [31:0] original = exp_val[d][word];
        automatic int delay = 0;
        do b = $urandom_range(0, 31); while (!mask[b]);
        // A channel word is upset either just after the scrub has sampled it,
        // so that its error takes the whole period, or in the cycle of its
        // sample. The sample is checked one cycle later, and the other words
        // are checked in every cycle.
        if (scrubbed(d, i)) begin
          automatic int target = (i % 2 == 0) ? (par_word[d][i] + 1) % SCRUB_WORDS : par_word[d][i];
          wait_scrub(d, target);
          delay = (par_word[d][i] - target + SCRUB_WORDS) % SCRUB_WORDS + 1;
        end else begin
          @(posedge clk);
          #1;
        end
        // The checker's rule that active values move only on a commit is
        // broken on purpose here, for the edge that follows the upset. The
        // attempts already running are killed as well, since the carrier
        // rule starts its attempt one edge before the upset.
        if (active) $assertkill;
        flip(d, addr, active, b);
        @(posedge clk);
        #1 $asserton;
        checks++;
        if (reg_evt_parity[d] !== (delay == 0))
          fail($sformatf("build %0d word %0d of group %0d: parity event %0b on edge 1 after the upset", d,
                         par_word[d][i], par_group[d][i], reg_evt_parity[d]));
        if (delay > 0) expect_parity_event(d, delay - 1, $sformatf("word %0d of group %0d", par_word[d][i],
                                                                    par_group[d][i]));
        if (active) begin
          if (tab_kind[d][word] == KIND_TX_SHADOW)
            exp_tx_active[d][tab_index[d][word]][b] ^= 1'b1;
          else if (tab_kind[d][word] == KIND_COH)
            exp_coh_active[d][tab_index[d][word]][b] ^= 1'b1;
          else exp_active[d][tab_unit[d][word]][tab_index[d][word]][b] ^= 1'b1;
        end else begin
          exp_val[d][word][b] ^= 1'b1;
        end
        if (exp_first[d] < 0) exp_first[d] = i;
        exp_par_err[d][i] = 1'b1;
        exp_irq[d][regs_irq_parity()] = 1'b1;
        repeat (3) @(posedge clk);
        #1;
        check_outputs(d);
        if (par_group[d][i] == regs_group_rings()) begin
          checks++;
          if (!reg_ring_par_err[d][par_word[d][i]/3])
            fail($sformatf("build %0d ring %0d: no halt request", d, par_word[d][i] / 3));
        end
        apb_read_check(d, regs_seu_parity());
        apb_read_check(d, status_addr);
        if (!active) apb_read_check(d, addr);

        // a second upset in another group leaves the first word in place
        if (i == 0) begin
          automatic int other = par_n[d] - 1;
          @(posedge clk);
          #1 flip(d, par_addr[d][other], par_active[d][other], 0);
          exp_val[d][par_addr[d][other]/4][0] ^= 1'b1;
          exp_par_err[d][other] = 1'b1;
          repeat (3) @(posedge clk);
          apb_read_check(d, regs_seu_parity());
          apb_write(d, par_addr[d][other], exp_val[d][par_addr[d][other]/4] ^ 32'h1);
          apb_read_check(d, regs_seu_parity());
        end

        // rewrite the word, or commit for an active copy
        if (!active) begin
          apb_write(d, addr, original);
        end else if (tab_kind[d][word] inside {KIND_TX_SHADOW, KIND_COH}) begin
          apb_write(d, regs_tx_ctrl(), exp_val[d][regs_tx_ctrl()/4] | regs_tx_commit_bit());
          coh_settle(d);
        end else begin
          automatic int ctrl = regs_ch_addr(tab_unit[d][word], regs_ofs_ctrl());
          apb_write(d, ctrl, exp_val[d][ctrl/4] | 32'(regs_commit_bit()));
        end
        repeat (3) @(posedge clk);
        #1;
        check_outputs(d);
        checks++;
        if (reg_ring_par_err[d] != 3'b000) fail("halt request stays after the rewrite");
        apb_read_check(d, regs_seu_parity());
        apb_write(d, status_addr, 32'(1 << regs_irq_parity()));
        apb_read_check(d, status_addr);
      end
      read_all(d);
    end

    // Under the heaviest bus load the scrub gets every other cycle, so a
    // channel word upset just after its sample is found in the cycle after
    // the first turn at its number, within the bound of 70 cycles.
    $display("parity under bus load");
    for (int d = 0; d < DUTS; d++) begin
      automatic int i = par_index(d, regs_ch_addr(0, regs_ofs_agc()), 0);
      automatic int word = par_word[d][i];
      automatic int first_turn = -1;
      automatic int event_cycle = -1;
      automatic bit [31:0] original = exp_val[d][par_addr[d][i]/4];
      apb_write(d, regs_irq_status(), 32'hFFFF_FFFF);
      wait_scrub(d, (word + 1) % SCRUB_WORDS);
      flip(d, par_addr[d][i], 0, 0);
      exp_val[d][par_addr[d][i]/4][0] ^= 1'b1;
      fork
        bus_pairs(d, 20);
        for (int k = 0; k < 80; k++) begin
          @(negedge clk);
          if (event_cycle < 0 && reg_evt_parity[d]) event_cycle = k;
          if (first_turn < 0 && scrub_turn_of(d) && scrub_at(d) == word) first_turn = k;
        end
      join
      checks++;
      $display("build %0d: CH_AGC upset found in the turn of cycle %0d, event in cycle %0d", d, first_turn,
               event_cycle);
      if (first_turn < SCRUB_WORDS || event_cycle != first_turn + 2 || event_cycle > 70)
        fail($sformatf("build %0d under bus load: first turn at the word in cycle %0d, event in cycle %0d", d,
                       first_turn, event_cycle));
      if (exp_first[d] < 0) exp_first[d] = i;
      exp_par_err[d][i] = 1'b1;
      exp_irq[d][regs_irq_parity()] = 1'b1;
      apb_read_check(d, regs_seu_parity());
      apb_write(d, par_addr[d][i], original);
      apb_read_check(d, regs_seu_parity());
      apb_write(d, regs_irq_status(), 32'hFFFF_FFFF);
      apb_read_check(d, regs_irq_status());
    end

    // A commit of an upset active copy in the cycle the scrub samples it, or
    // in the cycle after, repairs it unreported. One cycle later the error
    // is set for a cycle and the commit clears it again.
    $display("commit against the scrub sample");
    for (int d = 0; d < DUTS; d++) begin
      automatic int i = par_index(d, regs_ch_addr(0, regs_ofs_srch()), 1);
      automatic int word = par_word[d][i];
      automatic bit [31:0] mask = tab_mask[d][par_addr[d][i]/4];
      apb_write(d, regs_irq_status(), 32'hFFFF_FFFF);
      seq_state[d][2:0] = 3'(regs_seq_track());
      for (int gap = 0; gap < 3; gap++) begin
        automatic int event_edge = -1;
        automatic int b;
        do b = $urandom_range(0, 31); while (!mask[b]);
        apb_write(d, regs_ch_addr(0, regs_ofs_ctrl()), 32'(regs_commit_bit()), 4'h1);
        wait_scrub(d, word);
        $assertoff;
        flip(d, par_addr[d][i], 1, b);
        for (int k = 0; k < SCRUB_WORDS + 4; k++) begin
          if (k == gap) sym_boundary[d][0] = 1'b1;
          @(posedge clk);
          #1;
          sym_boundary[d][0] = 1'b0;
          if (k == 0) $asserton;
          if (event_edge < 0 && reg_evt_parity[d]) event_edge = k + 1;
        end
        copy_active(d, 0);
        checks++;
        if (event_edge != ((gap == 2) ? 2 : -1))
          fail($sformatf("build %0d commit %0d cycles after the sample: parity event on edge %0d", d, gap,
                         event_edge));
        if (gap == 2) exp_irq[d][regs_irq_parity()] = 1'b1;
        check_outputs(d);
        apb_read_check(d, regs_seu_parity());
        apb_write(d, regs_irq_status(), 32'hFFFF_FFFF);
        apb_read_check(d, regs_irq_status());
      end
      seq_state[d][2:0] = 3'(regs_seq_idle());
    end

    // An upset of a word in the access cycle of its own write: the write
    // wins, so no parity event, no error and no ring halt request follow.
    // IF_FCW and RING_RPTR of ring 0 are checked in every cycle.
    $display("upset against a write of the word");
    for (int d = 0; d < DUTS; d++) begin
      automatic int addrs[2] = '{'h008, 'h04C};
      foreach (addrs[k]) begin
        automatic int addr = addrs[k];
        automatic int b = (k == 0) ? 9 : 6;
        automatic bit [31:0] value = exp_val[d][addr/4] ^ (32'h1 << ((k == 0) ? 20 : 4));
        automatic int events = 0;
        automatic int halts = 0;
        fork
          apb_write(d, 12'(addr), value);
          begin
            @(posedge penable[d]);
            #1 flip(d, addr, 0, b);
          end
          repeat (6) begin
            @(posedge clk);
            #1;
            if (reg_evt_parity[d]) events++;
            if (reg_ring_par_err[d] != 3'b000) halts++;
          end
        join
        checks++;
        if (events != 0 || halts != 0)
          fail($sformatf("build %0d word %03h upset in its write cycle: %0d parity events, %0d halt cycles", d, addr,
                         events, halts));
        check_outputs(d);
        apb_read_check(d, 12'(addr));
        apb_read_check(d, regs_seu_parity());
        apb_read_check(d, regs_irq_status());
      end
    end

    // every word once more, and the unmapped ones answer with PSLVERR
    $display("full map");
    for (int d = 0; d < DUTS; d++) begin
      for (w = 0; w < WORDS; w++) if (tab_kind[d][w] == KIND_NONE) apb_write(d, w * 4, $urandom);
      read_all(d);
      check_outputs(d);
    end

    // hard reset in mid-traffic
    $display("reset under traffic");
    for (int d = 0; d < DUTS; d++) begin
      for (w = 0; w < WORDS; w++)
      if (tab_kind[d][w] == KIND_RW || tab_kind[d][w] == KIND_SHADOW) apb_write(d, w * 4, $urandom);
    end
    fork
      begin
        while (rst_n) begin
          w = $urandom_range(0, WORDS - 1);
          if (tab_kind[0][w] == KIND_RW) apb_write(0, w * 4, $urandom);
          else apb_read_check(0, w * 4);
        end
      end
      begin
        repeat (37) @(posedge clk);
        #3 rst_n = 1'b0;
        pulse_counters(0, 26'h3FF_FFFF);
        repeat (3) @(posedge clk);
      end
    join
    for (int d = 0; d < DUTS; d++) begin
      psel[d] = 0;
      penable[d] = 0;
    end
    model_reset();
    for (int d = 0; d < DUTS; d++) read_idle_check(d);

    // first access: setup during reset, access in the first cycle after it
    @(posedge clk);
    #1;
    for (int d = 0; d < DUTS; d++) begin
      psel[d] = 1'b1;
      penable[d] = 1'b0;
      pwrite[d] = 1'b1;
      paddr[d] = regs_ch_addr(0, regs_ofs_agc());
      pwdata[d] = 32'h0123_4567;
      pstrb[d] = 4'hF;
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int d = 0; d < DUTS; d++) begin
      penable[d] = 1'b1;
      checks++;
      if (pready[d]) fail("PREADY high in the first cycle after reset");
    end
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready[0]) break;
      waits++;
    end
    for (int d = 0; d < DUTS; d++) begin
      checks++;
      if (waits != 1 || !pready[d] || pslverr[d])
        fail($sformatf("first access after reset: %0d wait states", waits));
    end
    #1;
    for (int d = 0; d < DUTS; d++) begin
      psel[d] = 1'b0;
      penable[d] = 1'b0;
      model_write(d, regs_ch_addr(0, regs_ofs_agc()) / 4, 32'h0123_4567, 4'hF);
    end
    for (int d = 0; d < DUTS; d++) begin
      read_all(d);
      check_outputs(d);
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
