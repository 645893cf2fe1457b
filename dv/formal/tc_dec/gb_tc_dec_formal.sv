// Every accepted codeblock of the telecommand decoder reaches the slot writes
// and an offer at most once and in order, and exactly once unless the abandon
// count says so, at the decoder's ports
module gb_tc_dec_formal (
    input logic clk,
    input logic rst_n,
    input logic [1:0] reg_tc_mode,
    input logic [1:0] reg_tc_sec,
    input logic [1:0] reg_tc_derand,
    input logic [1:0] reg_tc_tol,
    input logic [1:0] reg_commit_apply,
    input logic [1:0] reg_srst,
    input logic [1:0] seq_abort,
    input logic [1:0] seq_track,
    input logic [1:0] sym_lock,
    input logic [1:0] sym_valid,
    input logic [1:0] sym_bit,
    input logic port_free,
    input logic [1:0] give_back
);

  localparam NCH = 2;
  localparam [7:0] CB_MAX = 8'd146;

  logic [NCH-1:0] fsy_slot_free;
  logic [NCH-1:0] fsy_slot_next;
  logic [NCH-1:0] tc_slot_take;
  logic tc_fb_req;
  logic [9:0] tc_fb_addr;
  logic [31:0] tc_fb_wdata;
  logic fsy_tc_fb_ack;
  logic [NCH-1:0] tc_piece_valid;
  logic [NCH-1:0] tc_piece_slot;
  logic [NCH*11-1:0] tc_piece_bytes;
  logic [NCH*32-1:0] tc_piece_status;
  logic [NCH*16-1:0] tc_piece_crc;
  logic [NCH-1:0] tc_decode;
  logic [NCH-1:0] tc_invert;
  logic [NCH-1:0] tc_evt_cltu;
  logic [NCH-1:0] tc_evt_cb_ok;
  logic [NCH-1:0] tc_evt_cb_corr;
  logic [NCH-1:0] tc_evt_cb_rej;
  logic [NCH-1:0] tc_evt_abandon;
  logic [NCH-1:0] tc_evt_empty;
  logic [NCH-1:0] tc_abort_ack;
  logic tc_illegal;
  logic [NCH-1:0] tc_fault;

  gb_tc_dec #(
      .NCH(NCH)
  ) u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .reg_tc_mode(reg_tc_mode),
      .reg_tc_sec(reg_tc_sec),
      .reg_tc_derand(reg_tc_derand),
      .reg_tc_tol(reg_tc_tol),
      .reg_commit_apply(reg_commit_apply),
      .reg_srst(reg_srst),
      .seq_abort(seq_abort),
      .seq_track(seq_track),
      .sym_lock(sym_lock),
      .sym_valid(sym_valid),
      .sym_bit(sym_bit),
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

  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // the frame buffer port is busy in any cycle
  assign fsy_tc_fb_ack = tc_fb_req && port_free;

  wire job_busy = !u_dec.job_idle;
  wire [0:0] job_chan = u_dec.job_entry;
  wire job_fresh = u_dec.u_job.fresh;
  wire job_mid = u_dec.u_job.mid_done;
  wire [6:0] job_state = u_dec.u_job.state;
  wire write_done = tc_fb_req && fsy_tc_fb_ack;
  wire [5:0] step = u_dec.u_job.step;
  wire [5:0] mid_step = 6'd64 - {1'b0, u_dec.u_job.first_lane, 3'd0};

  // writes of the running job
  logic [1:0] job_writes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_writes <= 2'd0;
    else if (!job_busy) job_writes <= 2'd0;
    else job_writes <= job_writes + {1'b0, write_done};
  end

  genvar chan;
  generate
    for (chan = 0; chan < NCH; chan = chan + 1) begin : g_chan
      // slots as frame sync keeps them, freed by the DMA in the order offered
      logic [1:0] held;
      logic [1:0] owned;
      logic fill;
      logic give_ptr;
      wire give = give_back[chan] && owned[give_ptr];

      assign fsy_slot_next[chan] = fill;
      assign fsy_slot_free[chan] = !held[fill] || (give && give_ptr == fill);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held <= 2'b00;
          owned <= 2'b00;
          fill <= 1'b0;
          give_ptr <= 1'b0;
        end else begin
          if (give) begin
            held[give_ptr] <= 1'b0;
            owned[give_ptr] <= 1'b0;
            give_ptr <= ~give_ptr;
          end
          if (tc_piece_valid[chan]) owned[tc_piece_slot[chan]] <= 1'b1;
          if (tc_slot_take[chan]) begin
            held[fill] <= 1'b1;
            fill <= ~fill;
          end
        end
      end

      // counts of the piece fields and events
      wire [31:0] status = tc_piece_status[chan*32+:32];
      wire [7:0] blocks = status[7:0];
      wire last = status[11];
      wire [2:0] cause = status[14:12];
      wire [3:0] index = status[27:24];
      wire [7:0] open_blocks = u_dec.ctx_cb_count[chan*8+:8];
      wire has_slot = u_dec.ctx_has_slot[chan];
      wire slot = u_dec.ctx_slot[chan];
      wire ok = tc_evt_cb_ok[chan];
      wire lost = tc_evt_abandon[chan];
      wire mine = job_busy && job_chan == chan;
      wire [7:0] word_first = 8'(({2'd0, open_blocks} * 10'd7) >> 2);

      // accepted less delivered less abandoned, modulo 256
      logic [7:0] pending;
      logic [7:0] pending_next;
      logic [3:0] piece_next;
      logic open_piece;

      always @(*) begin
        pending_next = pending + {7'd0, ok} - {7'd0, lost} - (tc_piece_valid[chan] ? blocks : 8'd0);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending <= 8'd0;
          piece_next <= 4'd0;
          open_piece <= 1'b0;
        end else begin
          pending <= pending_next;
          if (tc_evt_cltu[chan]) piece_next <= 4'd0;
          if (tc_piece_valid[chan]) piece_next <= last ? 4'd0 : index + 4'd1;
          if (tc_piece_valid[chan]) open_piece <= 1'b0;
          if (tc_slot_take[chan]) open_piece <= 1'b1;
        end
      end

      always @(*) begin
        if (rst_n && started) begin
          // exactly once unless counted: every accepted codeblock is in an
          // offered piece, in the open piece, or is the one of an abandon
          assert (pending == (has_slot ? open_blocks : 8'd0));
          // one offer per slot taken, of a slot the decoder holds
          assert (open_piece == has_slot);
          if (tc_piece_valid[chan])
            assert (has_slot && tc_piece_slot[chan] == slot && !owned[slot]);
          if (tc_slot_take[chan]) assert (fsy_slot_free[chan]);
          if (tc_slot_take[chan] && !tc_piece_valid[chan]) assert (!has_slot);
          // pieces in order, full unless last, with the codeblock count
          if (tc_piece_valid[chan]) begin
            assert (index == piece_next && blocks >= 8'd1 && blocks <= CB_MAX);
            assert (last ? cause != 3'd0 : (cause == 3'd0 && blocks == CB_MAX));
            assert (tc_piece_bytes[chan*11+:11] == 11'd7 * {3'd0, blocks});
          end
          // at most once: an abandon or a commit ends the codeblock's job
          if (ok) assert (mine);
          if (ok && !lost) assert (write_done && tc_fb_addr[9] == chan);
          // the commit writes the first word last, where the piece goes on,
          // after the middle and last words
          if (ok && !lost) assert (job_writes == (job_mid ? 2'd2 : 2'd1));
          if (ok && !lost) assert (tc_fb_addr[7:0] == (job_fresh ? 8'd0 : word_first));
          if (ok && !lost) assert (tc_fb_addr[8] == (job_fresh ? fsy_slot_next[chan] : slot));
          // writes only into the held slot or the free next one
          if (write_done && tc_fb_addr[9] == chan) begin
            assert (mine && !owned[tc_fb_addr[8]]);
            assert (job_fresh ? (tc_fb_addr[8] == fill && !held[fill]) : (has_slot && tc_fb_addr[8] == slot));
          end
          assert (!tc_illegal);

          // helpers that close the induction
          if (has_slot) assert (held[slot] && !owned[slot] && fill != slot);
          assert (held == (owned | (has_slot ? (2'b01 << slot) : 2'b00)));
          // slots are used in turn from the oldest given to the DMA
          assert (fill == (give_ptr ^ held[0] ^ held[1]));
          if (held != 2'b00) assert (held[give_ptr]);
          if (has_slot && (owned != 2'b00)) assert (owned[give_ptr] && give_ptr != slot);
          if (has_slot && (owned == 2'b00)) assert (give_ptr == slot);
          if (has_slot) assert (index == piece_next || !tc_piece_valid[chan]);
          assert (u_dec.g_ctx[chan].u_ctx.piece == piece_next || !has_slot);
          if (!has_slot) assert (u_dec.g_ctx[chan].u_ctx.piece == 4'd0);
          if (tc_decode[chan] && !has_slot) assert (piece_next == 4'd0);
          if (mine && job_fresh && (job_state == 7'b0100000 || job_state == 7'b1000000))
            assert (u_dec.u_job.slot_q == fill && !held[fill]);
        end
      end
    end
  endgenerate

  // job bookkeeping
  always @(*) begin
    if (rst_n && started) begin
      if (job_busy) assert (tc_decode[job_chan]);
      if (job_state == 7'b0000010) assert (job_writes == 2'd0);
      if (job_state == 7'b0000100 || job_state == 7'b0010000)
        assert (job_writes == {1'b0, job_mid});
      if (job_state == 7'b0001000) assert (job_writes == 2'd0 && !job_mid);
      if (job_state == 7'b0100000) assert (job_writes == {1'b0, job_mid});
      if (job_state == 7'b1000000) assert (job_writes == (job_mid ? 2'd2 : 2'd1));
      if (job_busy && job_state != 7'b0000010 && job_mid)
        assert (u_dec.u_job.first_lane[1] && !job_fresh);
      if (job_busy && job_state != 7'b0000010 && job_fresh) assert (!job_mid);
      if (job_busy && !job_fresh && job_state != 7'b0000010)
        assert (u_dec.ctx_has_slot[job_chan] && u_dec.ctx_cb_count[job_chan*8+:8] != CB_MAX);
      if (job_busy && job_state != 7'b0000010)
        assert (job_fresh == (!u_dec.ctx_has_slot[job_chan] ||
                              u_dec.ctx_cb_count[job_chan*8+:8] == CB_MAX));
      // the middle word is written once, after the octet that fills it
      if (job_state == 7'b0000100)
        assert (job_mid == (u_dec.u_job.first_lane[1] && step >= mid_step));
      if (job_state == 7'b0001000) assert (u_dec.u_job.first_lane[1] && step == mid_step);
      if (job_state == 7'b0010000 || job_state == 7'b0100000 || job_state == 7'b1000000)
        assert (job_mid == u_dec.u_job.first_lane[1]);
    end
  end

endmodule
