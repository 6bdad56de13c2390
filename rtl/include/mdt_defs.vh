// ============================================================================
// mdt_defs.vh : shared widths, fields, codes and addresses
// ============================================================================

// Every module includes this file and uses a subset of it
/* verilator lint_off UNUSEDPARAM */

// ----------------------------------------------------------------------------
// Widths
// ----------------------------------------------------------------------------
localparam MDT_TS_W          = 16;
localparam MDT_CHAN_W        = 4;
localparam MDT_BIN_W         = 11;
localparam MDT_WORD_W        = 10;
localparam MDT_CNT_W         = 12;
localparam MDT_CNT_MAX       = 12'd4095;
localparam MDT_SHOTS_W       = 12;
localparam MDT_PERIOD_W      = 16;
localparam MDT_GATE_W        = 16;
localparam MDT_LAT_W         = 8;
localparam MDT_DITHER_W      = 8;
localparam MDT_SHOTID_W      = 16;
localparam MDT_SEED_W        = 16;
localparam MDT_SIZE_W        = 2;
localparam MDT_BINW_W        = 2;
localparam MDT_MODE_W        = 3;
localparam MDT_SCALE_W       = 11;
localparam MDT_XSHIFT_W      = 5;
localparam MDT_FSHIFT_W      = 5;
localparam MDT_PKK_W         = 8;
localparam MDT_PKSEP_W       = 8;
localparam MDT_COEF_W        = 12;
localparam MDT_TAPS          = 16;
localparam MDT_PIL_W         = 16;
localparam MDT_DATA_W        = 18;
localparam MDT_IDATA_W       = 21;
localparam MDT_IFRAC_W       = 3;
localparam MDT_PLAN_W        = 17;
localparam MDT_TPL_W         = 16;
localparam MDT_TPL_LEN       = 256;
localparam MDT_TPL_AW        = 8;
localparam MDT_STAGES        = 11;
localparam MDT_FRAME_W       = 16;
localparam MDT_REC_W         = 128;
localparam MDT_EVT_W         = 12;
localparam MDT_RATE_W        = 48;
localparam MDT_STALL_W       = 16;
localparam MDT_RING_W        = 16;
localparam MDT_BG_W          = 20;
localparam MDT_W1_W          = 24;
localparam MDT_W2_W          = 40;
localparam MDT_TLEN_W        = 9;
localparam MDT_ACC_W         = 23;
localparam MDT_PKMIN_W       = 8;
localparam MDT_GAIN_W        = 8;
localparam MDT_TMAX_W        = 16;
localparam MDT_TSUM_W        = 24;
localparam MDT_TDC_FIFO_DEPTH = 16;
localparam MDT_SHOT_TIMEOUT  = 1024;
localparam MDT_SWEEP_WORDS   = 1024;

// ----------------------------------------------------------------------------
// Size and bin width codes
// ----------------------------------------------------------------------------
localparam MDT_SIZE_256      = 2'd0;
localparam MDT_SIZE_512      = 2'd1;
localparam MDT_SIZE_1024     = 2'd2;
localparam MDT_SIZE_2048     = 2'd3;

localparam MDT_BINW_1        = 2'd0;
localparam MDT_BINW_2        = 2'd1;
localparam MDT_BINW_4        = 2'd2;
localparam MDT_BINW_8        = 2'd3;

// ----------------------------------------------------------------------------
// CFG_MODE bits
// ----------------------------------------------------------------------------
localparam MDT_MODE_CODED    = 0;
localparam MDT_MODE_FIRST    = 1;
localparam MDT_MODE_DITHER   = 2;

// ----------------------------------------------------------------------------
// Lane job types
// ----------------------------------------------------------------------------
localparam MDT_JOB_DATA      = 2'd0;
localparam MDT_JOB_TPL       = 2'd1;
localparam MDT_JOB_FLUSH     = 2'd2;

// ----------------------------------------------------------------------------
// Lane side-band
// ----------------------------------------------------------------------------
localparam MDT_SB_FIRST      = 0;
localparam MDT_SB_LAST       = 1;
localparam MDT_SB_CHAN_LSB   = 2;
localparam MDT_SB_JOB_LSB    = 6;
localparam MDT_SB_SNAP       = 8;
localparam MDT_SB_ASAT       = 9;
localparam MDT_SB_W          = 10;

