module chl_l1d_ldpipe_chk (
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
  input req_ready;
  input [PA_W-1:0] req_addr;
  input [SIZE_W-1:0] req_size;
  input rsp_valid;
  input [L1_STATUS_W-1:0] rsp_status;
  input [MSHR_TAG_W-1:0] rsp_tag;
  input [DATA_W-1:0] rsp_data;
  input [SET_W-1:0] ld_look_set_c1;
  input [TAG_W-1:0] ld_look_tag_c1;
  input ld_accept_c1;
  input tag_hit_c1;
  input [WAY_W-1:0] tag_way_c1;
  input [BANKS-1:0] ld_bank_req_c1;
  input dat_grant_c1;
  input ld_read_c1;
  input [WAY_W-1:0] ld_read_way_c1;
  input [BANKS*DATA_W-1:0] dat_rdata;
  input ld_miss_valid_c2;
  input [LINE_W-1:0] ld_miss_line_c2;
  input [L1_STATUS_W-1:0] ms_status_c2;
  input [MSHR_TAG_W-1:0] ms_tag_c2;
  input ld_ev_hit;
  input ld_ev_miss;
  input ld_ev_refused;

  // doublewords of the line that an access touches
  function automatic logic [BANKS-1:0] touched(logic [LINE_OFF_W-1:0] offset,
                                               logic [SIZE_W-1:0] size);
    logic [BANKS-1:0] banks = '0;
    for (int i = 0; i < (1 << size); i++) begin
      if (int'(offset) + i < LINE_BYTES) banks[(int'(offset)+i)/DW_BYTES] = 1'b1;
    end
    return banks;
  endfunction

  // the bytes of the access from the offset, taken from the banks that were read, zero elsewhere
  function automatic logic [DATA_W-1:0] aligned(
      logic [BANKS*DATA_W-1:0] rdata, logic [LINE_OFF_W-1:0] offset, logic [BANKS-1:0] banks,
      logic [SIZE_W-1:0] size);
    logic [DATA_W-1:0] data = '0;
    for (int i = 0; i < DW_BYTES; i++) begin
      int position = int'(offset) + i;
      if (i < (1 << size) && position < LINE_BYTES && banks[position/DW_BYTES]) begin
        data[8*i+:8] = rdata[8*position+:8];
      end
    end
    return data;
  endfunction

  // clear in reset and set by the first edge after it
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // requests taken, as seen in c2 and c3
  logic accepted_c2;
  logic accepted_c3;
  logic hit_c2;
  logic hit_c3;
  logic [LINE_W-1:0] line_c2;
  logic [LINE_OFF_W-1:0] offset_c2;
  logic [BANKS-1:0] banks_c2;
  logic [SIZE_W-1:0] size_c2;
  logic [L1_STATUS_W-1:0] status_c3;
  logic [MSHR_TAG_W-1:0] tag_c3;
  logic [DATA_W-1:0] data_c3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_c2 <= 1'b0;
      accepted_c3 <= 1'b0;
      hit_c2 <= 1'b0;
      hit_c3 <= 1'b0;
    end else begin
      accepted_c2 <= req_valid && req_ready;
      accepted_c3 <= accepted_c2;
      hit_c2 <= req_valid && req_ready && tag_hit_c1;
      hit_c3 <= hit_c2;
    end
  end

  always_ff @(posedge clk) begin
    line_c2 <= req_addr[PA_W-1:LINE_OFF_W];
    offset_c2 <= req_addr[LINE_OFF_W-1:0];
    banks_c2 <= touched(req_addr[LINE_OFF_W-1:0], req_size);
    size_c2 <= req_size;
    status_c3 <= ms_status_c2;
    tag_c3 <= ms_tag_c2;
    data_c3 <= aligned(dat_rdata, offset_c2, banks_c2, size_c2);
  end

  // expected c1 banks, and answers that must be known or in range
  logic [BANKS-1:0] expect_banks;
  logic two_banks;
  logic line_end;
  logic ms_answer_legal;
  logic response_known;

  always_comb begin
    expect_banks = req_valid ? touched(req_addr[LINE_OFF_W-1:0], req_size) : '0;
    two_banks = $countones(ld_bank_req_c1) == 2;
    line_end = int'(req_addr[LINE_OFF_W-1:0]) + (1 << req_size) > LINE_BYTES;
    ms_answer_legal = !$isunknown(ms_status_c2) && ms_status_c2 != L1_HIT &&
        (ms_status_c2 != L1_MISS || int'(ms_tag_c2) < L1D_MSHRS);
    response_known = !$isunknown(rsp_status) && !$isunknown(rsp_tag);
  end

  // reset values
  a_reset_quiet :
  assert property (@(posedge clk) !running |-> !req_ready && !rsp_valid && !ld_miss_valid_c2)
  else $error("l1d ldpipe: req_ready, rsp_valid or a miss is high in reset");

  // c1 request
  a_lookup_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ld_look_set_c1 == req_addr[LINE_OFF_W+:SET_W] &&
                   ld_look_tag_c1 == req_addr[PA_W-1:LINE_OFF_W+SET_W])
  else $error("l1d ldpipe: lookup set or tag is not taken from the request address");

  a_bank_request :
  assert property (@(posedge clk) disable iff (!rst_n) ld_bank_req_c1 == expect_banks)
  else
    $error(
        "l1d ldpipe: banks %b for offset %0d size %0d, expected %b",
        ld_bank_req_c1,
        req_addr[LINE_OFF_W-1:0],
        req_size,
        expect_banks
    );

  a_ready_is_grant :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready == dat_grant_c1)
  else $error("l1d ldpipe: req_ready differs from the bank grant");

  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n) ld_accept_c1 == (req_valid && req_ready))
  else $error("l1d ldpipe: accept differs from the request handshake");

  a_read_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ld_read_c1 == (ld_accept_c1 && tag_hit_c1) &&
                   (!ld_read_c1 || ld_read_way_c1 == tag_way_c1))
  else $error("l1d ldpipe: array read without an accepted hit, missing, or at another way");

  // c2 miss
  a_miss_presented :
  assert property (@(posedge clk) disable iff (!rst_n) ld_miss_valid_c2 == (accepted_c2 && !hit_c2))
  else $error("l1d ldpipe: miss valid does not follow an accepted request that missed");

  a_miss_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ld_miss_valid_c2 |-> ld_miss_line_c2 == line_c2)
  else $error("l1d ldpipe: miss line %h, request line %h", ld_miss_line_c2, line_c2);

  a_miss_answer :
  assert property (@(posedge clk) disable iff (!rst_n) ld_miss_valid_c2 |-> ms_answer_legal)
  else
    $error("l1d ldpipe: the MSHRs answer a miss with status %0d tag %0d", ms_status_c2, ms_tag_c2);

  // c3 response
  a_response_due :
  assert property (@(posedge clk) disable iff (!rst_n) accepted_c3 |-> rsp_valid)
  else $error("l1d ldpipe: no response two cycles after a request transfer");

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> accepted_c3)
  else $error("l1d ldpipe: response without a request transfer two cycles before");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> response_known)
  else $error("l1d ldpipe: response status or tag unknown");

  a_response_status :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid |-> (hit_c3 ? rsp_status == L1_HIT :
                                  rsp_status == status_c3 && rsp_tag == tag_c3))
  else
    $error(
        "l1d ldpipe: status %0d tag %0d, hit %b, MSHR answer %0d tag %0d",
        rsp_status,
        rsp_tag,
        hit_c3,
        status_c3,
        tag_c3
    );

  a_response_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && rsp_status == L1_MISS |-> int'(rsp_tag) < L1D_MSHRS)
  else $error("l1d ldpipe: miss tag %0d past the last MSHR", rsp_tag);

  a_response_data :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && hit_c3 |-> rsp_data == data_c3)
  else $error("l1d ldpipe: hit data %h, bank bytes %h", rsp_data, data_c3);

  // counter events
  a_events :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ld_ev_hit == hit_c2 && ld_ev_miss == (accepted_c2 && !hit_c2) &&
                   ld_ev_refused == (req_valid && !req_ready))
  else $error("l1d ldpipe: counter events differ from the requests");

  // cases worth seeing
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready);

  c_two_banks :
  cover property (@(posedge clk) disable iff (!rst_n) ld_read_c1 && two_banks);

  c_line_end :
  cover property (@(posedge clk) disable iff (!rst_n) ld_read_c1 && line_end);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) ld_accept_c1 && accepted_c2);

  c_miss_no_mshr :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_status == L1_MISS_NO_MSHR);

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_status == L1_ERROR);

