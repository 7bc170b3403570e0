`include "chl_mem.vh"

// widths fixed by the core
localparam ROB_IDX_W = 8;
localparam ROB_POS_W = ROB_IDX_W + 1;
localparam PC_W = 64;
localparam CAUSE_W = 5;
localparam CNT2_W = 2;

// SQ entries from the head registered for commit staging
localparam SQ_WINDOW = 6;

// sizes derived from the build parameters
localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
localparam LQ_PTR_W = LQ_IDX_W + 1;
localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
localparam SQ_PTR_W = SQ_IDX_W + 1;
localparam SB_IDX_W = $clog2(SB_ENTRIES);
localparam SB_PTR_W = SB_IDX_W + 1;
localparam MDP_IDX_W = $clog2(MDP_ENTRIES);
localparam WAIT_ARG_W = (SQ_IDX_W > MSHR_TAG_W) ?
    ((SQ_IDX_W > SB_IDX_W) ? SQ_IDX_W : SB_IDX_W) :
    ((MSHR_TAG_W > SB_IDX_W) ? MSHR_TAG_W : SB_IDX_W);

// op kinds
localparam KIND_W = 3;
localparam KIND_LOAD = 3'd0;
localparam KIND_STORE = 3'd1;
localparam KIND_LR = 3'd2;
localparam KIND_SC = 3'd3;
localparam KIND_AMO = 3'd4;
localparam KIND_FENCE = 3'd5;
localparam KIND_FENCE_TSO = 3'd6;

// op word fields
localparam OP_W = 16;
localparam OP_KIND_LSB = 0;
localparam OP_SIZE_LSB = 3;
localparam OP_SIGNED_BIT = 5;
localparam OP_AQ_BIT = 6;
localparam OP_RL_BIT = 7;
localparam OP_PRED_R_BIT = 8;
localparam OP_PRED_W_BIT = 9;
localparam OP_SUCC_R_BIT = 10;
localparam OP_SUCC_W_BIT = 11;
localparam OP_AMO_LSB = 12;

// exception causes
localparam CAUSE_LOAD_MISALIGNED = 5'd4;
localparam CAUSE_LOAD_ACCESS = 5'd5;
localparam CAUSE_STORE_MISALIGNED = 5'd6;
localparam CAUSE_STORE_ACCESS = 5'd7;
localparam CAUSE_LOAD_PAGE = 5'd13;
localparam CAUSE_STORE_PAGE = 5'd15;

// flush request causes
localparam FLUSH_CAUSE_W = 2;
localparam FLUSH_STORE_LOAD = 2'd0;
localparam FLUSH_LOAD_LOAD = 2'd1;
localparam FLUSH_ACQUIRE = 2'd2;

// replay wait conditions
localparam WAIT_W = 3;
localparam WAIT_NONE = 3'd0;
localparam WAIT_DATA = 3'd1;
localparam WAIT_COMMIT = 3'd2;
localparam WAIT_DRAIN = 3'd3;
localparam WAIT_ADDR = 3'd4;
localparam WAIT_FILL = 3'd5;
localparam WAIT_ANY_FILL = 3'd6;
localparam WAIT_PRED = 3'd7;

// register block
localparam REG_CTRL = 8'h00;
localparam REG_MDP_CLEAR = 8'h04;
localparam REG_BUILD = 8'h08;
localparam REG_CNT_LOADS = 8'h10;
localparam REG_CNT_STORES = 8'h14;
localparam REG_CNT_FORWARDS = 8'h18;
localparam REG_CNT_REPLAY_DATA = 8'h1c;
localparam REG_CNT_REPLAY_MISS = 8'h20;
localparam REG_CNT_REPLAY_BANK = 8'h24;
localparam REG_CNT_REPLAY_OVERLAP = 8'h28;
localparam REG_CNT_REPLAY_ADDR = 8'h2c;
localparam REG_CNT_FLUSH_STORE_LOAD = 8'h30;
localparam REG_CNT_FLUSH_ORDER = 8'h34;
localparam REG_CNT_PRED_WAIT = 8'h38;
localparam CTRL_CONSERVATIVE_BIT = 0;
localparam CTRL_MDP_DISABLE_BIT = 1;
localparam CTRL_COALESCE_DISABLE_BIT = 2;
localparam MDP_CLEAR_RESET = 32'h0010_0000;
localparam BUILD_LQ_LSB = 0;
localparam BUILD_SQ_LSB = 8;
localparam BUILD_SB_LSB = 16;
localparam BUILD_MDP_EN_BIT = 24;
localparam BUILD_COALESCE_BIT = 25;
localparam BUILD_VERSION_LSB = 28;
localparam BUILD_VERSION = 4'd1;
