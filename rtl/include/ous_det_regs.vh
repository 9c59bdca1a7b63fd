// Ouessant-RC soft detector register map and profile layout
// Included inside module bodies; every name is a localparam.

localparam integer OUS_DET_APB_AW = 12;
localparam [31:0] OUS_DET_ID_VALUE = 32'h4F44_0100;

// Registers, byte addresses
localparam [11:0] OUS_DET_REG_ID = 12'h000;
localparam [11:0] OUS_DET_REG_CONFIG = 12'h004;
localparam [11:0] OUS_DET_REG_STATUS = 12'h008;
localparam [11:0] OUS_DET_REG_IRQ_EN = 12'h00C;
localparam [11:0] OUS_DET_REG_PROF_COMMIT = 12'h010;
localparam [11:0] OUS_DET_REG_PROF_ACTIVE = 12'h014;
localparam [11:0] OUS_DET_REG_PROF_VALID = 12'h018;
localparam [11:0] OUS_DET_REG_PROF_INVAL = 12'h01C;
localparam [11:0] OUS_DET_REG_SET_STATUS = 12'h020;
localparam [11:0] OUS_DET_REG_SECTOR_INFO = 12'h024;
localparam [11:0] OUS_DET_REG_SAT_COUNT = 12'h028;
localparam [11:0] OUS_DET_REG_SECTOR_COUNT = 12'h02C;

// Profile table window, shadow bank of each profile
localparam [11:0] OUS_DET_PROF_BASE = 12'h800;
localparam integer OUS_DET_PROF_STRIDE_WORDS = 32;
localparam integer OUS_DET_PRAM_BANKS = 4;
localparam integer OUS_DET_PRAM_DEPTH = 256;
localparam integer OUS_DET_PRAM_AW = 8;

// CONFIG fields
localparam integer OUS_DET_CFG_ENGINES_LSB = 0;
localparam integer OUS_DET_CFG_WIN_LSB = 8;
localparam integer OUS_DET_CFG_WARM_LSB = 16;

// STATUS and IRQ_EN bits
localparam integer OUS_DET_ST_SECTOR_DONE = 0;
localparam integer OUS_DET_ST_PROF_ERR = 1;
localparam integer OUS_DET_ST_FRAME_ERR = 2;
localparam integer OUS_DET_ST_LLR_SAT = 3;
localparam integer OUS_DET_ST_LOAD_DONE = 4;
localparam integer OUS_DET_ST_W = 5;

// SECTOR_INFO fields
localparam integer OUS_DET_SI_COUNT_LSB = 0;
localparam integer OUS_DET_SI_BAD = 16;
localparam integer OUS_DET_SI_PROF_ERR = 17;
localparam integer OUS_DET_SI_FRAME_ERR = 18;
localparam integer OUS_DET_SI_FIRST = 19;
localparam integer OUS_DET_SI_PROF_LSB = 20;
localparam integer OUS_DET_SI_IN_BAD = 24;

// SET_STATUS fields of set i, at 16i
localparam integer OUS_DET_SS_PROF_LSB = 0;
localparam integer OUS_DET_SS_LOADED = 4;
localparam integer OUS_DET_SS_LOADING = 5;
localparam integer OUS_DET_SS_COUNT_LSB = 8;

// Profile SHIFT word fields
localparam integer OUS_DET_SHIFT_E_LSB = 0;
localparam integer OUS_DET_SHIFT_LLR_LSB = 8;
