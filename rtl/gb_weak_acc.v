// Weak search transforms and accumulator. For a stored bit it runs the 32
// transforms on the FFT engine one after the other, reads each transform's
// 128 bins one every two cycles, and adds their scaled power into the
// single-port accumulator with a read in one cycle and the write in the next.
// The drift shift moves each bin's cell along the hypothesis axis. A decision
// makes a sum and peak pass and a deviation pass that also clears the cells.
module gb_weak_acc (
    input wire clk,
    input wire rst_n,
    input wire acc_stop,
    input wire acc_clear_go,
    input wire acc_bit_go,
    input wire acc_bit_half,
    input wire [38:0] acc_drift,
    input wire [2:0] acc_psh,
    input wire acc_decide_go,
    input wire [15:0] acc_alpha,
    output wire acc_start,
    output wire [13:0] acc_base,
    output wire acc_rd_valid,
    output wire [13:0] acc_rd_addr,
    input wire fft_done,
    input wire fft_rd_ready,
    input wire fft_rd_data_valid,
    input wire [31:0] fft_rd_data,
    output wire acc_idle,
    output reg acc_bit_end,
    output reg acc_clear_end,
    output reg acc_decide_end,
    output reg acc_pass,
    output reg [15:0] acc_peak,
    output reg [11:0] acc_peak_cell,
    output wire [15:0] acc_mean,
    output wire [15:0] acc_spread,
    output wire acc_bad
);

  localparam CELL_W = 16;
  localparam CELLS_W = 12;
  localparam DRIFT_W = 47;
  localparam DRIFT_LOW_W = 30;
  localparam DRIFT_HIGH_W = DRIFT_W - DRIFT_LOW_W;
  localparam SUM_W = 28;
  localparam [CELL_W-1:0] CELL_MAX = 16'hFFFF;
  localparam signed [DRIFT_W-1:0] DRIFT_HALF = 47'sd536870912;

  localparam ST_IDLE = 3'd0;
  localparam ST_CLEAR = 3'd1;
  localparam ST_START = 3'd2;
  localparam ST_WAIT = 3'd3;
  localparam ST_READ = 3'd4;
  localparam ST_SUM = 3'd5;
  localparam ST_DEV = 3'd6;
  localparam ST_TEST = 3'd7;

  reg [2:0] acc_state;
  reg [4:0] acc_hyp;
  reg acc_half;
  reg [38:0] acc_dstep;
  reg [2:0] acc_shift;
  reg [CELLS_W:0] acc_count;
  reg [7:0] acc_issued;
  reg acc_gap;

  assign acc_idle = (acc_state == ST_IDLE);

  // transform start and bin reads
  assign acc_start = (acc_state == ST_START) && !acc_stop;
  assign acc_base = {acc_half, 1'b0, acc_hyp, 7'd0};
  assign acc_rd_valid = (acc_state == ST_READ) && !acc_issued[7] && !acc_gap && !acc_stop;
  assign acc_rd_addr = {acc_half, 1'b0, acc_hyp, acc_issued[6:0]};
  wire acc_rd_go = acc_rd_valid && fft_rd_ready;

  // returned bins and drift shift
  // The drift sum is added in two halves, the low half in the cycle of a bin
  // and the high half with the carry in the next, which the bin rate of one
  // every two cycles allows. The high half is the shift that the next bin reads.
  reg [DRIFT_LOW_W-1:0] acc_drift_low;
  reg [DRIFT_HIGH_W-1:0] acc_drift_high;
  reg acc_drift_carry;
  reg acc_drift_owed;
  reg [DRIFT_LOW_W-1:0] acc_reload_low;
  reg acc_reload_borrow;
  reg [DRIFT_HIGH_W-1:0] acc_reload_high;
  reg [6:0] acc_bin;
  reg acc_v1;
  reg acc_v2;
  reg acc_v3;
  reg [15:0] acc_im1;
  reg acc_in1;
  reg acc_in2;
  reg acc_in3;
  reg [CELLS_W-1:0] acc_cell1;
  reg [CELLS_W-1:0] acc_cell2;
  reg [CELLS_W-1:0] acc_cell3;
  reg acc_last1;
  reg acc_last2;
  reg acc_last3;
  reg [31:0] acc_sq_re;
  reg [CELL_W-1:0] acc_pw3;

  // The shift keeps 17 bits. Values beyond +-65,535 half chips are out of
  // the block anyway, and those bits are only read through the range test.
  wire signed [16:0] acc_s = acc_drift_high;
  wire signed [17:0] acc_target = {13'd0, acc_hyp} + {acc_s[16], acc_s};
  wire acc_target_in = (acc_target >= 18'sd0) && (acc_target <= 18'sd31);

  // shared multiplier
  reg [31:0] fft_rd_data_q;
  reg signed [16:0] mul_a;
  reg signed [16:0] mul_b;
  wire signed [33:0] mul_p = mul_a * mul_b;
  reg [15:0] acc_spread_r;
  reg [15:0] acc_mean_r;

  always @(*) begin
    if (acc_state == ST_TEST) begin
      mul_a = {1'b0, acc_alpha};
      mul_b = {1'b0, acc_spread_r};
    end else if (acc_v1) begin
      mul_a = {fft_rd_data_q[31], fft_rd_data_q[31:16]};
      mul_b = {fft_rd_data_q[31], fft_rd_data_q[31:16]};
    end else begin
      mul_a = {acc_im1[15], acc_im1};
      mul_b = {acc_im1[15], acc_im1};
    end
  end

  // The sum of two squares of 16-bit parts is below 2^31.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [33:0] acc_power = {2'b00, acc_sq_re} + mul_p;
  wire [33:0] acc_power_sh = acc_power >> acc_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CELL_W-1:0] acc_pw = (acc_power_sh[31:16] != 16'd0) ? CELL_MAX : acc_power_sh[15:0];

  // accumulator RAM
  reg ram_cs;
  reg ram_we;
  reg [CELLS_W-1:0] ram_addr;
  reg [CELL_W-1:0] ram_wdata;
  wire [CELL_W-1:0] ram_rdata;
  wire [CELL_W:0] acc_add = {1'b0, ram_rdata} + {1'b0, acc_pw3};
  wire [CELL_W-1:0] acc_add_sat = acc_add[CELL_W] ? CELL_MAX : acc_add[CELL_W-1:0];

  // decision sums
  reg [SUM_W-1:0] acc_total;
  reg [SUM_W-1:0] acc_dev;
  reg acc_dev_v;
  reg acc_rv;
  reg [CELLS_W-1:0] acc_raddr;
  reg acc_sum_v;
  reg [CELL_W-1:0] acc_sum_term;
  reg [CELLS_W-1:0] acc_sum_cell;
  wire [CELL_W-1:0] acc_mean_now = acc_total[SUM_W-1:CELLS_W];
  reg [CELL_W-1:0] acc_dev_term;
  reg acc_abs_v;
  reg [CELL_W-1:0] acc_dev_abs;
  wire [CELL_W:0] acc_diff = {1'b0, acc_dev_term} - {1'b0, acc_mean_r};
  wire [CELL_W-1:0] acc_absdiff = acc_diff[CELL_W] ? acc_mean_r - acc_dev_term : acc_diff[CELL_W-1:0];

  always @(*) begin
    ram_cs = 1'b0;
    ram_we = 1'b0;
    ram_addr = acc_cell3;
    ram_wdata = acc_add_sat;
    case (acc_state)
      ST_CLEAR: begin
        ram_cs = 1'b1;
        ram_we = 1'b1;
        ram_addr = acc_count[CELLS_W-1:0];
        ram_wdata = {CELL_W{1'b0}};
      end
      ST_SUM: begin
        ram_cs   = !acc_count[CELLS_W];
        ram_addr = acc_count[CELLS_W-1:0];
      end
      ST_DEV: begin
        ram_cs = !acc_count[CELLS_W];
        ram_we = acc_gap;
        ram_addr = acc_count[CELLS_W-1:0];
        ram_wdata = {CELL_W{1'b0}};
      end
      default: begin
        if (acc_v3 && acc_in3) begin
          ram_cs   = 1'b1;
          ram_we   = 1'b1;
          ram_addr = acc_cell3;
        end else if (acc_v2 && acc_in2) begin
          ram_cs   = 1'b1;
          ram_addr = acc_cell2;
        end
      end
    endcase
    if (acc_stop) begin
      ram_cs = 1'b0;
      ram_we = 1'b0;
    end
  end

  gb_ram_sp #(
      .DEPTH (4096),
      .WIDTH (CELL_W),
      .ADDR_W(CELLS_W)
  ) u_ram (
      .clk(clk),
      .ram_cs(ram_cs),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_wmask({CELL_W{1'b1}}),
      .ram_rdata(ram_rdata)
  );

  // bin pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_v1 <= 1'b0;
      acc_v2 <= 1'b0;
      acc_v3 <= 1'b0;
      acc_in1 <= 1'b0;
      acc_in2 <= 1'b0;
      acc_in3 <= 1'b0;
      acc_last1 <= 1'b0;
      acc_last2 <= 1'b0;
      acc_last3 <= 1'b0;
      acc_bin <= 7'd0;
      acc_drift_low <= DRIFT_HALF[DRIFT_LOW_W-1:0];
      acc_drift_high <= DRIFT_HALF[DRIFT_W-1:DRIFT_LOW_W];
      acc_drift_carry <= 1'b0;
      acc_drift_owed <= 1'b0;
    end else if (acc_stop || (acc_state != ST_READ)) begin
      acc_v1 <= 1'b0;
      acc_v2 <= 1'b0;
      acc_v3 <= 1'b0;
      acc_bin <= 7'd0;
      acc_drift_low <= DRIFT_HALF[DRIFT_LOW_W-1:0];
      acc_drift_high <= DRIFT_HALF[DRIFT_W-1:DRIFT_LOW_W];
      acc_drift_carry <= 1'b0;
      acc_drift_owed <= 1'b0;
    end else begin
      acc_v1 <= fft_rd_data_valid;
      acc_v2 <= acc_v1;
      acc_v3 <= acc_v2;
      acc_in2 <= acc_in1;
      acc_in3 <= acc_in2;
      acc_last2 <= acc_last1;
      acc_last3 <= acc_last2;
      acc_drift_owed <= 1'b0;
      if (acc_drift_owed) begin
        acc_drift_high <= acc_drift_high + {{(DRIFT_HIGH_W - 9) {1'b0}}, acc_dstep[38:DRIFT_LOW_W]} +
            {{(DRIFT_HIGH_W - 1) {1'b0}}, acc_drift_carry};
      end
      if (fft_rd_data_valid) begin
        acc_in1   <= acc_target_in;
        acc_last1 <= (acc_bin == 7'd127);
        acc_bin   <= acc_bin + 1'b1;
        if (acc_bin == 7'd63) begin
          acc_drift_low  <= acc_reload_low;
          acc_drift_high <= acc_reload_high;
        end else begin
          {acc_drift_carry, acc_drift_low} <= {1'b0, acc_drift_low} + {1'b0, acc_dstep[DRIFT_LOW_W-1:0]};
          acc_drift_owed <= 1'b1;
        end
      end
    end
  end

  // Drift at bin 64, from the step of the bit. It is subtracted in two
  // halves too, the high one a cycle after the low one, which is safe because
  // the step is set at the start of a bit and bin 64 comes a transform later.
  wire [DRIFT_W-1:0] acc_reload_less = {2'b00, acc_dstep, 6'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_reload_low <= DRIFT_HALF[DRIFT_LOW_W-1:0];
      acc_reload_borrow <= 1'b0;
      acc_reload_high <= DRIFT_HALF[DRIFT_W-1:DRIFT_LOW_W];
    end else begin
      {acc_reload_borrow, acc_reload_low} <= {1'b0, DRIFT_HALF[DRIFT_LOW_W-1:0]} -
          {1'b0, acc_reload_less[DRIFT_LOW_W-1:0]};
      acc_reload_high <= DRIFT_HALF[DRIFT_W-1:DRIFT_LOW_W] - acc_reload_less[DRIFT_W-1:DRIFT_LOW_W] -
          {{(DRIFT_HIGH_W - 1) {1'b0}}, acc_reload_borrow};
    end
  end

  always @(posedge clk) begin
    if (fft_rd_data_valid) begin
      fft_rd_data_q <= fft_rd_data;
      acc_cell1 <= {acc_target[4:0], acc_bin};
    end
    if (acc_v1) begin
      acc_im1   <= fft_rd_data_q[15:0];
      acc_sq_re <= mul_p[31:0];
      acc_cell2 <= acc_cell1;
    end
    if (acc_v2) begin
      acc_pw3   <= acc_pw;
      acc_cell3 <= acc_cell2;
    end
  end

  // control
  reg [ 4:0] acc_test_step;
  reg [33:0] acc_rhs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state <= ST_IDLE;
      acc_hyp <= 5'd0;
      acc_half <= 1'b0;
      acc_dstep <= 39'd0;
      acc_shift <= 3'd0;
      acc_count <= {(CELLS_W + 1) {1'b0}};
      acc_issued <= 8'd0;
      acc_gap <= 1'b0;
      acc_bit_end <= 1'b0;
      acc_clear_end <= 1'b0;
      acc_decide_end <= 1'b0;
      acc_pass <= 1'b0;
      acc_peak <= {CELL_W{1'b0}};
      acc_peak_cell <= {CELLS_W{1'b0}};
      acc_total <= {SUM_W{1'b0}};
      acc_dev <= {SUM_W{1'b0}};
      acc_dev_term <= {CELL_W{1'b0}};
      acc_dev_v <= 1'b0;
      acc_abs_v <= 1'b0;
      acc_dev_abs <= {CELL_W{1'b0}};
      acc_rv <= 1'b0;
      acc_raddr <= {CELLS_W{1'b0}};
      acc_sum_v <= 1'b0;
      acc_sum_term <= {CELL_W{1'b0}};
      acc_sum_cell <= {CELLS_W{1'b0}};
      acc_mean_r <= 16'd0;
      acc_spread_r <= 16'd0;
      acc_test_step <= 5'd0;
      acc_rhs <= 34'd0;
    end else if (acc_stop) begin
      acc_state <= ST_IDLE;
      acc_bit_end <= 1'b0;
      acc_clear_end <= 1'b0;
      acc_decide_end <= 1'b0;
      acc_rv <= 1'b0;
      acc_sum_v <= 1'b0;
      acc_dev_v <= 1'b0;
      acc_abs_v <= 1'b0;
      acc_test_step <= 5'd0;
    end else begin
      acc_bit_end <= 1'b0;
      acc_clear_end <= 1'b0;
      acc_decide_end <= 1'b0;

      // The deviation of a cell is formed a cycle after the read data and
      // added a cycle later, to keep the RAM output and the difference off
      // the adder path.
      acc_dev_v <= (acc_state == ST_DEV) && acc_gap;
      acc_dev_term <= ram_rdata;
      acc_abs_v <= acc_dev_v;
      acc_dev_abs <= acc_absdiff;
      if (acc_abs_v) acc_dev <= acc_dev + {{(SUM_W - CELL_W) {1'b0}}, acc_dev_abs};

      case (acc_state)
        ST_IDLE: begin
          acc_count <= {(CELLS_W + 1) {1'b0}};
          acc_gap   <= 1'b0;
          if (acc_clear_go) begin
            acc_state <= ST_CLEAR;
          end else if (acc_bit_go) begin
            acc_state <= ST_START;
            acc_hyp   <= 5'd0;
            acc_half  <= acc_bit_half;
            acc_dstep <= acc_drift;
            acc_shift <= acc_psh;
          end else if (acc_decide_go) begin
            acc_state <= ST_SUM;
            acc_total <= {SUM_W{1'b0}};
            acc_dev <= {SUM_W{1'b0}};
            acc_peak <= {CELL_W{1'b0}};
            acc_peak_cell <= {CELLS_W{1'b0}};
          end
        end
        ST_CLEAR: begin
          acc_count <= acc_count + 1'b1;
          if (acc_count[CELLS_W-1:0] == {CELLS_W{1'b1}}) begin
            acc_state <= ST_IDLE;
            acc_clear_end <= 1'b1;
          end
        end
        ST_START: begin
          acc_state  <= ST_WAIT;
          acc_issued <= 8'd0;
          acc_gap    <= 1'b0;
        end
        ST_WAIT: begin
          if (fft_done) acc_state <= ST_READ;
        end
        ST_READ: begin
          if (acc_rd_go) begin
            acc_issued <= acc_issued + 1'b1;
            acc_gap <= 1'b1;
          end else begin
            acc_gap <= 1'b0;
          end
          if (acc_v3 && acc_last3) begin
            if (acc_hyp == 5'd31) begin
              acc_state   <= ST_IDLE;
              acc_bit_end <= 1'b1;
            end else begin
              acc_state <= ST_START;
              acc_hyp   <= acc_hyp + 1'b1;
            end
          end
        end
        ST_SUM: begin
          if (!acc_count[CELLS_W]) acc_count <= acc_count + 1'b1;
          acc_rv <= !acc_count[CELLS_W];
          acc_raddr <= acc_count[CELLS_W-1:0];
          acc_sum_v <= acc_rv;
          acc_sum_term <= ram_rdata;
          acc_sum_cell <= acc_raddr;
          if (acc_sum_v) begin
            acc_total <= acc_total + {{(SUM_W - CELL_W) {1'b0}}, acc_sum_term};
            if (acc_sum_term > acc_peak) begin
              acc_peak <= acc_sum_term;
              acc_peak_cell <= acc_sum_cell;
            end
          end
          if (acc_count[CELLS_W] && !acc_rv && !acc_sum_v) begin
            acc_state  <= ST_DEV;
            acc_count  <= {(CELLS_W + 1) {1'b0}};
            acc_gap    <= 1'b0;
            acc_mean_r <= acc_mean_now;
          end
        end
        ST_DEV: begin
          acc_gap <= !acc_gap;
          if (acc_gap) begin
            acc_count <= acc_count + 1'b1;
            if (acc_count[CELLS_W-1:0] == {CELLS_W{1'b1}}) begin
              acc_state <= ST_TEST;
            end
          end
        end
        ST_TEST: begin
          acc_test_step <= acc_test_step + 1'b1;
          // steps 0 and 1 finish the last deviation
          if (acc_test_step == 5'd2) begin
            acc_spread_r <= acc_dev[SUM_W-1:CELLS_W];
          end else if (acc_test_step == 5'd3) begin
            acc_rhs <= {10'd0, acc_mean_r, 8'd0} + mul_p;
          end else if (acc_test_step == 5'd4) begin
            acc_pass <= ({10'd0, acc_peak, 8'd0} > acc_rhs);
            acc_decide_end <= 1'b1;
            acc_state <= ST_IDLE;
            acc_test_step <= 5'd0;
          end
        end
        default: acc_state <= ST_IDLE;
      endcase
    end
  end

  assign acc_mean = acc_mean_r;
  assign acc_spread = acc_spread_r;

  // legal values
  assign acc_bad = ((acc_state == ST_READ) && (acc_issued > 8'd128)) ||
                   ((acc_state == ST_TEST) && (acc_test_step > 5'd4)) ||
                   ((acc_state == ST_DEV) && acc_count[CELLS_W]);

endmodule
