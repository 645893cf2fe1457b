// APB4 protocol and register block invariants
module gb_regs_chk #(
    parameter int NCH = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [      11:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [      31:0] prdata,
    input logic              pready,
    input logic              pslverr,
    input logic [   NCH-1:0] reg_commit_apply,
    input logic [ NCH*3-1:0] seq_state,
    input logic [   NCH-1:0] sym_boundary,
    input logic [NCH*32-1:0] reg_ch_sf,
    input logic [NCH*32-1:0] reg_ch_frame,
    input logic [NCH*32-1:0] reg_ch_aos,
    input logic [       2:0] reg_ring_init,
    input logic [      23:0] reg_irq_clear,
    input logic              reg_tx_wr_valid,
    input logic              tx_wr_ready,
    input logic              reg_meas_trig,
    input logic              reg_coh_pending,
    input logic [       5:0] scrub_q
);

  localparam logic [2:0] SEQ_TRACK = 3'd5;
  localparam logic [11:0] TX_COH_FIRST = 12'h334;
  localparam logic [11:0] TX_COH_LAST = 12'h340;

  wire access = psel && penable && pready;

  // master side of APB4
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_stable_into_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_read_strobes_low :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'h0);

  // slave side
  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_not_ready_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !pready);

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready);

  a_error_in_access_only :
  assert property (@(posedge clk) pslverr |-> access);

  a_read_data_in_read_only :
  assert property (@(posedge clk) (prdata != 32'h0) |-> psel && penable && !pwrite);

  a_error_reads_zero :
  assert property (@(posedge clk) pslverr |-> prdata == 32'h0);

  // The scrub has the read mux except in the setup cycle of a read and the
  // access cycle of a write, and moves on after each turn.
  wire scrub_turn = !(psel && !penable && !pwrite) && !(access && pwrite);

  a_scrub_steps :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      pready
  ) |-> scrub_q == ($past(
      scrub_turn
  ) ? ($past(
      scrub_q
  ) == 6'd33 ? 6'd0 : $past(
      scrub_q
  ) + 6'd1) : $past(
      scrub_q
  )));

  a_scrub_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_q < 6'd34);

  a_clear_from_write :
  assert property (@(posedge clk) (reg_irq_clear != 24'h0) |-> access && pwrite);

  // commit: the timing words move only with the apply pulse, and the pulse
  // comes only with a move of one of them
  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch++) begin : g_ch
      // The words are sampled from the ports themselves and not through a net
      // of this loop, because the second simulator takes $stable of such a net from
      // the first iteration's net.
      a_timing_moves_on_apply :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) |-> reg_commit_apply[ch] == !$stable(
          {reg_ch_sf[ch*32+:32], reg_ch_frame[ch*32+:32], reg_ch_aos[ch*32+:32]}
      ));

      a_apply_at_boundary_in_track :
      assert property (@(posedge clk) disable iff (!rst_n) reg_commit_apply[ch] && $past(
          seq_state[ch*3+:3]
      ) == SEQ_TRACK |-> $past(
          sym_boundary[ch]
      ));
    end
  endgenerate

  // return link and measurement trigger
  a_fifo_write_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) reg_tx_wr_valid |-> tx_wr_ready && access && pwrite);

  wire coh_word = {paddr[11:2], 2'b00} >= TX_COH_FIRST && {paddr[11:2], 2'b00} <= TX_COH_LAST;

  a_coh_write_refused_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && coh_word && reg_coh_pending |-> pslverr);

  a_coh_write_taken_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && coh_word && !reg_coh_pending |-> !pslverr);

  a_trigger_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_meas_trig |=> !reg_meas_trig);

  // a ring init is a single-cycle pulse
  genvar ring;
  generate
    for (ring = 0; ring < 3; ring++) begin : g_ring
      a_init_pulse :
      assert property (@(posedge clk) disable iff (!rst_n) reg_ring_init[ring] |=> !reg_ring_init[ring]);
    end
  endgenerate

endmodule

bind gb_regs gb_regs_chk #(
    .NCH(NCH)
) u_gb_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .reg_commit_apply(reg_commit_apply),
    .seq_state(seq_state),
    .sym_boundary(sym_boundary),
    .reg_ch_sf(reg_ch_sf),
    .reg_ch_frame(reg_ch_frame),
    .reg_ch_aos(reg_ch_aos),
    .reg_ring_init(reg_ring_init),
    .reg_irq_clear(reg_irq_clear),
    .reg_tx_wr_valid(reg_tx_wr_valid),
    .tx_wr_ready(tx_wr_ready),
    .reg_meas_trig(reg_meas_trig),
    .reg_coh_pending(reg_coh_pending),
    .scrub_q(scrub_q)
);

