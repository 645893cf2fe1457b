// Goatsbeard-TTC register map

// each unit uses only some of these names
// verilator lint_off UNUSEDPARAM

// global block
localparam REG_ID = 12'h000;
localparam REG_BUILD = 12'h004;
localparam REG_IF_FCW = 12'h008;
localparam REG_CODE_FCW = 12'h00C;
localparam REG_IRQ_STATUS = 12'h010;
localparam REG_IRQ_ENABLE = 12'h014;
localparam REG_CH_ENABLE = 12'h018;
localparam REG_VERSION = 12'h01C;
localparam REG_DMA_CTRL = 12'h020;
localparam REG_DMA_STATUS = 12'h024;

localparam REG_ID_VALUE = 32'h4742_5454;
localparam REG_IF_FCW_RST = 32'h4A80_0000;
localparam REG_CODE_FCW_RST = 32'h0997_3333;
localparam VERSION_MINOR_LSB = 0;
localparam VERSION_MAJOR_LSB = 8;
localparam VERSION_FIELD_W = 8;
localparam REG_VERSION_VALUE = 32'h0000_0102;

// DMA rings
localparam REG_RING_BASE0 = 12'h040;
localparam REG_RING_STRIDE = 12'h010;
localparam REG_RING_BASE = 4'h0;
localparam REG_RING_SIZE = 4'h4;
localparam REG_RING_WPTR = 4'h8;
localparam REG_RING_RPTR = 4'hC;
localparam RING_CH0 = 2'd0;
localparam RING_CH1 = 2'd1;
localparam RING_MEAS = 2'd2;
localparam REG_RING_DROP0 = 12'h070;

// DMA_CTRL and DMA_STATUS fields
localparam DMA_CTRL_ENABLE = 0;
localparam DMA_CTRL_STOP = 1;
localparam DMA_STATUS_IDLE = 0;
localparam DMA_STATUS_HALT_LSB = 4;

// interrupt sources
localparam IRQ_W = 24;
localparam IRQ_CH_STRIDE = 8;
localparam IRQ_FRAME = 0;
localparam IRQ_TRACK = 1;
localparam IRQ_LOCK_LOSS = 2;
localparam IRQ_SEARCH_FAIL = 3;
localparam IRQ_HOLDOFF = 4;
localparam IRQ_DROP = 5;
localparam IRQ_RING_ERROR = 6;
localparam IRQ_SRST_DONE = 7;
localparam IRQ_MEAS = 16;
localparam IRQ_MEAS_RING_ERROR = 17;
localparam IRQ_MEAS_DROP = 18;
localparam IRQ_DMA_IDLE = 19;

// channel blocks at 0x100 and 0x200
localparam REG_CH_BASE0 = 12'h100;
localparam REG_CH_STRIDE = 12'h100;
localparam REG_CH_CTRL = 8'h00;
localparam REG_CH_STATUS = 8'h04;
localparam REG_CH_SF = 8'h08;
localparam REG_CH_SRCH = 8'h0C;
localparam REG_CH_THETA = 8'h10;
localparam REG_CH_SRCH_CODE = 8'h14;
localparam REG_CH_CODE_TAPS = 8'h18;
localparam REG_CH_CODE_INIT = 8'h1C;
localparam REG_CH_FLL = 8'h20;
localparam REG_CH_LOOP0 = 8'h24;
localparam REG_CH_LOOP1 = 8'h28;
localparam REG_CH_LOOP2 = 8'h2C;
localparam REG_CH_AGC = 8'h30;
localparam REG_CH_TRK = 8'h34;
localparam REG_CH_LIMITS = 8'h38;
localparam REG_CH_FRAME = 8'h3C;
localparam REG_CH_AOS = 8'h40;
localparam REG_CH_DOPPLER = 8'h44;
localparam REG_CH_CODE_RATE = 8'h48;
localparam REG_CH_CODE_PHASE = 8'h4C;
localparam REG_CH_SRCH_RESULT = 8'h50;
localparam REG_CH_DOP_CENTRE = 8'h54;
localparam REG_CH_AGC_GAIN = 8'h58;
localparam REG_CH_CNT_FRAMES = 8'h60;
localparam REG_CH_CNT_CRC_FAIL = 8'h64;
localparam REG_CH_CNT_HDR_FAIL = 8'h68;
localparam REG_CH_CNT_DROP_SLOT = 8'h6C;
localparam REG_CH_CNT_DROP_LOCK = 8'h70;
localparam REG_CH_CNT_DROP_FAIL = 8'h74;
localparam REG_CH_CNT_RESYNC = 8'h90;
localparam REG_CH_CNT_TC_CLTU = 8'h94;
localparam REG_CH_CNT_TC_CB_OK = 8'h98;
localparam REG_CH_CNT_TC_CB_CORR = 8'h9C;
localparam REG_CH_CNT_TC_CB_REJ = 8'hA0;
localparam REG_CH_CNT_TC_ABANDON = 8'hA4;
localparam REG_CH_CNT_TC_EMPTY = 8'hA8;

