// Self-test of the telecommand model and of the ADC stimulus from a telecommand stream
module tb_tc_model;
  import gb_model_pkg::gb_stim_new;
  import gb_model_pkg::gb_stim_next_sample;
  import "DPI-C" function int gb_code_chip(int taps, int init, int index);
  import gb_tc_model_pkg::*;
  import gb_tc_stim_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int CODE_TAPS = 32'h03A6_0204;
  localparam int CODE_INIT = 32'h03FF_03FF;
  localparam int SFS[3] = '{12, 2, 60};

  int errors = 0;

  // despread the generator's samples symbol by symbol through the DPI path
  function automatic int despread_errors(int stream, int sf, int symbols);
    chandle stim;
    real sum;
    int current;
    int wrong;
    stim = gb_stim_new(3, 200.0, 0.0, 0.0, 0.0, 0.0, sf, 0, CODE_TAPS, CODE_INIT);
    gbt_stim_source(stim, stream);
    sum = 0.0;
    current = 0;
    wrong = 0;
    for (longint n = 0; current < symbols; n++) begin
      real chip_position;
      int symbol;
      int chip;
      int sample;
      real carrier;
      chip_position = real'(n) * 3.069e6 / 81.92e6;
      symbol = int'($floor(chip_position / sf));
      chip = int'($floor(chip_position)) % 1023;
      carrier = $cos(2.0 * PI * real'((875 * (n % 512)) % 512) / 512.0);
      sample = gb_stim_next_sample(stim);
      if (symbol != current) begin
        if ((sum < 0.0) != (gbt_bit(stream, current) != 0)) wrong++;
        sum = 0.0;
        current = symbol;
      end
      sum += real'(sample) * (gb_code_chip(CODE_TAPS, CODE_INIT, chip) != 0 ? -1.0 : 1.0) * carrier;
    end
    return wrong;
  endfunction

  initial begin
    int stream;
    int failures;
    int start;

    failures = gbt_self_test(1);
    if (failures != 0) begin
      errors++;
      $error("model self-test: %0d failures", failures);
    end

    // idle, a randomized CLTU, an inverted one with errors, back to back with a third
    stream = gbt_stream_new();
    gbt_idle(stream, 37);
    void'(gbt_cltu(stream, 40, 11, 1));
    gbt_idle(stream, 16);
    gbt_invert(stream, 1);
    start = gbt_cltu(stream, 21, 12, 0);
    gbt_flip(stream, start + 20);
    gbt_flip(stream, start + 90);
    gbt_invert(stream, 0);
    void'(gbt_cltu(stream, 7, 13, 0));

    foreach (SFS[i]) begin
      int sf;
      int wrong;
      sf = SFS[i];
      wrong = gbt_stim_check(stream, sf, gbt_length(stream) + 8);
      if (wrong != 0) begin
        errors++;
        $error("SF %0d: %0d symbols of the generator differ from the stream", sf, wrong);
      end
    end
    if (despread_errors(stream, 12, gbt_length(stream) + 8) != 0) begin
      errors++;
      $error("SF 12: symbols of the DPI generator differ from the stream");
    end

    $display("%0d stream bits sent through the ADC stimulus at SF 12, 2 and 60", gbt_length(stream));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
