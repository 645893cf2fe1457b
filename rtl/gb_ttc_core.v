// Goatsbeard-TTC core: receive channels, shared engines, registers and DMA
module gb_ttc_core #(
    parameter NCH = 2,
    parameter WEAK_EN = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH*10-1:0] adc_data,
    output wire [11:0] dac_i,
    output wire [11:0] dac_q,
    input wire meas_trig,
    output wire irq,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,
    output wire [3:0] awid,
    output wire [31:0] awaddr,
    output wire [7:0] awlen,
    output wire [2:0] awsize,
    output wire [1:0] awburst,
    output wire awlock,
    output wire [3:0] awcache,
    output wire [2:0] awprot,
    output wire awvalid,
    input wire awready,
    output wire [31:0] wdata,
    output wire [3:0] wstrb,
    output wire wlast,
    output wire wvalid,
    input wire wready,
    input wire [3:0] bid,
    input wire [1:0] bresp,
    input wire bvalid,
    output wire bready
);

  `include "gb_params.vh"
  `include "gb_regmap.vh"

  localparam CH_RO_W = 6 * 32;
  localparam CH_CNT_W = 13;
  localparam RX_CNT_W = 7;

  // reset and trigger synchronizers
  wire core_rst_n;
  wire core_meas_trig;

  gb_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(core_rst_n)
  );

  gb_sync #(
      .WIDTH(1)
  ) u_meas_sync (
      .clk(clk),
      .rst_n(core_rst_n),
      .sync_d(meas_trig),
      .sync_q(core_meas_trig)
  );

  // register outputs
  // each unit takes only its fields
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] reg_if_fcw;
  wire [31:0] reg_code_fcw;
  wire [NCH*8-1:0] reg_ch_ctrl;
  wire [NCH-1:0] reg_commit_apply;
  wire [NCH*32-1:0] reg_ch_sf;
  wire [NCH*32-1:0] reg_ch_srch;
  wire [NCH*32-1:0] reg_ch_theta;
  wire [NCH*32-1:0] reg_ch_srch_code;
  wire [NCH*32-1:0] reg_ch_code_taps;
  wire [NCH*32-1:0] reg_ch_code_init;
  wire [NCH*32-1:0] reg_ch_fll;
  wire [NCH*32-1:0] reg_ch_loop0;
  wire [NCH*32-1:0] reg_ch_loop1;
  wire [NCH*32-1:0] reg_ch_loop2;
  wire [NCH*32-1:0] reg_ch_agc;
  wire [NCH*32-1:0] reg_ch_trk;
  wire [NCH*32-1:0] reg_ch_limits;
  wire [NCH*32-1:0] reg_ch_frame;
  wire [NCH*32-1:0] reg_ch_aos;
  wire [NCH*32-1:0] reg_ch_dop_centre;
  wire [NCH*96-1:0] reg_weak_cfg;
  wire [2:0] reg_ring_par_err;
  wire [1:0] reg_meas_ctrl;
  wire [31:0] reg_meas_period;
  wire reg_meas_trig;
  wire [4:0] reg_tx_ctrl;
  wire [14:0] reg_tx_sf;
  wire [10:0] reg_tx_frame_len;
  wire [31:0] reg_tx_code_taps;
  wire [31:0] reg_tx_code_init;
  wire [10:0] reg_tx_amp;
  wire reg_tx_wr_valid;
  wire [31:0] reg_tx_wr_data;
  wire reg_coh_en;
  wire reg_coh_sign;
  wire reg_coh_ch;
  wire [11:0] reg_coh_m;
  wire [11:0] reg_coh_n;
  wire [11:0] reg_coh_cnum;
  wire [31:0] reg_coh_cword;
  wire reg_coh_en_shadow;
  wire reg_coh_sign_shadow;
  wire reg_coh_ch_shadow;
  wire [11:0] reg_coh_m_shadow;
  wire [11:0] reg_coh_n_shadow;
  wire [11:0] reg_coh_cnum_shadow;
  wire reg_coh_pending;
  wire reg_evt_parity;
  wire reg_dma_enable;
  wire reg_dma_stop;
  wire [3*32-1:0] reg_ring_base;
  wire [3*32-1:0] reg_ring_size;
  wire [3*32-1:0] reg_ring_rptr;
  wire [2:0] reg_ring_init;
  wire [IRQ_W-1:0] reg_irq_enable;
  wire [IRQ_W-1:0] reg_irq_clear;
  wire [IRQ_W-1:0] irq_status;
  // verilator lint_on UNUSEDSIGNAL

  // per-channel unit outputs
  wire [NCH-1:0] ddc_fq_valid;
  wire [NCH*16-1:0] ddc_fq_i;
  wire [NCH*16-1:0] ddc_fq_q;
  wire [NCH*32-1:0] ddc_doppler_fcw;
  wire [NCH*64-1:0] ddc_dop_phase;
  wire [NCH-1:0] agc_early_valid;
  wire [NCH*4-1:0] agc_early_i;
  wire [NCH*4-1:0] agc_early_q;
  wire [NCH-1:0] agc_prompt_valid;
  wire [NCH*4-1:0] agc_prompt_i;
  wire [NCH*4-1:0] agc_prompt_q;

  wire [NCH-1:0] trk_chip_valid;
  wire [NCH*4-1:0] trk_chip_i;
  wire [NCH*4-1:0] trk_chip_q;
  wire [NCH*10-1:0] trk_chip_index;
  wire [NCH-1:0] trk_code_valid;
  wire [NCH-1:0] trk_code_bit;
  wire [NCH-1:0] trk_dump_valid;
  wire [NCH-1:0] trk_dump_half;
  wire [NCH*24-1:0] trk_early_i;
  wire [NCH*24-1:0] trk_early_q;
  wire [NCH*24-1:0] trk_prompt_i;
  wire [NCH*24-1:0] trk_prompt_q;
  wire [NCH*24-1:0] trk_late_i;
  wire [NCH*24-1:0] trk_late_q;
  wire [NCH*32-1:0] trk_code_epoch;
  wire [NCH*10-1:0] trk_code_chip;
  wire [NCH*32-1:0] trk_code_frac;

  wire [NCH-1:0] sym_boundary;
  wire [NCH-1:0] sym_valid;
  wire [NCH*3-1:0] sym_soft;
  wire [NCH-1:0] sym_lock;
  wire [NCH-1:0] sym_resync;

  wire [NCH*3-1:0] seq_state;
  wire [NCH-1:0] seq_fll_req;
  wire [NCH-1:0] seq_srch_req;
  wire [NCH-1:0] seq_weak_req;
  wire [NCH-1:0] seq_abort;
  wire [NCH-1:0] seq_track;
  wire [NCH-1:0] seq_srst;
  wire [NCH-1:0] seq_illegal;

  // shared unit outputs
  wire [NCH-1:0] loop_dop_wr_valid;
  wire [NCH*32-1:0] loop_dop_word;
  wire [NCH-1:0] loop_code_valid;
  wire [NCH*32-1:0] loop_code_offset;
  wire [NCH-1:0] loop_code_lock;
  wire [NCH-1:0] loop_carr_lock;
  wire [NCH-1:0] loop_abort_ack;
  wire loop_illegal;
  wire [NCH-1:0] loop_fault;

  wire fft_fll_grant;
  wire [0:0] fft_grant_chan;
  wire fft_weak_grant;
  // verilator lint_off UNUSEDSIGNAL
  // Busy is for debug probes only.
  wire fft_busy;
  // verilator lint_on UNUSEDSIGNAL
  wire fft_illegal;
  wire [NCH-1:0] fft_fault;
  wire fft_wr_ready;
  wire fft_done;
  wire [4:0] fft_exponent;
  wire fft_rd_ready;
  wire fft_rd_data_valid;
  wire [31:0] fft_rd_data;
  wire [NCH-1:0] fft_abort_ack;

  wire fqa_release;
  wire fqa_wr_valid;
  wire [13:0] fqa_wr_addr;
  wire [31:0] fqa_wr_data;
  wire fqa_start;
  wire [3:0] fqa_log2n;
  wire fqa_scale_fixed;
  wire [13:0] fqa_sched;
  wire fqa_rd_valid;
  wire [13:0] fqa_rd_addr;
  wire [NCH-1:0] fqa_dop_add_valid;
  wire [31:0] fqa_dop_delta;
  wire [NCH-1:0] fqa_upd_valid;
  wire fqa_upd_in_bound;
  // verilator lint_off UNUSEDSIGNAL
  // The estimate is not mapped to a register.
  wire [31:0] fqa_upd_estimate;
  // verilator lint_on UNUSEDSIGNAL
  wire [NCH-1:0] fqa_abort_ack;
  wire fqa_illegal;
  wire [NCH-1:0] fqa_fault;

  wire [NCH-1:0] srch_grant;
  wire [NCH-1:0] srch_code_req;
  wire [9:0] srch_code_start;
  wire [NCH-1:0] srch_slew_valid;
  wire [7:0] srch_slew_frac;
  wire [NCH-1:0] srch_done;
  wire srch_found;
  wire [9:0] srch_target_chip;
  wire [7:0] srch_target_frac;
  // verilator lint_off UNUSEDSIGNAL
  // Peak metric and observation port serve the unit tests only.
  wire [31:0] srch_peak_metric;
  wire srch_obs_valid;
  wire [9:0] srch_obs_index;
  wire [31:0] srch_obs_rn;
  wire [15:0] srch_obs_amag;
  wire srch_obs_hit;
  // verilator lint_on UNUSEDSIGNAL
  wire [NCH-1:0] srch_abort_ack;
  wire srch_illegal;
  wire [NCH-1:0] srch_fault;

  wire vit_bit_valid;
  wire [0:0] vit_bit_chan;
  wire vit_bit;
  wire [NCH-1:0] vit_node_lock;
  wire [NCH-1:0] vit_abort_ack;
  wire vit_illegal;
  wire [NCH-1:0] vit_fault;

  wire fsy_bit_ready;
  wire [NCH-1:0] fsy_slot_free;
  wire [NCH-1:0] fsy_slot_next;
  wire fsy_tc_fb_ack;
  wire fsy_frame_valid;
  wire [0:0] fsy_frame_chan;
  wire fsy_frame_slot;
  wire [10:0] fsy_frame_bytes;
  wire [31:0] fsy_frame_status;
  wire [15:0] fsy_frame_crc;
  wire fsy_frame_tc;
  wire fsy_fb_ack;
  wire fsy_fb_rvalid;
  wire [31:0] fsy_fb_rdata;
  wire [NCH-1:0] fsy_lock;
  wire [NCH-1:0] fsy_polarity;
  wire [NCH-1:0] fsy_evt_frame_ok;
  wire [NCH-1:0] fsy_evt_crc_fail;
  wire [NCH-1:0] fsy_evt_hdr_fail;
  wire [NCH-1:0] fsy_evt_drop_slot;
  wire [NCH-1:0] fsy_evt_drop_lock;
  wire [NCH-1:0] fsy_evt_drop_fail;
  wire [NCH-1:0] fsy_abort_ack;
  wire fsy_illegal;
  wire [NCH-1:0] fsy_fault;

  wire [3*32-1:0] dma_ring_wptr;
  wire [2:0] dma_ring_halted;
  wire [2:0] dma_ring_range_halt;
  wire [2:0] dma_ring_par_halt;
  wire dma_evt_buf_err;
  wire dma_illegal;
  wire dma_idle;
  wire [2:0] dma_evt_record;
  wire [2:0] dma_evt_drop;
  wire [2:0] dma_evt_error;
  wire dma_frame_ready;
  wire dma_frame_wait;
  wire dma_frame_done;
  wire [0:0] dma_frame_done_chan;
  wire dma_frame_done_slot;
  wire dma_fb_req;
  wire [9:0] dma_fb_addr;
  wire dma_meas_ready;

  // telecommand decoder outputs
  wire [NCH-1:0] tc_slot_take;
  wire tc_fb_req;
  wire [9:0] tc_fb_addr;
  wire [31:0] tc_fb_wdata;
  wire [NCH-1:0] tc_piece_valid;
  wire [NCH-1:0] tc_piece_slot;
  wire [NCH*11-1:0] tc_piece_bytes;
  wire [NCH*32-1:0] tc_piece_status;
  wire [NCH*16-1:0] tc_piece_crc;
  wire [NCH-1:0] tc_decode;
  wire [NCH-1:0] tc_invert;
  wire [NCH-1:0] tc_evt_cltu;
  wire [NCH-1:0] tc_evt_cb_ok;
  wire [NCH-1:0] tc_evt_cb_corr;
  wire [NCH-1:0] tc_evt_cb_rej;
  wire [NCH-1:0] tc_evt_abandon;
  wire [NCH-1:0] tc_evt_empty;
  wire [NCH-1:0] tc_abort_ack;
  wire tc_illegal;
  wire [NCH-1:0] tc_fault;

  // weak-signal search outputs, tied off in the small build
  wire weak_req;
  wire weak_release;
  wire weak_wr_valid;
  wire [13:0] weak_wr_addr;
  wire [31:0] weak_wr_data;
  wire weak_start;
  wire [3:0] weak_log2n;
  wire [13:0] weak_base;
  wire weak_scale_fixed;
  wire [13:0] weak_sched;
  wire weak_rd_valid;
  wire [13:0] weak_rd_addr;
  wire [NCH-1:0] weak_code_req;
  wire [9:0] weak_code_start;
  wire [NCH-1:0] weak_grant;
  wire [NCH-1:0] weak_done;
  wire weak_found;
  wire [9:0] weak_target_chip;
  wire [7:0] weak_target_frac;
  wire [31:0] weak_dop_word;
  wire [NCH-1:0] weak_dop_set_valid;
  wire [31:0] weak_dop_set_word;
  wire [NCH*128-1:0] weak_stat;
  wire weak_illegal;
  wire [NCH-1:0] weak_fault;
  wire [NCH-1:0] weak_abort_ack;

  // measurement latch outputs
  wire meas_rec_valid;
  wire [MEAS_REC_W-1:0] meas_rec_data;
  wire [MEAS_REC_W-1:0] meas_snapshot;
  wire [15:0] meas_seq;
  wire [31:0] meas_drop_count;
  // verilator lint_off UNUSEDSIGNAL
  // The record pulse is seen through the DMA's record event instead.
  wire meas_evt_record;
  // verilator lint_on UNUSEDSIGNAL
  wire meas_evt_drop;
  wire meas_illegal;

  // return-link outputs
  wire tx_wr_ready;
  wire tx_frame_boundary;
  wire [31:0] tx_status;
  wire tx_evt_frame;
  wire tx_evt_idle;
  wire tx_evt_slot_free;
  wire [9:0] tx_code_chip;
  wire [31:0] tx_code_frac;
  wire [31:0] tx_code_epoch;
  wire tx_slaved;
  wire tx_illegal;
  wire tx_chip_on;
  wire tx_chip_neg;

  // return-link carrier outputs
  wire car_apply;
  wire [31:0] car_phase;
  wire [11:0] car_residue;
  wire [31:0] car_src_word;
  wire car_follow;
  wire car_hold;
  wire car_pending;
  wire car_n_zero;
  wire car_illegal;

  // upset checks, one bit a unit in SEU_ILLEGAL order
  wire [SEU_UNIT_W-1:0] core_illegal;
  // Only a channel in FREQ_ACQ or WEAK_SEARCH can hold an FFT job, so an FFT
  // fault that names every channel leaves the tracking channels alone.
  wire [NCH-1:0] fft_fault_held = fft_fault & (seq_fll_req | seq_weak_req);
  wire [NCH-1:0] core_fault = fft_fault_held | fqa_fault | srch_fault | weak_fault | loop_fault
      | vit_fault | fsy_fault | tc_fault;

  // registers and interrupts
  wire [NCH*CH_RO_W-1:0] core_ch_ro;
  wire [NCH*CH_CNT_W-1:0] core_ch_cnt_evt;
  wire [IRQ_W-1:0] core_irq_evt;
  wire [NCH-1:0] core_abort_ack;

  gb_regs #(
      .NCH(NCH),
      .WEAK_EN(WEAK_EN)
  ) u_regs (
      .clk(clk),
      .rst_n(core_rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .reg_if_fcw(reg_if_fcw),
      .reg_code_fcw(reg_code_fcw),
      .reg_ch_ctrl(reg_ch_ctrl),
      .reg_commit_apply(reg_commit_apply),
      .reg_ch_sf(reg_ch_sf),
      .reg_ch_srch(reg_ch_srch),
      .reg_ch_theta(reg_ch_theta),
      .reg_ch_srch_code(reg_ch_srch_code),
      .reg_ch_code_taps(reg_ch_code_taps),
      .reg_ch_code_init(reg_ch_code_init),
      .reg_ch_fll(reg_ch_fll),
      .reg_ch_loop0(reg_ch_loop0),
      .reg_ch_loop1(reg_ch_loop1),
      .reg_ch_loop2(reg_ch_loop2),
      .reg_ch_agc(reg_ch_agc),
      .reg_ch_trk(reg_ch_trk),
      .reg_ch_limits(reg_ch_limits),
      .reg_ch_frame(reg_ch_frame),
      .reg_ch_aos(reg_ch_aos),
      .reg_ch_dop_centre(reg_ch_dop_centre),
      .reg_weak_cfg(reg_weak_cfg),
      .weak_stat(weak_stat),
      .seq_state(seq_state),
      .sym_boundary(sym_boundary),
      .core_ch_ro(core_ch_ro),
      .core_ch_cnt_evt(core_ch_cnt_evt),
      .reg_dma_enable(reg_dma_enable),
      .reg_dma_stop(reg_dma_stop),
      .reg_ring_base(reg_ring_base),
      .reg_ring_size(reg_ring_size),
      .reg_ring_rptr(reg_ring_rptr),
      .reg_ring_init(reg_ring_init),
      .reg_ring_par_err(reg_ring_par_err),
      .dma_ring_wptr(dma_ring_wptr),
      .dma_ring_halted(dma_ring_halted),
      .dma_ring_range_halt(dma_ring_range_halt),
      .dma_ring_par_halt(dma_ring_par_halt),
      .dma_idle(dma_idle),
      .dma_evt_drop(dma_evt_drop),
      .dma_evt_buf_err(dma_evt_buf_err),
      .reg_meas_ctrl(reg_meas_ctrl),
      .reg_meas_period(reg_meas_period),
      .reg_meas_trig(reg_meas_trig),
      .meas_snapshot(meas_snapshot),
      .meas_seq(meas_seq),
      .meas_drop_count(meas_drop_count),
      .reg_tx_ctrl(reg_tx_ctrl),
      .reg_tx_sf(reg_tx_sf),
      .reg_tx_frame_len(reg_tx_frame_len),
      .reg_tx_code_taps(reg_tx_code_taps),
      .reg_tx_code_init(reg_tx_code_init),
      .reg_tx_amp(reg_tx_amp),
      .reg_tx_wr_valid(reg_tx_wr_valid),
      .reg_tx_wr_data(reg_tx_wr_data),
      .tx_wr_ready(tx_wr_ready),
      .tx_frame_boundary(tx_frame_boundary),
      .tx_status(tx_status),
      .tx_evt_frame(tx_evt_frame),
      .tx_evt_idle(tx_evt_idle),
      .tx_code_chip(tx_code_chip),
      .tx_code_frac(tx_code_frac),
      .tx_code_epoch(tx_code_epoch),
      .tx_slaved(tx_slaved),
      .car_apply(car_apply),
      .car_phase(car_phase),
      .car_follow(car_follow),
      .car_hold(car_hold),
      .car_n_zero(car_n_zero),
      .reg_coh_en(reg_coh_en),
      .reg_coh_sign(reg_coh_sign),
      .reg_coh_ch(reg_coh_ch),
      .reg_coh_m(reg_coh_m),
      .reg_coh_n(reg_coh_n),
      .reg_coh_cnum(reg_coh_cnum),
      .reg_coh_cword(reg_coh_cword),
      .reg_coh_en_shadow(reg_coh_en_shadow),
      .reg_coh_sign_shadow(reg_coh_sign_shadow),
      .reg_coh_ch_shadow(reg_coh_ch_shadow),
      .reg_coh_m_shadow(reg_coh_m_shadow),
      .reg_coh_n_shadow(reg_coh_n_shadow),
      .reg_coh_cnum_shadow(reg_coh_cnum_shadow),
      .reg_coh_pending(reg_coh_pending),
      .core_illegal(core_illegal),
      .reg_evt_parity(reg_evt_parity),
      .reg_irq_enable(reg_irq_enable),
      .reg_irq_clear(reg_irq_clear),
      .irq_status(irq_status)
  );

  gb_irq u_irq (
      .clk(clk),
      .rst_n(core_rst_n),
      .core_irq_evt(core_irq_evt),
      .reg_irq_enable(reg_irq_enable),
      .reg_irq_clear(reg_irq_clear),
      .irq_status(irq_status),
      .irq(irq)
  );

  // DMA idle event on the rising edge
  reg core_dma_idle_s1;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_dma_idle_s1 <= 1'b0;
    end else begin
      core_dma_idle_s1 <= dma_idle;
    end
  end

  assign core_irq_evt[IRQ_MEAS] = dma_evt_record[RING_MEAS];
  assign core_irq_evt[IRQ_MEAS_RING_ERROR] = dma_evt_error[RING_MEAS];
  assign core_irq_evt[IRQ_MEAS_DROP] = dma_evt_drop[RING_MEAS] | meas_evt_drop;
  assign core_irq_evt[IRQ_DMA_IDLE] = dma_idle & ~core_dma_idle_s1 & reg_dma_stop;
  assign core_irq_evt[IRQ_PARITY] = reg_evt_parity;
  assign core_irq_evt[IRQ_ILLEGAL_STATE] = |core_illegal;
  assign core_irq_evt[IRQ_BUF_ERROR] = dma_evt_buf_err;
  assign core_irq_evt[IRQ_TX_SLOT_FREE] = tx_evt_slot_free;

  // upset checks
  assign core_illegal[SEU_UNIT_SEQ0] = seq_illegal[0];
  assign core_illegal[SEU_UNIT_SEQ1] = (NCH > 1) ? seq_illegal[NCH-1] : 1'b0;
  assign core_illegal[SEU_UNIT_FFT] = fft_illegal;
  assign core_illegal[SEU_UNIT_FQA] = fqa_illegal;
  assign core_illegal[SEU_UNIT_SRCH] = srch_illegal;
  assign core_illegal[SEU_UNIT_WEAK] = weak_illegal;
  assign core_illegal[SEU_UNIT_LOOP] = loop_illegal;
  assign core_illegal[SEU_UNIT_VIT] = vit_illegal;
  assign core_illegal[SEU_UNIT_FSY] = fsy_illegal;
  assign core_illegal[SEU_UNIT_DMA] = dma_illegal;
  assign core_illegal[SEU_UNIT_MEAS] = meas_illegal;
  assign core_illegal[SEU_UNIT_TX] = tx_illegal;
  assign core_illegal[SEU_UNIT_REGS] = 1'b0;
  assign core_illegal[SEU_UNIT_CARRIER] = car_illegal;
  assign core_illegal[SEU_UNIT_TC] = tc_illegal;

  // receive channels
  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_ch
      assign core_abort_ack[ch] = fft_abort_ack[ch] & fqa_abort_ack[ch] & srch_abort_ack[ch]
          & weak_abort_ack[ch] & loop_abort_ack[ch] & vit_abort_ack[ch] & fsy_abort_ack[ch]
          & tc_abort_ack[ch];

      // channel words, counters and interrupts with the decoder's
      wire [CH_RO_W-1:0] rx_ro;
      wire [RX_CNT_W-1:0] rx_cnt;
      wire [IRQ_CH_STRIDE-1:0] rx_irq;

      assign core_ch_ro[ch*CH_RO_W+:CH_RO_W] = rx_ro |
          ({{(CH_RO_W - 1) {1'b0}}, tc_decode[ch]} << CH_STATUS_TC_DECODE) |
          ({{(CH_RO_W - 1) {1'b0}}, tc_invert[ch]} << CH_STATUS_TC_INVERT);
      assign core_ch_cnt_evt[ch*CH_CNT_W+:CH_CNT_W] = {
        tc_evt_empty[ch],
        tc_evt_abandon[ch],
        tc_evt_cb_rej[ch],
        tc_evt_cb_corr[ch],
        tc_evt_cb_ok[ch],
        tc_evt_cltu[ch],
        rx_cnt
      };
      assign core_irq_evt[ch*IRQ_CH_STRIDE+:IRQ_CH_STRIDE] = rx_irq |
          ({{(IRQ_CH_STRIDE - 1) {1'b0}}, tc_evt_abandon[ch]} << IRQ_DROP);

      // The local code serves one search of the channel at a time.
      wire code_req = srch_code_req[ch] | weak_code_req[ch];
      wire [9:0] code_start = weak_code_req[ch] ? weak_code_start : srch_code_start;

      gb_rx_chan #(
          .WEAK_EN(WEAK_EN)
      ) u_rx (
          .clk(clk),
          .rst_n(core_rst_n),
          .adc_data(adc_data[ch*10+:10]),
          .reg_if_fcw(reg_if_fcw),
          .reg_code_fcw(reg_code_fcw),
          .reg_ch_ctrl(reg_ch_ctrl[ch*8+:8]),
          .reg_commit_apply(reg_commit_apply[ch]),
          .reg_ch_sf(reg_ch_sf[ch*32+:32]),
          .reg_ch_code_taps(reg_ch_code_taps[ch*32+:32]),
          .reg_ch_code_init(reg_ch_code_init[ch*32+:32]),
          .reg_ch_fll(reg_ch_fll[ch*32+:32]),
          .reg_ch_agc(reg_ch_agc[ch*32+:32]),
          .reg_ch_trk(reg_ch_trk[ch*32+:32]),
          .reg_ch_limits(reg_ch_limits[ch*32+:32]),
          .reg_ch_frame(reg_ch_frame[ch*32+:32]),
          .reg_ch_dop_centre(reg_ch_dop_centre[ch*32+:32]),
          .reg_ch_weak_en(WEAK_EN != 0),
          .core_abort_ack(core_abort_ack[ch]),
          .core_fault(core_fault[ch]),
          .fqa_dop_add_valid(fqa_dop_add_valid[ch]),
          .fqa_dop_delta(fqa_dop_delta),
          .fqa_upd_valid(fqa_upd_valid[ch]),
          .fqa_upd_in_bound(fqa_upd_in_bound),
          .loop_dop_wr_valid(loop_dop_wr_valid[ch]),
          .loop_dop_word(loop_dop_word[ch*32+:32]),
          .loop_code_valid(loop_code_valid[ch]),
          .loop_code_offset(loop_code_offset[ch*32+:32]),
          .loop_code_lock(loop_code_lock[ch]),
          .loop_carr_lock(loop_carr_lock[ch]),
          .srch_grant(srch_grant[ch]),
          .srch_code_req(code_req),
          .srch_code_start(code_start),
          .srch_slew_valid(srch_slew_valid[ch]),
          .srch_slew_frac(srch_slew_frac),
          .srch_done(srch_done[ch]),
          .srch_found(srch_found),
          .srch_target_chip(srch_target_chip),
          .srch_target_frac(srch_target_frac),
          .weak_grant(weak_grant[ch]),
          .weak_done(weak_done[ch]),
          .weak_found(weak_found),
          .weak_target_chip(weak_target_chip),
          .weak_target_frac(weak_target_frac),
          .weak_dop_word(weak_dop_word),
          .weak_dop_set_valid(weak_dop_set_valid[ch]),
          .weak_dop_set_word(weak_dop_set_word),
          .vit_node_lock(vit_node_lock[ch]),
          .fsy_lock(fsy_lock[ch]),
          .fsy_polarity(fsy_polarity[ch]),
          .fsy_evt_frame_ok(fsy_evt_frame_ok[ch]),
          .fsy_evt_crc_fail(fsy_evt_crc_fail[ch]),
          .fsy_evt_hdr_fail(fsy_evt_hdr_fail[ch]),
          .fsy_evt_drop_slot(fsy_evt_drop_slot[ch]),
          .fsy_evt_drop_lock(fsy_evt_drop_lock[ch]),
          .fsy_evt_drop_fail(fsy_evt_drop_fail[ch]),
          .dma_evt_record(dma_evt_record[ch]),
          .dma_evt_drop(dma_evt_drop[ch]),
          .dma_evt_error(dma_evt_error[ch]),
          .ddc_fq_valid(ddc_fq_valid[ch]),
          .ddc_fq_i(ddc_fq_i[ch*16+:16]),
          .ddc_fq_q(ddc_fq_q[ch*16+:16]),
          .ddc_doppler_fcw(ddc_doppler_fcw[ch*32+:32]),
          .ddc_dop_phase(ddc_dop_phase[ch*64+:64]),
          .agc_early_valid(agc_early_valid[ch]),
          .agc_early_i(agc_early_i[ch*4+:4]),
          .agc_early_q(agc_early_q[ch*4+:4]),
          .agc_prompt_valid(agc_prompt_valid[ch]),
          .agc_prompt_i(agc_prompt_i[ch*4+:4]),
          .agc_prompt_q(agc_prompt_q[ch*4+:4]),
          .trk_chip_valid(trk_chip_valid[ch]),
          .trk_chip_i(trk_chip_i[ch*4+:4]),
          .trk_chip_q(trk_chip_q[ch*4+:4]),
          .trk_chip_index(trk_chip_index[ch*10+:10]),
          .trk_code_valid(trk_code_valid[ch]),
          .trk_code_bit(trk_code_bit[ch]),
          .trk_dump_valid(trk_dump_valid[ch]),
          .trk_dump_half(trk_dump_half[ch]),
          .trk_early_i(trk_early_i[ch*24+:24]),
          .trk_early_q(trk_early_q[ch*24+:24]),
          .trk_prompt_i(trk_prompt_i[ch*24+:24]),
          .trk_prompt_q(trk_prompt_q[ch*24+:24]),
          .trk_late_i(trk_late_i[ch*24+:24]),
          .trk_late_q(trk_late_q[ch*24+:24]),
          .trk_code_epoch(trk_code_epoch[ch*32+:32]),
          .trk_code_chip(trk_code_chip[ch*10+:10]),
          .trk_code_frac(trk_code_frac[ch*32+:32]),
          .sym_boundary(sym_boundary[ch]),
          .sym_valid(sym_valid[ch]),
          .sym_soft(sym_soft[ch*3+:3]),
          .sym_lock(sym_lock[ch]),
          .sym_resync(sym_resync[ch]),
          .seq_state(seq_state[ch*3+:3]),
          .seq_fll_req(seq_fll_req[ch]),
          .seq_srch_req(seq_srch_req[ch]),
          .seq_weak_req(seq_weak_req[ch]),
          .seq_abort(seq_abort[ch]),
          .seq_track(seq_track[ch]),
          .seq_srst(seq_srst[ch]),
          .seq_illegal(seq_illegal[ch]),
          .rx_ch_ro(rx_ro),
          .rx_cnt_evt(rx_cnt),
          .rx_irq_evt(rx_irq)
      );
    end

    // interrupt bits of an absent channel
    if (NCH < 2) begin : g_no_ch1
      assign core_irq_evt[2*IRQ_CH_STRIDE-1:IRQ_CH_STRIDE] = {IRQ_CH_STRIDE{1'b0}};
    end
  endgenerate

  // per-channel register fields for the shared units
  wire [NCH*3-1:0] core_srch_nlog2;
  wire [NCH*2-1:0] core_srch_klog2;
  wire [NCH*4-1:0] core_srch_dwells;
  wire [NCH*4-1:0] core_srch_accept;
  wire [NCH*8-1:0] core_srch_passes;
  wire [NCH*16-1:0] core_srch_theta;
  wire [NCH*10-1:0] core_srch_code_start;
  wire [NCH*9-1:0] core_fll_weight;
  wire [NCH*8-1:0] core_fll_lock_bound;
  wire [NCH*3-1:0] core_fll_peak_log2;
  wire [NCH*11-1:0] core_frame_len;
  wire [NCH*3-1:0] core_search_tol;
  wire [NCH*3-1:0] core_check_tol;
  wire [NCH*4-1:0] core_flywheel;
  wire [NCH*2-1:0] core_node_window;
  wire [NCH*2-1:0] core_aos_tfvn;
  wire [NCH*8-1:0] core_aos_scid;
  wire [NCH-1:0] core_aos_check_en;
  wire [NCH-1:0] core_deliver_failed;
  wire [NCH*15-1:0] core_loop_sf;
  wire [NCH*10-1:0] core_loop_dump_len;
  wire [NCH-1:0] core_tc_mode;
  wire [NCH-1:0] core_tc_srst;
  wire [NCH-1:0] core_tc_sec;
  wire [NCH-1:0] core_tc_derand;
  wire [NCH-1:0] core_tc_tol;
  wire [NCH-1:0] core_vit_sym_valid;
  wire [NCH-1:0] core_tc_sym_bit;

  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_fields
      // verilator lint_off UNUSEDSIGNAL
      wire [31:0] srch_word = reg_ch_srch[ch*32+:32];
      wire [31:0] fll_word = reg_ch_fll[ch*32+:32];
      wire [31:0] frame_word = reg_ch_frame[ch*32+:32];
      wire [31:0] aos_word = reg_ch_aos[ch*32+:32];
      // verilator lint_on UNUSEDSIGNAL

      assign core_srch_nlog2[ch*3+:3] = srch_word[SRCH_NLOG2_LSB+:GB_NLOG2_W];
      assign core_srch_klog2[ch*2+:2] = srch_word[SRCH_KLOG2_LSB+:GB_KLOG2_W];
      assign core_srch_dwells[ch*4+:4] = srch_word[SRCH_DWELLS_LSB+:SRCH_DWELLS_W];
      assign core_srch_accept[ch*4+:4] = srch_word[SRCH_ACCEPT_LSB+:SRCH_ACCEPT_W];
      assign core_srch_passes[ch*8+:8] = srch_word[SRCH_PASSES_LSB+:SRCH_PASSES_W];
      assign core_srch_theta[ch*16+:16] = reg_ch_theta[ch*32+:GB_THETA_W];
      assign core_srch_code_start[ch*10+:10] = reg_ch_srch_code[ch*32+:GB_CHIP_W];
      assign core_fll_weight[ch*9+:9] = fll_word[FLL_WEIGHT_LSB+:FLL_WEIGHT_W];
      assign core_fll_lock_bound[ch*8+:8] = fll_word[FLL_LOCK_BOUND_LSB+:FLL_LOCK_BOUND_W];
      assign core_fll_peak_log2[ch*3+:3] = fll_word[FLL_PEAK_LOG2_LSB+:FLL_PEAK_LOG2_W];
      assign core_frame_len[ch*11+:11] = frame_word[FRAME_LEN_LSB+:GB_FRAME_LEN_W];
      assign core_search_tol[ch*3+:3] = frame_word[FRAME_SEARCH_TOL_LSB+:FRAME_TOL_W];
      assign core_check_tol[ch*3+:3] = frame_word[FRAME_CHECK_TOL_LSB+:FRAME_TOL_W];
      assign core_flywheel[ch*4+:4] = frame_word[FRAME_FLYWHEEL_LSB+:FRAME_FLYWHEEL_W];
      assign core_node_window[ch*2+:2] = frame_word[FRAME_NODE_WINDOW_LSB+:FRAME_NODE_WINDOW_W];
      assign core_aos_tfvn[ch*2+:2] = aos_word[AOS_TFVN_LSB+:2];
      assign core_aos_scid[ch*8+:8] = aos_word[AOS_SCID_LSB+:AOS_SCID_W];
      assign core_aos_check_en[ch] = aos_word[AOS_CHECK_EN];
      assign core_deliver_failed[ch] = reg_ch_ctrl[ch*8+CH_CTRL_DELIVER_FAILED];
      assign core_loop_sf[ch*15+:15] = reg_ch_sf[ch*32+SF_LSB+:GB_SF_W];
      assign core_loop_dump_len[ch*10+:10] = reg_ch_trk[ch*32+TRK_DUMP_LEN_LSB+:TRK_DUMP_LEN_W];
      assign core_tc_mode[ch] = reg_ch_sf[ch*32+SF_TC_MODE];
      assign core_tc_sec[ch] = reg_ch_sf[ch*32+SF_TC_SEC];
      assign core_tc_derand[ch] = reg_ch_sf[ch*32+SF_TC_DERAND];
      assign core_tc_tol[ch] = reg_ch_sf[ch*32+SF_TC_START_TOL];
      assign core_tc_srst[ch] = reg_ch_ctrl[ch*8+CH_CTRL_SRST];

      // In telecommand mode the symbols go to the CLTU decoder only.
      assign core_vit_sym_valid[ch] = sym_valid[ch] & ~core_tc_mode[ch];
      assign core_tc_sym_bit[ch] = sym_soft[ch*3+2];
    end
  endgenerate

  // loop processor
  gb_loop #(
      .NCH(NCH)
  ) u_loop (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_loop0(reg_ch_loop0),
      .reg_loop1(reg_ch_loop1),
      .reg_loop2(reg_ch_loop2),
      .seq_state(seq_state),
      .seq_abort(seq_abort),
      .reg_sf(core_loop_sf),
      .reg_dump_len(core_loop_dump_len),
      .ddc_doppler_fcw(ddc_doppler_fcw),
      .trk_dump_valid(trk_dump_valid),
      .trk_dump_half(trk_dump_half),
      .trk_early_i(trk_early_i),
      .trk_early_q(trk_early_q),
      .trk_prompt_i(trk_prompt_i),
      .trk_prompt_q(trk_prompt_q),
      .trk_late_i(trk_late_i),
      .trk_late_q(trk_late_q),
      .loop_dop_wr_valid(loop_dop_wr_valid),
      .loop_dop_word(loop_dop_word),
      .loop_code_valid(loop_code_valid),
      .loop_code_offset(loop_code_offset),
      .loop_code_lock(loop_code_lock),
      .loop_carr_lock(loop_carr_lock),
      .loop_illegal(loop_illegal),
      .loop_fault(loop_fault),
      .loop_abort_ack(loop_abort_ack)
  );

  // FFT engine and frequency acquisition
  gb_fft #(
      .NCH(NCH),
      .WEAK_EN(WEAK_EN)
  ) u_fft (
      .clk(clk),
      .rst_n(core_rst_n),
      .seq_fll_req(seq_fll_req),
      .weak_req(weak_req),
      .seq_abort(seq_abort),
      .fft_fll_grant(fft_fll_grant),
      .fft_grant_chan(fft_grant_chan),
      .fft_weak_grant(fft_weak_grant),
      .fft_busy(fft_busy),
      .fqa_release(fqa_release),
      .fqa_wr_valid(fqa_wr_valid),
      .fqa_wr_addr(fqa_wr_addr),
      .fqa_wr_data(fqa_wr_data),
      .fqa_start(fqa_start),
      .fqa_log2n(fqa_log2n),
      .fqa_scale_fixed(fqa_scale_fixed),
      .fqa_sched(fqa_sched),
      .fqa_rd_valid(fqa_rd_valid),
      .fqa_rd_addr(fqa_rd_addr),
      .weak_release(weak_release),
      .weak_wr_valid(weak_wr_valid),
      .weak_wr_addr(weak_wr_addr),
      .weak_wr_data(weak_wr_data),
      .weak_start(weak_start),
      .weak_log2n(weak_log2n),
      .weak_base(weak_base),
      .weak_scale_fixed(weak_scale_fixed),
      .weak_sched(weak_sched),
      .weak_rd_valid(weak_rd_valid),
      .weak_rd_addr(weak_rd_addr),
      .fft_wr_ready(fft_wr_ready),
      .fft_done(fft_done),
      .fft_exponent(fft_exponent),
      .fft_rd_ready(fft_rd_ready),
      .fft_rd_data_valid(fft_rd_data_valid),
      .fft_rd_data(fft_rd_data),
      .fft_illegal(fft_illegal),
      .fft_fault(fft_fault),
      .fft_abort_ack(fft_abort_ack)
  );

  gb_freq_acq #(
      .NCH(NCH)
  ) u_freq_acq (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_fll_weight(core_fll_weight),
      .reg_fll_lock_bound(core_fll_lock_bound),
      .reg_fll_peak_log2(core_fll_peak_log2),
      .seq_abort(seq_abort),
      .ddc_fq_valid(ddc_fq_valid),
      .ddc_fq_i(ddc_fq_i),
      .ddc_fq_q(ddc_fq_q),
      .fft_fll_grant(fft_fll_grant),
      .fft_grant_chan(fft_grant_chan),
      .fft_wr_ready(fft_wr_ready),
      .fft_done(fft_done),
      .fft_exponent(fft_exponent),
      .fft_rd_ready(fft_rd_ready),
      .fft_rd_data_valid(fft_rd_data_valid),
      .fft_rd_data(fft_rd_data),
      .fqa_release(fqa_release),
      .fqa_wr_valid(fqa_wr_valid),
      .fqa_wr_addr(fqa_wr_addr),
      .fqa_wr_data(fqa_wr_data),
      .fqa_start(fqa_start),
      .fqa_log2n(fqa_log2n),
      .fqa_scale_fixed(fqa_scale_fixed),
      .fqa_sched(fqa_sched),
      .fqa_rd_valid(fqa_rd_valid),
      .fqa_rd_addr(fqa_rd_addr),
      .fqa_dop_add_valid(fqa_dop_add_valid),
      .fqa_dop_delta(fqa_dop_delta),
      .fqa_upd_valid(fqa_upd_valid),
      .fqa_upd_in_bound(fqa_upd_in_bound),
      .fqa_upd_estimate(fqa_upd_estimate),
      .fqa_illegal(fqa_illegal),
      .fqa_fault(fqa_fault),
      .fqa_abort_ack(fqa_abort_ack)
  );

  // N-segment code search
  gb_code_search #(
      .NCH(NCH)
  ) u_code_search (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_srch_nlog2(core_srch_nlog2),
      .reg_srch_klog2(core_srch_klog2),
      .reg_srch_dwells(core_srch_dwells),
      .reg_srch_accept(core_srch_accept),
      .reg_srch_passes(core_srch_passes),
      .reg_srch_theta(core_srch_theta),
      .reg_srch_code_start(core_srch_code_start),
      .seq_srch_req(seq_srch_req),
      .seq_abort(seq_abort),
      .trk_chip_valid(trk_chip_valid),
      .trk_chip_i(trk_chip_i),
      .trk_chip_q(trk_chip_q),
      .trk_chip_index(trk_chip_index),
      .trk_code_valid(trk_code_valid),
      .trk_code_bit(trk_code_bit),
      .srch_grant(srch_grant),
      .srch_code_req(srch_code_req),
      .srch_code_start(srch_code_start),
      .srch_slew_valid(srch_slew_valid),
      .srch_slew_frac(srch_slew_frac),
      .srch_done(srch_done),
      .srch_found(srch_found),
      .srch_target_chip(srch_target_chip),
      .srch_target_frac(srch_target_frac),
      .srch_peak_metric(srch_peak_metric),
      .srch_obs_valid(srch_obs_valid),
      .srch_obs_index(srch_obs_index),
      .srch_obs_rn(srch_obs_rn),
      .srch_obs_amag(srch_obs_amag),
      .srch_obs_hit(srch_obs_hit),
      .srch_illegal(srch_illegal),
      .srch_fault(srch_fault),
      .srch_abort_ack(srch_abort_ack)
  );

  // decoder, frame sync and DMA
  gb_viterbi #(
      .NCH(NCH)
  ) u_viterbi (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_commit_apply(reg_commit_apply),
      .reg_node_window(core_node_window),
      .sym_resync(sym_resync),
      .seq_abort(seq_abort),
      .sym_valid(core_vit_sym_valid),
      .sym_soft(sym_soft),
      .fsy_bit_ready(fsy_bit_ready),
      .vit_bit_valid(vit_bit_valid),
      .vit_bit_chan(vit_bit_chan),
      .vit_bit(vit_bit),
      .vit_node_lock(vit_node_lock),
      .vit_illegal(vit_illegal),
      .vit_fault(vit_fault),
      .vit_abort_ack(vit_abort_ack)
  );

  gb_frame_sync #(
      .NCH(NCH)
  ) u_frame_sync (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_commit_apply(reg_commit_apply),
      .reg_frame_len(core_frame_len),
      .reg_search_tol(core_search_tol),
      .reg_check_tol(core_check_tol),
      .reg_flywheel(core_flywheel),
      .reg_aos_tfvn(core_aos_tfvn),
      .reg_aos_scid(core_aos_scid),
      .reg_aos_check_en(core_aos_check_en),
      .reg_deliver_failed(core_deliver_failed),
      .sym_resync(sym_resync),
      .seq_abort(seq_abort),
      .seq_track(seq_track),
      .vit_bit_valid(vit_bit_valid),
      .vit_bit_chan(vit_bit_chan),
      .vit_bit(vit_bit),
      .fsy_bit_ready(fsy_bit_ready),
      .fsy_slot_free(fsy_slot_free),
      .fsy_slot_next(fsy_slot_next),
      .tc_slot_take(tc_slot_take),
      .tc_fb_req(tc_fb_req),
      .tc_fb_addr(tc_fb_addr),
      .tc_fb_wdata(tc_fb_wdata),
      .fsy_tc_fb_ack(fsy_tc_fb_ack),
      .tc_piece_valid(tc_piece_valid),
      .tc_piece_slot(tc_piece_slot),
      .tc_piece_bytes(tc_piece_bytes),
      .tc_piece_status(tc_piece_status),
      .tc_piece_crc(tc_piece_crc),
      .fsy_frame_valid(fsy_frame_valid),
      .fsy_frame_chan(fsy_frame_chan),
      .fsy_frame_slot(fsy_frame_slot),
      .fsy_frame_bytes(fsy_frame_bytes),
      .fsy_frame_status(fsy_frame_status),
      .fsy_frame_crc(fsy_frame_crc),
      .fsy_frame_tc(fsy_frame_tc),
      .dma_frame_ready(dma_frame_ready),
      .dma_frame_wait(dma_frame_wait),
      .dma_frame_done(dma_frame_done),
      .dma_frame_done_chan(dma_frame_done_chan),
      .dma_frame_done_slot(dma_frame_done_slot),
      .dma_fb_req(dma_fb_req),
      .dma_fb_addr(dma_fb_addr),
      .fsy_fb_ack(fsy_fb_ack),
      .fsy_fb_rvalid(fsy_fb_rvalid),
      .fsy_fb_rdata(fsy_fb_rdata),
      .fsy_lock(fsy_lock),
      .fsy_polarity(fsy_polarity),
      .fsy_evt_frame_ok(fsy_evt_frame_ok),
      .fsy_evt_crc_fail(fsy_evt_crc_fail),
      .fsy_evt_hdr_fail(fsy_evt_hdr_fail),
      .fsy_evt_drop_slot(fsy_evt_drop_slot),
      .fsy_evt_drop_lock(fsy_evt_drop_lock),
      .fsy_evt_drop_fail(fsy_evt_drop_fail),
      .fsy_illegal(fsy_illegal),
      .fsy_fault(fsy_fault),
      .fsy_abort_ack(fsy_abort_ack)
  );

  gb_dma #(
      .NCH(NCH)
  ) u_dma (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_dma_enable(reg_dma_enable),
      .reg_dma_stop(reg_dma_stop),
      .reg_ring_base(reg_ring_base),
      .reg_ring_size(reg_ring_size),
      .reg_ring_rptr(reg_ring_rptr),
      .reg_ring_init(reg_ring_init),
      .reg_ring_par_err(reg_ring_par_err),
      .dma_ring_wptr(dma_ring_wptr),
      .dma_ring_halted(dma_ring_halted),
      .dma_ring_range_halt(dma_ring_range_halt),
      .dma_ring_par_halt(dma_ring_par_halt),
      .dma_idle(dma_idle),
      .dma_evt_record(dma_evt_record),
      .dma_evt_drop(dma_evt_drop),
      .dma_evt_error(dma_evt_error),
      .dma_evt_buf_err(dma_evt_buf_err),
      .dma_illegal(dma_illegal),
      .fsy_frame_valid(fsy_frame_valid),
      .fsy_frame_chan(fsy_frame_chan),
      .fsy_frame_slot(fsy_frame_slot),
      .fsy_frame_bytes(fsy_frame_bytes),
      .fsy_frame_status(fsy_frame_status),
      .fsy_frame_crc(fsy_frame_crc),
      .fsy_frame_tc(fsy_frame_tc),
      .dma_frame_ready(dma_frame_ready),
      .dma_frame_wait(dma_frame_wait),
      .dma_frame_done(dma_frame_done),
      .dma_frame_done_chan(dma_frame_done_chan),
      .dma_frame_done_slot(dma_frame_done_slot),
      .dma_fb_req(dma_fb_req),
      .dma_fb_addr(dma_fb_addr),
      .fsy_fb_ack(fsy_fb_ack),
      .fsy_fb_rvalid(fsy_fb_rvalid),
      .fsy_fb_rdata(fsy_fb_rdata),
      .meas_rec_valid(meas_rec_valid),
      .meas_rec_data(meas_rec_data),
      .dma_meas_ready(dma_meas_ready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awlock(awlock),
      .awcache(awcache),
      .awprot(awprot),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready)
  );

  // telecommand decoder
  gb_tc_dec #(
      .NCH(NCH)
  ) u_tc_dec (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_tc_mode(core_tc_mode),
      .reg_tc_sec(core_tc_sec),
      .reg_tc_derand(core_tc_derand),
      .reg_tc_tol(core_tc_tol),
      .reg_commit_apply(reg_commit_apply),
      .reg_srst(core_tc_srst),
      .seq_abort(seq_abort),
      .seq_track(seq_track),
      .sym_lock(sym_lock),
      .sym_valid(sym_valid),
      .sym_bit(core_tc_sym_bit),
      .fsy_slot_free(fsy_slot_free),
      .fsy_slot_next(fsy_slot_next),
      .tc_slot_take(tc_slot_take),
      .tc_fb_req(tc_fb_req),
      .tc_fb_addr(tc_fb_addr),
      .tc_fb_wdata(tc_fb_wdata),
      .fsy_tc_fb_ack(fsy_tc_fb_ack),
      .tc_piece_valid(tc_piece_valid),
      .tc_piece_slot(tc_piece_slot),
      .tc_piece_bytes(tc_piece_bytes),
      .tc_piece_status(tc_piece_status),
      .tc_piece_crc(tc_piece_crc),
      .tc_decode(tc_decode),
      .tc_invert(tc_invert),
      .tc_evt_cltu(tc_evt_cltu),
      .tc_evt_cb_ok(tc_evt_cb_ok),
      .tc_evt_cb_corr(tc_evt_cb_corr),
      .tc_evt_cb_rej(tc_evt_cb_rej),
      .tc_evt_abandon(tc_evt_abandon),
      .tc_evt_empty(tc_evt_empty),
      .tc_abort_ack(tc_abort_ack),
      .tc_illegal(tc_illegal),
      .tc_fault(tc_fault)
  );

  // weak-signal search, large build only
  generate
    if (WEAK_EN != 0) begin : g_weak
      wire [NCH*15-1:0] weak_sf;
      wire [NCH*16-1:0] weak_aid_ratio;

      for (ch = 0; ch < NCH; ch = ch + 1) begin : g_weak_fields
        assign weak_sf[ch*15+:15] = reg_ch_sf[ch*32+SF_LSB+:GB_SF_W];
        assign weak_aid_ratio[ch*16+:16] = reg_ch_loop2[ch*32+LOOP2_AID_RATIO_LSB+:LOOP2_AID_RATIO_W];
      end

      gb_weak_search #(
          .NCH(NCH)
      ) u_weak_search (
          .clk(clk),
          .rst_n(core_rst_n),
          .reg_weak_cfg(reg_weak_cfg),
          .reg_sf(weak_sf),
          .reg_aid_ratio(weak_aid_ratio),
          .reg_dop_centre(reg_ch_dop_centre),
          .seq_weak_req(seq_weak_req),
          .seq_abort(seq_abort),
          .agc_prompt_valid(agc_prompt_valid),
          .agc_early_valid(agc_early_valid),
          .agc_prompt_i(agc_prompt_i),
          .agc_prompt_q(agc_prompt_q),
          .agc_early_i(agc_early_i),
          .agc_early_q(agc_early_q),
          .trk_code_valid(trk_code_valid),
          .trk_code_bit(trk_code_bit),
          .weak_code_req(weak_code_req),
          .weak_code_start(weak_code_start),
          .weak_req(weak_req),
          .weak_release(weak_release),
          .weak_wr_valid(weak_wr_valid),
          .weak_wr_addr(weak_wr_addr),
          .weak_wr_data(weak_wr_data),
          .weak_start(weak_start),
          .weak_log2n(weak_log2n),
          .weak_base(weak_base),
          .weak_scale_fixed(weak_scale_fixed),
          .weak_sched(weak_sched),
          .weak_rd_valid(weak_rd_valid),
          .weak_rd_addr(weak_rd_addr),
          .fft_weak_grant(fft_weak_grant),
          .fft_wr_ready(fft_wr_ready),
          .fft_done(fft_done),
          .fft_exponent(fft_exponent),
          .fft_rd_ready(fft_rd_ready),
          .fft_rd_data_valid(fft_rd_data_valid),
          .fft_rd_data(fft_rd_data),
          .weak_grant(weak_grant),
          .weak_done(weak_done),
          .weak_found(weak_found),
          .weak_target_chip(weak_target_chip),
          .weak_target_frac(weak_target_frac),
          .weak_dop_word(weak_dop_word),
          .weak_dop_set_valid(weak_dop_set_valid),
          .weak_dop_set_word(weak_dop_set_word),
          .weak_stat(weak_stat),
          .weak_illegal(weak_illegal),
          .weak_fault(weak_fault),
          .weak_abort_ack(weak_abort_ack)
      );
    end else begin : g_no_weak
      // verilator lint_off UNUSEDSIGNAL
      // Without the weak search its inputs and the weak FFT responses go nowhere.
      wire weak_unused = &{1'b0, reg_weak_cfg, seq_weak_req, agc_prompt_valid, agc_early_valid,
          agc_prompt_i, agc_prompt_q, agc_early_i, agc_early_q, fft_weak_grant};
      // verilator lint_on UNUSEDSIGNAL

      assign weak_req = 1'b0;
      assign weak_release = 1'b0;
      assign weak_wr_valid = 1'b0;
      assign weak_wr_addr = 14'd0;
      assign weak_wr_data = 32'd0;
      assign weak_start = 1'b0;
      assign weak_log2n = 4'd0;
      assign weak_base = 14'd0;
      assign weak_scale_fixed = 1'b0;
      assign weak_sched = 14'd0;
      assign weak_rd_valid = 1'b0;
      assign weak_rd_addr = 14'd0;
      assign weak_code_req = {NCH{1'b0}};
      assign weak_code_start = 10'd0;
      assign weak_grant = {NCH{1'b0}};
      assign weak_done = {NCH{1'b0}};
      assign weak_found = 1'b0;
      assign weak_target_chip = 10'd0;
      assign weak_target_frac = 8'd0;
      assign weak_dop_word = 32'd0;
      assign weak_dop_set_valid = {NCH{1'b0}};
      assign weak_dop_set_word = 32'd0;
      assign weak_stat = {(NCH * 128) {1'b0}};
      assign weak_illegal = 1'b0;
      assign weak_fault = {NCH{1'b0}};
      assign weak_abort_ack = {NCH{1'b1}};
    end
  endgenerate

  // measurement latch
  gb_meas #(
      .NCH(NCH)
  ) u_meas (
      .clk(clk),
      .rst_n(core_rst_n),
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
      .meas_rec_valid(meas_rec_valid),
      .meas_rec_data(meas_rec_data),
      .dma_meas_ready(dma_meas_ready),
      .meas_snapshot(meas_snapshot),
      .meas_seq(meas_seq),
      .meas_drop_count(meas_drop_count),
      .meas_evt_record(meas_evt_record),
      .meas_evt_drop(meas_evt_drop),
      .meas_illegal(meas_illegal)
  );

  // return link
  wire [0:0] core_tx_chan = (NCH > 1) ? reg_tx_ctrl[TX_CTRL_SLAVE_CH] : 1'b0;
  wire [9:0] core_tx_rx_chip = trk_code_chip[core_tx_chan*10+:10];
  wire [31:0] core_tx_rx_frac = trk_code_frac[core_tx_chan*32+:32];
  wire [31:0] core_tx_rx_epoch = trk_code_epoch[core_tx_chan*32+:32];
  wire [31:0] core_tx_rx_offset = loop_code_offset[core_tx_chan*32+:32];
  wire core_tx_rx_track = seq_track[core_tx_chan];
  wire core_tx_rx_lock = loop_code_lock[core_tx_chan];

  gb_tx_mod u_tx_mod (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_tx_ctrl(reg_tx_ctrl),
      .reg_tx_sf(reg_tx_sf),
      .reg_tx_frame_len(reg_tx_frame_len),
      .reg_tx_code_taps(reg_tx_code_taps),
      .reg_tx_code_init(reg_tx_code_init),
      .reg_code_fcw(reg_code_fcw),
      .reg_tx_wr_valid(reg_tx_wr_valid),
      .reg_tx_wr_data(reg_tx_wr_data),
      .tx_wr_ready(tx_wr_ready),
      .trk_code_chip(core_tx_rx_chip),
      .trk_code_frac(core_tx_rx_frac),
      .trk_code_epoch(core_tx_rx_epoch),
      .loop_code_offset(core_tx_rx_offset),
      .seq_track(core_tx_rx_track),
      .loop_code_lock(core_tx_rx_lock),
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

  // return-link carrier, which drives the DAC pins
  gb_tx_carrier #(
      .NCH(NCH)
  ) u_tx_carrier (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_tx_srst(reg_tx_ctrl[TX_CTRL_SRST]),
      .reg_tx_amp(reg_tx_amp),
      .tx_chip_on(tx_chip_on),
      .tx_chip_neg(tx_chip_neg),
      .reg_coh_en(reg_coh_en),
      .reg_coh_sign(reg_coh_sign),
      .reg_coh_ch(reg_coh_ch),
      .reg_coh_m(reg_coh_m),
      .reg_coh_n(reg_coh_n),
      .reg_coh_cnum(reg_coh_cnum),
      .reg_coh_cword(reg_coh_cword),
      .reg_coh_en_shadow(reg_coh_en_shadow),
      .reg_coh_sign_shadow(reg_coh_sign_shadow),
      .reg_coh_ch_shadow(reg_coh_ch_shadow),
      .reg_coh_m_shadow(reg_coh_m_shadow),
      .reg_coh_n_shadow(reg_coh_n_shadow),
      .reg_coh_cnum_shadow(reg_coh_cnum_shadow),
      .reg_coh_pending(reg_coh_pending),
      .ch_doppler_fcw(ddc_doppler_fcw),
      .ch_track(seq_track),
      .ch_carr_lock(loop_carr_lock),
      .car_apply(car_apply),
      .dac_i(dac_i),
      .dac_q(dac_q),
      .car_phase(car_phase),
      .car_residue(car_residue),
      .car_src_word(car_src_word),
      .car_follow(car_follow),
      .car_hold(car_hold),
      .car_pending(car_pending),
      .car_n_zero(car_n_zero),
      .car_illegal(car_illegal)
  );

endmodule
