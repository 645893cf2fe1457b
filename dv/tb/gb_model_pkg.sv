// Reference model imports for the top-level tests
package gb_model_pkg;
  // receive-side stimulus
  import "DPI-C" function chandle gb_stim_new(int seed, real chip_snr_db, real doppler_hz, real doppler_rate,
                                              real carrier_phase, real code_phase, int sf, int m0, int taps,
                                              int init);
  import "DPI-C" function void gb_stim_signal_off(chandle handle, int off);
  import "DPI-C" function void gb_stim_push_symbol(chandle handle, int value);
  import "DPI-C" function int gb_stim_next_sample(chandle handle);
  import "DPI-C" function real gb_stim_true_code_phase(chandle handle);
  import "DPI-C" function real gb_stim_true_doppler(chandle handle);
  import "DPI-C" function int gb_stim_clip_count(chandle handle);

  // transmit link and frame scoreboard
  import "DPI-C" function int gbm_link_new(int len, int tfvn, int scid, int vcid, int seed, int first_count);
  import "DPI-C" function void gbm_link_frames(int link, int count);
  import "DPI-C" function int gbm_link_frame_count(int link);
  import "DPI-C" function int gbm_link_symbol_count(int link);
  import "DPI-C" function int gbm_link_symbol(int link, int index);
  import "DPI-C" function int gbm_link_frame_byte(int link, int frame, int index);
  import "DPI-C" function void gbm_rec_byte(int index, int value);
  import "DPI-C" function int gbm_rec_check(int link, int len);
  import "DPI-C" function int gbm_sb_matched(int link);
  import "DPI-C" function int gbm_sb_gaps(int link);
  import "DPI-C" function int gbm_sb_missing(int link);
  import "DPI-C" function int gbm_sb_errors(int link);
  import "DPI-C" function int gbm_sb_last(int link);
  import "DPI-C" function int gbm_crc16_bytes(int len);
  import "DPI-C" function int gbm_selftest();

  // records and bursts
  import "DPI-C" function int gbm_rec_size(int payload_len);
  import "DPI-C" function int gbm_rec_header(int payload_len, int ring, int seq);
  import "DPI-C" function int gbm_ring_free(int size, int rptr, int iptr);
  import "DPI-C" function int gbm_bursts(int base, int size, int offset, int record_bytes);
  import "DPI-C" function int gbm_burst_addr(int index);
  import "DPI-C" function int gbm_burst_beats(int index);
  import "DPI-C" function int gbm_rec_status_check(int link, int frame, int chan, int status);
endpackage
