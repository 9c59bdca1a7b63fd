// Ouessant-RC soft detector widths, geometry and latencies
// Included inside module bodies; every name is a localparam.

// Beat geometry
localparam integer OUS_DET_LANES = 8;
localparam integer OUS_DET_LANE_W = 3;
localparam integer OUS_DET_KEEP_CNT_W = 4;
localparam integer OUS_DET_TUSER_W = 9;
localparam integer OUS_DET_TDEST_W = 4;
localparam integer OUS_DET_BAD_BIT = 8;

// Trellis
localparam integer OUS_DET_STATES = 16;
localparam integer OUS_DET_STATE_W = 4;
localparam integer OUS_DET_BRANCHES = 32;
localparam integer OUS_DET_BRANCH_W = 5;
localparam integer OUS_DET_CLASSES = 8;
localparam integer OUS_DET_CLASS_W = 3;

// Datapath widths, set by the word-length study
localparam integer OUS_DET_Z_W = 8;
localparam integer OUS_DET_TAP_W = 8;
localparam integer OUS_DET_F_W = 18;
localparam integer OUS_DET_MEAN_W = 16;
localparam integer OUS_DET_DIFF_W = OUS_DET_F_W + 1;
localparam integer OUS_DET_LAMBDA_W = 8;
localparam integer OUS_DET_SHIFT_E_W = 4;
localparam integer OUS_DET_SHIFT_LLR_W = 3;
localparam integer OUS_DET_E_W = 6;
localparam integer OUS_DET_SQ_W = 2 * (OUS_DET_E_W - 1);
localparam integer OUS_DET_BM_W = 8;
localparam integer OUS_DET_SM_W = 12;
localparam integer OUS_DET_SUM_W = OUS_DET_SM_W + 1;
localparam integer OUS_DET_RAW_W = OUS_DET_SM_W + 1;
localparam integer OUS_DET_LLR_W = 8;
localparam integer OUS_DET_SAT_CNT_W = 16;

// Windows: W bauds a window, D bauds of warm-up, two bauds a step
localparam integer OUS_DET_WIN = 128;
localparam integer OUS_DET_WARM = 32;
localparam integer OUS_DET_WIN_BEATS = OUS_DET_WIN / OUS_DET_LANES;
localparam integer OUS_DET_WARM_BEATS = OUS_DET_WARM / OUS_DET_LANES;
localparam integer OUS_DET_HIST = 2;
localparam integer OUS_DET_PRE_BEATS = 5;
localparam integer OUS_DET_BUF_BEATS = OUS_DET_PRE_BEATS + OUS_DET_WIN_BEATS + OUS_DET_WARM_BEATS;
localparam integer OUS_DET_BUF_AW = 5;
localparam integer OUS_DET_STEPS = OUS_DET_WIN / 2;
localparam integer OUS_DET_STEP_AW = 6;
localparam integer OUS_DET_LEN_W = 8;
localparam integer OUS_DET_SPAN_W = 8;
localparam integer OUS_DET_ROWS = OUS_DET_WIN / OUS_DET_LANES;
localparam integer OUS_DET_ROW_AW = 4;

// Engines and queues
localparam integer OUS_DET_ENGINES = 6;
localparam integer OUS_DET_ENG_W = 3;
localparam integer OUS_DET_SETS = 2;
localparam integer OUS_DET_ORDER_DEPTH = 32;
localparam integer OUS_DET_ORDER_AW = 5;
localparam integer OUS_DET_OUT_DEPTH = 8;
localparam integer OUS_DET_OUT_AW = 3;
localparam integer OUS_DET_SET_CNT_W = 8;
localparam integer OUS_DET_COUNT_W = 16;

// Order FIFO entry: a window, a sector end, or both
localparam integer OUS_DET_ORD_WIN = 0;
localparam integer OUS_DET_ORD_ENG_LSB = 1;
localparam integer OUS_DET_ORD_END = OUS_DET_ORD_ENG_LSB + OUS_DET_ENG_W;
localparam integer OUS_DET_ORD_TAIL_LSB = OUS_DET_ORD_END + 1;
localparam integer OUS_DET_ORD_IN_BAD = OUS_DET_ORD_TAIL_LSB + OUS_DET_KEEP_CNT_W;
localparam integer OUS_DET_ORD_FRAME = OUS_DET_ORD_IN_BAD + 1;
localparam integer OUS_DET_ORD_ZERO = OUS_DET_ORD_FRAME + 1;
localparam integer OUS_DET_ORD_FIRST = OUS_DET_ORD_ZERO + 1;
localparam integer OUS_DET_ORD_PROF_LSB = OUS_DET_ORD_FIRST + 1;
localparam integer OUS_DET_ORD_SET = OUS_DET_ORD_PROF_LSB + OUS_DET_TDEST_W;
localparam integer OUS_DET_ORD_COUNT_LSB = OUS_DET_ORD_SET + 1;
localparam integer OUS_DET_ORD_SET_USE = OUS_DET_ORD_COUNT_LSB + OUS_DET_COUNT_W;
localparam integer OUS_DET_ORD_W = OUS_DET_ORD_SET_USE + 2;

// Profile entry as the active sets hold it
localparam integer OUS_DET_PROFILES = 16;
localparam integer OUS_DET_PROF_W = 4;
localparam integer OUS_DET_PROF_WORDS = 25;
localparam integer OUS_DET_PROF_BITS = OUS_DET_PROF_WORDS * 32;
localparam integer OUS_DET_PROF_WORD_CLASS = 0;
localparam integer OUS_DET_PROF_WORD_MEAN = 8;
localparam integer OUS_DET_PROF_WORD_SHIFT = 24;
localparam integer OUS_DET_LOAD_CYCLES = 8;

// Pipeline latencies in cycles
localparam integer OUS_DET_LAT_BM = 3;
localparam integer OUS_DET_LAT_LLR = 4;
