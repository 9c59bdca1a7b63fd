// Ouessant-RC register map and zone-set layout
// Included inside module bodies; every name is a localparam.

localparam integer OUS_APB_AW = 12;
localparam [31:0] OUS_ID_VALUE = 32'h4F55_0100;

// Global registers, byte addresses
localparam [11:0] OUS_REG_ID = 12'h000;
localparam [11:0] OUS_REG_CONFIG = 12'h004;
localparam [11:0] OUS_REG_STATUS = 12'h008;
localparam [11:0] OUS_REG_IRQ_EN = 12'h00C;
localparam [11:0] OUS_REG_ZONE_COMMIT = 12'h010;
localparam [11:0] OUS_REG_ZONE_ACTIVE = 12'h014;
localparam [11:0] OUS_REG_ZONE_VALID = 12'h018;
localparam [11:0] OUS_REG_ZONE_INVAL = 12'h01C;
localparam [11:0] OUS_REG_SEQ_STATUS = 12'h020;
localparam [11:0] OUS_REG_SYNC_PATTERN = 12'h024;
localparam [11:0] OUS_REG_SYNC_CTRL = 12'h028;
localparam [11:0] OUS_REG_SYNC_WINDOW = 12'h02C;
localparam [11:0] OUS_REG_TA_CTRL = 12'h030;
localparam [11:0] OUS_REG_DROPOUT_CTRL = 12'h034;
localparam [11:0] OUS_REG_SYNC_INDEX = 12'h040;
localparam [11:0] OUS_REG_SYNC_TIME = 12'h044;
localparam [11:0] OUS_REG_SECTOR_INFO = 12'h048;
localparam [11:0] OUS_REG_SECTOR_COUNT = 12'h04C;
localparam [11:0] OUS_REG_NCO_STEP = 12'h050;
localparam [11:0] OUS_REG_LMS_SNAP = 12'h060;
localparam [11:0] OUS_REG_LMS_TAP0 = 12'h080;
localparam [11:0] OUS_LMS_TAP_STRIDE = 12'h020;
localparam integer OUS_LMS_TAP_WORDS = 8;
localparam [11:0] OUS_REG_ACQ_STEP = 12'h054;
localparam [11:0] OUS_REG_ACQ_PHASE = 12'h058;
localparam [11:0] OUS_REG_ACQ_MAG = 12'h05C;

// Zone table window, shadow bank of each zone
localparam [11:0] OUS_ZONE_BASE = 12'h800;
localparam integer OUS_ZONES = 16;
localparam integer OUS_ZONE_WORDS = 32;
localparam integer OUS_ZONE_BITS = OUS_ZONE_WORDS * 32;
localparam integer OUS_ZRAM_AW = 10;

// STATUS and IRQ_EN bits
localparam integer OUS_ST_SECTOR_DONE = 0;
localparam integer OUS_ST_SYNC_FOUND = 1;
localparam integer OUS_ST_SYNC_MISS = 2;
localparam integer OUS_ST_ACQ_FAIL = 3;
localparam integer OUS_ST_ZONE_ERR = 4;
localparam integer OUS_ST_OVERFLOW = 5;
localparam integer OUS_ST_CLOSE_LOST = 6;
localparam integer OUS_ST_STEP_SAT = 7;
localparam integer OUS_ST_HOLD = 8;
localparam integer OUS_ST_COPY_DONE = 9;
localparam integer OUS_ST_FREQ_LIM = 10;
localparam integer OUS_ST_W = 11;

// SEQ_STATUS fields
localparam integer OUS_SEQ_ZONE_LSB = 0;
localparam integer OUS_SEQ_VALID = 4;
localparam integer OUS_SEQ_STALE = 5;
localparam integer OUS_SEQ_COPY = 6;
localparam integer OUS_SEQ_OPEN = 7;
localparam integer OUS_SEQ_LOCK = 8;

// LMS_SNAP fields
localparam integer OUS_SNAP_TAKE = 0;
localparam integer OUS_SNAP_AT_END = 1;
localparam integer OUS_SNAP_DONE = 2;

// SYNC_CTRL fields
localparam integer OUS_SYNC_EN = 0;
localparam integer OUS_SYNC_TOL_LSB = 8;
localparam integer OUS_SYNC_TOL_W = 6;

// TA_CTRL and DROPOUT_CTRL fields
localparam integer OUS_TA_THRESH_LSB = 0;
localparam integer OUS_TA_THRESH_W = 10;
localparam integer OUS_TA_HANG_LSB = 16;
localparam integer OUS_TA_HANG_W = 8;
localparam integer OUS_DO_THRESH_LSB = 0;
localparam integer OUS_DO_THRESH_W = 14;
localparam integer OUS_DO_COUNT_LSB = 16;
localparam integer OUS_DO_COUNT_W = 8;

// SYNC_WINDOW fields
localparam integer OUS_SYNC_START_LSB = 0;
localparam integer OUS_SYNC_LEN_LSB = 16;

// SECTOR_INFO fields
localparam integer OUS_SI_BAUDS_LSB = 0;
localparam integer OUS_SI_BAD = 16;
localparam integer OUS_SI_SYNC_FOUND = 17;
localparam integer OUS_SI_SYNC_MISS = 18;
localparam integer OUS_SI_ACQ_FAIL = 19;
localparam integer OUS_SI_ZONE_ERR = 20;
localparam integer OUS_SI_OVERFLOW = 21;