// ----------------------------------------------------------------------------
// Buffer states
// ----------------------------------------------------------------------------
localparam MDT_BUF_FREE      = 3'd0;
localparam MDT_BUF_ACQ       = 3'd1;
localparam MDT_BUF_DRAIN     = 3'd2;
localparam MDT_BUF_READY     = 3'd3;
localparam MDT_BUF_PROC      = 3'd4;
localparam MDT_BUF_STATE_W   = 3;

// ----------------------------------------------------------------------------
// Live settings from mdt_reg, and the frame snapshot
// ----------------------------------------------------------------------------
localparam MDT_CFG_SIZE_LSB     = 0;
localparam MDT_CFG_BINW_LSB     = 2;
localparam MDT_CFG_GATE_LSB     = 4;
localparam MDT_CFG_MODE_LSB     = 20;
localparam MDT_CFG_SHOTS_LSB    = 23;
localparam MDT_CFG_PERIOD_LSB   = 35;
localparam MDT_CFG_LAT_LSB      = 51;
localparam MDT_CFG_CHEN_LSB     = 59;
localparam MDT_CFG_SFWD_LSB     = 75;
localparam MDT_CFG_SINV_LSB     = 86;
localparam MDT_CFG_XSHIFT_LSB   = 97;
localparam MDT_CFG_FSHIFT_LSB   = 102;
localparam MDT_CFG_PKK_LSB      = 107;
localparam MDT_CFG_PKSEP_LSB    = 115;
localparam MDT_CFG_COEF_LSB     = 123;
localparam MDT_CFG_AUTO         = 315;
localparam MDT_CFG_PKMIN_LSB    = 316;
localparam MDT_CFG_W            = 324;

localparam MDT_SNAP_NOTPL       = 324;
localparam MDT_SNAP_FRAME_LSB   = 325;
localparam MDT_SNAP_W           = 341;

// ----------------------------------------------------------------------------
// Job information from mdt_sch to a lane, valid with a job's first sample
// ----------------------------------------------------------------------------
localparam MDT_JINFO_ACC_LSB    = 0;
localparam MDT_JINFO_TMAX_LSB   = 0;
localparam MDT_JINFO_TSUM_LSB   = 16;
localparam MDT_JINFO_W          = 40;

// ----------------------------------------------------------------------------
// Scaling bounds from mdt_pil through mdt_fir to mdt_ffw
// ----------------------------------------------------------------------------
localparam MDT_XS_SUM_LSB       = 0;
localparam MDT_XS_SUM_W         = 28;
localparam MDT_XS_MAX_LSB       = 28;
localparam MDT_XS_MAX_W         = 17;
localparam MDT_XS_TSHIFT_LSB    = 45;
localparam MDT_XS_TSHIFT_W      = 5;
localparam MDT_XS_W             = 50;

localparam MDT_SCALE_LIM        = 130816;
localparam MDT_DATA_FULL        = 65535;
localparam MDT_LN2_Q16          = 45427;

// ----------------------------------------------------------------------------
// Channel summary from mdt_pil to mdt_pk
// ----------------------------------------------------------------------------
localparam MDT_PINFO_CHAN_LSB   = 0;
localparam MDT_PINFO_SNAP       = 4;
localparam MDT_PINFO_BG_LSB     = 5;
localparam MDT_PINFO_DEAD       = 25;
localparam MDT_PINFO_DEAD_LSB   = 26;
localparam MDT_PINFO_CLAMP      = 37;
localparam MDT_PINFO_CLAMP_LSB  = 38;
localparam MDT_PINFO_NOBG       = 49;
localparam MDT_PINFO_HSAT       = 50;
localparam MDT_PINFO_DSEG_LSB   = 51;
localparam MDT_PINFO_W          = 243;

