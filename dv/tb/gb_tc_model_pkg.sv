// Telecommand model imports: uplink streams, the decoder and the ADC source
package gb_tc_model_pkg;
  // end causes and decoder actions, as the model numbers them
  localparam int TC_END_NONE = 0;
  localparam int TC_END_TAIL = 1;
  localparam int TC_END_REJECT = 2;
  localparam int TC_END_SYM_LOSS = 3;
  localparam int TC_END_TRACK_LOSS = 4;
  localparam int TC_END_ABORT = 5;
  localparam int TC_END_COMMIT = 6;
  localparam int TC_END_UPSET = 7;

  localparam int TC_ACT_CLTU = 0;
  localparam int TC_ACT_CB_OK = 1;
  localparam int TC_ACT_CB_CORR = 2;
  localparam int TC_ACT_CB_REJ = 3;
  localparam int TC_ACT_ABANDON = 4;
  localparam int TC_ACT_EMPTY = 5;
  localparam int TC_ACT_TAKE = 6;
  localparam int TC_ACT_WRITE = 7;
  localparam int TC_ACT_OFFER = 8;

  localparam int TC_CNT_CLTU = 0;
  localparam int TC_CNT_CB_OK = 1;
  localparam int TC_CNT_CB_CORR = 2;
  localparam int TC_CNT_CB_REJ = 3;
  localparam int TC_CNT_ABANDON = 4;
  localparam int TC_CNT_EMPTY = 5;

  localparam int TC_SENT_DATA = 0;
  localparam int TC_SENT_GARBAGE = 1;
  localparam int TC_SENT_TAIL = 2;

  localparam int TC_BIT_NONE = 0;
  localparam int TC_BIT_START = 1;
  localparam int TC_BIT_CODEBLOCK = 2;

  // uplink streams
  import "DPI-C" function int gbt_stream_new();
  import "DPI-C" function void gbt_stream_clear(int stream);
  import "DPI-C" function void gbt_invert(int stream, int invert);
  import "DPI-C" function void gbt_idle(int stream, int bits);
  import "DPI-C" function void gbt_bits(int stream, int value, int count);
  import "DPI-C" function int gbt_start(int stream);
  import "DPI-C" function void gbt_info(int stream, int head, int tail, int randomize);
  import "DPI-C" function int gbt_data(int stream, int octets, int seed, int randomize);
  import "DPI-C" function int gbt_cltu(int stream, int octets, int seed, int randomize);
  import "DPI-C" function void gbt_garbage(int stream, int seed);
  import "DPI-C" function void gbt_tail(int stream);
  import "DPI-C" function void gbt_flip(int stream, int index);
  import "DPI-C" function int gbt_length(int stream);
  import "DPI-C" function int gbt_bit(int stream, int index);
  import "DPI-C" function int gbt_sent_codeblocks(int stream);
  import "DPI-C" function int gbt_sent_octet(int stream, int codeblock, int index);
  import "DPI-C" function int gbt_sent_position(int stream, int codeblock);
  import "DPI-C" function int gbt_sent_kind(int stream, int codeblock);
  import "DPI-C" function int gbt_sent_first(int stream, int codeblock);
  import "DPI-C" function int gbt_sent_errors(int stream, int codeblock);
  import "DPI-C" function int gbt_tagged(int stream, int codeblocks, int chan, int seed, int randomize);

  // decoder, one context per channel
  import "DPI-C" function void gbt_dec_hard_reset(int chan);
  import "DPI-C" function void gbt_dec_set_link(int chan, int sec, int derand, int tol);
  import "DPI-C" function int gbt_dec_take_bit(int chan, int bit_value);
  import "DPI-C" function int gbt_dec_slot_needed(int chan);
  import "DPI-C" function int gbt_dec_pending(int chan);
  import "DPI-C" function void gbt_dec_finish_job(int chan, int slot_free, int slot_next);
  import "DPI-C" function void gbt_dec_end_cltu(int chan, int cause);
  import "DPI-C" function int gbt_dec_decoding(int chan);
  import "DPI-C" function int gbt_dec_inverted(int chan);
  import "DPI-C" function int gbt_dec_next_act(int chan, output int kind, output int slot, output int word,
                                               output int data, output int bytes, output int status,
                                               output int crc, output int offer);
  import "DPI-C" function int gbt_dec_offer_octet(int chan, int offer, int index);
  import "DPI-C" function int gbt_dec_counter(int chan, int which);
  import "DPI-C" function int gbt_dec_faults(int chan);
  import "DPI-C" function void gbt_dec_feed(int chan, int stream, int from, int to);
  import "DPI-C" function int gbt_self_test(int verbose);

  // the unit cycle by cycle, for its unit test
  localparam int TC_JOB_IDLE = 0;
  localparam int TC_JOB_FIRST_PASS = 1;
  localparam int TC_JOB_SECOND_PASS = 2;
  localparam int TC_JOB_MIDDLE_WORD = 3;
  localparam int TC_JOB_CHECK = 4;
  localparam int TC_JOB_LAST_WORD = 5;
  localparam int TC_JOB_FIRST_WORD = 6;

  import "DPI-C" function void gbt_unit_reset(int nch);
  import "DPI-C" function void gbt_unit_input(int chan, int word);
  import "DPI-C" function void gbt_unit_cycle(int ack);
  import "DPI-C" function void gbt_unit_step(int in0, int in1, int ack, output int out0, output int out1,
                                             output int req, output int addr, output int data);
  import "DPI-C" function int gbt_unit_output(int chan);
  import "DPI-C" function int gbt_unit_piece(int chan, output int bytes, output int status, output int crc,
                                             output int offer);
  import "DPI-C" function int gbt_unit_fb(output int addr, output int data);
  import "DPI-C" function int gbt_unit_counter(int chan, int which);
  import "DPI-C" function int gbt_unit_offer_octet(int chan, int offer, int index);
  import "DPI-C" function int gbt_unit_stat(int chan, int which);
  import "DPI-C" function int gbt_unit_cltu_number(int chan);
  import "DPI-C" function int gbt_unit_probe(int chan);
endpackage