// CH_CTRL fields
localparam CH_CTRL_ENABLE = 0;
localparam CH_CTRL_SRST = 1;
localparam CH_CTRL_COMMIT = 2;
localparam CH_CTRL_ACQ_SEL_LSB = 4;
localparam CH_CTRL_ACQ_SEL_W = 2;
localparam CH_CTRL_WEAK_FALLBACK = 6;
localparam CH_CTRL_DELIVER_FAILED = 7;
localparam ACQ_SEL_LAST = 2'd0;
localparam ACQ_SEL_NSEG = 2'd1;
localparam ACQ_SEL_WEAK = 2'd2;

// CH_STATUS fields
localparam CH_STATUS_STATE_LSB = 0;
localparam CH_STATUS_SRST_ACK = 4;
localparam CH_STATUS_FREQ_LOCK = 5;
localparam CH_STATUS_CODE_LOCK = 6;
localparam CH_STATUS_CARR_LOCK = 7;
localparam CH_STATUS_COMMIT_PENDING = 8;
localparam CH_STATUS_SEARCH_FAIL = 9;
localparam CH_STATUS_SYM_LOCK = 10;
localparam CH_STATUS_FRAME_LOCK = 11;
localparam CH_STATUS_POLARITY = 12;
localparam CH_STATUS_NODE_LOCK = 13;
localparam CH_STATUS_TC_DECODE = 14;
localparam CH_STATUS_TC_INVERT = 15;

// shadowed per-channel configuration, masks and reset values
localparam REG_CH_SF_MASK = 32'h0F07_7FFF;
localparam REG_CH_SF_RST = 32'h0001_000C;
localparam SF_LSB = 0;
localparam SF_SYM_PASSES_LSB = 16;
localparam SF_SYM_PASSES_W = 3;
localparam SF_TC_MODE = 24;
localparam SF_TC_SEC = 25;
localparam SF_TC_DERAND = 26;
localparam SF_TC_START_TOL = 27;

localparam REG_CH_SRCH_MASK = 32'h00FF_FF37;
localparam REG_CH_SRCH_RST = 32'h0008_2325;
localparam SRCH_NLOG2_LSB = 0;
localparam SRCH_KLOG2_LSB = 4;
localparam SRCH_DWELLS_LSB = 8;
localparam SRCH_DWELLS_W = 4;
localparam SRCH_ACCEPT_LSB = 12;
localparam SRCH_ACCEPT_W = 4;
localparam SRCH_PASSES_LSB = 16;
localparam SRCH_PASSES_W = 8;

localparam REG_CH_THETA_MASK = 32'h0000_FFFF;
localparam REG_CH_THETA_RST = 32'd19661;

localparam REG_CH_SRCH_CODE_MASK = 32'h0000_03FF;
localparam REG_CH_SRCH_CODE_RST = 32'd0;

localparam REG_CH_CODE_TAPS_MASK = 32'h03FF_03FF;
localparam REG_CH_CODE_TAPS_RST = 32'h03A6_0204;
localparam REG_CH_CODE_INIT_MASK = 32'h03FF_03FF;
localparam REG_CH_CODE_INIT_RST = 32'h03FF_03FF;
localparam CODE_G1_LSB = 0;
localparam CODE_G2_LSB = 16;

localparam REG_CH_FLL_MASK = 32'hFFFF_FFFF;
localparam REG_CH_FLL_RST = 32'h2808_3CC0;
localparam FLL_WEIGHT_LSB = 0;
localparam FLL_WEIGHT_W = 9;
localparam FLL_PEAK_LOG2_LSB = 9;
localparam FLL_PEAK_LOG2_W = 3;
localparam FLL_LOCK_COUNT_LSB = 12;
localparam FLL_LOCK_COUNT_W = 4;
localparam FLL_LOCK_BOUND_LSB = 16;
localparam FLL_LOCK_BOUND_W = 8;
localparam FLL_UPDATE_LIMIT_LSB = 24;
localparam FLL_UPDATE_LIMIT_W = 8;

