// Goatsbeard-TTC shared widths and constants

// each unit uses only some of these names
// verilator lint_off UNUSEDPARAM

// sample path
localparam GB_ADC_W = 10;
localparam GB_NCO_W = 32;
localparam GB_DUMP_W = 18;
localparam GB_LVL_W = 4;
localparam GB_FQ_W = 16;

// code and chip timing
localparam GB_CODE_LEN = 1023;
localparam GB_CHIP_W = 10;
localparam GB_CODE_FRAC_W = 32;
localparam GB_SLEW_FRAC_W = 8;
localparam GB_EPOCH_W = 32;
localparam GB_LFSR_W = 10;
localparam GB_SPACING_W = 5;

// correlators, symbols and loop words
localparam GB_CORR_W = 24;
localparam GB_DESP_W = 5;
localparam GB_SF_W = 15;
localparam GB_SOFT_W = 3;
localparam GB_DOP_W = 32;
localparam GB_DPHASE_W = 64;

// acquisition
localparam GB_SRCH_L = 256;
localparam GB_NLOG2_W = 3;
localparam GB_KLOG2_W = 2;
localparam GB_THETA_W = 16;
localparam GB_FFT_LOG2_MAX = 14;
localparam GB_FFT_ADDR_W = 14;
localparam GB_FFT_HALF_W = 16;
localparam GB_FFT_PT_W = 32;
localparam GB_FFT_EXP_W = 5;
localparam GB_FFT_SCHED_W = 14;

// sequencer states
localparam GB_SEQ_W = 3;
localparam GB_SEQ_IDLE = 3'd0;
localparam GB_SEQ_FREQ_ACQ = 3'd1;
localparam GB_SEQ_CODE_SEARCH = 3'd2;
localparam GB_SEQ_WEAK_SEARCH = 3'd3;
localparam GB_SEQ_PULL_IN = 3'd4;
localparam GB_SEQ_TRACK = 3'd5;
localparam GB_SEQ_HOLDOFF = 3'd6;

// Doppler word owner
localparam GB_DOP_OWN_W = 2;
localparam GB_DOP_OWN_NONE = 2'd0;
localparam GB_DOP_OWN_FQA = 2'd1;
localparam GB_DOP_OWN_LOOP = 2'd2;
localparam GB_DOP_OWN_WEAK = 2'd3;

// frames and DMA
localparam GB_FRAME_LEN_W = 11;
localparam GB_FRAME_MAX = 1024;
localparam GB_FB_ADDR_W = 8;
localparam GB_STATUS_W = 32;
localparam GB_AXI_ADDR_W = 32;
localparam GB_AXI_DATA_W = 32;
localparam GB_AXI_ID_W = 4;
localparam GB_RING_MAX = 3;

// APB
localparam GB_APB_ADDR_W = 12;
localparam GB_APB_DATA_W = 32;

// verilator lint_on UNUSEDPARAM
