// Measurement latch against its reference model, cycle by cycle, on the unit's ports
package gb_meas_ref_pkg;
  import "DPI-C" function int gb_meas_ref_new(int nch);
  import "DPI-C" function void gb_meas_ref_restart(int model);
  import "DPI-C" function void gb_meas_ref_chan(int model, int chan, int epoch, int chip, int frac, int dop_hi,
                                                int dop_lo, int dop_word, int state, int srst, int code_lock,
                                                int carr_lock, int frame_lock);
  import "DPI-C" function void gb_meas_ref_tx(int model, int chip, int frac, int epoch, int slaved);
  import "DPI-C" function void gb_meas_ref_car(int model, int phase, int src_word, int residue, int follow,
                                               int pending, int coh_en, int coh_ch);
  import "DPI-C" function void gb_meas_ref_step(int model, int ctrl, int period, int reg_trig, int ext_level,
                                                int dma_ready);
  import "DPI-C" function int gb_meas_ref_valid(int model);
  import "DPI-C" function int gb_meas_ref_queue_word(int model, int index);
  import "DPI-C" function int gb_meas_ref_snap_word(int model, int index);
  import "DPI-C" function int gb_meas_ref_seq(int model);
  import "DPI-C" function int gb_meas_ref_drops(int model);
  import "DPI-C" function int gb_meas_ref_evt_record(int model);
  import "DPI-C" function int gb_meas_ref_evt_drop(int model);
  import "DPI-C" function int gb_meas_ref_queue_count(int model);
  import "DPI-C" function int gb_meas_ref_pending(int model);
  import "DPI-C" function int gb_meas_ref_time_lo(int model);

  localparam int PROBES = 4;
  localparam int WORDS = 19;

  int meas_probes = 0;
  longint meas_checked[PROBES];
  longint meas_errors[PROBES];
  longint meas_records[PROBES];
  longint meas_drops[PROBES];
  // records taken with one, two or three sources, and with a channel in soft reset
  longint meas_multi[PROBES];
  longint meas_all_three[PROBES];
  longint meas_srst_records[PROBES];
  // illegal-state pulses that a test has injected and the probe is to accept
  int meas_illegal_expected[PROBES];
endpackage

module gb_meas_ref_probe
  import gb_meas_ref_pkg::*;
