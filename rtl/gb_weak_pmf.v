// Weak search partial matched filter bank. Each pair of prompt and early chip
// samples is multiplied by 16 code chips and added into two rings of 16
// complex partial sums, one ring per grid, rotated once per pair through one
// adder each. At a partial sum boundary the rings rotate one after the other
// and every finished sum leaves for the FFT memory, one point per cycle.
module gb_weak_pmf (
    input wire clk,
    input wire rst_n,
    input wire pmf_clear,
    input wire pmf_visit_start,
    input wire [9:0] pmf_code_base,
    input wire [14:0] pmf_sf,
    input wire [7:0] pmf_parts,
    input wire pmf_prompt_valid,
    input wire [3:0] pmf_prompt_i,
    input wire [3:0] pmf_prompt_q,
    input wire pmf_early_valid,
    input wire [3:0] pmf_early_i,
    input wire [3:0] pmf_early_q,
    input wire pmf_code_valid,
    input wire pmf_code_bit,
    input wire pmf_store_set,
    input wire pmf_store_half,
    input wire pmf_wr_block,
    output wire pmf_code_req,
    output wire [9:0] pmf_code_start,
    output wire pmf_pair,
    output wire pmf_bit_start,
    output reg pmf_bit_done,
    output reg pmf_done_half,
    output wire pmf_wr_valid,
    output wire [13:0] pmf_wr_addr,
    output wire [31:0] pmf_wr_data,
    output wire pmf_bad
);

  localparam SUM_W = 15;
  localparam ENTRY_W = 2 * SUM_W;
  localparam ENTRIES = 16;
  localparam CBUF = 64;
  localparam SF_W = 15;
  localparam PART_W = 7;
  localparam CODE_LEN = 10'd1023;
  localparam SKIP_PAIRS = 5'd16;
  localparam FIRST_LOAD = 6'd32;
  localparam NEXT_LOAD = 6'd16;
  localparam signed [SUM_W:0] SUM_MAX = 16'sd16383;
  localparam signed [SUM_W:0] SUM_MIN = -16'sd16383;

  // pair fields
  localparam PAIR_W = 8 + 8 + 1 + 1 + 1 + PART_W + 6 + 1;

  function [SUM_W-1:0] sat_add;
    input [SUM_W-1:0] sum;
    input [3:0] level;
    input negate;
    reg signed [SUM_W:0] wide;
    reg signed [5:0] sample;
    begin
      sample = {level[3], level, 1'b1};
      if (negate) sample = -sample;
      wide = $signed({sum[SUM_W-1], sum}) + {{(SUM_W - 5) {sample[5]}}, sample};
      if (wide > SUM_MAX) sat_add = SUM_MAX[SUM_W-1:0];
      else if (wide < SUM_MIN) sat_add = SUM_MIN[SUM_W-1:0];
      else sat_add = wide[SUM_W-1:0];
    end
  endfunction

  function [SUM_W-1:0] first_sum;
    input [3:0] level;
    input negate;
    reg signed [5:0] sample;
    begin
      sample = {level[3], level, 1'b1};
      if (negate) sample = -sample;
      first_sum = {{(SUM_W - 6) {sample[5]}}, sample};
    end
  endfunction

  // visit start and the pairs that are skipped
  reg pmf_live;
  reg [4:0] pmf_skip;
  wire pmf_strobe = pmf_live && pmf_prompt_valid && !pmf_clear && !pmf_visit_start;
  assign pmf_pair = pmf_strobe && (pmf_skip == 5'd0);

  // latest early sample
  reg  [7:0] pmf_early_last;
  wire [7:0] pmf_early_now = pmf_early_valid ? {pmf_early_i, pmf_early_q} : pmf_early_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pmf_early_last <= 8'd0;
    else if (pmf_early_valid) pmf_early_last <= {pmf_early_i, pmf_early_q};
  end

  // fractional counter
  reg [SF_W-1:0] pmf_in_bit;
  reg [SF_W-1:0] pmf_frac;
  reg pmf_wrap;
  reg [PART_W-1:0] pmf_part;
  reg [5:0] pmf_upos;
  reg [9:0] pmf_code_next;

  assign pmf_bit_start = pmf_pair && (pmf_in_bit == {SF_W{1'b0}});
  wire pmf_boundary = pmf_bit_start || pmf_wrap;
  wire [SF_W:0] pmf_frac_base = pmf_bit_start ? {(SF_W + 1) {1'b0}} : {1'b0, pmf_frac};
  wire [SF_W:0] pmf_frac_sum = pmf_frac_base + {{(SF_W - 7) {1'b0}}, pmf_parts};
  wire pmf_frac_over = (pmf_frac_sum >= {1'b0, pmf_sf});
  // The remainder is below SF, so its top bit is always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SF_W:0] pmf_frac_next = pmf_frac_over ? pmf_frac_sum - {1'b0, pmf_sf} : pmf_frac_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PART_W-1:0] pmf_part_now = pmf_bit_start ? {PART_W{1'b0}} :
                                   pmf_wrap ? pmf_part + 1'b1 : pmf_part;

  // store flags of the bit being collected
  reg pmf_cur_store;
  reg pmf_cur_half;

  // code buffer
  reg [CBUF-1:0] pmf_cbuf;
  reg [5:0] pmf_cwr;
  reg [5:0] pmf_cleft;

  wire [9:0] pmf_code_after = (pmf_code_next >= CODE_LEN - 10'd16) ? pmf_code_next - (CODE_LEN - 10'd16) :
                              pmf_code_next + 10'd16;

  // Code requests go out in the cycle of the visit start and of every 16th
  // pair strobe.
  wire pmf_code_pair = pmf_pair && (pmf_upos[3:0] == 4'd0);
  assign pmf_code_req   = (pmf_visit_start && !pmf_clear) || pmf_code_pair;
  assign pmf_code_start = pmf_visit_start ? pmf_code_base : pmf_code_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pmf_live <= 1'b0;
      pmf_skip <= 5'd0;
      pmf_in_bit <= {SF_W{1'b0}};
      pmf_frac <= {SF_W{1'b0}};
      pmf_wrap <= 1'b0;
      pmf_part <= {PART_W{1'b0}};
      pmf_upos <= 6'd0;
      pmf_code_next <= 10'd0;
      pmf_cwr <= 6'd0;
      pmf_cleft <= 6'd0;
      pmf_cur_store <= 1'b0;
      pmf_cur_half <= 1'b0;
    end else if (pmf_clear) begin
      pmf_live <= 1'b0;
      pmf_skip <= 5'd0;
      pmf_cleft <= 6'd0;
      pmf_cur_store <= 1'b0;
    end else begin
      if (pmf_visit_start) begin
        pmf_live <= 1'b1;
        pmf_skip <= SKIP_PAIRS - 1'b1;
        pmf_in_bit <= {SF_W{1'b0}};
        pmf_frac <= {SF_W{1'b0}};
        pmf_wrap <= 1'b0;
        pmf_part <= {PART_W{1'b0}};
        pmf_upos <= 6'd0;
        pmf_code_next <= (pmf_code_base >= CODE_LEN - 10'd32) ? pmf_code_base - (CODE_LEN - 10'd32) :
                         pmf_code_base + 10'd32;
        pmf_cwr <= 6'd0;
        pmf_cleft <= FIRST_LOAD;
        pmf_cur_store <= 1'b0;
      end else begin
        if (pmf_strobe && (pmf_skip != 5'd0)) pmf_skip <= pmf_skip - 1'b1;

        if (pmf_pair) begin
          pmf_in_bit <= (pmf_in_bit == pmf_sf - 1'b1) ? {SF_W{1'b0}} : pmf_in_bit + 1'b1;
          pmf_frac   <= pmf_frac_next[SF_W-1:0];
          pmf_wrap   <= pmf_frac_over;
          pmf_part   <= pmf_part_now;
          pmf_upos   <= pmf_upos + 6'd1;
          if (pmf_code_pair) begin
            pmf_code_next <= pmf_code_after;
            pmf_cleft <= NEXT_LOAD;
          end
        end

        // code bits of the latest request
        if (pmf_code_valid && (pmf_cleft != 6'd0) && !pmf_code_req) begin
          pmf_cwr   <= pmf_cwr + 6'd1;
          pmf_cleft <= pmf_cleft - 6'd1;
        end

        if (pmf_bit_start) pmf_cur_store <= 1'b0;
        else if (pmf_store_set) begin
          pmf_cur_store <= 1'b1;
          pmf_cur_half  <= pmf_store_half;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pmf_code_valid && (pmf_cleft != 6'd0) && !pmf_code_req) pmf_cbuf[pmf_cwr] <= pmf_code_bit;
  end

  // pairs waiting for the rings
  wire [PAIR_W-1:0] pmf_pair_new = {
    pmf_prompt_i,
    pmf_prompt_q,
    pmf_early_now,
    pmf_boundary,
    pmf_cur_store,
    pmf_cur_half,
    pmf_part,
    pmf_upos,
    pmf_bit_start
  };

  reg [PAIR_W-1:0] pmf_run_pair;
  reg [PAIR_W-1:0] pmf_wait_pair;
  reg pmf_running;
  reg pmf_waiting;
  reg [4:0] pmf_step;

  wire [7:0] run_prompt = pmf_run_pair[PAIR_W-1-:8];
  wire [7:0] run_early = pmf_run_pair[PAIR_W-9-:8];
  wire run_boundary = pmf_run_pair[PAIR_W-17];
  wire run_wr_en = pmf_run_pair[PAIR_W-18];
  wire run_half = pmf_run_pair[PAIR_W-19];
  wire [PART_W-1:0] run_part = pmf_run_pair[PAIR_W-20-:PART_W];
  wire [5:0] run_upos = pmf_run_pair[6:1];
  wire run_bit_first = pmf_run_pair[0];

  wire pmf_last_step = run_boundary ? (pmf_step == 5'd31) : (pmf_step == 5'd15);
  wire pmf_sweep_end = pmf_running && pmf_last_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pmf_run_pair <= {PAIR_W{1'b0}};
      pmf_wait_pair <= {PAIR_W{1'b0}};
      pmf_running <= 1'b0;
      pmf_waiting <= 1'b0;
      pmf_step <= 5'd0;
      pmf_bit_done <= 1'b0;
      pmf_done_half <= 1'b0;
    end else if (pmf_clear) begin
      pmf_running  <= 1'b0;
      pmf_waiting  <= 1'b0;
      pmf_step     <= 5'd0;
      pmf_bit_done <= 1'b0;
    end else begin
      pmf_bit_done <= pmf_sweep_end && run_boundary && run_bit_first && run_wr_en;
      if (pmf_sweep_end) pmf_done_half <= run_half;

      if (pmf_running && !pmf_last_step) begin
        pmf_step <= pmf_step + 1'b1;
      end else begin
        pmf_step <= 5'd0;
      end

      if (pmf_running && !pmf_last_step) begin
        if (pmf_pair) begin
          pmf_wait_pair <= pmf_pair_new;
          pmf_waiting   <= 1'b1;
        end
      end else if (pmf_waiting) begin
        pmf_run_pair <= pmf_wait_pair;
        pmf_running  <= 1'b1;
        if (pmf_pair) pmf_wait_pair <= pmf_pair_new;
        else pmf_waiting <= 1'b0;
      end else if (pmf_pair) begin
        pmf_run_pair <= pmf_pair_new;
        pmf_running  <= 1'b1;
      end else begin
        pmf_running <= 1'b0;
      end
    end
  end

  // rings
  reg [ENTRY_W-1:0] ring_prompt[0:ENTRIES-1];
  reg [ENTRY_W-1:0] ring_early[0:ENTRIES-1];

  wire step_early_turn = run_boundary && pmf_step[4];
  wire turn_prompt = pmf_running && !step_early_turn;
  wire turn_early = pmf_running && (!run_boundary || pmf_step[4]);
  wire [5:0] code_pos = run_upos + {2'b00, pmf_step[3:0]};
  wire code_negate = pmf_cbuf[code_pos];

  wire [ENTRY_W-1:0] head_prompt = ring_prompt[0];
  wire [ENTRY_W-1:0] head_early = ring_early[0];
  wire [ENTRY_W-1:0] next_prompt = run_boundary ? {first_sum(
      run_prompt[7:4], code_negate
  ), first_sum(
      run_prompt[3:0], code_negate
  )} : {sat_add(
      head_prompt[ENTRY_W-1:SUM_W], run_prompt[7:4], code_negate
  ), sat_add(
      head_prompt[SUM_W-1:0], run_prompt[3:0], code_negate
  )};
  wire [ENTRY_W-1:0] next_early = run_boundary ? {first_sum(
      run_early[7:4], code_negate
  ), first_sum(
      run_early[3:0], code_negate
  )} : {sat_add(
      head_early[ENTRY_W-1:SUM_W], run_early[7:4], code_negate
  ), sat_add(
      head_early[SUM_W-1:0], run_early[3:0], code_negate
  )};

  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        ring_prompt[entry] <= {ENTRY_W{1'b0}};
        ring_early[entry]  <= {ENTRY_W{1'b0}};
      end
    end else begin
      if (turn_prompt) begin
        for (entry = 0; entry < ENTRIES - 1; entry = entry + 1) begin
          ring_prompt[entry] <= ring_prompt[entry+1];
        end
        ring_prompt[ENTRIES-1] <= next_prompt;
      end
      if (turn_early) begin
        for (entry = 0; entry < ENTRIES - 1; entry = entry + 1) begin
          ring_early[entry] <= ring_early[entry+1];
        end
        ring_early[ENTRIES-1] <= next_early;
      end
    end
  end

  // finished sums to the FFT memory, then zero padding
  wire ring_write = pmf_running && run_boundary && run_wr_en && !pmf_wr_block;
  wire [ENTRY_W-1:0] ring_out = step_early_turn ? head_early : head_prompt;
  wire [4:0] ring_hyp = {pmf_step[3:0], step_early_turn};

  reg pmf_zero_run;
  reg pmf_zero_half;
  reg [4:0] pmf_zero_hyp;
  reg [PART_W-1:0] pmf_zero_part;
  wire pmf_zero_write = pmf_zero_run && !ring_write && !pmf_wr_block;
  wire [PART_W-1:0] pmf_zero_first = pmf_parts[PART_W] ? {PART_W{1'b1}} : pmf_parts[PART_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pmf_zero_run  <= 1'b0;
      pmf_zero_half <= 1'b0;
      pmf_zero_hyp  <= 5'd0;
      pmf_zero_part <= {PART_W{1'b0}};
    end else if (pmf_clear) begin
      pmf_zero_run <= 1'b0;
    end else if (pmf_store_set && !pmf_parts[PART_W]) begin
      pmf_zero_run  <= 1'b1;
      pmf_zero_half <= pmf_store_half;
      pmf_zero_hyp  <= 5'd0;
      pmf_zero_part <= pmf_zero_first;
    end else if (pmf_zero_write) begin
      if (pmf_zero_part == {PART_W{1'b1}}) begin
        pmf_zero_part <= pmf_zero_first;
        pmf_zero_hyp  <= pmf_zero_hyp + 1'b1;
        if (pmf_zero_hyp == 5'd31) pmf_zero_run <= 1'b0;
      end else begin
        pmf_zero_part <= pmf_zero_part + 1'b1;
      end
    end
  end

  assign pmf_wr_valid = ring_write || pmf_zero_write;
  assign pmf_wr_addr = ring_write ? {run_half, 1'b0, ring_hyp, run_part} :
                                    {pmf_zero_half, 1'b0, pmf_zero_hyp, pmf_zero_part};
  assign pmf_wr_data = ring_write ?
      {{(16 - SUM_W) {ring_out[ENTRY_W-1]}}, ring_out[ENTRY_W-1:SUM_W],
       {(16 - SUM_W) {ring_out[SUM_W-1]}}, ring_out[SUM_W-1:0]} : 32'd0;

  // legal values
  assign pmf_bad = (pmf_waiting && !pmf_running) || (pmf_running && !run_boundary && pmf_step[4]) ||
                   (pmf_cleft > FIRST_LOAD) || (pmf_skip > SKIP_PAIRS);

endmodule