endmodule

bind chl_l1d_ldpipe chl_l1d_ldpipe_chk #(
    .L1D_SETS(L1D_SETS),
    .L1D_WAYS(L1D_WAYS),
    .L1D_MSHRS(L1D_MSHRS),
    .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
) u_chl_l1d_ldpipe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_addr(req_addr),
    .req_size(req_size),
    .rsp_valid(rsp_valid),
    .rsp_status(rsp_status),
    .rsp_tag(rsp_tag),
    .rsp_data(rsp_data),
    .ld_look_set_c1(ld_look_set_c1),
    .ld_look_tag_c1(ld_look_tag_c1),
    .ld_accept_c1(ld_accept_c1),
    .tag_hit_c1(tag_hit_c1),
    .tag_way_c1(tag_way_c1),
    .ld_bank_req_c1(ld_bank_req_c1),
    .dat_grant_c1(dat_grant_c1),
    .ld_read_c1(ld_read_c1),
    .ld_read_way_c1(ld_read_way_c1),
    .dat_rdata(dat_rdata),
    .ld_miss_valid_c2(ld_miss_valid_c2),
    .ld_miss_line_c2(ld_miss_line_c2),
    .ms_status_c2(ms_status_c2),
    .ms_tag_c2(ms_tag_c2),
    .ld_ev_hit(ld_ev_hit),
    .ld_ev_miss(ld_ev_miss),
    .ld_ev_refused(ld_ev_refused)
);