#(
    parameter int NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] reg_meas_ctrl,
    input logic [31:0] reg_meas_period,
    input logic reg_meas_trig,
    input logic core_meas_trig,
    input logic [NCH*32-1:0] trk_code_epoch,
    input logic [NCH*10-1:0] trk_code_chip,
    input logic [NCH*32-1:0] trk_code_frac,
    input logic [NCH*64-1:0] ddc_dop_phase,
    input logic [NCH*32-1:0] ddc_doppler_fcw,
    input logic [NCH*3-1:0] seq_state,
    input logic [NCH-1:0] seq_srst,
    input logic [NCH-1:0] loop_code_lock,
    input logic [NCH-1:0] loop_carr_lock,
    input logic [NCH-1:0] fsy_lock,
    input logic [9:0] tx_code_chip,
    input logic [31:0] tx_code_frac,
    input logic [31:0] tx_code_epoch,
    input logic tx_slaved,
    input logic [31:0] car_phase,
    input logic [31:0] car_src_word,
    input logic [11:0] car_residue,
    input logic car_follow,
    input logic car_pending,
    input logic reg_coh_en,
    input logic reg_coh_ch,
    input logic meas_rec_valid,
    input logic [32*WORDS-1:0] meas_rec_data,
    input logic dma_meas_ready,
    input logic [32*WORDS-1:0] meas_snapshot,
    input logic [15:0] meas_seq,
    input logic [31:0] meas_drop_count,
    input logic meas_evt_record,
    input logic meas_evt_drop,
    input logic meas_illegal
);
  int id;
  int model;

  initial begin
    id = meas_probes;
    meas_probes++;
    model = gb_meas_ref_new(NCH);
    meas_checked[id] = 0;
    meas_errors[id] = 0;
    meas_records[id] = 0;
    meas_drops[id] = 0;
    meas_multi[id] = 0;
    meas_all_three[id] = 0;
    meas_srst_records[id] = 0;
    meas_illegal_expected[id] = 0;
  end

  function automatic void mismatch(string what);
    meas_errors[id]++;
    if (meas_errors[id] <= 8) $error("meas probe %0d: %s", id, what);
  endfunction

  function automatic logic [32*WORDS-1:0] model_words(bit snapshot);
    logic [32*WORDS-1:0] words;
    for (int i = 0; i < WORDS; i++)
      words[32*i+:32] = 32'(snapshot ? gb_meas_ref_snap_word(model, i) : gb_meas_ref_queue_word(model, i));
    return words;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gb_meas_ref_restart(model);
    end else begin
      logic [32*WORDS-1:0] expected;

      // outputs of the cycle that ends here
      meas_checked[id]++;
      if (meas_rec_valid !== 1'(gb_meas_ref_valid(model)))
        mismatch($sformatf("meas_rec_valid %b, model %0d (model time %0d)", meas_rec_valid,
                           gb_meas_ref_valid(model), gb_meas_ref_time_lo(model)));
      if (gb_meas_ref_valid(model) != 0) begin
        expected = model_words(1'b0);
        if (meas_rec_data !== expected)
          for (int i = 0; i < WORDS; i++)
            if (meas_rec_data[32*i+:32] !== expected[32*i+:32])
              mismatch($sformatf("meas_rec_data word %0d 0x%08h, model 0x%08h (model time %0d)", i,
                                 meas_rec_data[32*i+:32], expected[32*i+:32], gb_meas_ref_time_lo(model)));
      end
      expected = model_words(1'b1);
      if (meas_snapshot !== expected)
        for (int i = 0; i < WORDS; i++)
          if (meas_snapshot[32*i+:32] !== expected[32*i+:32])
            mismatch($sformatf("meas_snapshot word %0d 0x%08h, model 0x%08h (model time %0d)", i,
                               meas_snapshot[32*i+:32], expected[32*i+:32], gb_meas_ref_time_lo(model)));
      if (meas_seq !== 16'(gb_meas_ref_seq(model)))
        mismatch($sformatf("meas_seq %0d, model %0d", meas_seq, gb_meas_ref_seq(model)));
      if (meas_drop_count !== 32'(gb_meas_ref_drops(model)))
        mismatch($sformatf("meas_drop_count %0d, model %0d", meas_drop_count, gb_meas_ref_drops(model)));
      if (meas_evt_record !== 1'(gb_meas_ref_evt_record(model)))
        mismatch($sformatf("meas_evt_record %b, model %0d (model time %0d)", meas_evt_record,
                           gb_meas_ref_evt_record(model), gb_meas_ref_time_lo(model)));
      if (meas_evt_drop !== 1'(gb_meas_ref_evt_drop(model)))
        mismatch($sformatf("meas_evt_drop %b, model %0d (model time %0d)", meas_evt_drop, gb_meas_ref_evt_drop(model),
                           gb_meas_ref_time_lo(model)));
      if (meas_illegal === 1'b1 && meas_illegal_expected[id] > 0) meas_illegal_expected[id]--;
      else if (meas_illegal !== 1'b0) mismatch("meas_illegal pulse without an upset");
      if (gb_meas_ref_evt_record(model) != 0) meas_records[id]++;
      if (gb_meas_ref_evt_drop(model) != 0) meas_drops[id]++;

      // inputs of this cycle into the model
      for (int c = 0; c < NCH; c++) begin
        gb_meas_ref_chan(model, c, int'(trk_code_epoch[32*c+:32]), int'(trk_code_chip[10*c+:10]),
                         int'(trk_code_frac[32*c+:32]), int'(ddc_dop_phase[64*c+32+:32]),
                         int'(ddc_dop_phase[64*c+:32]), int'(ddc_doppler_fcw[32*c+:32]), int'(seq_state[3*c+:3]),
                         int'(seq_srst[c]), int'(loop_code_lock[c]), int'(loop_carr_lock[c]), int'(fsy_lock[c]));
      end
      gb_meas_ref_tx(model, int'(tx_code_chip), int'(tx_code_frac), int'(tx_code_epoch), int'(tx_slaved));
      gb_meas_ref_car(model, int'(car_phase), int'(car_src_word), int'(car_residue), int'(car_follow),
                      int'(car_pending), int'(reg_coh_en), int'(reg_coh_ch));
      if (gb_meas_ref_pending(model) != 0) begin
        int sources;
        sources = gb_meas_ref_pending(model);
        if (sources != 1 && sources != 2 && sources != 4) meas_multi[id]++;
        if (sources == 7) meas_all_three[id]++;
        if (gb_meas_ref_queue_count(model) < 2 && seq_srst != '0) meas_srst_records[id]++;
      end
      gb_meas_ref_step(model, int'(reg_meas_ctrl), int'(reg_meas_period), int'(reg_meas_trig), int'(core_meas_trig),
                       int'(dma_meas_ready));
    end
  end
endmodule
