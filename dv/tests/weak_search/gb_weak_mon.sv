// Weak-search monitor: every port of the unit against the model, cycle by cycle
module gb_weak_mon #(
    parameter NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH*96-1:0] reg_weak_cfg,
    input logic [NCH*15-1:0] reg_sf,
    input logic [NCH*16-1:0] reg_aid_ratio,
    input logic [NCH*32-1:0] reg_dop_centre,
    input logic [NCH-1:0] seq_weak_req,
    input logic [NCH-1:0] seq_abort,
    input logic [NCH-1:0] agc_prompt_valid,
    input logic [NCH-1:0] agc_early_valid,
    input logic [NCH*4-1:0] agc_prompt_i,
    input logic [NCH*4-1:0] agc_prompt_q,
    input logic [NCH*4-1:0] agc_early_i,
    input logic [NCH*4-1:0] agc_early_q,
    input logic [NCH-1:0] trk_code_valid,
    input logic [NCH-1:0] trk_code_bit,
    input logic [NCH-1:0] weak_code_req,
    input logic [9:0] weak_code_start,
    input logic weak_req,
    input logic weak_release,
    input logic weak_wr_valid,
    input logic [13:0] weak_wr_addr,
    input logic [31:0] weak_wr_data,
    input logic weak_start,
    input logic [3:0] weak_log2n,
    input logic [13:0] weak_base,
    input logic weak_scale_fixed,
    input logic [13:0] weak_sched,
    input logic weak_rd_valid,
    input logic [13:0] weak_rd_addr,
    input logic fft_weak_grant,
    input logic fft_wr_ready,
    input logic fft_done,
    input logic [4:0] fft_exponent,
    input logic fft_rd_ready,
    input logic fft_rd_data_valid,
    input logic [31:0] fft_rd_data,
    input logic [NCH-1:0] weak_grant,
    input logic [NCH-1:0] weak_done,
    input logic weak_found,
    input logic [9:0] weak_target_chip,
    input logic [7:0] weak_target_frac,
    input logic [31:0] weak_dop_word,
    input logic [NCH-1:0] weak_dop_set_valid,
    input logic [31:0] weak_dop_set_word,
    input logic [NCH*128-1:0] weak_stat,
    input logic weak_illegal,
    input logic [NCH-1:0] weak_fault,
    input logic [NCH-1:0] weak_abort_ack
);
  import gb_weak_tb_pkg::*;

  longint cyc = 0;
  bit started = 1'b0;
  bit upset_expected = 1'b0;

  // per channel
  bit req_prev[NCH];
  bit abort_prev[NCH];
  bit grant_prev[NCH];
  bit strobe_prev[NCH];
  bit done_prev[NCH];
  longint last_early_cycle[NCH] = '{default: -1};
  int lat_blocks[NCH];
  int lat_start[NCH];
  int lat_sub[NCH];
  int lat_centre[NCH];
  bit in_visit[NCH];
  bit aborted[NCH];
  int strobes[NCH];
  longint pairs[NCH];
  logic [3:0] early_i[NCH];
  logic [3:0] early_q[NCH];
  int visit_block[NCH];
  int code_next[NCH];
  longint code_due[NCH];
  int stat_index[NCH];
  logic [127:0] stat_prev[NCH];

  // the channel being served and its FFT job
  int served = -1;
  int served_start = -1;
  bit stop_seen = 1'b0;
  longint abort_cycle = -1;
  bit own = 1'b0;
  int req_bit = -1;
  longint req_cycle = -1;
  int half_writes[2];
  int half_starts[2];
  int half_reads[2];
  bit half_stored[2];
  int read_addr[$];
  longint read_due[$];
  longint cell_check_cycle = -1;
  int cell_check_bit = -1;
  int cell_check_ch = -1;

  function automatic int field(logic [NCH*96-1:0] cfg, int c, int word);
    return int'(cfg[c*96+word*32+:32]);
  endfunction

  function automatic bit half_pending();
    for (int h = 0; h < 2; h++) if (half_stored[h] && half_reads[h] < 4096) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_stat(int c);
    automatic logic [127:0] now = weak_stat[c*128+:128];
    automatic int count = gb_wk_decisions(c);
    if (now === stat_prev[c]) return;
    stat_prev[c] = now;
    if (served != c) begin
      mon_fail($sformatf("ch %0d: status changed to %h while the channel is not served", c, now));
      return;
    end
    if (stat_index[c] >= count) begin
      mon_fail($sformatf("ch %0d: status changed to %h without a model decision (%0d made)", c, now, count));
      return;
    end
    for (int word = 0; word < 4; word++) begin
      logic [31:0] want = 32'(gb_wk_decision(c, stat_index[c], word));
      if (now[word*32+:32] !== want)
        mon_fail($sformatf("ch %0d decision %0d (dwell %0d, bits %0d to %0d): status word %0d is %h, model %h", c,
                           stat_index[c], gb_wk_decision_info(c, stat_index[c], 0),
                           gb_wk_decision_info(c, stat_index[c], 1), gb_wk_decision_info(c, stat_index[c], 2), word,
                           now[word*32+:32], want));
    end
    if (!mon_quiet)
      $display("weak ch %0d decision %0d: peak %0d at cell %0d, mean %0d, spread %0d, result %h", c, stat_index[c],
               now[32+:16], gb_wk_decision_info(c, stat_index[c], 5), now[64+:16], now[96+:16], now[31:0]);
    stat_index[c]++;
    mon_decisions++;
    mon_decisions_ch[c]++;
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      started <= 1'b0;
      served = -1;
      own = 1'b0;
      req_bit = -1;
      read_addr.delete();
      read_due.delete();
      for (int c = 0; c < NCH; c++) begin
        req_prev[c] = 1'b0;
        abort_prev[c] = 1'b0;
        grant_prev[c] = 1'b0;
        strobe_prev[c] = 1'b0;
        done_prev[c] = 1'b0;
        in_visit[c] = 1'b0;
        aborted[c] = 1'b0;
        stat_prev[c] = '0;
        stat_index[c] = 0;
      end
    end else begin
      started <= 1'b1;
      served_start = served;

      // a stop of the served channel, or of any channel before one is served, may release without a job
      stop_seen = 1'b0;
      for (int c = 0; c < NCH; c++)
        if ((served_start == c || served_start < 0) && (seq_abort[c] || !seq_weak_req[c])) stop_seen = 1'b1;

      // upset outputs stay quiet, except for an upset that the test deposits
      if (!upset_expected && (weak_illegal || weak_fault != '0)) mon_fail($sformatf("illegal %b fault %b", weak_illegal, weak_fault));

      for (int c = 0; c < NCH; c++) begin
        // abort handshake
        if (started && weak_abort_ack[c] !== abort_prev[c])
          mon_fail($sformatf("ch %0d: abort ack %b one cycle after abort %b", c, weak_abort_ack[c], abort_prev[c]));
        if (seq_abort[c] && !abort_prev[c]) begin
          mon_aborts++;
          if (served == c) begin
            aborted[c] = 1'b1;
            in_visit[c] = 1'b0;
            served = -1;
            abort_cycle = cyc;
            req_bit = -1;
            if (!mon_quiet) $display("weak ch %0d: abort at cycle %0d", c, cyc);
          end
        end

        // search settings at the request rise
        if (seq_weak_req[c] && !req_prev[c]) begin
          lat_blocks[c] = field(reg_weak_cfg, c, 1) & 63;
          lat_start[c] = (field(reg_weak_cfg, c, 1) >> 8) & 63;
          lat_sub[c] = (field(reg_weak_cfg, c, 1) >> 16) & 63;
          lat_centre[c] = int'(reg_dop_centre[c*32+:32]);
        end

        // search start
        if (weak_grant[c] && !grant_prev[c]) begin
          if (served >= 0) mon_fail($sformatf("ch %0d granted while ch %0d is served", c, served));
          if (!seq_weak_req[c] && !req_prev[c]) mon_fail($sformatf("ch %0d granted without a request", c));
          served = c;
          aborted[c] = 1'b0;
          in_visit[c] = 1'b0;
          stat_index[c] = 0;
          half_stored = '{1'b0, 1'b0};
          gb_wk_search_start(c, lat_blocks[c], lat_start[c], lat_sub[c], lat_centre[c], code_taps[c], code_init[c]);
          mon_searches++;
          if (!mon_quiet)
            $display("weak ch %0d: search from block %0d, %0d blocks, %0d sub-bands each side, centre %h, cycle %0d", c,
                     lat_start[c], lat_blocks[c], lat_sub[c], lat_centre[c], cyc);
        end
        if (!weak_grant[c] && grant_prev[c] && !done_prev[c] && !aborted[c] && !seq_abort[c])
          mon_fail($sformatf("ch %0d: grant fell without done or abort", c));
        if (weak_grant[c] && served != c && !aborted[c]) mon_fail($sformatf("ch %0d: grant while not served", c));
        if (aborted[c] && weak_grant[c] && grant_prev[c] && !seq_abort[c] && !abort_prev[c])
          mon_fail($sformatf("ch %0d: grant still high after the abort", c));

        // grid lead, for the half-chip early grid
        if (agc_prompt_valid[c] && last_early_cycle[c] >= 0 && cyc - last_early_cycle[c] < 40) begin
          mon_lead_sum[c][seq_weak_req[c]] += cyc - last_early_cycle[c];
          mon_lead_count[c][seq_weak_req[c]]++;
        end
        if (agc_early_valid[c]) last_early_cycle[c] = cyc;

        // the early sample of a pair is the last one in or before its cycle
        if (agc_early_valid[c]) begin
          early_i[c] = agc_early_i[c*4+:4];
          early_q[c] = agc_early_q[c*4+:4];
        end

        // pairs
        if (served == c && in_visit[c] && agc_prompt_valid[c]) begin
          strobes[c]++;
          if (strobes[c] >= 16) begin
            int due;
            pairs[c] = longint'(strobes[c] - 16);
            mon_pairs[c] = pairs[c];
            due = gb_wk_pair(c, int'(agc_prompt_i[c*4+:4]), int'(agc_prompt_q[c*4+:4]), int'(early_i[c]),
                             int'(early_q[c]));
            if (due >= 0) begin
              req_bit = due;
              req_cycle = cyc + 1;
            end
            if (pairs[c] == 0 && code_due[c] >= 0)
              mon_fail($sformatf("ch %0d: no code request between the visit start and pair 0", c));
            if (pairs[c] % 16 == 0) begin
              // one code load of 16 chips per 16 pairs
              code_next[c] = (16 * visit_block[c] + int'(pairs[c]) + 32) % 1023;
              code_due[c] = -1;
            end
          end
        end

        // visit start
        if (weak_dop_set_valid[c]) begin
          int word;
          int code_start;
          int runs;
          if (served != c) mon_fail($sformatf("ch %0d: Doppler set while not served", c));
          else begin
            runs = gb_wk_visit_start(c, int'(reg_sf[c*15+:15]), field(reg_weak_cfg, c, 0), field(reg_weak_cfg, c, 1),
                                     field(reg_weak_cfg, c, 2), int'(reg_aid_ratio[c*16+:16]), word, code_start);
            mon_visits++;
            if (gb_wk_visit(c) >= gb_wk_visits(c))
              mon_fail($sformatf("ch %0d: visit %0d beyond the %0d of the search", c, gb_wk_visit(c),
                                 gb_wk_visits(c)));
            if (weak_dop_set_word !== 32'(word))
              mon_fail($sformatf("ch %0d visit %0d: Doppler set %h, model %h", c, gb_wk_visit(c), weak_dop_set_word,
                                 32'(word)));
            visit_block[c] = code_start / 16;
            code_next[c] = code_start;
            code_due[c] = cyc;
            mon_visit_t0[c] = cyc;
            mon_visit_index[c] = gb_wk_visit(c);
            if (weak_code_req[c]) begin
              mon_visit_block[c] = int'(weak_code_start) / 16;
              mon_visit_count[c]++;
              if (weak_code_start !== 10'(code_start))
                mon_fail($sformatf("ch %0d visit %0d: code request from %0d at the visit start, model from %0d", c,
                                   gb_wk_visit(c), weak_code_start, code_start));
              code_next[c] = -1;
              code_due[c] = -1;
            end
            in_visit[c] = runs != 0;
            strobes[c] = 0;
            pairs[c] = -1;
            mon_pairs[c] = -1;
            if (!mon_quiet)
              $display("weak ch %0d: visit %0d of %0d, word %h, code from %0d, SF %0d, cycle %0d", c, gb_wk_visit(c),
                       gb_wk_visits(c), word, code_start, gb_wk_sf(c), cyc);
          end
        end else if (weak_code_req[c]) begin
          if (served != c) mon_fail($sformatf("ch %0d: code request while not served", c));
          else if (code_next[c] < 0 || weak_code_start !== 10'(code_next[c]))
            mon_fail($sformatf("ch %0d: code request from %0d, expected %0d", c, weak_code_start, code_next[c]));
          else if (code_due[c] >= 0) begin
            // the request of a visit start, after its cycle
            mon_visit_block[c] = int'(weak_code_start) / 16;
            mon_visit_count[c]++;
            if (mon_late_code == 0)
              mon_fail($sformatf("ch %0d: code request of the visit start %0d cycles after the Doppler set", c,
                                 cyc - code_due[c]));
            mon_late_code++;
          end
          code_next[c] = -1;
          code_due[c] = -1;
        end

        check_stat(c);

        // end of the search
        if (weak_done[c]) begin
          int chip;
          int frac;
          int word;
          int found;
          automatic int state = gb_wk_state(c);
          mon_done++;
          mon_done_ch[c]++;
          if (served != c) mon_fail($sformatf("ch %0d: done while not served", c));
          else begin
            if (!weak_grant[c]) mon_fail($sformatf("ch %0d: done without grant", c));
            if (!strobe_prev[c]) mon_fail($sformatf("ch %0d: done not in the cycle after a prompt strobe", c));
            if (stat_index[c] != gb_wk_decisions(c))
              mon_fail($sformatf("ch %0d: %0d decisions shown at done, model made %0d", c, stat_index[c],
                                 gb_wk_decisions(c)));
            found = gb_wk_handoff(c, pairs[c], chip, frac, word);
            if (state != WK_DONE && !(state == WK_VISIT_END && (gb_wk_visit(c) == gb_wk_visits(c) - 1 ||
                                                                 int'(reg_sf[c*15+:15]) < 2046)))
              mon_fail($sformatf("ch %0d: done with the model in state %0d, visit %0d of %0d", c, state,
                                 gb_wk_visit(c), gb_wk_visits(c)));
            if (weak_found !== 1'(found) || weak_target_chip !== 10'(chip) || weak_target_frac !== 8'(frac) ||
                weak_dop_word !== 32'(word))
              mon_fail($sformatf("ch %0d: done at pair %0d found %b chip %0d frac %0d word %h, model %0d %0d %0d %h", c,
                                 pairs[c], weak_found, weak_target_chip, weak_target_frac, weak_dop_word, found, chip,
                                 frac, 32'(word)));
            mon_last_found[c] = int'(weak_found);
            mon_last_chip[c] = int'(weak_target_chip);
            mon_last_frac[c] = int'(weak_target_frac);
            mon_last_word[c] = int'(weak_dop_word);
            mon_last_done_cycle[c] = cyc;
            if (weak_found) mon_found++;
            if (!mon_quiet)
              $display("weak ch %0d: done at cycle %0d, pair %0d, found %b, chip %0d frac %0d word %h", c, cyc,
                       pairs[c], weak_found, weak_target_chip, weak_target_frac, weak_dop_word);
            served = -1;
            in_visit[c] = 1'b0;
          end
        end

        req_prev[c] = seq_weak_req[c];
        abort_prev[c] = seq_abort[c];
        grant_prev[c] = weak_grant[c];
        strobe_prev[c] = agc_prompt_valid[c];
        done_prev[c] = weak_done[c];
      end

      // FFT requests: one in the cycle after the first pair of every due bit.
      // A request one cycle later still feeds the model, so the other checks
      // go on, and it is counted as a deviation.
      if (weak_req) begin
        if (served < 0 || req_bit < 0 || (req_cycle != cyc && req_cycle + 1 != cyc))
          mon_fail($sformatf("request at cycle %0d not due (bit %0d due at cycle %0d)", cyc, req_bit, req_cycle));
        else begin
          if (req_cycle != cyc) begin
            if (mon_late_requests == 0)
              mon_fail($sformatf("request for bit %0d at cycle %0d, two cycles after its first pair's strobe", req_bit,
                                 cyc));
            mon_late_requests++;
          end
          if (gb_wk_request(served, req_bit, int'(fft_weak_grant)) != 0) mon_fail(gb_wk_note(served));
          if (fft_weak_grant) begin
            mon_stored++;
            mon_stored_ch[served]++;
            half_stored[req_bit % 2] = 1'b1;
            half_writes[req_bit % 2] = 0;
            half_starts[req_bit % 2] = 0;
            half_reads[req_bit % 2] = 0;
          end else begin
            mon_skipped++;
            mon_skipped_ch[served]++;
          end
        end
        req_bit = -1;
      end else if (req_bit >= 0 && req_cycle + 1 == cyc) begin
        mon_fail($sformatf("no request for bit %0d at cycle %0d", req_bit, req_cycle));
        req_bit = -1;
      end
      if (fft_weak_grant && !weak_req) mon_fail("weak grant without a request");

      // writes
      if (weak_wr_valid && fft_wr_ready && served >= 0) begin
        int data;
        int known;
        if (!own) mon_fail($sformatf("write to %h without the FFT job", weak_wr_addr));
        known = gb_wk_pmf(served, int'(weak_wr_addr), data);
        if (known < 0) mon_fail($sformatf("write to %h: no stored bit in that half", weak_wr_addr));
        else if (known == 0) mon_fail($sformatf("write to %h before its partial sum is complete", weak_wr_addr));
        else if (weak_wr_data !== 32'(data))
          mon_fail($sformatf("bit %0d point %h (hypothesis %0d, partial sum %0d): %h, model %h",
                             gb_wk_half_bit(served, int'(weak_wr_addr[13])), weak_wr_addr, weak_wr_addr[11:7],
                             weak_wr_addr[6:0], weak_wr_data, 32'(data)));
        half_writes[weak_wr_addr[13]]++;
        mon_writes++;
      end else if (weak_wr_valid && served < 0 && cyc != abort_cycle) begin
        mon_fail($sformatf("write to %h with no channel served", weak_wr_addr));
      end

      // transforms
      if (weak_start && served >= 0) begin
        automatic int half = int'(weak_base[13]);
        if (!own) mon_fail("transform start without the FFT job");
        if (weak_log2n !== 4'd7 || weak_scale_fixed !== 1'b1 || weak_sched !== 14'h007F)
          mon_fail($sformatf("transform with log2n %0d, scale_fixed %b, sched %h", weak_log2n, weak_scale_fixed,
                             weak_sched));
        if (weak_base !== {1'(half), 1'b0, 5'(half_starts[half]), 7'd0})
          mon_fail($sformatf("transform %0d of bit %0d at base %h", half_starts[half], gb_wk_half_bit(served, half),
                             weak_base));
        if (half_writes[half] != 4096)
          mon_fail($sformatf("transform of bit %0d after %0d of 4096 writes", gb_wk_half_bit(served, half),
                             half_writes[half]));
        half_starts[half]++;
        mon_transforms++;
      end
      if (fft_done && own && fft_exponent !== 5'd7) mon_fail($sformatf("transform exponent %0d", fft_exponent));

      // bins, read two cycles after the accepted read
      if (fft_rd_data_valid && read_due.size() > 0 && read_due[0] == cyc) begin
        int data;
        int known;
        automatic int addr = read_addr.pop_front();
        void'(read_due.pop_front());
        if (served >= 0) begin
          known = gb_wk_bin(served, addr, data);
          if (known <= 0) mon_fail($sformatf("bin read at %h with no model bins (%0d)", addr, known));
          else if (fft_rd_data !== 32'(data))
            mon_fail($sformatf("bit %0d bin %h (hypothesis %0d, bin %0d): %h, model %h", gb_wk_half_bit(served, addr >> 13),
                               addr, (addr >> 7) & 31, addr & 127, fft_rd_data, 32'(data)));
        end
        mon_reads++;
      end else if (read_due.size() > 0 && read_due[0] <= cyc) begin
        mon_fail($sformatf("no read data at cycle %0d for the read of %h", cyc, read_addr[0]));
        void'(read_addr.pop_front());
        void'(read_due.pop_front());
      end
      if (weak_rd_valid && fft_rd_ready && served >= 0) begin
        if (!own) mon_fail("read without the FFT job");
        read_addr.push_back(int'(weak_rd_addr));
        read_due.push_back(cyc + 2);
        half_reads[weak_rd_addr[13]]++;
        if (half_reads[weak_rd_addr[13]] == 4096) begin
          cell_check_cycle = cyc + 200;
          cell_check_bit = gb_wk_half_bit(served, int'(weak_rd_addr[13]));
          cell_check_ch = served;
        end
      end else if (weak_rd_valid && served < 0 && cyc != abort_cycle) begin
        mon_fail($sformatf("read of %h with no channel served", weak_rd_addr));
      end
      if ((weak_start || weak_rd_valid || weak_dop_set_valid != '0 || weak_code_req != '0) && served < 0 &&
          served_start < 0 && cyc != abort_cycle)
        mon_fail($sformatf("cycle %0d: start %b, read %b, Doppler set %b, code request %b from %0d with no channel served",
                           cyc, weak_start, weak_rd_valid, weak_dop_set_valid, weak_code_req, weak_code_start));

      // accumulator cells once a bit's powers are in, well before a decision clears them
      if (cyc == cell_check_cycle && served == cell_check_ch && acc_check_on && acc_instances == 1) begin
        automatic int bad = 0;
        if (gb_wk_cells_bit(served) != cell_check_bit)
          mon_fail($sformatf("ch %0d: cells of bit %0d due, model holds bit %0d", served, cell_check_bit,
                             gb_wk_cells_bit(served)));
        else
          for (int a = 0; a < 4096; a++) begin
            if (acc_mirror[a] !== 16'(gb_wk_cell(served, a))) begin
              if (bad < 4)
                mon_fail($sformatf("ch %0d after bit %0d: cell %0d (hypothesis %0d, bin %0d) is %0d, model %0d", served,
                                   cell_check_bit, a, a >> 7, a & 127, acc_mirror[a], gb_wk_cell(served, a)));
              bad++;
            end
          end
        if (bad > 4) mon_fail($sformatf("ch %0d after bit %0d: %0d cells differ in all", served, cell_check_bit, bad));
        acc_checks++;
      end

      // the job
      if (fft_weak_grant) own = 1'b1;
      else if (weak_release) begin
        if (!own && !stop_seen) mon_fail($sformatf("release at cycle %0d without the FFT job or a stop", cyc));
        if (served >= 0 && half_pending())
          mon_fail($sformatf("release with bins still to read (%0d, %0d of 4096)", half_reads[0], half_reads[1]));
        own = 1'b0;
      end
      for (int h = 0; h < 2; h++) if (half_stored[h] && half_reads[h] >= 4096) half_stored[h] = 1'b0;
    end
  end

endmodule
