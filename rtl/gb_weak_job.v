// Weak search bits and FFT jobs. It counts the bits of a visit and their
// drift constant, asks the FFT arbiter for each bit of a dwell at its start,
// keeps the two halves of the double buffer apart, hands finished bits to the
// accumulator and releases the memory when no bit is left in it.
module gb_weak_job (
    input wire clk,
    input wire rst_n,
    input wire job_stop,
    input wire job_visit,
    input wire job_dwell_start,
    input wire job_dwell_on,
    input wire [8:0] job_bits,
    input wire [22:0] job_pa,
    input wire pmf_bit_start,
    input wire pmf_bit_done,
    input wire pmf_done_half,
    input wire acc_idle,
    input wire acc_bit_end,
    input wire fft_weak_grant,
    output wire weak_req,
    output reg job_hold,
    output wire job_store_set,
    output reg job_store_half,
    output wire job_bit_go,
    output reg job_ready_half,
    output reg [38:0] job_ready_drift,
    output reg [38:0] job_drift,
    output wire job_release,
    output wire job_empty
);

  localparam D_W = 39;
  localparam PA_W = 23;
  localparam [15:0] BITS_MAX = 16'hFFFF;

  reg job_req;
  reg job_first_bit;
  reg [15:0] job_bit;
  reg [D_W-1:0] job_drift_prev;
  reg job_collect;
  reg [8:0] job_stored;
  reg job_storing;
  reg job_finishing;
  reg job_ready;
  reg job_acc_on;
  reg job_acc_half;

  // the bit that starts now and its half
  wire [15:0] job_bit_new = job_first_bit ? 16'd0 : (job_bit == BITS_MAX) ? job_bit : job_bit + 1'b1;
  wire job_bit_moves = !job_first_bit && (job_bit != BITS_MAX);
  wire job_half_new = job_bit_new[0];
  wire job_half_busy = (job_acc_on && (job_acc_half == job_half_new)) ||
                       (job_ready && (job_ready_half == job_half_new));
  wire job_bits_done = !job_storing && !job_finishing && !job_ready && !job_acc_on;

  // Drop the request in a stop cycle, because a grant there would leave the
  // arbiter holding a job that the stopped search never releases.
  assign weak_req = job_req && !job_stop;
  assign job_store_set = weak_req && fft_weak_grant;
  assign job_bit_go = job_ready && acc_idle && !job_stop && job_dwell_on;
  assign job_release = job_hold && job_bits_done && !pmf_bit_done && !job_req;
  assign job_empty = !job_collect && job_bits_done && !job_hold && !pmf_bit_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_req <= 1'b0;
      job_hold <= 1'b0;
      job_store_half <= 1'b0;
      job_ready_half <= 1'b0;
      job_ready_drift <= {D_W{1'b0}};
      job_drift <= {D_W{1'b0}};
      job_first_bit <= 1'b1;
      job_bit <= 16'd0;
      job_drift_prev <= {D_W{1'b0}};
      job_collect <= 1'b0;
      job_stored <= 9'd0;
      job_storing <= 1'b0;
      job_finishing <= 1'b0;
      job_ready <= 1'b0;
      job_acc_on <= 1'b0;
      job_acc_half <= 1'b0;
    end else if (job_stop) begin
      job_req <= 1'b0;
      job_hold <= 1'b0;
      job_ready <= 1'b0;
      job_acc_on <= 1'b0;
      job_collect <= 1'b0;
      job_storing <= 1'b0;
      job_finishing <= 1'b0;
    end else begin
      job_req <= 1'b0;

      // ownership of the FFT memory
      if (job_store_set) job_hold <= 1'b1;
      else if (job_release) job_hold <= 1'b0;

      if (job_store_set) begin
        job_storing <= 1'b1;
        job_stored  <= job_stored + 1'b1;
        if (job_stored + 1'b1 == job_bits) job_collect <= 1'b0;
      end

      // bit start
      if (pmf_bit_start) begin
        job_first_bit <= 1'b0;
        job_bit <= job_bit_new;
        if (job_first_bit) begin
          job_drift <= {D_W{1'b0}};
        end else if (job_bit_moves) begin
          job_drift <= job_drift + {{(D_W - PA_W) {1'b0}}, job_pa};
        end
        job_drift_prev <= job_drift;
        if (job_storing) job_finishing <= 1'b1;
        job_storing <= 1'b0;
        // the request goes out in the next cycle
        if (job_collect && !job_half_busy && job_dwell_on) begin
          job_req <= 1'b1;
          job_store_half <= job_half_new;
        end
      end

      // a finished bit waits for the accumulator
      if (pmf_bit_done) begin
        job_finishing <= 1'b0;
        job_ready <= 1'b1;
        job_ready_half <= pmf_done_half;
        job_ready_drift <= job_drift_prev;
      end
      if (job_bit_go) begin
        job_ready <= 1'b0;
        job_acc_on <= 1'b1;
        job_acc_half <= job_ready_half;
      end
      if (acc_bit_end) job_acc_on <= 1'b0;

      // visit and dwell starts
      if (job_visit) begin
        job_first_bit <= 1'b1;
        job_bit <= 16'd0;
        job_collect <= 1'b1;
        job_stored <= 9'd0;
      end else if (job_dwell_start) begin
        job_collect <= 1'b1;
        job_stored  <= 9'd0;
      end
    end
  end

endmodule
