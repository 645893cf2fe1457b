// Return-link carrier. The phase steps by C + sign*M*D/N a sample, where D is
// the Doppler word of the followed receive channel, so in coherent mode the
// downlink carrier follows the uplink by the turnaround ratio M/N. A serial
// engine divides each new word once, the remainder rides in a residue and an
// error sum collects what is not yet divided, so nothing drifts. The DAC pair
// is the modulator's chip level on a cosine and sine of the phase.
module gb_tx_carrier #(
    parameter NCH = 2,
    parameter PHASE_W = 32,
    parameter WORD_W = 32,
    parameter SUM_W = 40,
    parameter RATIO_W = 12,
    parameter REFRESH_W = 16
) (
    input wire clk,
    input wire rst_n,
    input wire reg_tx_srst,
    input wire [10:0] reg_tx_amp,
    input wire tx_chip_on,
    input wire tx_chip_neg,
    input wire reg_coh_en,
    input wire reg_coh_sign,
    input wire reg_coh_ch,
    input wire [RATIO_W-1:0] reg_coh_m,
    input wire [RATIO_W-1:0] reg_coh_n,
    input wire [RATIO_W-1:0] reg_coh_cnum,
    input wire [PHASE_W-1:0] reg_coh_cword,
    input wire reg_coh_en_shadow,
    input wire reg_coh_sign_shadow,
    input wire reg_coh_ch_shadow,
    input wire [RATIO_W-1:0] reg_coh_m_shadow,
    input wire [RATIO_W-1:0] reg_coh_n_shadow,
    input wire [RATIO_W-1:0] reg_coh_cnum_shadow,
    input wire reg_coh_pending,
    input wire [WORD_W*NCH-1:0] ch_doppler_fcw,
    input wire [NCH-1:0] ch_track,
    input wire [NCH-1:0] ch_carr_lock,
    output wire car_apply,
    output wire [11:0] dac_i,
    output wire [11:0] dac_q,
    output wire [PHASE_W-1:0] car_phase,
    output wire [RATIO_W-1:0] car_residue,
    output wire [WORD_W-1:0] car_src_word,
    output wire car_follow,
    output wire car_hold,
    output wire car_pending,
    output wire car_n_zero,
    output wire car_illegal
);

  // Job kinds, one-hot in car_kind_q
  localparam KIND_W = 4;
  localparam KIND_COMMIT = 0;
  localparam KIND_COMPARE = 1;
  localparam KIND_REPAY = 2;
  localparam KIND_REFRESH = 3;

  // Job counter, 0 while free and LOAD_COUNT in the load cycle
  localparam LOAD_COUNT = RATIO_W + SUM_W + 1;
  localparam COUNT_W = $clog2(LOAD_COUNT + 1);
  localparam [COUNT_W-1:0] COUNT_LOAD = LOAD_COUNT[COUNT_W-1:0];

  localparam AMP_W = 11;
  localparam TABLE_W = 9;
  localparam PROD_W = AMP_W + TABLE_W;
  localparam DAC_W = 12;
  localparam ANGLE_W = 8;
  localparam STEP_W = RATIO_W + 2;

  function [TABLE_W-1:0] quarter_sine;
    input [ANGLE_W-1:0] address;
    begin
      case (address)
        8'd0: quarter_sine = 9'd0;
        8'd1: quarter_sine = 9'd3;
        8'd2: quarter_sine = 9'd6;
        8'd3: quarter_sine = 9'd9;
        8'd4: quarter_sine = 9'd13;
        8'd5: quarter_sine = 9'd16;
        8'd6: quarter_sine = 9'd19;
        8'd7: quarter_sine = 9'd22;
        8'd8: quarter_sine = 9'd25;
        8'd9: quarter_sine = 9'd28;
        8'd10: quarter_sine = 9'd31;
        8'd11: quarter_sine = 9'd35;
        8'd12: quarter_sine = 9'd38;
        8'd13: quarter_sine = 9'd41;
        8'd14: quarter_sine = 9'd44;
        8'd15: quarter_sine = 9'd47;
        8'd16: quarter_sine = 9'd50;
        8'd17: quarter_sine = 9'd53;
        8'd18: quarter_sine = 9'd56;
        8'd19: quarter_sine = 9'd60;
        8'd20: quarter_sine = 9'd63;
        8'd21: quarter_sine = 9'd66;
        8'd22: quarter_sine = 9'd69;
        8'd23: quarter_sine = 9'd72;
        8'd24: quarter_sine = 9'd75;
        8'd25: quarter_sine = 9'd78;
        8'd26: quarter_sine = 9'd81;
        8'd27: quarter_sine = 9'd84;
        8'd28: quarter_sine = 9'd88;
        8'd29: quarter_sine = 9'd91;
        8'd30: quarter_sine = 9'd94;
        8'd31: quarter_sine = 9'd97;
        8'd32: quarter_sine = 9'd100;
        8'd33: quarter_sine = 9'd103;
        8'd34: quarter_sine = 9'd106;
        8'd35: quarter_sine = 9'd109;
        8'd36: quarter_sine = 9'd112;
        8'd37: quarter_sine = 9'd115;
        8'd38: quarter_sine = 9'd118;
        8'd39: quarter_sine = 9'd121;
        8'd40: quarter_sine = 9'd124;
        8'd41: quarter_sine = 9'd127;
        8'd42: quarter_sine = 9'd130;
        8'd43: quarter_sine = 9'd134;
        8'd44: quarter_sine = 9'd137;
        8'd45: quarter_sine = 9'd140;
        8'd46: quarter_sine = 9'd143;
        8'd47: quarter_sine = 9'd146;
        8'd48: quarter_sine = 9'd149;
        8'd49: quarter_sine = 9'd152;
        8'd50: quarter_sine = 9'd155;
        8'd51: quarter_sine = 9'd158;
        8'd52: quarter_sine = 9'd161;
        8'd53: quarter_sine = 9'd164;
        8'd54: quarter_sine = 9'd167;
        8'd55: quarter_sine = 9'd170;
        8'd56: quarter_sine = 9'd172;
        8'd57: quarter_sine = 9'd175;
        8'd58: quarter_sine = 9'd178;
        8'd59: quarter_sine = 9'd181;
        8'd60: quarter_sine = 9'd184;
        8'd61: quarter_sine = 9'd187;
        8'd62: quarter_sine = 9'd190;
        8'd63: quarter_sine = 9'd193;
        8'd64: quarter_sine = 9'd196;
        8'd65: quarter_sine = 9'd199;
        8'd66: quarter_sine = 9'd202;
        8'd67: quarter_sine = 9'd205;
        8'd68: quarter_sine = 9'd207;
        8'd69: quarter_sine = 9'd210;
        8'd70: quarter_sine = 9'd213;
        8'd71: quarter_sine = 9'd216;
        8'd72: quarter_sine = 9'd219;
        8'd73: quarter_sine = 9'd222;
        8'd74: quarter_sine = 9'd225;
        8'd75: quarter_sine = 9'd227;
        8'd76: quarter_sine = 9'd230;
        8'd77: quarter_sine = 9'd233;
        8'd78: quarter_sine = 9'd236;
        8'd79: quarter_sine = 9'd239;
        8'd80: quarter_sine = 9'd241;
        8'd81: quarter_sine = 9'd244;
        8'd82: quarter_sine = 9'd247;
        8'd83: quarter_sine = 9'd250;
        8'd84: quarter_sine = 9'd252;
        8'd85: quarter_sine = 9'd255;
        8'd86: quarter_sine = 9'd258;
        8'd87: quarter_sine = 9'd261;
        8'd88: quarter_sine = 9'd263;
        8'd89: quarter_sine = 9'd266;
        8'd90: quarter_sine = 9'd269;
        8'd91: quarter_sine = 9'd271;
        8'd92: quarter_sine = 9'd274;
        8'd93: quarter_sine = 9'd277;
        8'd94: quarter_sine = 9'd279;
        8'd95: quarter_sine = 9'd282;
        8'd96: quarter_sine = 9'd284;
        8'd97: quarter_sine = 9'd287;
        8'd98: quarter_sine = 9'd290;
        8'd99: quarter_sine = 9'd292;
        8'd100: quarter_sine = 9'd295;
        8'd101: quarter_sine = 9'd297;
        8'd102: quarter_sine = 9'd300;
        8'd103: quarter_sine = 9'd302;
        8'd104: quarter_sine = 9'd305;
        8'd105: quarter_sine = 9'd308;
        8'd106: quarter_sine = 9'd310;
        8'd107: quarter_sine = 9'd313;
        8'd108: quarter_sine = 9'd315;
        8'd109: quarter_sine = 9'd317;
        8'd110: quarter_sine = 9'd320;
        8'd111: quarter_sine = 9'd322;
        8'd112: quarter_sine = 9'd325;
        8'd113: quarter_sine = 9'd327;
        8'd114: quarter_sine = 9'd330;
        8'd115: quarter_sine = 9'd332;
        8'd116: quarter_sine = 9'd334;
        8'd117: quarter_sine = 9'd337;
        8'd118: quarter_sine = 9'd339;
        8'd119: quarter_sine = 9'd342;
        8'd120: quarter_sine = 9'd344;
        8'd121: quarter_sine = 9'd346;
        8'd122: quarter_sine = 9'd348;
        8'd123: quarter_sine = 9'd351;
        8'd124: quarter_sine = 9'd353;
        8'd125: quarter_sine = 9'd355;
        8'd126: quarter_sine = 9'd358;
        8'd127: quarter_sine = 9'd360;
        8'd128: quarter_sine = 9'd362;
        8'd129: quarter_sine = 9'd364;
        8'd130: quarter_sine = 9'd366;
        8'd131: quarter_sine = 9'd369;
        8'd132: quarter_sine = 9'd371;
        8'd133: quarter_sine = 9'd373;
        8'd134: quarter_sine = 9'd375;
        8'd135: quarter_sine = 9'd377;
        8'd136: quarter_sine = 9'd379;
        8'd137: quarter_sine = 9'd381;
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
        8'd150: quarter_sine = 9'd407;
        8'd151: quarter_sine = 9'd409;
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
        8'd167: quarter_sine = 9'd438;
        8'd168: quarter_sine = 9'd439;
        8'd169: quarter_sine = 9'd441;
        8'd170: quarter_sine = 9'd442;
        8'd171: quarter_sine = 9'd444;
        8'd172: quarter_sine = 9'd445;
        8'd173: quarter_sine = 9'd447;
        8'd174: quarter_sine = 9'd449;
        8'd175: quarter_sine = 9'd450;
        8'd176: quarter_sine = 9'd452;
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
        8'd190: quarter_sine = 9'd471;
        8'd191: quarter_sine = 9'd472;
        8'd192: quarter_sine = 9'd473;
        8'd193: quarter_sine = 9'd474;
        8'd194: quarter_sine = 9'd475;
        8'd195: quarter_sine = 9'd477;
        8'd196: quarter_sine = 9'd478;
        8'd197: quarter_sine = 9'd479;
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
        8'd208: quarter_sine = 9'd490;
        8'd209: quarter_sine = 9'd491;
        8'd210: quarter_sine = 9'd492;
        8'd211: quarter_sine = 9'd493;
        8'd212: quarter_sine = 9'd493;
        8'd213: quarter_sine = 9'd494;
        8'd214: quarter_sine = 9'd495;
        8'd215: quarter_sine = 9'd496;
        8'd216: quarter_sine = 9'd497;
        8'd217: quarter_sine = 9'd497;
        8'd218: quarter_sine = 9'd498;
        8'd219: quarter_sine = 9'd499;
        8'd220: quarter_sine = 9'd500;
        8'd221: quarter_sine = 9'd500;
        8'd222: quarter_sine = 9'd501;
        8'd223: quarter_sine = 9'd502;
        8'd224: quarter_sine = 9'd502;
        8'd225: quarter_sine = 9'd503;
        8'd226: quarter_sine = 9'd503;
        8'd227: quarter_sine = 9'd504;
        8'd228: quarter_sine = 9'd504;
        8'd229: quarter_sine = 9'd505;
        8'd230: quarter_sine = 9'd505;
        8'd231: quarter_sine = 9'd506;
        8'd232: quarter_sine = 9'd506;
        8'd233: quarter_sine = 9'd507;
        8'd234: quarter_sine = 9'd507;
        8'd235: quarter_sine = 9'd508;
        8'd236: quarter_sine = 9'd508;
        8'd237: quarter_sine = 9'd509;
        8'd238: quarter_sine = 9'd509;
        8'd239: quarter_sine = 9'd509;
        8'd240: quarter_sine = 9'd510;
        8'd241: quarter_sine = 9'd510;
        8'd242: quarter_sine = 9'd510;
        8'd243: quarter_sine = 9'd510;
        8'd244: quarter_sine = 9'd511;
        8'd245: quarter_sine = 9'd511;
        8'd246: quarter_sine = 9'd511;
        8'd247: quarter_sine = 9'd511;
        8'd248: quarter_sine = 9'd511;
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

  // Doppler word, track and lock of one channel
  function [WORD_W-1:0] channel_word;
    input [WORD_W*NCH-1:0] words;
    input select;
    integer c;
    begin
      channel_word = words[WORD_W-1:0];
      for (c = 1; c < NCH; c = c + 1) if (select == c[0]) channel_word = words[WORD_W*c+:WORD_W];
    end
  endfunction

  function channel_locked;
    input [NCH-1:0] track;
    input [NCH-1:0] lock;
    input select;
    integer c;
    begin
      channel_locked = track[0] && lock[0];
      for (c = 1; c < NCH; c = c + 1) if (select == c[0]) channel_locked = track[c] && lock[c];
    end
  endfunction

  // Registers named for the upset tests and synthesis
  reg [WORD_W-1:0] car_div_q;
  reg [SUM_W-1:0] car_sum_q;
  reg [PHASE_W-1:0] car_quot_q;
  reg [RATIO_W-1:0] car_rem_q;
  reg [PHASE_W-1:0] car_phase_q;
  reg [RATIO_W-1:0] car_residue_q;
  reg [COUNT_W-1:0] car_count_q;
  reg [KIND_W-1:0] car_kind_q;
  reg [REFRESH_W-1:0] car_refresh_count_q;
  reg car_refresh_q;
  wire [WORD_W-1:0] car_src;

  wire car_run = !reg_tx_srst;
  wire car_n_on = reg_coh_n != {RATIO_W{1'b0}};

  // Followed word
  wire car_follow_now = car_run && reg_coh_en && channel_locked(ch_track, ch_carr_lock, reg_coh_ch);
  wire [WORD_W-1:0] car_ch_word = channel_word(ch_doppler_fcw, reg_coh_ch);

  // Engine state check
  wire car_free = (car_kind_q == {KIND_W{1'b0}}) && (car_count_q == {COUNT_W{1'b0}});
  wire car_kind_one = (car_kind_q != {KIND_W{1'b0}}) &&
      ((car_kind_q & (car_kind_q - {{(KIND_W - 1) {1'b0}}, 1'b1})) == {KIND_W{1'b0}});
  wire car_count_busy = (car_count_q != {COUNT_W{1'b0}}) && (car_count_q <= COUNT_LOAD);
  wire car_state_bad = !car_free && !(car_kind_one && car_count_busy);

  // Job selection, in priority order
  wire car_want_commit = reg_coh_pending;
  wire car_want_compare = car_n_on && (car_src != car_div_q);
  wire car_want_repay = car_n_on && (car_sum_q != {SUM_W{1'b0}});
  wire car_want_refresh = car_n_on && car_refresh_q;
  wire car_start = car_run && car_free &&
      (car_want_commit || car_want_compare || car_want_repay || car_want_refresh);
  reg [KIND_W-1:0] car_start_kind;

  always @(*) begin
    car_start_kind = {KIND_W{1'b0}};
    if (car_want_commit) car_start_kind[KIND_COMMIT] = 1'b1;
    else if (car_want_compare) car_start_kind[KIND_COMPARE] = 1'b1;
    else if (car_want_repay) car_start_kind[KIND_REPAY] = 1'b1;
    else car_start_kind[KIND_REFRESH] = 1'b1;
  end

  wire car_load = car_run && car_kind_one && (car_count_q == COUNT_LOAD);
  wire car_commit_load = car_load && car_kind_q[KIND_COMMIT];

  // Operands: a commit job divides its word by the shadow ratio and repays
  // the error sum under the active one.
  wire car_new_locked = channel_locked(ch_track, ch_carr_lock, reg_coh_ch_shadow);
  wire [WORD_W-1:0] car_shadow_word = channel_word(ch_doppler_fcw, reg_coh_ch_shadow);
  wire [WORD_W-1:0] car_new_word = !reg_coh_en_shadow ? {WORD_W{1'b0}} :
      car_new_locked ? car_shadow_word : car_src;
  wire [WORD_W-1:0] car_job_word_in = car_want_commit ? car_new_word : car_src;
  wire [RATIO_W-1:0] car_job_m = car_want_commit ? reg_coh_m_shadow : reg_coh_m;
  wire [RATIO_W-1:0] car_job_n = car_want_commit ? reg_coh_n_shadow : reg_coh_n;
  wire [RATIO_W-1:0] car_job_k = car_want_commit ? reg_coh_cnum_shadow : reg_coh_cnum;
  wire car_job_neg = car_want_commit ? reg_coh_sign_shadow : reg_coh_sign;

  wire [WORD_W-1:0] car_job_word;
  wire [SUM_W-1:0] car_job_sum;
  wire [PHASE_W-1:0] car_job_quot;
  wire [RATIO_W-1:0] car_job_rem;
  wire [PHASE_W-1:0] car_repay_quot;
  wire [RATIO_W-1:0] car_repay_rem;

  gb_tx_muldiv #(
      .PHASE_W(PHASE_W),
      .WORD_W (WORD_W),
      .SUM_W  (SUM_W),
      .RATIO_W(RATIO_W),
      .COUNT_W(COUNT_W)
  ) u_muldiv (
      .clk(clk),
      .rst_n(rst_n),
      .job_start(car_start),
      .job_count(car_count_q),
      .job_word_in(car_job_word_in),
      .job_sum_in(car_sum_q),
      .job_word_m(car_job_m),
      .job_word_n(car_job_n),
      .job_word_k(car_job_k),
      .job_word_neg(car_job_neg),
      .job_sum_m(reg_coh_m),
      .job_sum_n(reg_coh_n),
      .job_sum_neg(reg_coh_sign),
      .job_word(car_job_word),
      .job_sum(car_job_sum),
      .job_quot(car_job_quot),
      .job_rem(car_job_rem),
      .job_repay_quot(car_repay_quot),
      .job_repay_rem(car_repay_rem)
  );

  // Job control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_count_q <= {COUNT_W{1'b0}};
      car_kind_q <= {KIND_W{1'b0}};
      car_refresh_count_q <= {REFRESH_W{1'b0}};
      car_refresh_q <= 1'b1;
    end else if (!car_run) begin
      car_count_q <= {COUNT_W{1'b0}};
      car_kind_q <= {KIND_W{1'b0}};
      car_refresh_count_q <= {REFRESH_W{1'b0}};
      car_refresh_q <= 1'b1;
    end else begin
      car_refresh_count_q <= car_refresh_count_q + {{(REFRESH_W - 1) {1'b0}}, 1'b1};
      if (car_refresh_count_q == {REFRESH_W{1'b1}}) car_refresh_q <= 1'b1;
      else if (car_start) car_refresh_q <= 1'b0;

      if (car_state_bad || car_load) begin
        car_count_q <= {COUNT_W{1'b0}};
        car_kind_q  <= {KIND_W{1'b0}};
      end else if (car_start) begin
        car_count_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        car_kind_q  <= car_start_kind;
      end else if (!car_free) begin
        car_count_q <= car_count_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // Followed word, three copies
  wire [WORD_W-1:0] car_src_next = !car_run ? {WORD_W{1'b0}} :
      car_commit_load ? car_job_word : !reg_coh_en ? {WORD_W{1'b0}} :
      car_follow_now ? car_ch_word : car_src;

  gb_vote_reg #(
      .W(WORD_W)
  ) u_car_src (
      .clk  (clk),
      .rst_n(rst_n),
      .next (car_src_next),
      .q    (car_src)
  );

  // Error sum, divided word and the job results
  wire [SUM_W-1:0] car_src_wide = {{(SUM_W - WORD_W) {car_src[WORD_W-1]}}, car_src};
  wire [SUM_W-1:0] car_div_wide = {{(SUM_W - WORD_W) {car_div_q[WORD_W-1]}}, car_div_q};
  wire [SUM_W-1:0] car_take = car_load ? car_job_sum : {SUM_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_div_q  <= {WORD_W{1'b0}};
      car_sum_q  <= {SUM_W{1'b0}};
      car_quot_q <= {PHASE_W{1'b0}};
      car_rem_q  <= {RATIO_W{1'b0}};
    end else if (!car_run) begin
      car_div_q  <= {WORD_W{1'b0}};
      car_sum_q  <= {SUM_W{1'b0}};
      car_quot_q <= {PHASE_W{1'b0}};
      car_rem_q  <= {RATIO_W{1'b0}};
    end else begin
      if (car_load) begin
        car_div_q  <= car_job_word;
        car_quot_q <= car_job_quot;
        car_rem_q  <= car_job_rem;
      end else if (!car_n_on) begin
        car_div_q <= car_src;
      end

      if (!car_n_on) car_sum_q <= {SUM_W{1'b0}};
      else car_sum_q <= car_sum_q + car_src_wide - car_div_wide - car_take;
    end
  end

  // Phase and residue. The residue takes the remainder and the repayment,
  // and each N it passes is a carry into the phase.
  wire [PHASE_W-1:0] car_quot_on = car_n_on ? car_quot_q : {PHASE_W{1'b0}};
  wire [PHASE_W-1:0] car_repay_on = (car_n_on && car_load) ? car_repay_quot : {PHASE_W{1'b0}};
  wire [RATIO_W-1:0] car_rem_on = car_n_on ? car_rem_q : {RATIO_W{1'b0}};
  wire [RATIO_W-1:0] car_repay_rem_on = (car_n_on && car_load) ? car_repay_rem : {RATIO_W{1'b0}};
  wire [STEP_W-1:0] car_n_wide = {2'b00, reg_coh_n};
  wire [STEP_W-1:0] car_res_sum = {2'b00, car_residue_q} + {2'b00, car_rem_on} +
      {2'b00, car_repay_rem_on};
  wire car_carry2 = car_n_on && (car_res_sum >= (car_n_wide << 1));
  wire car_carry1 = car_n_on && !car_carry2 && (car_res_sum >= car_n_wide);
  wire [RATIO_W-1:0] car_n_take = car_carry2 ? reg_coh_n << 1 : car_carry1 ? reg_coh_n : {RATIO_W{1'b0}};
  wire [RATIO_W-1:0] car_res_next = car_res_sum[RATIO_W-1:0] - car_n_take;
  wire [PHASE_W-1:0] car_carry = {{(PHASE_W - 2) {1'b0}}, car_carry2, car_carry1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_phase_q   <= {PHASE_W{1'b0}};
      car_residue_q <= {RATIO_W{1'b0}};
    end else if (!car_run) begin
      car_phase_q   <= {PHASE_W{1'b0}};
      car_residue_q <= {RATIO_W{1'b0}};
    end else begin
      car_phase_q   <= car_phase_q + reg_coh_cword + car_quot_on + car_repay_on + car_carry;
      car_residue_q <= car_res_next;
    end
  end

  // Table entries of the phase, read one cycle ahead. The quadrant swaps
  // and signs the two entries, and an angle of 0 gives the full amplitude
  // for index 256, which the table does not hold.
  wire [1:0] car_quadrant = car_phase_q[PHASE_W-1-:2];
  wire [ANGLE_W-1:0] car_angle = car_phase_q[PHASE_W-3-:ANGLE_W];
  wire [ANGLE_W-1:0] car_angle_rest = -car_angle;
  wire car_angle_zero = car_angle == {ANGLE_W{1'b0}};
  wire [TABLE_W-1:0] car_entry_near = quarter_sine(car_angle);
  wire [TABLE_W-1:0] car_entry_far = quarter_sine(car_angle_rest);
  reg [TABLE_W-1:0] car_sin_entry;
  reg [TABLE_W-1:0] car_cos_entry;
  reg car_sin_full;
  reg car_cos_full;
  reg car_sin_neg;
  reg car_cos_neg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_sin_entry <= {TABLE_W{1'b0}};
      car_cos_entry <= {TABLE_W{1'b0}};
      car_sin_full  <= 1'b0;
      car_cos_full  <= 1'b1;
      car_sin_neg   <= 1'b0;
      car_cos_neg   <= 1'b0;
    end else if (!car_run) begin
      car_sin_entry <= {TABLE_W{1'b0}};
      car_cos_entry <= {TABLE_W{1'b0}};
      car_sin_full  <= 1'b0;
      car_cos_full  <= 1'b1;
      car_sin_neg   <= 1'b0;
      car_cos_neg   <= 1'b0;
    end else begin
      car_sin_entry <= car_quadrant[0] ? car_entry_far : car_entry_near;
      car_cos_entry <= car_quadrant[0] ? car_entry_near : car_entry_far;
      car_sin_full  <= car_quadrant[0] && car_angle_zero;
      car_cos_full  <= !car_quadrant[0] && car_angle_zero;
      car_sin_neg   <= car_quadrant[1];
      car_cos_neg   <= car_quadrant[1] ^ car_quadrant[0];
    end
  end

  // DAC samples
  localparam [PROD_W-1:0] ROUND_HALF = 256;
  // the low bits of the products are rounded off
  // verilator lint_off UNUSEDSIGNAL
  wire [PROD_W-1:0] car_sin_prod = reg_tx_amp * car_sin_entry + ROUND_HALF;
  wire [PROD_W-1:0] car_cos_prod = reg_tx_amp * car_cos_entry + ROUND_HALF;
  // verilator lint_on UNUSEDSIGNAL
  wire [ AMP_W-1:0] car_sin_mag = car_sin_full ? reg_tx_amp : car_sin_prod[PROD_W-1:TABLE_W];
  wire [ AMP_W-1:0] car_cos_mag = car_cos_full ? reg_tx_amp : car_cos_prod[PROD_W-1:TABLE_W];
  wire [ DAC_W-1:0] car_sin_pos = {1'b0, car_sin_mag};
  wire [ DAC_W-1:0] car_cos_pos = {1'b0, car_cos_mag};
  reg  [ DAC_W-1:0] car_dac_i;
  reg  [ DAC_W-1:0] car_dac_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      car_dac_i <= {DAC_W{1'b0}};
      car_dac_q <= {DAC_W{1'b0}};
    end else if (!car_run || !tx_chip_on) begin
      car_dac_i <= {DAC_W{1'b0}};
      car_dac_q <= {DAC_W{1'b0}};
    end else begin
      car_dac_i <= (car_cos_neg ^ tx_chip_neg) ? -car_cos_pos : car_cos_pos;
      car_dac_q <= (car_sin_neg ^ tx_chip_neg) ? -car_sin_pos : car_sin_pos;
    end
  end

  assign car_apply = car_commit_load;
  assign dac_i = car_dac_i;
  assign dac_q = car_dac_q;
  assign car_phase = car_phase_q;
  assign car_residue = car_residue_q;
  assign car_src_word = car_src;
  assign car_follow = car_follow_now;
  assign car_hold = car_run && reg_coh_en && !car_follow_now;
  assign car_pending = car_sum_q != {SUM_W{1'b0}};
  assign car_n_zero = !car_n_on;
  assign car_illegal = car_run && car_state_bad;

endmodule
