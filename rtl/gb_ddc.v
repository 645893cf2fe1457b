// Per-channel DDC. We mix the ADC samples to complex baseband with a 32-bit
// carrier NCO and a quarter-wave table, then integrate them over chips on the
// three grids that the tracking channel strobes. The same mixer output feeds a
// CIC/8 and a time-shared half-band/2 that give the 5.12 Msps frequency path.
// The Doppler word and the Doppler phase accumulator live here as well.
module gb_ddc (
    input wire clk,
    input wire rst_n,
    input wire reg_srst,
    input wire [9:0] adc_data,
    input wire [31:0] reg_if_fcw,
    input wire [1:0] seq_dop_owner,
    input wire fqa_dop_add_valid,
    input wire [31:0] fqa_dop_delta,
    input wire loop_dop_wr_valid,
    input wire [31:0] loop_dop_word,
    input wire seq_dop_set_valid,
    input wire [31:0] seq_dop_set_word,
    input wire weak_dop_set_valid,
    input wire [31:0] weak_dop_set_word,
    input wire trk_early_stb,
    input wire trk_prompt_stb,
    input wire trk_late_stb,
    output wire ddc_early_valid,
    output wire [17:0] ddc_early_i,
    output wire [17:0] ddc_early_q,
    output wire ddc_prompt_valid,
    output wire [17:0] ddc_prompt_i,
    output wire [17:0] ddc_prompt_q,
    output wire ddc_late_valid,
    output wire [17:0] ddc_late_i,
    output wire [17:0] ddc_late_q,
    output wire ddc_fq_valid,
    output wire [15:0] ddc_fq_i,
    output wire [15:0] ddc_fq_q,
    output wire [31:0] ddc_doppler_fcw,
    output wire [63:0] ddc_dop_phase
);

  // The shared header is included whole, so most of its names are unused.
  // verilator lint_off UNUSEDPARAM
  `include "gb_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam TABLE_W = 9;
  localparam TRIG_W = TABLE_W + 1;
  localparam PROD_W = GB_ADC_W + TRIG_W;
  localparam MIX_W = 13;
  localparam MIX_SHIFT = 6;
  localparam GRIDS = 3;
  localparam signed [GB_DUMP_W:0] DUMP_MAX = 19'sd131071;
  localparam signed [GB_DUMP_W:0] DUMP_MIN = -19'sd131072;

  function [TABLE_W-1:0] quarter_sine;
    input [7:0] address;
    begin
      case (address)
        8'd0: quarter_sine = 9'd2;
        8'd1: quarter_sine = 9'd5;
        8'd2: quarter_sine = 9'd8;
        8'd3: quarter_sine = 9'd11;
        8'd4: quarter_sine = 9'd14;
        8'd5: quarter_sine = 9'd17;
        8'd6: quarter_sine = 9'd20;
        8'd7: quarter_sine = 9'd24;
        8'd8: quarter_sine = 9'd27;
        8'd9: quarter_sine = 9'd30;
        8'd10: quarter_sine = 9'd33;
        8'd11: quarter_sine = 9'd36;
        8'd12: quarter_sine = 9'd39;
        8'd13: quarter_sine = 9'd42;
        8'd14: quarter_sine = 9'd45;
        8'd15: quarter_sine = 9'd49;
        8'd16: quarter_sine = 9'd52;
        8'd17: quarter_sine = 9'd55;
        8'd18: quarter_sine = 9'd58;
        8'd19: quarter_sine = 9'd61;
        8'd20: quarter_sine = 9'd64;
        8'd21: quarter_sine = 9'd67;
        8'd22: quarter_sine = 9'd70;
        8'd23: quarter_sine = 9'd73;
        8'd24: quarter_sine = 9'd77;
        8'd25: quarter_sine = 9'd80;
        8'd26: quarter_sine = 9'd83;
        8'd27: quarter_sine = 9'd86;
        8'd28: quarter_sine = 9'd89;
        8'd29: quarter_sine = 9'd92;
        8'd30: quarter_sine = 9'd95;
        8'd31: quarter_sine = 9'd98;
        8'd32: quarter_sine = 9'd101;
        8'd33: quarter_sine = 9'd104;
        8'd34: quarter_sine = 9'd107;
        8'd35: quarter_sine = 9'd110;
        8'd36: quarter_sine = 9'd113;
        8'd37: quarter_sine = 9'd117;
        8'd38: quarter_sine = 9'd120;
        8'd39: quarter_sine = 9'd123;
        8'd40: quarter_sine = 9'd126;
        8'd41: quarter_sine = 9'd129;
        8'd42: quarter_sine = 9'd132;
        8'd43: quarter_sine = 9'd135;
        8'd44: quarter_sine = 9'd138;
        8'd45: quarter_sine = 9'd141;
        8'd46: quarter_sine = 9'd144;
        8'd47: quarter_sine = 9'd147;
        8'd48: quarter_sine = 9'd150;
        8'd49: quarter_sine = 9'd153;
        8'd50: quarter_sine = 9'd156;
        8'd51: quarter_sine = 9'd159;
        8'd52: quarter_sine = 9'd162;
        8'd53: quarter_sine = 9'd165;
        8'd54: quarter_sine = 9'd168;
        8'd55: quarter_sine = 9'd171;
        8'd56: quarter_sine = 9'd174;
        8'd57: quarter_sine = 9'd177;
        8'd58: quarter_sine = 9'd180;
        8'd59: quarter_sine = 9'd182;
        8'd60: quarter_sine = 9'd185;
        8'd61: quarter_sine = 9'd188;
        8'd62: quarter_sine = 9'd191;
        8'd63: quarter_sine = 9'd194;
        8'd64: quarter_sine = 9'd197;
        8'd65: quarter_sine = 9'd200;
        8'd66: quarter_sine = 9'd203;
        8'd67: quarter_sine = 9'd206;
        8'd68: quarter_sine = 9'd209;
        8'd69: quarter_sine = 9'd211;
        8'd70: quarter_sine = 9'd214;
        8'd71: quarter_sine = 9'd217;
        8'd72: quarter_sine = 9'd220;
        8'd73: quarter_sine = 9'd223;
        8'd74: quarter_sine = 9'd226;
        8'd75: quarter_sine = 9'd228;
        8'd76: quarter_sine = 9'd231;
        8'd77: quarter_sine = 9'd234;
        8'd78: quarter_sine = 9'd237;
        8'd79: quarter_sine = 9'd239;
        8'd80: quarter_sine = 9'd242;
        8'd81: quarter_sine = 9'd245;
        8'd82: quarter_sine = 9'd248;
        8'd83: quarter_sine = 9'd251;
        8'd84: quarter_sine = 9'd253;
        8'd85: quarter_sine = 9'd256;
        8'd86: quarter_sine = 9'd259;
        8'd87: quarter_sine = 9'd261;
        8'd88: quarter_sine = 9'd264;
        8'd89: quarter_sine = 9'd267;
        8'd90: quarter_sine = 9'd269;
        8'd91: quarter_sine = 9'd272;
        8'd92: quarter_sine = 9'd275;
        8'd93: quarter_sine = 9'd277;
        8'd94: quarter_sine = 9'd280;
        8'd95: quarter_sine = 9'd283;
        8'd96: quarter_sine = 9'd285;
        8'd97: quarter_sine = 9'd288;
        8'd98: quarter_sine = 9'd290;
        8'd99: quarter_sine = 9'd293;
        8'd100: quarter_sine = 9'd296;
        8'd101: quarter_sine = 9'd298;
        8'd102: quarter_sine = 9'd301;
        8'd103: quarter_sine = 9'd303;
        8'd104: quarter_sine = 9'd306;
        8'd105: quarter_sine = 9'd308;
        8'd106: quarter_sine = 9'd311;
        8'd107: quarter_sine = 9'd313;
        8'd108: quarter_sine = 9'd316;
        8'd109: quarter_sine = 9'd318;
        8'd110: quarter_sine = 9'd321;
        8'd111: quarter_sine = 9'd323;
        8'd112: quarter_sine = 9'd325;
        8'd113: quarter_sine = 9'd328;
        8'd114: quarter_sine = 9'd330;
        8'd115: quarter_sine = 9'd333;
        8'd116: quarter_sine = 9'd335;
        8'd117: quarter_sine = 9'd337;
        8'd118: quarter_sine = 9'd340;
        8'd119: quarter_sine = 9'd342;
        8'd120: quarter_sine = 9'd344;
        8'd121: quarter_sine = 9'd347;
        8'd122: quarter_sine = 9'd349;
        8'd123: quarter_sine = 9'd351;
        8'd124: quarter_sine = 9'd353;
        8'd125: quarter_sine = 9'd356;
        8'd126: quarter_sine = 9'd358;
        8'd127: quarter_sine = 9'd360;
        8'd128: quarter_sine = 9'd362;
        8'd129: quarter_sine = 9'd365;
        8'd130: quarter_sine = 9'd367;
        8'd131: quarter_sine = 9'd369;
        8'd132: quarter_sine = 9'd371;
        8'd133: quarter_sine = 9'd373;
        8'd134: quarter_sine = 9'd375;
        8'd135: quarter_sine = 9'd378;
        8'd136: quarter_sine = 9'd380;
        8'd137: quarter_sine = 9'd382;
        8'd138: quarter_sine = 9'd384;
        8'd139: quarter_sine = 9'd386;
        8'd140: quarter_sine = 9'd388;
        8'd141: quarter_sine = 9'd390;
        8'd142: quarter_sine = 9'd392;
        8'd143: quarter_sine = 9'd394;
        8'd144: quarter_sine = 9'd396;
        8'd145: quarter_sine = 9'd398;
        8'd146: quarter_sine = 9'd400;
        8'd147: quarter_sine = 9'd402;
        8'd148: quarter_sine = 9'd404;
        8'd149: quarter_sine = 9'd406;
        8'd150: quarter_sine = 9'd408;
        8'd151: quarter_sine = 9'd410;
        8'd152: quarter_sine = 9'd411;
        8'd153: quarter_sine = 9'd413;
        8'd154: quarter_sine = 9'd415;
        8'd155: quarter_sine = 9'd417;
        8'd156: quarter_sine = 9'd419;
        8'd157: quarter_sine = 9'd420;
        8'd158: quarter_sine = 9'd422;
        8'd159: quarter_sine = 9'd424;
        8'd160: quarter_sine = 9'd426;
        8'd161: quarter_sine = 9'd427;
        8'd162: quarter_sine = 9'd429;
        8'd163: quarter_sine = 9'd431;
        8'd164: quarter_sine = 9'd433;
        8'd165: quarter_sine = 9'd434;
        8'd166: quarter_sine = 9'd436;
        8'd167: quarter_sine = 9'd437;
        8'd168: quarter_sine = 9'd439;
        8'd169: quarter_sine = 9'd441;
        8'd170: quarter_sine = 9'd442;
        8'd171: quarter_sine = 9'd444;
        8'd172: quarter_sine = 9'd445;
        8'd173: quarter_sine = 9'd447;
        8'd174: quarter_sine = 9'd448;
        8'd175: quarter_sine = 9'd450;
        8'd176: quarter_sine = 9'd451;
        8'd177: quarter_sine = 9'd453;
        8'd178: quarter_sine = 9'd454;
        8'd179: quarter_sine = 9'd456;
        8'd180: quarter_sine = 9'd457;
        8'd181: quarter_sine = 9'd459;
        8'd182: quarter_sine = 9'd460;
        8'd183: quarter_sine = 9'd461;
        8'd184: quarter_sine = 9'd463;
        8'd185: quarter_sine = 9'd464;
        8'd186: quarter_sine = 9'd465;
        8'd187: quarter_sine = 9'd467;
        8'd188: quarter_sine = 9'd468;
        8'd189: quarter_sine = 9'd469;
        8'd190: quarter_sine = 9'd470;
        8'd191: quarter_sine = 9'd472;
        8'd192: quarter_sine = 9'd473;
        8'd193: quarter_sine = 9'd474;
        8'd194: quarter_sine = 9'd475;
        8'd195: quarter_sine = 9'd476;
        8'd196: quarter_sine = 9'd477;
        8'd197: quarter_sine = 9'd478;
        8'd198: quarter_sine = 9'd480;
        8'd199: quarter_sine = 9'd481;
        8'd200: quarter_sine = 9'd482;
        8'd201: quarter_sine = 9'd483;
        8'd202: quarter_sine = 9'd484;
        8'd203: quarter_sine = 9'd485;
        8'd204: quarter_sine = 9'd486;
        8'd205: quarter_sine = 9'd487;
        8'd206: quarter_sine = 9'd488;
        8'd207: quarter_sine = 9'd489;
        8'd208: quarter_sine = 9'd489;
        8'd209: quarter_sine = 9'd490;
        8'd210: quarter_sine = 9'd491;
        8'd211: quarter_sine = 9'd492;
        8'd212: quarter_sine = 9'd493;
        8'd213: quarter_sine = 9'd494;
        8'd214: quarter_sine = 9'd495;
        8'd215: quarter_sine = 9'd495;
        8'd216: quarter_sine = 9'd496;
        8'd217: quarter_sine = 9'd497;
        8'd218: quarter_sine = 9'd498;
        8'd219: quarter_sine = 9'd498;
        8'd220: quarter_sine = 9'd499;
        8'd221: quarter_sine = 9'd500;
        8'd222: quarter_sine = 9'd500;
        8'd223: quarter_sine = 9'd501;
        8'd224: quarter_sine = 9'd501;
        8'd225: quarter_sine = 9'd502;
        8'd226: quarter_sine = 9'd503;
        8'd227: quarter_sine = 9'd503;
        8'd228: quarter_sine = 9'd504;
        8'd229: quarter_sine = 9'd504;
        8'd230: quarter_sine = 9'd505;
        8'd231: quarter_sine = 9'd505;
        8'd232: quarter_sine = 9'd506;
        8'd233: quarter_sine = 9'd506;
        8'd234: quarter_sine = 9'd507;
        8'd235: quarter_sine = 9'd507;
        8'd236: quarter_sine = 9'd507;
        8'd237: quarter_sine = 9'd508;
        8'd238: quarter_sine = 9'd508;
        8'd239: quarter_sine = 9'd508;
        8'd240: quarter_sine = 9'd509;
        8'd241: quarter_sine = 9'd509;
        8'd242: quarter_sine = 9'd509;
        8'd243: quarter_sine = 9'd509;
        8'd244: quarter_sine = 9'd510;
        8'd245: quarter_sine = 9'd510;
        8'd246: quarter_sine = 9'd510;
        8'd247: quarter_sine = 9'd510;
        8'd248: quarter_sine = 9'd510;
        8'd249: quarter_sine = 9'd511;
        8'd250: quarter_sine = 9'd511;
        8'd251: quarter_sine = 9'd511;
        8'd252: quarter_sine = 9'd511;
        8'd253: quarter_sine = 9'd511;
        8'd254: quarter_sine = 9'd511;
        8'd255: quarter_sine = 9'd511;
        default: quarter_sine = 9'd0;
      endcase
    end
  endfunction

  function signed [GB_DUMP_W-1:0] dump_add;
    input signed [GB_DUMP_W-1:0] sum;
    input signed [MIX_W-1:0] sample;
    reg signed [GB_DUMP_W:0] wide;
    begin
      wide = {sum[GB_DUMP_W-1], sum} + {{(GB_DUMP_W + 1 - MIX_W) {sample[MIX_W-1]}}, sample};
      if (wide > DUMP_MAX) dump_add = DUMP_MAX[GB_DUMP_W-1:0];
      else if (wide < DUMP_MIN) dump_add = DUMP_MIN[GB_DUMP_W-1:0];
      else dump_add = wide[GB_DUMP_W-1:0];
    end
  endfunction

  // Doppler word and phase accumulators
  localparam CYCLES_W = GB_DPHASE_W - GB_NCO_W;
  reg [GB_DOP_W-1:0] ddc_dop_word;
  reg [GB_NCO_W-1:0] ddc_phase;
  reg [GB_NCO_W-1:0] ddc_dop_frac;
  wire ddc_fqa_write = fqa_dop_add_valid && (seq_dop_owner == GB_DOP_OWN_FQA);
  wire ddc_loop_write = loop_dop_wr_valid && (seq_dop_owner == GB_DOP_OWN_LOOP);
  wire ddc_weak_write = weak_dop_set_valid && (seq_dop_owner == GB_DOP_OWN_WEAK);

  // Whole cycles of the Doppler phase, voted
  wire [CYCLES_W-1:0] ddc_dop_cycles;
  wire [GB_NCO_W:0] ddc_dop_frac_sum = {1'b0, ddc_dop_frac} + {1'b0, ddc_dop_word};
  wire [CYCLES_W-1:0] ddc_dop_cycles_step = ddc_dop_cycles +
      {CYCLES_W{ddc_dop_word[GB_DOP_W-1]}} + {{(CYCLES_W - 1) {1'b0}}, ddc_dop_frac_sum[GB_NCO_W]};
  wire [CYCLES_W-1:0] ddc_dop_cycles_next = reg_srst ? {CYCLES_W{1'b0}} : ddc_dop_cycles_step;

  gb_vote_reg #(
      .W(CYCLES_W)
  ) u_ddc_dop_cycles (
      .clk  (clk),
      .rst_n(rst_n),
      .next (ddc_dop_cycles_next),
      .q    (ddc_dop_cycles)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_dop_word <= {GB_DOP_W{1'b0}};
      ddc_phase <= {GB_NCO_W{1'b0}};
      ddc_dop_frac <= {GB_NCO_W{1'b0}};
    end else if (reg_srst) begin
      ddc_dop_word <= {GB_DOP_W{1'b0}};
      ddc_phase <= {GB_NCO_W{1'b0}};
      ddc_dop_frac <= {GB_NCO_W{1'b0}};
    end else begin
      if (seq_dop_set_valid) ddc_dop_word <= seq_dop_set_word;
      else if (ddc_fqa_write) ddc_dop_word <= ddc_dop_word + fqa_dop_delta;
      else if (ddc_loop_write) ddc_dop_word <= loop_dop_word;
      else if (ddc_weak_write) ddc_dop_word <= weak_dop_set_word;
      ddc_phase <= ddc_phase + reg_if_fcw + ddc_dop_word;
      ddc_dop_frac <= ddc_dop_frac_sum[GB_NCO_W-1:0];
    end
  end

  assign ddc_doppler_fcw = ddc_dop_word;
  assign ddc_dop_phase   = {ddc_dop_cycles, ddc_dop_frac};

  // Table addresses
  reg signed [GB_ADC_W-1:0] ddc_x_s1;
  reg [7:0] ddc_sin_addr_s1;
  reg [7:0] ddc_cos_addr_s1;
  reg ddc_sin_neg_s1;
  reg ddc_cos_neg_s1;
  reg [GRIDS-1:0] ddc_stb_s1;
  wire [1:0] ddc_quadrant = ddc_phase[GB_NCO_W-1-:2];
  wire [7:0] ddc_address = ddc_phase[GB_NCO_W-3-:8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_x_s1 <= {GB_ADC_W{1'b0}};
      ddc_sin_addr_s1 <= 8'd0;
      ddc_cos_addr_s1 <= 8'd0;
      ddc_sin_neg_s1 <= 1'b0;
      ddc_cos_neg_s1 <= 1'b0;
      ddc_stb_s1 <= {GRIDS{1'b0}};
    end else if (reg_srst) begin
      ddc_x_s1 <= {GB_ADC_W{1'b0}};
      ddc_sin_addr_s1 <= 8'd0;
      ddc_cos_addr_s1 <= 8'd0;
      ddc_sin_neg_s1 <= 1'b0;
      ddc_cos_neg_s1 <= 1'b0;
      ddc_stb_s1 <= {GRIDS{1'b0}};
    end else begin
      ddc_x_s1 <= adc_data;
      ddc_sin_addr_s1 <= ddc_quadrant[0] ? ~ddc_address : ddc_address;
      ddc_cos_addr_s1 <= ddc_quadrant[0] ? ddc_address : ~ddc_address;
      // the Q product takes -sin, so its sign flips in the upper half turn
      ddc_sin_neg_s1 <= ~ddc_quadrant[1];
      ddc_cos_neg_s1 <= ddc_quadrant[1] ^ ddc_quadrant[0];
      ddc_stb_s1 <= {trk_late_stb, trk_prompt_stb, trk_early_stb};
    end
  end

  // Table lookup
  reg signed [GB_ADC_W-1:0] ddc_x_s2;
  reg signed [TRIG_W-1:0] ddc_nsin_s2;
  reg signed [TRIG_W-1:0] ddc_cos_s2;
  reg [GRIDS-1:0] ddc_stb_s2;
  wire [TRIG_W-1:0] ddc_sin_mag = {1'b0, quarter_sine(ddc_sin_addr_s1)};
  wire [TRIG_W-1:0] ddc_cos_mag = {1'b0, quarter_sine(ddc_cos_addr_s1)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_x_s2 <= {GB_ADC_W{1'b0}};
      ddc_nsin_s2 <= {TRIG_W{1'b0}};
      ddc_cos_s2 <= {TRIG_W{1'b0}};
      ddc_stb_s2 <= {GRIDS{1'b0}};
    end else if (reg_srst) begin
      ddc_x_s2 <= {GB_ADC_W{1'b0}};
      ddc_nsin_s2 <= {TRIG_W{1'b0}};
      ddc_cos_s2 <= {TRIG_W{1'b0}};
      ddc_stb_s2 <= {GRIDS{1'b0}};
    end else begin
      ddc_x_s2 <= ddc_x_s1;
      ddc_nsin_s2 <= ddc_sin_neg_s1 ? -ddc_sin_mag : ddc_sin_mag;
      ddc_cos_s2 <= ddc_cos_neg_s1 ? -ddc_cos_mag : ddc_cos_mag;
      ddc_stb_s2 <= ddc_stb_s1;
    end
  end

  // Mixer
  reg signed [MIX_W-1:0] ddc_mix_i_s3;
  reg signed [MIX_W-1:0] ddc_mix_q_s3;
  reg [GRIDS-1:0] ddc_stb_s3;
  wire signed [PROD_W-1:0] ddc_prod_i = ddc_x_s2 * ddc_cos_s2;
  wire signed [PROD_W-1:0] ddc_prod_q = ddc_x_s2 * ddc_nsin_s2;
  // The rounding drops the low bits, and the top bit is a copy of the sign.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [PROD_W-1:0] ddc_round_i = ddc_prod_i + 20'sd32;
  wire signed [PROD_W-1:0] ddc_round_q = ddc_prod_q + 20'sd32;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_mix_i_s3 <= {MIX_W{1'b0}};
      ddc_mix_q_s3 <= {MIX_W{1'b0}};
      ddc_stb_s3   <= {GRIDS{1'b0}};
    end else if (reg_srst) begin
      ddc_mix_i_s3 <= {MIX_W{1'b0}};
      ddc_mix_q_s3 <= {MIX_W{1'b0}};
      ddc_stb_s3   <= {GRIDS{1'b0}};
    end else begin
      ddc_mix_i_s3 <= ddc_round_i[MIX_SHIFT+:MIX_W];
      ddc_mix_q_s3 <= ddc_round_q[MIX_SHIFT+:MIX_W];
      ddc_stb_s3   <= ddc_stb_s2;
    end
  end

  // Chip integrate-and-dump
  reg signed [GB_DUMP_W-1:0] ddc_acc_i[0:GRIDS-1];
  reg signed [GB_DUMP_W-1:0] ddc_acc_q[0:GRIDS-1];
  reg signed [GB_DUMP_W-1:0] ddc_dump_i[0:GRIDS-1];
  reg signed [GB_DUMP_W-1:0] ddc_dump_q[0:GRIDS-1];
  reg [GRIDS-1:0] ddc_dump_valid;

  genvar grid;
  generate
    for (grid = 0; grid < GRIDS; grid = grid + 1) begin : g_grid
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ddc_acc_i[grid] <= {GB_DUMP_W{1'b0}};
          ddc_acc_q[grid] <= {GB_DUMP_W{1'b0}};
          ddc_dump_i[grid] <= {GB_DUMP_W{1'b0}};
          ddc_dump_q[grid] <= {GB_DUMP_W{1'b0}};
          ddc_dump_valid[grid] <= 1'b0;
        end else if (reg_srst) begin
          ddc_acc_i[grid] <= {GB_DUMP_W{1'b0}};
          ddc_acc_q[grid] <= {GB_DUMP_W{1'b0}};
          ddc_dump_i[grid] <= {GB_DUMP_W{1'b0}};
          ddc_dump_q[grid] <= {GB_DUMP_W{1'b0}};
          ddc_dump_valid[grid] <= 1'b0;
        end else begin
          ddc_dump_valid[grid] <= ddc_stb_s3[grid];
          if (ddc_stb_s3[grid]) begin
            ddc_dump_i[grid] <= ddc_acc_i[grid];
            ddc_dump_q[grid] <= ddc_acc_q[grid];
            ddc_acc_i[grid]  <= {{(GB_DUMP_W - MIX_W) {ddc_mix_i_s3[MIX_W-1]}}, ddc_mix_i_s3};
            ddc_acc_q[grid]  <= {{(GB_DUMP_W - MIX_W) {ddc_mix_q_s3[MIX_W-1]}}, ddc_mix_q_s3};
          end else begin
            ddc_acc_i[grid] <= dump_add(ddc_acc_i[grid], ddc_mix_i_s3);
            ddc_acc_q[grid] <= dump_add(ddc_acc_q[grid], ddc_mix_q_s3);
          end
        end
      end
    end
  endgenerate

  assign ddc_early_valid = ddc_dump_valid[0];
  assign ddc_early_i = ddc_dump_i[0];
  assign ddc_early_q = ddc_dump_q[0];
  assign ddc_prompt_valid = ddc_dump_valid[1];
  assign ddc_prompt_i = ddc_dump_i[1];
  assign ddc_prompt_q = ddc_dump_q[1];
  assign ddc_late_valid = ddc_dump_valid[2];
  assign ddc_late_i = ddc_dump_i[2];
  assign ddc_late_q = ddc_dump_q[2];

  // CIC and half-band frequency path
  gb_ddc_freq #(
      .MIX_W(MIX_W)
  ) u_freq (
      .clk(clk),
      .rst_n(rst_n),
      .reg_srst(reg_srst),
      .ddc_mix_i_s3(ddc_mix_i_s3),
      .ddc_mix_q_s3(ddc_mix_q_s3),
      .ddc_fq_valid(ddc_fq_valid),
      .ddc_fq_i(ddc_fq_i),
      .ddc_fq_q(ddc_fq_q)
  );

endmodule