// loop gains and lock detectors
localparam REG_CH_LOOP0_MASK = 32'hFFFF_FFFF;
localparam REG_CH_LOOP0_RST = 32'h3000_0240;
localparam REG_CH_LOOP1_MASK = 32'hFFFF_FFFF;
localparam REG_CH_LOOP1_RST = 32'h0844_0880;
localparam REG_CH_LOOP2_MASK = 32'hFFFF_FFFF;
localparam REG_CH_LOOP2_RST = 32'h3FB8_5B6C;
localparam LOOP_GAIN_W = 12;
localparam LOOP_GAIN_MANT_W = 8;
localparam LOOP_GAIN_EXP_W = 4;
localparam LOOP0_DLL_GAIN_LSB = 0;
localparam LOOP0_FLL_GAIN_LSB = 12;
localparam LOOP0_DUMP_SHIFT_LSB = 24;
localparam LOOP0_DUMP_SHIFT_W = 4;
localparam LOOP0_DUMPS_LOG2_LSB = 28;
localparam LOOP0_DUMPS_LOG2_W = 3;
localparam LOOP0_FLL_TRACK = 31;
localparam LOOP1_PLL_GAIN_P_LSB = 0;
localparam LOOP1_PLL_GAIN_I_LSB = 12;
localparam LOOP1_ERR_SHIFT_LSB = 24;
localparam LOOP1_ERR_SHIFT_W = 5;
localparam LOOP1_POWER_AVG_LSB = 29;
localparam LOOP1_POWER_AVG_W = 3;
localparam LOOP2_AID_RATIO_LSB = 0;
localparam LOOP2_AID_RATIO_W = 16;
localparam LOOP2_CODE_LOCK_TH_LSB = 16;
localparam LOOP2_CARR_LOCK_TH_LSB = 20;
localparam LOOP2_LOCK_IN_LSB = 24;
localparam LOOP2_LOCK_OUT_LSB = 28;
localparam LOOP2_LOCK_FIELD_W = 4;

localparam REG_CH_AGC_MASK = 32'h0FFF_0F3F;
localparam REG_CH_AGC_RST = 32'h0100_0008;
localparam AGC_WINDOW_LSB = 0;
localparam AGC_WINDOW_W = 4;
localparam AGC_FREEZE = 4;
localparam AGC_MANUAL = 5;
localparam AGC_TARGET_LSB = 8;
localparam AGC_TARGET_W = 4;
localparam AGC_GAIN_LSB = 16;
localparam AGC_GAIN_W = 12;

localparam REG_CH_TRK_MASK = 32'h03FF_001F;
localparam REG_CH_TRK_RST = 32'h0000_000D;
localparam TRK_SPACING_LSB = 0;
localparam TRK_DUMP_LEN_LSB = 16;
localparam TRK_DUMP_LEN_W = 10;

localparam REG_CH_LIMITS_MASK = 32'hFFFF_FFFF;
localparam REG_CH_LIMITS_RST = 32'h1010_4010;
localparam LIMIT_PULL_IN_LSB = 0;
localparam LIMIT_HOLDOFF_LSB = 8;
localparam LIMIT_SEARCHES_LSB = 16;
localparam LIMIT_WEAK_LSB = 24;
localparam LIMIT_W = 8;

localparam REG_CH_FRAME_MASK = 32'h3FF7_77FF;
localparam REG_CH_FRAME_RST = 32'h2032_0400;
localparam FRAME_LEN_LSB = 0;
localparam FRAME_SEARCH_TOL_LSB = 12;
localparam FRAME_CHECK_TOL_LSB = 16;
localparam FRAME_TOL_W = 3;
localparam FRAME_FLYWHEEL_LSB = 20;
localparam FRAME_FLYWHEEL_W = 4;
localparam FRAME_NODE_WINDOW_LSB = 24;
localparam FRAME_NODE_WINDOW_W = 2;
localparam FRAME_RESYNC_LSB = 26;
localparam FRAME_RESYNC_W = 4;

localparam REG_CH_AOS_MASK = 32'h0001_FF03;
localparam REG_CH_AOS_RST = 32'h0000_0001;
localparam AOS_TFVN_LSB = 0;
localparam AOS_SCID_LSB = 8;
localparam AOS_SCID_W = 8;
localparam AOS_CHECK_EN = 16;