// ACQ_STEP and ACQ_MAG fields
localparam integer OUS_AS_VALID = 24;
localparam integer OUS_AS_HANDOFF = 25;
localparam integer OUS_AS_FAIL_DEADLINE = 26;
localparam integer OUS_AS_FAIL_MAG = 27;
localparam integer OUS_AS_FAIL_END = 28;
localparam integer OUS_AS_WRAP_LSB = 29;
localparam integer OUS_AS_WRAP_W = 2;
localparam integer OUS_AM_BLOCKS_LSB = 16;
localparam integer OUS_AM_PAIRS_LSB = 23;

// Zone words
localparam integer OUS_ZW_STEP = 0;
localparam integer OUS_ZW_RSTEP = 1;
localparam integer OUS_ZW_FE_CTRL = 2;
localparam integer OUS_ZW_FE_GAIN = 3;
localparam integer OUS_ZW_FSE_TAP0 = 4;
localparam integer OUS_ZW_FSE_CTRL = 12;
localparam integer OUS_ZW_TARGET = 13;
localparam integer OUS_ZW_LOOP_GAIN = 14;
localparam integer OUS_ZW_GEAR = 15;
localparam integer OUS_ZW_ACQ_MODE = 16;
localparam integer OUS_ZW_ACQ_WIN = 17;
localparam integer OUS_ZW_ACQ_LIMIT = 18;
localparam integer OUS_ZW_ACQ_REF = 19;
localparam integer OUS_ZW_OFFSET = 20;
localparam integer OUS_ZW_JEQ_TAP0 = 21;
localparam integer OUS_ZW_FREQ_LIM = 26;

// FE_CTRL fields
localparam integer OUS_ZF_GREF_LSB = 0;
localparam integer OUS_ZF_GREF_W = 8;
localparam integer OUS_ZF_KDC_LSB = 8;
localparam integer OUS_ZF_KGAIN_LSB = 12;
localparam integer OUS_ZF_KSH_W = 4;
localparam integer OUS_ZF_GAIN_LOAD = 16;
localparam integer OUS_ZF_DC_EN = 17;
localparam integer OUS_ZF_GAIN_EN = 18;

// FSE_CTRL fields
localparam integer OUS_ZF_MAIN_LSB = 0;
localparam integer OUS_ZF_MAIN_W = 4;
localparam integer OUS_ZF_LMS_EN = 8;
localparam integer OUS_ZF_LMS_MU_LSB = 12;
localparam integer OUS_ZF_LMS_MU_W = 4;

// TARGET fields, three signed 10-bit taps
localparam integer OUS_ZF_G0_LSB = 0;
localparam integer OUS_ZF_G1_LSB = 10;
localparam integer OUS_ZF_G2_LSB = 20;

// LOOP_GAIN fields, five-bit shifts, gear g at 10*g
localparam integer OUS_ZF_KP_LSB = 0;
localparam integer OUS_ZF_KI_LSB = 5;
localparam integer OUS_ZF_GEAR_STRIDE = 10;

// GEAR fields
localparam integer OUS_ZF_GEAR1_LSB = 0;
localparam integer OUS_ZF_GEAR2_LSB = 16;

// ACQ_MODE fields
localparam integer OUS_ZF_HANDOFF_LSB = 0;
localparam integer OUS_ZF_BYPASS = 16;

// ACQ_WIN fields
localparam integer OUS_ZF_SETTLE_LSB = 0;
localparam integer OUS_ZF_WINDOW_LSB = 8;
localparam integer OUS_ZF_BLOCK_LSB = 16;
localparam integer OUS_ZF_LAG_LSB = 18;
localparam integer OUS_ZF_SETTLE_W = 8;
localparam integer OUS_ZF_WINDOW_W = 8;
localparam integer OUS_ZF_BLOCK_W = 2;
localparam integer OUS_ZF_LAG_W = 4;

// ACQ_LIMIT fields
localparam integer OUS_ZF_DEADLINE_LSB = 0;
localparam integer OUS_ZF_DMIN_LSB = 16;
localparam integer OUS_ZF_DEADLINE_W = 16;
localparam integer OUS_ZF_DMIN_W = 16;
localparam integer OUS_ZF_REF_W = 16;

// OFFSET fields, signed 9-bit in 1/64 sample
localparam integer OUS_ZF_OFS0_LSB = 0;
localparam integer OUS_ZF_OFS1_LSB = 16;
localparam integer OUS_ZF_OFS_W = 9;

// JEQ_TAP fields, word OUS_ZW_JEQ_TAP0 + m + 2 holds joint tap m
localparam integer OUS_ZF_JEQ0_LSB = 0;
localparam integer OUS_ZF_JEQ1_LSB = 16;
localparam integer OUS_ZF_JEQ_W = 10;

// FREQ_LIM fields, limit in 2^-22 sample
localparam integer OUS_ZF_FLIM_LSB = 0;
localparam integer OUS_ZF_FLIM_W = 16;
localparam integer OUS_ZF_FLIM_EN = 16;
localparam integer OUS_ZF_FLIM_FIELD_W = OUS_ZF_FLIM_EN + 1;
