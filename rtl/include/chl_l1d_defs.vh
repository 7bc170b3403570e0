`include "chl_mem.vh"

// geometry
localparam SET_W = $clog2(L1D_SETS);
localparam WAY_W = $clog2(L1D_WAYS);
localparam TAG_W = LINE_W - SET_W;
localparam MSHR_W = $clog2(L1D_MSHRS);
localparam WB_W = (L1D_WB_ENTRIES > 1) ? $clog2(L1D_WB_ENTRIES) : 1;
localparam BANKS = 8;
localparam BANK_W = 3;
localparam LINE_BYTES = 64;
localparam LINE_DATA_W = LINE_BYTES * 8;
localparam BANK_ROWS = L1D_SETS * L1D_WAYS;
localparam ROW_W = SET_W + WAY_W;

// line states
localparam STATE_W = 2;
localparam STATE_I = 2'd0;
localparam STATE_S = 2'd1;
localparam STATE_E = 2'd2;
localparam STATE_M = 2'd3;

// acquire kinds
localparam ACQ_GETS = 1'b0;
localparam ACQ_GETM = 1'b1;

// grant permissions
localparam PERM_S = 1'b0;
localparam PERM_E = 1'b1;

// snoop kinds
localparam SNP_TOS = 1'b0;
localparam SNP_TOI = 1'b1;

// writeback kinds
localparam WB_PUTE = 1'b0;
localparam WB_PUTM = 1'b1;

// ownership request outcome of the store lanes and the atomic unit
localparam OWN_W = 2;
localparam OWN_TAKEN = 2'd0;
localparam OWN_RETRY = 2'd1;
localparam OWN_ERROR = 2'd2;

// maintenance operation kinds
localparam OPK_W = 2;
localparam OPK_GRANT = 2'd0;
localparam OPK_SNOOP = 2'd1;
localparam OPK_ATOMIC = 2'd2;

// register block
localparam L1R_LR_HOLD = 8'h00;
localparam L1R_ERR_STATUS = 8'h04;
localparam L1R_ERR_LINE_LO = 8'h08;
localparam L1R_ERR_LINE_HI = 8'h0c;
localparam L1R_BUILD = 8'h10;
localparam L1R_CNT_LOAD_HITS = 8'h20;
localparam L1R_CNT_LOAD_MISSES = 8'h24;
localparam L1R_CNT_LOADS_REFUSED = 8'h28;
localparam L1R_CNT_STORE_WRITES = 8'h2c;
localparam L1R_CNT_GETM = 8'h30;
localparam L1R_CNT_FILLS = 8'h34;
localparam L1R_CNT_WRITEBACKS = 8'h38;
localparam L1R_CNT_SNOOPS = 8'h3c;
localparam L1R_CNT_SNOOP_DIRTY = 8'h40;
localparam LR_HOLD_RESET = 32'd64;
localparam ERR_STORE_DROPPED_BIT = 0;
localparam ERR_OVERFLOW_BIT = 1;
localparam L1D_BUILD_SETS_LSB = 0;
localparam L1D_BUILD_WAYS_LSB = 8;
localparam L1D_BUILD_MSHRS_LSB = 16;
localparam L1D_BUILD_WB_LSB = 24;
localparam L1D_BUILD_VERSION_LSB = 28;
localparam L1D_BUILD_VERSION = 4'd1;