localparam REG_CH_DOP_CENTRE_MASK = 32'hFFFF_FFFF;
localparam REG_CH_DOP_CENTRE_RST = 32'd0;

// upset protection status
localparam REG_SEU_PARITY = 12'h028;
localparam REG_SEU_ILLEGAL = 12'h02C;
localparam REG_SEU_ILLEGAL_CNT = 12'h030;
localparam REG_SEU_BUF_ERR_CNT = 12'h034;

// SEU_PARITY fields and parity word groups
localparam SEU_PARITY_GROUP_LSB = 0;
localparam SEU_PARITY_GROUP_W = 5;
localparam SEU_PARITY_WORD_LSB = 8;
localparam SEU_PARITY_WORD_W = 6;
localparam SEU_PARITY_FIRST_GROUP_LSB = 16;
localparam SEU_PARITY_FIRST_GROUP_W = 3;
localparam SEU_PARITY_FIRST_VALID = 31;
localparam PAR_GROUP_GLOBAL = 0;
localparam PAR_GROUP_RINGS = 1;
localparam PAR_GROUP_CH0 = 2;
localparam PAR_GROUP_CH1 = 3;
localparam PAR_GROUP_TX = 4;

// SEU_ILLEGAL bits, one per checked state machine
localparam SEU_UNIT_W = 15;
localparam SEU_UNIT_SEQ0 = 0;
localparam SEU_UNIT_SEQ1 = 1;
localparam SEU_UNIT_FFT = 2;
localparam SEU_UNIT_FQA = 3;
localparam SEU_UNIT_SRCH = 4;
localparam SEU_UNIT_WEAK = 5;
localparam SEU_UNIT_LOOP = 6;
localparam SEU_UNIT_VIT = 7;
localparam SEU_UNIT_FSY = 8;
localparam SEU_UNIT_DMA = 9;
localparam SEU_UNIT_MEAS = 10;
localparam SEU_UNIT_TX = 11;
localparam SEU_UNIT_REGS = 12;
localparam SEU_UNIT_CARRIER = 13;
localparam SEU_UNIT_TC = 14;

// DMA_STATUS upset fields
localparam DMA_STATUS_RANGE_LSB = 8;
localparam DMA_STATUS_PARITY_LSB = 12;

// frame status bit set by the DMA when the slot's CRC no longer matches
localparam FRAME_STATUS_BUF_ERROR = 9;

// telecommand records: header word 0 mark and status word fields
localparam REC_HDR_TC = 18;
localparam TC_STATUS_CB_LSB = 0;
localparam TC_STATUS_CB_W = 8;
localparam TC_STATUS_CHAN = 8;
localparam TC_STATUS_BUF_ERROR = 9;
localparam TC_STATUS_INVERT = 10;
localparam TC_STATUS_LAST = 11;
localparam TC_STATUS_CAUSE_LSB = 12;
localparam TC_STATUS_CAUSE_W = 3;
localparam TC_STATUS_MARK = 15;
localparam TC_STATUS_CORR_LSB = 16;
localparam TC_STATUS_CORR_W = 8;
localparam TC_STATUS_PIECE_LSB = 24;
localparam TC_STATUS_PIECE_W = 4;
localparam TC_STATUS_CLTU_LSB = 28;
localparam TC_STATUS_CLTU_W = 4;

// telecommand end causes
localparam TC_END_NONE = 3'd0;
localparam TC_END_TAIL = 3'd1;
localparam TC_END_REJECT = 3'd2;
localparam TC_END_SYM_LOSS = 3'd3;
localparam TC_END_TRACK_LOSS = 3'd4;
localparam TC_END_ABORT = 3'd5;
localparam TC_END_COMMIT = 3'd6;
localparam TC_END_UPSET = 3'd7;
localparam TC_PIECE_CB_MAX = 146;