// ----------------------------------------------------------------------------
// Filter weights from mdt_fir to mdt_pk
// ----------------------------------------------------------------------------
localparam MDT_FINFO_W1_LSB     = 0;
localparam MDT_FINFO_W2_LSB     = 24;
localparam MDT_FINFO_LEN_LSB    = 64;
localparam MDT_FINFO_CMAX_LSB   = 73;
localparam MDT_FINFO_W          = 89;

// ----------------------------------------------------------------------------
// Register addresses (byte offsets)
// ----------------------------------------------------------------------------
localparam MDT_ADDR_ID          = 12'h000;
localparam MDT_ADDR_CMD         = 12'h004;
localparam MDT_ADDR_STATUS      = 12'h008;
localparam MDT_ADDR_IRQ_STATUS  = 12'h00C;
localparam MDT_ADDR_IRQ_ENABLE  = 12'h010;
localparam MDT_ADDR_CFG_LOCK    = 12'h014;
localparam MDT_ADDR_CFG_MODE    = 12'h020;
localparam MDT_ADDR_CFG_BINS    = 12'h024;
localparam MDT_ADDR_CFG_BINW    = 12'h028;
localparam MDT_ADDR_CFG_GATE    = 12'h02C;
localparam MDT_ADDR_CFG_SHOTS   = 12'h030;
localparam MDT_ADDR_CFG_PERIOD  = 12'h034;
localparam MDT_ADDR_CFG_TDC_LAT = 12'h038;
localparam MDT_ADDR_CFG_CH_EN   = 12'h03C;
localparam MDT_ADDR_CFG_SEED    = 12'h040;
localparam MDT_ADDR_CFG_SFWD    = 12'h044;
localparam MDT_ADDR_CFG_SINV    = 12'h048;
localparam MDT_ADDR_CFG_XSHIFT  = 12'h04C;
localparam MDT_ADDR_CFG_FSHIFT  = 12'h050;
localparam MDT_ADDR_CFG_PK_K    = 12'h054;
localparam MDT_ADDR_CFG_PK_SEP  = 12'h058;
localparam MDT_ADDR_CFG_PK_MIN  = 12'h05C;
localparam MDT_ADDR_FIR_COEF    = 12'h080;
localparam MDT_ADDR_RING_BASE   = 12'h100;
localparam MDT_ADDR_RING_SIZE   = 12'h104;
localparam MDT_ADDR_RING_HEAD   = 12'h108;
localparam MDT_ADDR_RING_TAIL   = 12'h10C;
localparam MDT_ADDR_TPL_DATA    = 12'h110;
localparam MDT_ADDR_TPL_INDEX   = 12'h114;
localparam MDT_ADDR_STAT_DROP   = 12'h180;
localparam MDT_ADDR_STAT_STALL  = 12'h184;
localparam MDT_ADDR_STAT_SAT    = 12'h188;
localparam MDT_ADDR_STAT_FRAMES = 12'h18C;
localparam MDT_ADDR_STAT_RDROP  = 12'h190;
localparam MDT_ADDR_STAT_AXIERR = 12'h194;
localparam MDT_ADDR_STAT_TMO    = 12'h198;
localparam MDT_ADDR_SNAP_DROP   = 12'h1A0;
localparam MDT_ADDR_SNAP_STALL  = 12'h1A4;
localparam MDT_ADDR_SNAP_SAT    = 12'h1A8;
localparam MDT_ADDR_SNAP_FRAMES = 12'h1AC;
localparam MDT_ADDR_SNAP_RDROP  = 12'h1B0;
localparam MDT_ADDR_SNAP_AXIERR = 12'h1B4;
localparam MDT_ADDR_SNAP_TMO    = 12'h1B8;
localparam MDT_ADDR_CH_RATE     = 12'h200;
localparam MDT_ADDR_CH_OOG      = 12'h240;

localparam MDT_ID_VALUE         = 32'h4D44_5401;

// ----------------------------------------------------------------------------
// CMD, STATUS and IRQ bits
// ----------------------------------------------------------------------------
localparam MDT_CMD_RUN          = 0;
localparam MDT_CMD_STOP         = 1;
localparam MDT_CMD_LOAD_TPL     = 2;
localparam MDT_CMD_CLR_STAT     = 3;

