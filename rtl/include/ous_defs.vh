// Ouessant-RC datapath widths, formats and latencies
// Included inside module bodies; every name is a localparam.

// Beat geometry
localparam integer OUS_LANES = 8;
localparam integer OUS_SLOTS = 7;
localparam integer OUS_LANE_W = 3;
localparam integer OUS_CNT_W = 3;

// Sample widths
localparam integer OUS_ADC_W = 6;
localparam integer OUS_FE_W = 8;
localparam integer OUS_FSE_W = 10;
localparam integer OUS_ITP_W = 10;
localparam integer OUS_STREAM_W = 8;

// Front end loops
localparam integer OUS_DC_ACC_W = 14;
localparam integer OUS_DCQ_W = 10;
localparam integer OUS_FE_U_W = 11;
localparam integer OUS_GAIN_W = 12;
localparam integer OUS_GAIN_ACC_W = 20;
localparam [19:0] OUS_GAIN_RESET = 20'h10000;
localparam integer OUS_TA_SUM_W = 10;
localparam integer OUS_DO_SUM_W = 14;

// Equalizer
localparam integer OUS_FSE_TAPS = 16;
localparam integer OUS_TAP_W = 10;
localparam integer OUS_FSE_SHIFT = 8;

// Sign-sign LMS
localparam integer OUS_LMS_ACC_W = 16;
localparam integer OUS_LMS_FRAC_W = OUS_LMS_ACC_W - OUS_TAP_W;
localparam integer OUS_LMS_RGR_W = 15;
localparam integer OUS_LMS_HIST = 31;
localparam integer OUS_LMS_DELAY = 32;

// NCO, 2.22 step and 3.22 phase
localparam integer OUS_FRAC_W = 22;
localparam integer OUS_STEP_W = 24;
localparam integer OUS_PHASE_W = 25;
localparam integer OUS_ADJ_W = 26;
localparam integer OUS_ADJ_SAT_W = 20;
localparam integer OUS_DSTEP_W = 16;
localparam integer OUS_MU_W = 6;
localparam [23:0] OUS_STEP_MIN = 24'h4A4925;
localparam [23:0] OUS_STEP_MAX = 24'hF00000;
localparam [23:0] OUS_STEP_RESET = 24'h800000;
localparam integer OUS_EPOCH_W = 4;

// Farrow
localparam integer OUS_FAR_COEF_W = 14;
localparam integer OUS_FAR_POW_W = 10;
localparam integer OUS_FAR_RECIP = 683;
localparam integer OUS_FAR_SHIFT = 22;

// Acquisition
localparam integer OUS_RSTEP_W = 24;
localparam integer OUS_ACQ_POS_W = 40;
localparam integer OUS_ACQ_PROD_W = 17;
localparam integer OUS_ACQ_TRIG_W = 8;
localparam integer OUS_ACQ_SUM_W = 23;
localparam integer OUS_ACQ_PH_W = 16;
localparam integer OUS_ACQ_D_W = 40;
localparam integer OUS_ACQ_SP_W = 24;
localparam integer OUS_ACQ_BLOCKS = 64;
localparam integer OUS_ACQ_BLOCK_W = 6;
localparam integer OUS_ACQ_CORDIC_W = 20;
localparam integer OUS_ACQ_NORM_W = 18;
localparam integer OUS_ACQ_ITER = 12;
localparam integer OUS_ACQ_ANGLE_W = 16;
localparam integer OUS_ACQ_RATE_W = 19;
localparam integer OUS_ACQ_MAG_W = 16;
localparam integer OUS_ACQ_MIN_BEATS = 8;

// Counters and stamps
localparam integer OUS_SIDX_W = 16;
localparam integer OUS_BIDX_W = 16;
localparam integer OUS_STAMP_W = 22;

// Reader offsets of ous_2r, 1/64 sample, and the samples the banks reach
// before and after the beat
localparam integer OUS_OFS_MAX = 128;
localparam integer OUS_OFS_BEFORE = 3;
localparam integer OUS_OFS_AFTER = 4;

// Joint equalizer of ous_2r, taps with 8 fractional bits
localparam integer OUS_JEQ_TAPS = 5;
localparam integer OUS_JEQ_TAP_W = 10;
localparam integer OUS_JEQ_SHIFT = 8;
localparam integer OUS_JEQ_SUM_W = 24;

// Slicer, detector and loop filter
localparam integer OUS_TARGET_W = 10;
localparam integer OUS_IDEAL_W = 12;
localparam integer OUS_TED_W = 16;
localparam integer OUS_TED_SHIFT = 6;
localparam integer OUS_SHIFT_W = 5;
localparam integer OUS_GEARS = 3;

// Sector flags and the sector's zone, carried with every beat
localparam integer OUS_ZONE_W = 4;
localparam integer OUS_SF_FLAGS_W = 4;
localparam integer OUS_SF_W = OUS_SF_FLAGS_W + OUS_ZONE_W;
localparam integer OUS_SF_START = 0;
localparam integer OUS_SF_END = 1;
localparam integer OUS_SF_ACTIVE = 2;
localparam integer OUS_SF_ZERR = 3;
localparam integer OUS_SF_ZONE_LSB = OUS_SF_FLAGS_W;

// Stream and FIFO
localparam integer OUS_FIFO_DEPTH = 64;
localparam integer OUS_FIFO_AW = 6;
localparam integer OUS_PEND_W = 8;
localparam integer OUS_TUSER_W = 9;

// Pipeline latencies in cycles
localparam integer OUS_LAT_CTL = 1;
localparam integer OUS_LAT_FE = 3;
localparam integer OUS_LAT_FSE = 4;
localparam integer OUS_LAD_DEPTH = 20;
localparam integer OUS_LAT_ITP = 4;
localparam integer OUS_LAT_TL = 2;
localparam integer OUS_LAT_SM = 2;
localparam integer OUS_LAT_PCK = 2;
localparam integer OUS_LAT_JEQ = 3;
localparam integer OUS_LAT_LOOP = 9;
localparam integer OUS_LAT_ACQ = 19;
localparam integer OUS_LAT_LOOP_2R = OUS_LAT_LOOP + OUS_LAT_JEQ;
localparam integer OUS_LAT_BACK = 5;
localparam integer OUS_LAT_BACK_2R = OUS_LAT_BACK + OUS_LAT_JEQ;
localparam integer OUS_LAT_NCO = OUS_LAT_FE + OUS_LAT_FSE + OUS_LAD_DEPTH;
localparam integer OUS_CAPTURE_LOCK = 40;

// LMS of ous_2r: the joint error comes 3 cycles later, and an offset
// regressor can reach one beat further back
localparam integer OUS_LMS_DELAY_2R = OUS_LMS_DELAY + OUS_LAT_JEQ;
localparam integer OUS_LMS_HIST_2R = OUS_LMS_HIST + OUS_LAT_JEQ + 1;