// measurement latch
localparam REG_MEAS_CTRL = 12'h080;
localparam REG_MEAS_PERIOD = 12'h084;
localparam REG_MEAS_TRIG = 12'h088;
localparam REG_MEAS_DROP_CNT = 12'h08C;
localparam REG_MEAS_SEQ = 12'h090;
localparam REG_MEAS_SNAP0 = 12'h0C0;
localparam REG_MEAS_SNAP16 = 12'h0A0;
localparam MEAS_WORDS = 19;
localparam MEAS_REC_W = 608;
localparam REG_MEAS_CTRL_MASK = 32'h0000_0003;
localparam REG_MEAS_CTRL_RST = 32'h0000_0000;
localparam MEAS_CTRL_PERIODIC = 0;
localparam MEAS_CTRL_EXTERNAL = 1;
localparam REG_MEAS_PERIOD_MASK = 32'hFFFF_FFFF;
localparam REG_MEAS_PERIOD_RST = 32'd81920;
localparam MEAS_TRIG_GO = 0;

// measurement record payload words and fields
localparam MREC_TIME_LO = 0;
localparam MREC_TIME_HI = 1;
localparam MREC_CH0 = 2;
localparam MREC_CH_WORDS = 5;
localparam MREC_TX_PHASE = 12;
localparam MREC_TX_EPOCH = 13;
localparam MREC_DROPS = 14;
localparam MREC_SEQ = 15;
localparam MREC_SRC_PERIODIC = 16;
localparam MREC_SRC_EXTERNAL = 17;
localparam MREC_SRC_REGISTER = 18;
localparam MREC_CARR_PHASE = 16;
localparam MREC_CARR_WORD = 17;
localparam MREC_CARR_STATE = 18;
localparam MREC_CARR_RESIDUE_LSB = 0;
localparam MREC_CARR_RESIDUE_W = 12;
localparam MREC_CARR_CH = 28;
localparam MREC_CARR_PENDING = 29;
localparam MREC_CARR_FOLLOW = 30;
localparam MREC_CARR_COH_EN = 31;
localparam MREC_CH_EPOCH = 0;
localparam MREC_CH_PHASE = 1;
localparam MREC_CH_DPH_CYCLES = 2;
localparam MREC_CH_DPH_FRAC = 3;
localparam MREC_CH_DOPPLER = 4;
localparam MREC_PH_CHIP_LSB = 0;
localparam MREC_PH_FRAC_LSB = 16;
localparam MREC_PH_STATE_LSB = 24;
localparam MREC_PH_CODE_LOCK = 27;
localparam MREC_PH_CARR_LOCK = 28;
localparam MREC_PH_FRAME_LOCK = 29;
localparam MREC_PH_SRST = 30;
localparam MREC_PH_PRESENT = 31;
localparam MREC_TX_SLAVED = 31;

// return link
localparam REG_TX_CTRL = 12'h300;
localparam REG_TX_STATUS = 12'h304;
localparam REG_TX_SF = 12'h308;
localparam REG_TX_FRAME = 12'h30C;
localparam REG_TX_CODE_TAPS = 12'h310;
localparam REG_TX_CODE_INIT = 12'h314;
localparam REG_TX_AMP = 12'h318;
localparam REG_TX_FIFO_DATA = 12'h31C;
localparam REG_TX_CNT_FRAMES = 12'h320;
localparam REG_TX_CNT_IDLE = 12'h324;
localparam REG_TX_CNT_REFUSED = 12'h328;
localparam REG_TX_CODE_PHASE = 12'h32C;
localparam REG_TX_EPOCH = 12'h330;
localparam REG_TX_COH_CTRL = 12'h334;
localparam REG_TX_COH_RATIO = 12'h338;
localparam REG_TX_COH_CWORD = 12'h33C;
localparam REG_TX_COH_CNUM = 12'h340;
localparam REG_TX_CARR_PHASE = 12'h344;

