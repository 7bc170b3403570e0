module chl_l1d_ldpipe (
    clk,
    rst_n,
    req_valid,
    req_ready,
    req_addr,
    req_size,
    rsp_valid,
    rsp_status,
    rsp_tag,
    rsp_data,
    ld_look_set_c1,
    ld_look_tag_c1,
    ld_accept_c1,
    tag_hit_c1,
    tag_way_c1,
    ld_bank_req_c1,
    dat_grant_c1,
    ld_read_c1,
    ld_read_way_c1,
    dat_rdata,
    ld_miss_valid_c2,
    ld_miss_line_c2,
    ms_status_c2,
    ms_tag_c2,
    ld_ev_hit,
    ld_ev_miss,
    ld_ev_refused
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input req_valid;
  output req_ready;
  input [PA_W-1:0] req_addr;
  input [SIZE_W-1:0] req_size;
  output rsp_valid;
  output [L1_STATUS_W-1:0] rsp_status;
  output [MSHR_TAG_W-1:0] rsp_tag;
  output [DATA_W-1:0] rsp_data;
  output [SET_W-1:0] ld_look_set_c1;
  output [TAG_W-1:0] ld_look_tag_c1;
  output ld_accept_c1;
  input tag_hit_c1;
  input [WAY_W-1:0] tag_way_c1;
  output [BANKS-1:0] ld_bank_req_c1;
  input dat_grant_c1;
  output ld_read_c1;
  output [WAY_W-1:0] ld_read_way_c1;
  input [BANKS*DATA_W-1:0] dat_rdata;
  output ld_miss_valid_c2;
  output [LINE_W-1:0] ld_miss_line_c2;
  input [L1_STATUS_W-1:0] ms_status_c2;
  input [MSHR_TAG_W-1:0] ms_tag_c2;
  output ld_ev_hit;
  output ld_ev_miss;
  output ld_ev_refused;

  localparam [BANKS-1:0] BANK_ZERO = 1;

  // bytes of an access of each size, counted from its first
  function [DW_BYTES-1:0] size_bytes;
    input [SIZE_W-1:0] size;
    begin
      case (size)
        SIZE_BYTE: size_bytes = 8'h01;
        SIZE_HALF: size_bytes = 8'h03;
        SIZE_WORD: size_bytes = 8'h0f;
        default:   size_bytes = 8'hff;
      endcase
    end
  endfunction

  // the access runs into the next doubleword, decoded without an adder because the result goes
  // into req_ready in this cycle
  function crosses;
    input [DW_OFF_W-1:0] offset;
    input [SIZE_W-1:0] size;
    begin
      case (size)
        SIZE_BYTE: crosses = 1'b0;
        SIZE_HALF: crosses = &offset;
        SIZE_WORD: crosses = offset[2] & (offset[1] | offset[0]);
        default:   crosses = |offset;
      endcase
    end
  endfunction

  reg rsp_valid;
  reg [L1_STATUS_W-1:0] rsp_status;
  reg [MSHR_TAG_W-1:0] rsp_tag;
  reg [DATA_W-1:0] rsp_data;

  // c1 lookup
  assign ld_look_set_c1 = req_addr[LINE_OFF_W+:SET_W];
  assign ld_look_tag_c1 = req_addr[PA_W-1:LINE_OFF_W+SET_W];

  // c1 banks
  // kept to a decoder and a carry, because the data unit turns them into req_ready in this cycle
  wire [BANK_W-1:0] ld_bank_c1 = req_addr[LINE_OFF_W-1:DW_OFF_W];
  wire [BANKS-1:0] ld_first_bank_c1 = BANK_ZERO << ld_bank_c1;
  wire [BANKS-1:0] ld_next_bank_c1 = {ld_first_bank_c1[BANKS-2:0], 1'b0} & {BANKS{crosses(
      req_addr[DW_OFF_W-1:0], req_size
  )}};

  assign ld_bank_req_c1 = {BANKS{req_valid}} & (ld_first_bank_c1 | ld_next_bank_c1);

  // c1 handshake and read
  assign req_ready = dat_grant_c1;
  assign ld_accept_c1 = req_valid & dat_grant_c1;
  assign ld_read_c1 = ld_accept_c1 & tag_hit_c1;
  assign ld_read_way_c1 = tag_way_c1;
  assign ld_ev_refused = req_valid & ~dat_grant_c1;

  // c1 to c2
  reg ld_valid_c2;
  reg ld_hit_c2;
  reg ld_next_c2;
  reg [LINE_W-1:0] ld_line_c2;
  reg [LINE_OFF_W-1:0] ld_offset_c2;
  reg [DW_BYTES-1:0] ld_bytes_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid_c2 <= 1'b0;
      ld_hit_c2   <= 1'b0;
    end else begin
      ld_valid_c2 <= ld_accept_c1;
      ld_hit_c2   <= ld_read_c1;
    end
  end

  always @(posedge clk) begin
    if (ld_accept_c1) begin
      ld_next_c2   <= |ld_next_bank_c1;
      ld_line_c2   <= req_addr[PA_W-1:LINE_OFF_W];
      ld_offset_c2 <= req_addr[LINE_OFF_W-1:0];
      ld_bytes_c2  <= size_bytes(req_size);
    end
  end

  // c2 bank words
  // the second word is zero when its bank was not read, which also clears the bytes past the
  // line end
  wire [BANK_W-1:0] ld_bank_c2 = ld_offset_c2[LINE_OFF_W-1:DW_OFF_W];
  wire [BANK_W-1:0] ld_bank_next_c2 = ld_bank_c2 + 1'b1;
  wire [DATA_W-1:0] ld_word_c2 = dat_rdata[ld_bank_c2*DATA_W+:DATA_W];
  wire [DATA_W-1:0] ld_word_next_c2 = dat_rdata[ld_bank_next_c2*DATA_W+:DATA_W] &
      {DATA_W{ld_next_c2}};

  // c2 alignment
  wire [2*DATA_W-1:0] ld_pair_c2 = {ld_word_next_c2, ld_word_c2};
  wire [DATA_W-1:0] ld_shifted_c2 = ld_pair_c2[ld_offset_c2[DW_OFF_W-1:0]*8+:DATA_W];
  reg [DATA_W-1:0] ld_data_c2;
  integer byte_index;

  // bytes outside the access read as zero
  always @(*) begin
    for (byte_index = 0; byte_index < DW_BYTES; byte_index = byte_index + 1) begin
      ld_data_c2[byte_index*8+:8] = ld_shifted_c2[byte_index*8+:8] & {8{ld_bytes_c2[byte_index]}};
    end
  end

  // c2 miss
  assign ld_miss_valid_c2 = ld_valid_c2 & ~ld_hit_c2;
  assign ld_miss_line_c2 = ld_line_c2;
  assign ld_ev_hit = ld_hit_c2;
  assign ld_ev_miss = ld_miss_valid_c2;

  // c3 response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid <= 1'b0;
    else rsp_valid <= ld_valid_c2;
  end

  always @(posedge clk) begin
    if (ld_valid_c2) begin
      rsp_status <= ld_hit_c2 ? L1_HIT : ms_status_c2;
      rsp_tag <= ld_hit_c2 ? {MSHR_TAG_W{1'b0}} : ms_tag_c2;
    end
    if (ld_hit_c2) rsp_data <= ld_data_c2;
  end

endmodule
