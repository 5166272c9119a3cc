// every unit includes these constants whole and uses only some of them
/* verilator lint_off UNUSEDPARAM */

// modulation
localparam MOD_QPSK = 1'b0;
localparam MOD_16QAM = 1'b1;

// adaptation modes
localparam EQA_MODE_HOLD = 2'd0;
localparam EQA_MODE_CMA = 2'd1;
localparam EQA_MODE_RDE = 2'd2;
localparam EQA_MODE_DD = 2'd3;

// frame format
localparam FRAME_LEN = 4096;
localparam FRAME_LEN_LOG2 = 12;
localparam TRAIN_LEN = 64;
localparam PILOT_SPACING = 32;
localparam PILOT_SPACING_LOG2 = 5;
localparam PILOT_COUNT = 126;
localparam DATA_LEN = 3906;
localparam FRNUM_PILOTS = 24;

// prbs seeds for the known sequences
localparam [14:0] SEED_TRAIN_X = 15'h6b35;
localparam [14:0] SEED_TRAIN_Y = 15'h1d2c;
localparam [14:0] SEED_PILOT_X = 15'h1234;
localparam [14:0] SEED_PILOT_Y = 15'h4321;

// output symbol scale: a unit-energy point has magnitude SYM_UNIT
localparam SYM_UNIT = 512;
localparam SYM_QPSK_LEVEL = 362;
localparam SYM_QAM_LEVEL1 = 162;
localparam SYM_QAM_LEVEL3 = 486;

// tuser fields
localparam TUSER_SOF = 0;
localparam TUSER_MOD = 1;
localparam TUSER_COUNT_LSB = 2;
localparam TUSER_COUNT_W = 8;

// llr slot layout
localparam SLOT_W = 48;
localparam SLOT_Y_OFFSET = 24;

// commit
localparam COMMIT_LEAD_FRAMES = 2;
localparam COMMIT_MAX_AHEAD = 16'h7fff;

/* verilator lint_on UNUSEDPARAM */