localparam REG_TX_CTRL_MASK = 32'h0000_001B;
localparam REG_TX_CTRL_RST = 32'h0000_0000;
localparam TX_CTRL_ENABLE = 0;
localparam TX_CTRL_SRST = 1;
localparam TX_CTRL_COMMIT = 2;
localparam TX_CTRL_SLAVE_EN = 3;
localparam TX_CTRL_SLAVE_CH = 4;
localparam TX_STATUS_SLAVED = 0;
localparam TX_STATUS_STEERING = 1;
localparam TX_STATUS_IN_RESET = 2;
localparam TX_STATUS_COMMIT_PENDING = 3;
localparam TX_STATUS_FRAMES_LSB = 4;
localparam TX_STATUS_FRAMES_W = 2;
localparam TX_STATUS_IDLE_FRAME = 6;
localparam TX_STATUS_COH_FOLLOW = 8;
localparam TX_STATUS_COH_HOLD = 9;
localparam TX_STATUS_COH_N_ZERO = 10;
localparam TX_STATUS_COH_PENDING = 11;
localparam TX_STATUS_WORDS_LSB = 16;
localparam TX_STATUS_WORDS_W = 9;
localparam REG_TX_SF_MASK = 32'h0000_7FFF;
localparam REG_TX_SF_RST = 32'd2046;
localparam REG_TX_FRAME_MASK = 32'h0000_07FF;
localparam REG_TX_FRAME_RST = 32'd1024;
localparam REG_TX_CODE_TAPS_MASK = 32'h03FF_03FF;
localparam REG_TX_CODE_TAPS_RST = 32'h03A6_0204;
localparam REG_TX_CODE_INIT_MASK = 32'h03FF_03FF;
localparam REG_TX_CODE_INIT_RST = 32'h0155_03FF;
localparam REG_TX_AMP_MASK = 32'h0000_07FF;
localparam REG_TX_AMP_RST = 32'd1024;
localparam TX_PHASE_CHIP_LSB = 0;
localparam TX_PHASE_FRAC_LSB = 16;
localparam TX_PHASE_SLAVED = 31;
localparam REG_TX_COH_CTRL_MASK = 32'h0000_0007;
localparam REG_TX_COH_CTRL_RST = 32'h0000_0000;
localparam TX_COH_CTRL_EN = 0;
localparam TX_COH_CTRL_SIGN = 1;
localparam TX_COH_CTRL_CH = 2;
localparam REG_TX_COH_RATIO_MASK = 32'h0FFF_0FFF;
localparam REG_TX_COH_RATIO_RST = 32'h00DD_00F0;
localparam TX_COH_RATIO_M_LSB = 0;
localparam TX_COH_RATIO_N_LSB = 16;
localparam TX_COH_RATIO_W = 12;
localparam REG_TX_COH_CWORD_MASK = 32'hFFFF_FFFF;
localparam REG_TX_COH_CWORD_RST = 32'h0000_0000;
localparam REG_TX_COH_CNUM_MASK = 32'h0000_0FFF;
localparam REG_TX_COH_CNUM_RST = 32'h0000_0000;

// weak-signal search, per channel, large build only
localparam REG_CH_WEAK_RESULT = 8'h5C;
localparam REG_CH_WEAK0 = 8'h78;
localparam REG_CH_WEAK1 = 8'h7C;
localparam REG_CH_WEAK2 = 8'h80;
localparam REG_CH_WEAK_PEAK = 8'h84;
localparam REG_CH_WEAK_MEAN = 8'h88;
localparam REG_CH_WEAK_SPREAD = 8'h8C;
localparam REG_CH_WEAK0_MASK = 32'hFFFF_FFFF;
localparam REG_CH_WEAK0_RST = 32'h0500_2080;
localparam WEAK0_PARTS_LSB = 0;
localparam WEAK0_PARTS_W = 8;
localparam WEAK0_BITS_LSB = 8;
localparam WEAK0_BITS_W = 8;
localparam WEAK0_ALPHA_LSB = 16;
localparam WEAK0_ALPHA_W = 16;
localparam REG_CH_WEAK1_MASK = 32'h0F3F_3F3F;
localparam REG_CH_WEAK1_RST = 32'h0104_0000;
localparam WEAK1_BLOCKS_LSB = 0;
localparam WEAK1_BLOCKS_W = 6;
localparam WEAK1_BLOCK_START_LSB = 8;
localparam WEAK1_BLOCK_START_W = 6;
localparam WEAK1_SUBBANDS_LSB = 16;
localparam WEAK1_SUBBANDS_W = 6;
localparam WEAK1_VERIFY_LSB = 24;
localparam WEAK1_VERIFY_W = 4;
localparam REG_CH_WEAK2_MASK = 32'hFFFF_FFFF;
localparam REG_CH_WEAK2_RST = 32'd10066330;
localparam WEAK_RES_CHIP_LSB = 0;
localparam WEAK_RES_FRAC_LSB = 16;
localparam WEAK_RES_BIN_LSB = 24;
localparam WEAK_RES_BIN_W = 7;
localparam WEAK_RES_FOUND = 31;

// upset and return-link interrupt sources
localparam IRQ_PARITY = 20;
localparam IRQ_ILLEGAL_STATE = 21;
localparam IRQ_BUF_ERROR = 22;
localparam IRQ_TX_SLOT_FREE = 23;

// verilator lint_on UNUSEDPARAM
