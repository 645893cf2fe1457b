// Shared CLTU decoder of the channels in telecommand mode. Each channel keeps
// its own context, which searches for the start sequence and holds the
// codeblock being received. The decoder takes at most one bit a cycle, none
// while the shared job does the end work of a codeblock, and the job then
// writes the accepted octets into the channel's frame buffer slot.
module gb_tc_dec #(
    parameter NCH = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [   NCH-1:0] reg_tc_mode,
    input  wire [   NCH-1:0] reg_tc_sec,
    input  wire [   NCH-1:0] reg_tc_derand,
    input  wire [   NCH-1:0] reg_tc_tol,
    input  wire [   NCH-1:0] reg_commit_apply,
    input  wire [   NCH-1:0] reg_srst,
    input  wire [   NCH-1:0] seq_abort,
    input  wire [   NCH-1:0] seq_track,
    input  wire [   NCH-1:0] sym_lock,
    input  wire [   NCH-1:0] sym_valid,
    input  wire [   NCH-1:0] sym_bit,
    input  wire [   NCH-1:0] fsy_slot_free,
    input  wire [   NCH-1:0] fsy_slot_next,
    output wire [   NCH-1:0] tc_slot_take,
    output wire              tc_fb_req,
    output wire [       9:0] tc_fb_addr,
    output wire [      31:0] tc_fb_wdata,
    input  wire              fsy_tc_fb_ack,
    output wire [   NCH-1:0] tc_piece_valid,
    output wire [   NCH-1:0] tc_piece_slot,
    output wire [NCH*11-1:0] tc_piece_bytes,
    output wire [NCH*32-1:0] tc_piece_status,
    output wire [NCH*16-1:0] tc_piece_crc,
    output wire [   NCH-1:0] tc_decode,
    output wire [   NCH-1:0] tc_invert,
    output wire [   NCH-1:0] tc_evt_cltu,
    output wire [   NCH-1:0] tc_evt_cb_ok,
    output wire [   NCH-1:0] tc_evt_cb_corr,
    output wire [   NCH-1:0] tc_evt_cb_rej,
    output wire [   NCH-1:0] tc_evt_abandon,
    output wire [   NCH-1:0] tc_evt_empty,
    output wire [   NCH-1:0] tc_abort_ack,
    output wire              tc_illegal,
    output wire [   NCH-1:0] tc_fault
);

  localparam CHAN_W = 1;

  // With one channel the index folds to zero, so that no read goes past the
  // one-entry vectors.
  function [CHAN_W-1:0] ch_entry;
    input [CHAN_W-1:0] ch;
    begin
      ch_entry = (NCH > 1) ? ch : {CHAN_W{1'b0}};
    end
  endfunction

  // context outputs
  wire [NCH-1:0] ctx_ready;
  wire [NCH-1:0] ctx_ends_block;
  wire [NCH-1:0] ctx_held_msb;
  wire [NCH-1:0] ctx_derand_bit;
  wire [NCH-1:0] ctx_cancel;
  wire [NCH-1:0] ctx_bad;
  wire [NCH-1:0] ctx_has_slot;
  wire [NCH-1:0] ctx_slot;
  wire [NCH*8-1:0] ctx_cb_count;
  wire [NCH*16-1:0] ctx_crc;
  wire [NCH*24-1:0] ctx_partial;

  // job outputs
  wire job_idle;
  wire [0:0] job_chan;
  wire job_rotate;
  wire job_derand_step;
  wire job_reject;
  wire job_tail;
  wire job_commit;
  wire job_abandon;
  wire job_corrected;
  wire job_new_piece;
  wire job_new_slot;
  wire [15:0] job_crc;
  wire [23:0] job_partial;
  wire job_bad;

  // bit take, channel 0 first
  reg [NCH-1:0] take;
  reg job_start;
  reg [0:0] start_chan;
  integer chan;

  always @(*) begin
    take = {NCH{1'b0}};
    job_start = 1'b0;
    start_chan = 1'b0;
    for (chan = NCH - 1; chan >= 0; chan = chan - 1) begin
      if (job_idle && ctx_ready[chan]) begin
        take = {NCH{1'b0}};
        take[chan] = 1'b1;
        job_start = ctx_ends_block[chan];
        start_chan = chan[0:0];
      end
    end
  end

  wire [0:0] job_entry = ch_entry(job_chan);

  genvar chan_g;
  generate
    for (chan_g = 0; chan_g < NCH; chan_g = chan_g + 1) begin : g_ctx
      wire job_sel = !job_idle && (job_entry == chan_g);

      gb_tc_ctx #(
          .CHAN(chan_g)
      ) u_ctx (
          .clk(clk),
          .rst_n(rst_n),
          .reg_tc_mode(reg_tc_mode[chan_g]),
          .reg_tc_tol(reg_tc_tol[chan_g]),
          .reg_commit_apply(reg_commit_apply[chan_g]),
          .reg_srst(reg_srst[chan_g]),
          .seq_abort(seq_abort[chan_g]),
          .seq_track(seq_track[chan_g]),
          .sym_lock(sym_lock[chan_g]),
          .sym_valid(sym_valid[chan_g]),
          .sym_bit(sym_bit[chan_g]),
          .take(take[chan_g]),
          .job_sel(job_sel),
          .job_rotate(job_rotate),
          .job_derand_step(job_derand_step),
          .job_reject(job_reject),
          .job_tail(job_tail),
          .job_commit(job_commit),
          .job_abandon(job_abandon),
          .job_corrected(job_corrected),
          .job_new_piece(job_new_piece),
          .job_slot(job_new_slot),
          .job_crc(job_crc),
          .job_partial(job_partial),
          .job_bad(job_bad && (job_entry == chan_g)),
          .bit_ready(ctx_ready[chan_g]),
          .bit_ends_block(ctx_ends_block[chan_g]),
          .held_msb(ctx_held_msb[chan_g]),
          .derand_bit(ctx_derand_bit[chan_g]),
          .decode(tc_decode[chan_g]),
          .invert(tc_invert[chan_g]),
          .cancel(ctx_cancel[chan_g]),
          .ctx_bad(ctx_bad[chan_g]),
          .has_slot(ctx_has_slot[chan_g]),
          .slot(ctx_slot[chan_g]),
          .cb_count(ctx_cb_count[chan_g*8+:8]),
          .crc(ctx_crc[chan_g*16+:16]),
          .partial(ctx_partial[chan_g*24+:24]),
          .slot_take(tc_slot_take[chan_g]),
          .piece_valid(tc_piece_valid[chan_g]),
          .piece_bytes(tc_piece_bytes[chan_g*11+:11]),
          .piece_status(tc_piece_status[chan_g*32+:32]),
          .piece_crc(tc_piece_crc[chan_g*16+:16]),
          .evt_cltu(tc_evt_cltu[chan_g]),
          .evt_cb_ok(tc_evt_cb_ok[chan_g]),
          .evt_cb_corr(tc_evt_cb_corr[chan_g]),
          .evt_cb_rej(tc_evt_cb_rej[chan_g]),
          .evt_abandon(tc_evt_abandon[chan_g]),
          .evt_empty(tc_evt_empty[chan_g]),
          .abort_ack(tc_abort_ack[chan_g])
      );

      assign tc_piece_slot[chan_g] = ctx_slot[chan_g];
      assign tc_fault[chan_g] = ctx_bad[chan_g] || (job_bad && (job_entry == chan_g));
    end
  endgenerate

  gb_tc_job #(
      .NCH(NCH)
  ) u_job (
      .clk(clk),
      .rst_n(rst_n),
      .start(job_start),
      .start_chan(start_chan),
      .held_msb(ctx_held_msb[job_entry]),
      .derand_bit(ctx_derand_bit[job_entry]),
      .has_slot(ctx_has_slot[job_entry]),
      .slot(ctx_slot[job_entry]),
      .cb_count(ctx_cb_count[job_entry*8+:8]),
      .crc(ctx_crc[job_entry*16+:16]),
      .partial(ctx_partial[job_entry*24+:24]),
      .decode(tc_decode[job_entry]),
      .cancel(ctx_cancel[job_entry]),
      .reg_tc_sec(reg_tc_sec[job_entry]),
      .reg_tc_derand(reg_tc_derand[job_entry]),
      .fsy_slot_free(fsy_slot_free[job_entry]),
      .fsy_slot_next(fsy_slot_next[job_entry]),
      .fsy_tc_fb_ack(fsy_tc_fb_ack),
      .idle(job_idle),
      .chan(job_chan),
      .rotate(job_rotate),
      .derand_step(job_derand_step),
      .reject(job_reject),
      .tail(job_tail),
      .commit(job_commit),
      .abandon(job_abandon),
      .corrected(job_corrected),
      .new_piece(job_new_piece),
      .new_slot(job_new_slot),
      .crc_out(job_crc),
      .partial_out(job_partial),
      .tc_fb_req(tc_fb_req),
      .tc_fb_addr(tc_fb_addr),
      .tc_fb_wdata(tc_fb_wdata),
      .job_bad(job_bad)
  );

  assign tc_illegal = |ctx_bad || job_bad;

endmodule
