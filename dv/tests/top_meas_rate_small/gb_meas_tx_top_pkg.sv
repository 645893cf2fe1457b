// Record sizes and phase history of the top-level measurement tests
package gb_meas_tx_top_pkg;

  // record sizes in the ring and the turnaround delay of the return link
  localparam int MEAS_RING_PAYLOAD = 76;
  localparam int TURNAROUND_SAMPLES = 3;

  // phase history of every channel, one entry per core cycle
  localparam int HIST_LOG2 = 18;
  localparam int HIST = 1 << HIST_LOG2;
  localparam int CHANNELS = 2;

  typedef struct packed {
    logic [31:0] epoch;
    logic [9:0]  chip;
    logic [31:0] frac;
    logic [63:0] dop_phase;
    logic [31:0] dop_word;
    logic [2:0]  state;
    logic        srst;
    logic        code_lock;
    logic        carr_lock;
    logic        frame_lock;
    logic        fll_req;
  } chan_snap_t;

  chan_snap_t hist[CHANNELS][HIST];
  longint unsigned hist_cycle[CHANNELS][HIST];
  // truth of the sample at the ADC pins in each core cycle: code phase in
  // chips and Doppler phase in cycles of the RF, valid when set
  real truth_code[CHANNELS][HIST];
  real truth_dop[CHANNELS][HIST];
  bit truth_valid[CHANNELS][HIST];
  int truth_gen[CHANNELS][HIST];

  logic [9:0] tx_hist_chip[HIST];
  logic [31:0] tx_hist_frac[HIST];
  logic [31:0] tx_hist_epoch[HIST];
  logic tx_hist_slaved[HIST];
  longint unsigned tx_hist_cycle[HIST];

  // carrier words as the carrier unit shows them, in record layout
  logic [31:0] car_hist_phase[HIST];
  logic [31:0] car_hist_word[HIST];
  logic [31:0] car_hist_state[HIST];
  longint unsigned car_hist_cycle[HIST];

  // frequency acquisition updates in order: phase probe and core cycle
  int update_probe[$];
  longint unsigned update_cycle[$];

  // core cycle count, cycle 0 being the first out of the internal reset
  longint unsigned core_cycle = 0;
  int probes_bound = 0;
  int probe_key[CHANNELS];

  // The phase probes are told apart by the G1 initial state that each test
  // gives its channels.
  function automatic int probe_of_key(int key);
    for (int i = 0; i < probes_bound; i++) if (probe_key[i] == key) return i;
    return -1;
  endfunction
endpackage

// phase outputs of one channel into the history, at the pins' sample numbering
module gb_meas_phase_probe (
    input logic clk,
    input logic rst_n,
    input logic [31:0] reg_ch_code_init,
    input logic [31:0] trk_code_epoch,
    input logic [9:0] trk_code_chip,
    input logic [31:0] trk_code_frac,
    input logic [63:0] ddc_dop_phase,
    input logic [31:0] ddc_doppler_fcw,
    input logic [2:0] seq_state,
    input logic seq_srst,
    input logic loop_code_lock,
    input logic loop_carr_lock,
    input logic fsy_lock,
    input logic seq_fll_req,
    input logic fqa_upd_valid
);
  import gb_meas_tx_top_pkg::*;

  int id;
  longint unsigned count = 0;

  initial begin
    id = probes_bound;
    probes_bound++;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count = 0;
      if (id == 0) core_cycle = 0;
    end else begin
      int slot;
      chan_snap_t snap;
      slot = int'(count % HIST);
      probe_key[id] = int'(reg_ch_code_init[9:0]);
      snap.epoch = trk_code_epoch;
      snap.chip = trk_code_chip;
      snap.frac = trk_code_frac;
      snap.dop_phase = ddc_dop_phase;
      snap.dop_word = ddc_doppler_fcw;
      snap.state = seq_state;
      snap.srst = seq_srst;
      snap.code_lock = loop_code_lock;
      snap.carr_lock = loop_carr_lock;
      snap.frame_lock = fsy_lock;
      snap.fll_req = seq_fll_req;
      if (id < CHANNELS) begin
        hist[id][slot] = snap;
        hist_cycle[id][slot] = count;
      end
      if (fqa_upd_valid) begin
        update_probe.push_back(id);
        update_cycle.push_back(count);
      end
      count++;
      if (id == 0) core_cycle = count;
    end
  end
endmodule

// return-link phase and slave flag into the history
module gb_tx_phase_probe (
    input logic clk,
    input logic rst_n,
    input logic [9:0] tx_code_chip,
    input logic [31:0] tx_code_frac,
    input logic [31:0] tx_code_epoch,
    input logic tx_slaved
);
  import gb_meas_tx_top_pkg::*;

  longint unsigned count = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count = 0;
    end else begin
      int slot;
      slot = int'(count % HIST);
      tx_hist_chip[slot] = tx_code_chip;
      tx_hist_frac[slot] = tx_code_frac;
      tx_hist_epoch[slot] = tx_code_epoch;
      tx_hist_slaved[slot] = tx_slaved;
      tx_hist_cycle[slot] = count;
      count++;
    end
  end
endmodule

// return-link carrier outputs into the history
module gb_car_phase_probe #(
    parameter int NCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [31:0] car_phase,
    input logic [31:0] car_src_word,
    input logic [11:0] car_residue,
    input logic car_follow,
    input logic car_pending,
    input logic reg_coh_en,
    input logic reg_coh_ch
);
  import gb_meas_tx_top_pkg::*;

  longint unsigned count = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count = 0;
    end else begin
      int slot;
      slot = int'(count % HIST);
      car_hist_phase[slot] = car_phase;
      car_hist_word[slot] = car_src_word;
      car_hist_state[slot] = {reg_coh_en, car_follow, car_pending, reg_coh_ch & (NCH > 1), 16'd0, car_residue};
      car_hist_cycle[slot] = count;
      count++;
    end
  end
endmodule
