// widths fixed by the core and the memory ports
localparam PA_W = 56;
localparam LINE_OFF_W = 6;
localparam LINE_W = PA_W - LINE_OFF_W;
localparam DW_OFF_W = 3;
localparam DW_W = PA_W - DW_OFF_W;
localparam DW_IN_LINE_W = LINE_OFF_W - DW_OFF_W;
localparam PAGE_OFF_W = 12;
localparam PPN_W = PA_W - PAGE_OFF_W;
localparam DATA_W = 64;
localparam DW_BYTES = 8;
localparam MSHR_TAG_W = 4;

// access size
localparam SIZE_W = 2;
localparam SIZE_BYTE = 2'd0;
localparam SIZE_HALF = 2'd1;
localparam SIZE_WORD = 2'd2;
localparam SIZE_DOUBLE = 2'd3;

// amo functions
localparam AMO_FN_W = 4;
localparam AMO_SWAP = 4'd0;
localparam AMO_ADD = 4'd1;
localparam AMO_XOR = 4'd2;
localparam AMO_AND = 4'd3;
localparam AMO_OR = 4'd4;
localparam AMO_MIN = 4'd5;
localparam AMO_MAX = 4'd6;
localparam AMO_MINU = 4'd7;
localparam AMO_MAXU = 4'd8;

// l1d load response status
localparam L1_STATUS_W = 2;
localparam L1_HIT = 2'd0;
localparam L1_MISS = 2'd1;
localparam L1_MISS_NO_MSHR = 2'd2;
localparam L1_ERROR = 2'd3;

// l1d atomic request kinds
localparam ATOM_KIND_W = 2;
localparam ATOM_LR = 2'd0;
localparam ATOM_SC = 2'd1;
localparam ATOM_AMO = 2'd2;

// coherence request kinds
localparam COH_INVALIDATE = 1'b0;
localparam COH_EVICT = 1'b1;

// register port
localparam REG_ADDR_W = 8;
localparam REG_DATA_W = 32;