// Inside one channel's block: every active word moves only at a copy, which
// comes with or without the apply pulse.
module gb_regs_ch_chk (
    input logic             clk,
    input logic             rst_n,
    input logic             apply_now,
    input logic [11*32-1:0] active,
    input logic [ 3*32-1:0] weak_cfg
);

  a_active_moves_on_copy :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      apply_now
  ) |-> $stable(
      active
  ) && $stable(
      weak_cfg
  ));

endmodule

bind gb_regs_ch gb_regs_ch_chk u_gb_regs_ch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apply_now(apply_now),
    .active(active),
    .weak_cfg(weak_cfg)
);

// The parity bit of every write comes from one shared tree. Whenever a word
// is written, that bit must equal the parity of the word's own new value.
module gb_regs_par_chk #(
    parameter int N = 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic [   N-1:0] write,
    input logic [N*32-1:0] value,
    input logic            write_parity
);

  logic [N-1:0] parity;

  always_comb begin
    for (int word = 0; word < N; word++) parity[word] = ^value[word*32+:32];
  end

  a_shared_parity :
  assert property (@(posedge clk) disable iff (!rst_n) (write & (parity ^ {N{write_parity}})) == '0);

endmodule

bind gb_regs gb_regs_par_chk #(
    .N(6)
) u_gb_regs_par_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write({wr_if_fcw, wr_code_fcw, wr_irq_enable, wr_dma_ctrl, wr_meas_ctrl, wr_meas_period}),
    .value({
      if_fcw_new,
      code_fcw_new,
      8'h0,
      irq_enable_new,
      30'h0,
      dma_ctrl_merged[DMA_CTRL_STOP],
      dma_ctrl_merged[DMA_CTRL_ENABLE],
      30'h0,
      meas_ctrl_new,
      meas_period_new
    }),
    .write_parity(write_parity)
);

bind gb_regs_ch gb_regs_par_chk #(
    .N(17)
) u_gb_regs_ch_par_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write({wr_ctrl, shadow_write, direct_write}),
    .value({24'h0, ctrl_new, shadow_new, direct_new}),
    .write_parity(write_parity)
);

bind gb_regs_tx gb_regs_par_chk #(
    .N(10)
) u_gb_regs_tx_par_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write({
      wr_ctrl,
      wr_sf,
      wr_frame,
      wr_code_taps,
      wr_code_init,
      wr_amp,
      wr_coh_ctrl,
      wr_coh_ratio,
      wr_coh_cword,
      wr_coh_cnum
    }),
    .value({
      27'h0,
      ctrl_new,
      17'h0,
      sf_new,
      21'h0,
      frame_new,
      code_taps_new,
      code_init_new,
      21'h0,
      amp_new,
      29'h0,
      coh_ctrl_new,
      coh_ratio_new,
      coh_cword_new,
      20'h0,
      coh_cnum_new
    }),
    .write_parity(write_parity)
);

// Carrier words: a pending commit freezes the shadow copies and their parity,
// the active copies move only at the carrier's apply pulse, and the pending
// flag is set only by a COMMIT write and cleared only at an apply.
module gb_regs_tx_coh_chk (
    input logic            clk,
    input logic            rst_n,
    input logic            commit_write,
    input logic            car_apply,
    input logic            coh_pending_q,
    input logic [4*32-1:0] shadow,
    input logic [4*32-1:0] active,
    input logic [     7:0] parity
);

  a_shadow_frozen_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_pending_q |=> $stable(shadow) && $stable(parity[3:0]));

  a_active_moves_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      !car_apply |=> $stable(active) && $stable(parity[7:4]));

  a_active_takes_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      car_apply |=> active == $past(shadow) && parity[7:4] == $past(parity[3:0]));

  a_pending_set_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !coh_pending_q ##1 coh_pending_q |-> $past(commit_write));

  a_pending_cleared_by_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      coh_pending_q ##1 !coh_pending_q |-> $past(car_apply) && !$past(commit_write));

endmodule

bind gb_regs_tx gb_regs_tx_coh_chk u_gb_regs_tx_coh_chk (
    .clk(clk),
    .rst_n(rst_n),
    .commit_write(commit_write),
    .car_apply(car_apply),
    .coh_pending_q(coh_pending_q),
    .shadow({29'h0, coh_ctrl_q, coh_ratio_q, coh_cword_q, 20'h0, coh_cnum_q}),
    .active({
      29'h0, coh_ctrl_active_q, coh_ratio_active_q, coh_cword_active_q, 20'h0, coh_cnum_active_q
    }),
    .parity(coh_par_q)
);
