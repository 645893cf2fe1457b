// Weak-search model imports and the state shared by the monitor and the testbenches
package gb_weak_tb_pkg;
  import "DPI-C" function chandle gb_wchip_new(int seed, real snr_db, real code_offset, real doppler_hz,
                                               real code_rate, int sf, int m0, int taps, int init, real step);
  import "DPI-C" function void gb_wchip_next(chandle handle, output int prompt_i, output int prompt_q,
                                             output int early_i, output int early_q);
  import "DPI-C" function void gb_wchip_data(chandle handle, int on);
  import "DPI-C" function void gb_wchip_rephase(chandle handle, real code_offset);
  import "DPI-C" function void gb_wk_search_start(int ch, int blocks, int block_start, int subbands, int centre,
                                                  int taps, int init);
  import "DPI-C" function int gb_wk_visit_start(int ch, int sf, int cfg0, int cfg1, int cfg2, int aid,
                                                output int word, output int code_start);
  import "DPI-C" function int gb_wk_pair(int ch, int yp_i, int yp_q, int ye_i, int ye_q);
  import "DPI-C" function int gb_wk_request(int ch, int bit_index, int granted);
  import "DPI-C" function int gb_wk_pmf(int ch, int addr, output int data);
  import "DPI-C" function int gb_wk_bin(int ch, int addr, output int data);
  import "DPI-C" function int gb_wk_half_bit(int ch, int half);
  import "DPI-C" function int gb_wk_cell(int ch, int addr);
  import "DPI-C" function int gb_wk_cells_bit(int ch);
  import "DPI-C" function int gb_wk_decisions(int ch);
  import "DPI-C" function int gb_wk_decision(int ch, int index, int word);
  import "DPI-C" function int gb_wk_decision_info(int ch, int index, int what);
  import "DPI-C" function int gb_wk_state(int ch);
  import "DPI-C" function int gb_wk_visit(int ch);
  import "DPI-C" function int gb_wk_visits(int ch);
  import "DPI-C" function int gb_wk_bit(int ch);
  import "DPI-C" function int gb_wk_sf(int ch);
  import "DPI-C" function int gb_wk_found(int ch);
  import "DPI-C" function int gb_wk_handoff(int ch, longint pair_done, output int chip, output int frac,
                                            output int word);
  import "DPI-C" function string gb_wk_note(int ch);
  import "DPI-C" function int gb_wk_drift(int n, int k, int parts, int aid);

  // model states
  localparam int WK_IDLE = 0;
  localparam int WK_DWELL = 1;
  localparam int WK_DECIDE = 2;
  localparam int WK_VISIT_END = 3;
  localparam int WK_DONE = 4;

  // code of each channel, as its CH_CODE_TAPS and CH_CODE_INIT
  int code_taps[2] = '{32'h03A6_0204, 32'h03A6_0204};
  int code_init[2] = '{32'h03FF_03FF, 32'h03FF_03FF};

  // counts kept by the monitor
  int unsigned mon_errors = 0;
  int unsigned mon_searches = 0;
  int unsigned mon_visits = 0;
  int unsigned mon_stored = 0;
  int unsigned mon_skipped = 0;
  int unsigned mon_writes = 0;
  int unsigned mon_reads = 0;
  int unsigned mon_transforms = 0;
  int unsigned mon_decisions = 0;
  int unsigned mon_done = 0;
  int unsigned mon_found = 0;
  int unsigned mon_aborts = 0;
  int unsigned mon_stored_ch[2] = '{0, 0};
  int unsigned mon_skipped_ch[2] = '{0, 0};
  int unsigned mon_decisions_ch[2] = '{0, 0};
  int unsigned mon_done_ch[2] = '{0, 0};
  int mon_last_found[2] = '{-1, -1};
  int mon_last_chip[2];
  int mon_last_frac[2];
  int mon_last_word[2];
  longint mon_last_done_cycle[2];
  longint mon_pairs[2] = '{-1, -1};
  int unsigned mon_visit_count[2] = '{0, 0};
  int mon_visit_block[2];
  int mon_visit_index[2];
  longint mon_visit_t0[2];
  // early-to-prompt strobe lead while the channel's request is high, and otherwise
  longint mon_lead_sum[2][2];
  longint mon_lead_count[2][2];
  bit mon_quiet = 1'b0;
  int unsigned mon_late_requests = 0;
  int unsigned mon_late_code = 0;

  // accumulator mirror, written by the bound RAM monitor
  logic [15:0] acc_mirror[4096];
  int unsigned acc_instances = 0;
  int unsigned acc_writes = 0;
  longint acc_last_write_cycle = -1;
  bit acc_check_on = 1'b0;
  int unsigned acc_checks = 0;

  function automatic void mon_fail(string text);
    mon_errors++;
    $error("weak monitor: %s", text);
  endfunction
endpackage
