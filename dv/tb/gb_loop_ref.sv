// Loop processor's Doppler words, code offsets and lock bits against the model
module gb_loop_ref #(
    parameter int NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH*32-1:0] reg_loop0,
    input logic [NCH*32-1:0] reg_loop1,
    input logic [NCH*32-1:0] reg_loop2,
    input logic [NCH*3-1:0] seq_state,
    input logic [NCH-1:0] seq_abort,
    input logic [NCH*15-1:0] reg_sf,
    input logic [NCH*10-1:0] reg_dump_len,
    input logic [NCH*32-1:0] ddc_doppler_fcw,
    input logic [NCH-1:0] trk_dump_valid,
    input logic [NCH-1:0] trk_dump_half,
    input logic [NCH*24-1:0] trk_early_i,
    input logic [NCH*24-1:0] trk_early_q,
    input logic [NCH*24-1:0] trk_prompt_i,
    input logic [NCH*24-1:0] trk_prompt_q,
    input logic [NCH*24-1:0] trk_late_i,
    input logic [NCH*24-1:0] trk_late_q,
    input logic [NCH-1:0] loop_dop_wr_valid,
    input logic [NCH*32-1:0] loop_dop_word,
    input logic [NCH*32-1:0] loop_code_offset,
    input logic [NCH-1:0] loop_code_lock,
    input logic [NCH-1:0] loop_carr_lock
);

  import "DPI-C" function chandle gbm_loop_new();
  import "DPI-C" function void gbm_loop_begin(
    chandle handle,
    int loop0,
    int loop1,
    int loop2,
    int sf,
    int dump_len,
    int doppler_word
  );
  import "DPI-C" function int gbm_loop_take(
    chandle handle,
    int tracking,
    int half,
    int ei,
    int eq,
    int pi,
    int pq,
    int li,
    int lq
  );
  import "DPI-C" function int gbm_loop_word(chandle handle);
  import "DPI-C" function int gbm_loop_offset(chandle handle);
  import "DPI-C" function int gbm_loop_locks(chandle handle);

  localparam logic [2:0] PULL_IN = 3'd4;
  localparam logic [2:0] TRACK = 3'd5;

  chandle model[NCH];
  logic [NCH-1:0] active_last = '0;

  // A register change while the channel is active is not followed by the
  // model, so the channel is left unchecked until it becomes active again.
  bit blind[NCH];
  logic [120:0] regs_taken[NCH];
  int exp_word[NCH][$];
  int exp_offset[NCH][$];
  int exp_locks[NCH][$];
  int compared[NCH];
  int halves[NCH];
  int blind_runs[NCH];

  initial begin
    for (int c = 0; c < NCH; c++) begin
      model[c] = gbm_loop_new();
      blind[c] = 1'b1;
      compared[c] = 0;
      halves[c] = 0;
      blind_runs[c] = 0;
    end
  end

  function automatic logic [120:0] regs_of(int c);
    return {reg_loop0[c*32+:32], reg_loop1[c*32+:32], reg_loop2[c*32+:32], reg_sf[c*15+:15], reg_dump_len[c*10+:10]};
  endfunction

  always @(posedge clk) begin
    for (int c = 0; c < NCH; c++) begin
      logic active;
      active = rst_n && seq_state[c*3+:3] inside {PULL_IN, TRACK} && !seq_abort[c];

      // a new activation starts the model from the Doppler word of this cycle
      if (active && !active_last[c]) begin
        gbm_loop_begin(model[c], reg_loop0[c*32+:32], reg_loop1[c*32+:32], reg_loop2[c*32+:32],
                       int'(reg_sf[c*15+:15]), int'(reg_dump_len[c*10+:10]), ddc_doppler_fcw[c*32+:32]);
        regs_taken[c] = regs_of(c);
        blind[c] = 1'b0;
        exp_word[c].delete();
        exp_offset[c].delete();
        exp_locks[c].delete();
      end
      if (active && !blind[c] && regs_of(c) != regs_taken[c]) begin
        blind[c] = 1'b1;
        blind_runs[c]++;
      end

      // dumps are taken from the cycle after activation
      if (active && active_last[c] && trk_dump_valid[c] && !blind[c]) begin
        if (trk_dump_half[c]) halves[c]++;
        if (gbm_loop_take(
                model[c],
                seq_state[c*3+:3] == TRACK,
                trk_dump_half[c],
                $signed(trk_early_i[c*24+:24]),
                $signed(trk_early_q[c*24+:24]),
                $signed(trk_prompt_i[c*24+:24]),
                $signed(trk_prompt_q[c*24+:24]),
                $signed(trk_late_i[c*24+:24]),
                $signed(trk_late_q[c*24+:24])
            ) != 0) begin
          exp_word[c].push_back(gbm_loop_word(model[c]));
          exp_offset[c].push_back(gbm_loop_offset(model[c]));
          exp_locks[c].push_back(gbm_loop_locks(model[c]));
        end
      end

      // results in order; one owed at an abort is dropped with the context
      if (!active) begin
        exp_word[c].delete();
        exp_offset[c].delete();
        exp_locks[c].delete();
      end else if (loop_dop_wr_valid[c] && !blind[c]) begin
        if (exp_word[c].size() == 0) begin
          $error("loop ref ch%0d: Doppler word written with no interval owed", c);
        end else begin
          automatic int want_word = exp_word[c].pop_front();
          automatic int want_offset = exp_offset[c].pop_front();
          automatic int want_locks = exp_locks[c].pop_front();
          compared[c]++;
          if ($signed(loop_dop_word[c*32+:32]) != want_word ||
              $signed(loop_code_offset[c*32+:32]) != want_offset ||
              {loop_code_lock[c], loop_carr_lock[c]} != 2'(want_locks))
            $error("loop ref ch%0d: word %0d offset %0d locks %b%b, model %0d %0d %0d%0d", c,
                   $signed(loop_dop_word[c*32+:32]), $signed(loop_code_offset[c*32+:32]),
                   loop_code_lock[c], loop_carr_lock[c], want_word, want_offset, want_locks >> 1,
                   want_locks & 1);
        end
      end
      active_last[c] <= active;
    end
  end

  final begin
    for (int c = 0; c < NCH; c++)
      $display("loop ref ch%0d: %0d intervals compared with the model, %0d half dumps, %0d runs left unchecked",
               c, compared[c], halves[c], blind_runs[c]);
  end

endmodule

bind gb_loop gb_loop_ref #(
    .NCH(NCH)
) u_loop_ref (
    .clk(clk),
    .rst_n(rst_n),
    .reg_loop0(reg_loop0),
    .reg_loop1(reg_loop1),
    .reg_loop2(reg_loop2),
    .seq_state(seq_state),
    .seq_abort(seq_abort),
    .reg_sf(reg_sf),
    .reg_dump_len(reg_dump_len),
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
    .loop_code_offset(loop_code_offset),
    .loop_code_lock(loop_code_lock),
    .loop_carr_lock(loop_carr_lock)
);
