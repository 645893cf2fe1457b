// Chip drivers of the weak-search testbenches, included in the tb module

// Each channel's chips come every 26 or 27 cycles at the nominal chip rate.
// Early chip k spans code phase k - 1/2 to k + 1/2 and prompt chip k spans k
// to k + 1, as the grids do in WEAK_SEARCH, so the early code of a chip is
// issued 13 cycles before its prompt code.
localparam longint unsigned CHIP_STEP = 64'd160_837_255;
localparam int PROMPT_LAG = 13;

chandle chip_src[NCH];
bit chip_on[NCH];
real rephase_target[NCH] = '{-1.0, -1.0};
real chip_offset[NCH];
real chip_rate[NCH];
longint pair0_chip[NCH];
bit rephase_armed[NCH];
longint chip_count[NCH];
longint unsigned chip_acc[NCH];
int prompt_wait[NCH];
logic [7:0] prompt_hold[NCH];

reg [NCH-1:0] agc_prompt_valid = '0;
reg [NCH-1:0] agc_early_valid = '0;
reg [NCH*4-1:0] agc_prompt_i = '0;
reg [NCH*4-1:0] agc_prompt_q = '0;
reg [NCH*4-1:0] agc_early_i = '0;
reg [NCH*4-1:0] agc_early_q = '0;

// per channel: early codes straight from the generator, prompt codes held back
always @(posedge clk) begin
  for (int c = 0; c < NCH; c++) begin
    // At a visit start, move the received code so that pair 0 sits the
    // target number of chips into the block. Pair 0 is the 16th prompt
    // strobe after the visit start, counting a prompt still held back, and
    // the block is known from the code request that starts the visit.
    if (chip_on[c] && rephase_target[c] >= 0.0 && weak_dop_set_valid[c]) begin
      pair0_chip[c] = chip_count[c] + (prompt_wait[c] > 0 ? 14 : 15);
      rephase_armed[c] = 1'b1;
    end
    if (rephase_armed[c] && weak_code_req[c]) begin
      chip_offset[c] = real'(weak_code_start) + rephase_target[c] - real'(pair0_chip[c]) * (1.0 + chip_rate[c]);
      chip_offset[c] = chip_offset[c] - 1023.0 * $floor(chip_offset[c] / 1023.0);
      gb_wchip_rephase(chip_src[c], chip_offset[c]);
      rephase_armed[c] = 1'b0;
    end
    agc_prompt_valid[c] <= 1'b0;
    agc_early_valid[c] <= 1'b0;
    if (prompt_wait[c] > 0) begin
      prompt_wait[c]--;
      if (prompt_wait[c] == 0) begin
        agc_prompt_valid[c] <= 1'b1;
        agc_prompt_i[c*4+:4] <= prompt_hold[c][3:0];
        agc_prompt_q[c*4+:4] <= prompt_hold[c][7:4];
      end
    end
    if (chip_on[c]) begin
      automatic longint unsigned next = chip_acc[c] + CHIP_STEP;
      if (next >= 64'h1_0000_0000) begin
        int pi, pq, ei, eq;
        gb_wchip_next(chip_src[c], pi, pq, ei, eq);
        agc_early_valid[c] <= 1'b1;
        agc_early_i[c*4+:4] <= 4'(ei);
        agc_early_q[c*4+:4] <= 4'(eq);
        prompt_hold[c] <= {4'(pq), 4'(pi)};
        prompt_wait[c] <= PROMPT_LAG;
        chip_count[c]++;
        next -= 64'h1_0000_0000;
      end
      chip_acc[c] <= next;
    end
  end
end
