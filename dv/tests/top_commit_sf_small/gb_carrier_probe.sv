// Carrier and code phase of the channel against the stimulus, in windows
package gb_carrier_probe_pkg;
  localparam real SAMPLE_HZ = 81.92e6;

  // stimulus carrier without the IF: phase at sample 0, Doppler and rate
  bit watch_on = 1'b0;
  real stim_phase = 0.0;
  real stim_doppler = 0.0;
  real stim_rate = 0.0;
  int code_probe = -1;

  // The first sample fixes the reference, and every carrier error is taken
  // from it modulo half a cycle, since the Costas loop may sit on either
  // data polarity.
  bit have_reference = 1'b0;
  real reference = 0.0;

  longint count;
  real carrier_sum, carrier_low, carrier_high;
  real code_sum, code_low, code_high;

  function automatic void new_window();
    count = 0;
    carrier_sum = 0.0;
    carrier_low = 1.0;
    carrier_high = -1.0;
    code_sum = 0.0;
    code_low = 1023.0;
    code_high = -1023.0;
  endfunction

  function automatic real half_cycle(real x);
    return x - 0.5 * $floor(x / 0.5 + 0.5);
  endfunction
endpackage

module gb_carrier_probe (
    input logic clk,
    input logic rst_n,
    input logic [63:0] ddc_dop_phase
);
  import gb_trk_probe_pkg::*;
  import gb_carrier_probe_pkg::*;

  // The stimulus returned sample probe_cycle at the last rising edge, and it
  // is the sample on the pins, so it pairs with the Doppler phase of this cycle.
  always @(negedge clk) begin
    if (watch_on && rst_n) begin
      real t;
      real phase;
      real error;
      t = real'(probe_cycle) / SAMPLE_HZ;
      phase = stim_phase + stim_doppler * t + 0.5 * stim_rate * t * t;
      phase = phase - $floor(phase) + real'(ddc_dop_phase[31:0]) / 4294967296.0;
      if (!have_reference) begin
        reference = phase;
        have_reference = 1'b1;
      end
      error = half_cycle(phase - reference);
      count++;
      carrier_sum += error;
      if (error < carrier_low) carrier_low = error;
      if (error > carrier_high) carrier_high = error;
      if (code_probe >= 0) begin
        code_sum += truth_last[code_probe];
        if (truth_last[code_probe] < code_low) code_low = truth_last[code_probe];
        if (truth_last[code_probe] > code_high) code_high = truth_last[code_probe];
      end
    end
  end
endmodule

bind gb_ddc gb_carrier_probe u_carrier_probe (
    .clk(clk),
    .rst_n(rst_n),
    .ddc_dop_phase(ddc_dop_phase)
);