localparam MDT_STATUS_RUNNING   = 0;
localparam MDT_STATUS_SWEEP     = 1;
localparam MDT_STATUS_TPL_VALID = 2;
localparam MDT_STATUS_TPL_JOB   = 3;
localparam MDT_STATUS_BUSY      = 4;
localparam MDT_STATUS_BUF0_LSB  = 8;
localparam MDT_STATUS_BUF1_LSB  = 12;

localparam MDT_IRQ_FRAME_DONE   = 0;
localparam MDT_IRQ_TDC_DROP     = 1;
localparam MDT_IRQ_SHOT_TMO     = 2;
localparam MDT_IRQ_NO_TPL       = 3;
localparam MDT_IRQ_REC_DROP     = 4;
localparam MDT_IRQ_AXI_ERR      = 5;
localparam MDT_IRQ_W            = 6;

// ----------------------------------------------------------------------------
// Reset values of the settings
// ----------------------------------------------------------------------------
localparam MDT_RST_MODE         = 3'b000;
localparam MDT_RST_SIZE         = MDT_SIZE_2048;
localparam MDT_RST_BINW         = MDT_BINW_1;
localparam MDT_RST_GATE         = 16'd0;
localparam MDT_RST_SHOTS        = 12'd400;
localparam MDT_RST_PERIOD       = 16'd1000;
localparam MDT_RST_LAT          = 8'd16;
localparam MDT_RST_CHEN         = 16'hFFFF;
localparam MDT_RST_SEED         = 16'hACE1;
localparam MDT_RST_SFWD         = 11'h5FF;
localparam MDT_RST_SINV         = 11'h180;
localparam MDT_RST_XSHIFT       = 5'd11;
localparam MDT_RST_FSHIFT       = 5'd8;
localparam MDT_RST_PKK          = 8'h50;
localparam MDT_RST_PKSEP        = 8'd4;
localparam MDT_RST_AUTO         = 1'b1;
localparam MDT_RST_PKMIN        = 8'd3;
localparam MDT_PKSEP_MAX        = 8'd63;
localparam MDT_SFWD_AUTO_BIT    = 11;
localparam MDT_RST_RING_SIZE    = 16'd4096;

localparam MDT_PERIOD_MIN       = 16'd32;

// ----------------------------------------------------------------------------
// Record fields
// ----------------------------------------------------------------------------
localparam MDT_REC_TYPE_ECHO    = 4'h1;
localparam MDT_REC_TYPE_NONE    = 4'h2;
localparam MDT_REC_TYPE_FRAME   = 4'hF;

localparam MDT_REC_TYPE_LSB     = 0;
localparam MDT_REC_CHAN_LSB     = 4;
localparam MDT_REC_INDEX_LSB    = 8;
localparam MDT_REC_FLAGS_LSB    = 12;
localparam MDT_REC_GAIN_LSB     = 20;
localparam MDT_REC_FRAME_LSB    = 32;
localparam MDT_REC_SNR_LSB      = 48;
localparam MDT_REC_RANGE_LSB    = 64;
localparam MDT_REC_AMP_LSB      = 96;

localparam MDT_RFLAG_EDGE       = 0;
localparam MDT_RFLAG_HSAT       = 1;
localparam MDT_RFLAG_CLAMP      = 2;
localparam MDT_RFLAG_ASAT       = 3;
localparam MDT_RFLAG_NOTPL      = 4;
localparam MDT_RFLAG_NOBG       = 5;

localparam MDT_FREC_FLAGS_LSB   = 8;
localparam MDT_FREC_COUNT_LSB   = 16;
localparam MDT_FREC_FRAME_LSB   = 32;
localparam MDT_FREC_DROP_LSB    = 64;
localparam MDT_FREC_STALL_LSB   = 80;
localparam MDT_FREC_SAT_LSB     = 96;

localparam MDT_FFLAG_CODED      = 0;
localparam MDT_FFLAG_FIRST      = 1;
localparam MDT_FFLAG_NOTPL      = 2;
localparam MDT_FFLAG_SHOT_TMO   = 3;
localparam MDT_FFLAG_REC_DROP   = 4;
localparam MDT_FFLAG_BUF        = 5;

/* verilator lint_on UNUSEDPARAM */
