module chl_l1d_data_chk (
    clk,
    rst_n,
    ld0_bank_req_c1,
    ld0_look_set_c1,
    ld0_read_c1,
    ld0_read_way_c1,
    dat_ld0_grant_c1,
    ld1_bank_req_c1,
    ld1_look_set_c1,
    ld1_read_c1,
    ld1_read_way_c1,
    dat_ld1_grant_c1,
    mt_read_m1,
    mt_read_banks_m1,
    mt_read_set_m1,
    mt_read_way_m1,
    dat_rdata,
    mt_fill_we_m2,
    mt_fill_set_m2,
    mt_fill_way_m2,
    mt_fill_data_m2,
    at_write_valid,
    at_write_set,
    at_write_way,
    at_write_bank,
    at_write_data,
    at_write_mask,
    st_busy_valid,
    st_write_valid,
    st_write_set,
    st_write_way,
    st_write_bank,
    st_write_data,
    st_write_mask
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  localparam READERS = 3;
  localparam WRITERS = 4;

  input clk;
  input rst_n;
  input [BANKS-1:0] ld0_bank_req_c1;
  input [SET_W-1:0] ld0_look_set_c1;
  input ld0_read_c1;
  input [WAY_W-1:0] ld0_read_way_c1;
  input dat_ld0_grant_c1;
  input [BANKS-1:0] ld1_bank_req_c1;
  input [SET_W-1:0] ld1_look_set_c1;
  input ld1_read_c1;
  input [WAY_W-1:0] ld1_read_way_c1;
  input dat_ld1_grant_c1;
  input mt_read_m1;
  input [BANKS-1:0] mt_read_banks_m1;
  input [SET_W-1:0] mt_read_set_m1;
  input [WAY_W-1:0] mt_read_way_m1;
  input [BANKS*DATA_W-1:0] dat_rdata;
  input mt_fill_we_m2;
  input [SET_W-1:0] mt_fill_set_m2;
  input [WAY_W-1:0] mt_fill_way_m2;
  input [LINE_DATA_W-1:0] mt_fill_data_m2;
  input at_write_valid;
  input [SET_W-1:0] at_write_set;
  input [WAY_W-1:0] at_write_way;
  input [BANK_W-1:0] at_write_bank;
  input [DATA_W-1:0] at_write_data;
  input [DW_BYTES-1:0] at_write_mask;
  input [2-1:0] st_busy_valid;
  input [2-1:0] st_write_valid;
  input [2*SET_W-1:0] st_write_set;
  input [2*WAY_W-1:0] st_write_way;
  input [2*BANK_W-1:0] st_write_bank;
  input [2*DATA_W-1:0] st_write_data;
  input [2*DW_BYTES-1:0] st_write_mask;

  // accesses of the cycle
  // The readers are the readout and pipes 0 and 1, the writers the fill, the atomic write and
  // lanes 0 and 1, in that order.
  logic [BANKS-1:0] read_bank[READERS];
  logic [ROW_W-1:0] read_row[READERS];
  logic [BANKS-1:0] write_bank[WRITERS];
  logic [ROW_W-1:0] write_row[WRITERS];
  logic [DATA_W-1:0] write_data[WRITERS][BANKS];
  logic [DW_BYTES-1:0] write_mask[WRITERS];
  logic [BANKS-1:0] busy_bank[WRITERS];
  logic [SET_W-1:0] busy_set[WRITERS];

  always_comb begin
    read_bank[0]  = {BANKS{mt_read_m1}} & mt_read_banks_m1;
    read_row[0]   = {mt_read_set_m1, mt_read_way_m1};
    read_bank[1]  = {BANKS{ld0_read_c1}} & ld0_bank_req_c1;
    read_row[1]   = {ld0_look_set_c1, ld0_read_way_c1};
    read_bank[2]  = {BANKS{ld1_read_c1}} & ld1_bank_req_c1;
    read_row[2]   = {ld1_look_set_c1, ld1_read_way_c1};

    write_bank[0] = {BANKS{mt_fill_we_m2}};
    write_row[0]  = {mt_fill_set_m2, mt_fill_way_m2};
    for (int bank = 0; bank < BANKS; bank++) begin
      write_data[0][bank] = mt_fill_data_m2[bank*DATA_W+:DATA_W];
      write_data[1][bank] = at_write_data;
      write_data[2][bank] = st_write_data[0+:DATA_W];
      write_data[3][bank] = st_write_data[DATA_W+:DATA_W];
    end
    write_mask[0] = '1;
    write_bank[1] = at_write_valid ? BANKS'(1) << at_write_bank : '0;
    write_row[1]  = {at_write_set, at_write_way};
    write_mask[1] = at_write_mask;
    for (int lane = 0; lane < 2; lane++) begin
      write_bank[2+lane] = st_write_valid[lane] ?
          BANKS'(1) << st_write_bank[lane*BANK_W+:BANK_W] : '0;
      write_row[2+lane] = {st_write_set[lane*SET_W+:SET_W], st_write_way[lane*WAY_W+:WAY_W]};
      write_mask[2+lane] = st_write_mask[lane*DW_BYTES+:DW_BYTES];
    end

    // writes that refuse a load, with the store lanes taken by their registered ready
    for (int writer = 0; writer < 2; writer++) begin
      busy_bank[writer] = write_bank[writer];
      busy_set[writer]  = write_row[writer][ROW_W-1-:SET_W];
    end
    for (int lane = 0; lane < 2; lane++) begin
      busy_bank[2+lane] = st_busy_valid[lane] ? BANKS'(1) << st_write_bank[lane*BANK_W+:BANK_W] : '0;
      busy_set[2+lane] = st_write_set[lane*SET_W+:SET_W];
    end
  end

  // conflicts of the cycle
  logic [BANKS-1:0] written_twice;
  logic [BANKS-1:0] word_clash;
  logic [BANKS-1:0] ld0_written;
  logic [BANKS-1:0] ld1_written;
  logic [BANKS-1:0] ld0_busy;
  logic [BANKS-1:0] ld1_busy;

  always_comb begin
    written_twice = '0;
    word_clash = '0;
    ld0_written = '0;
    ld1_written = '0;
    ld0_busy = '0;
    ld1_busy = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      int writes;
      writes = 0;
      for (int writer = 0; writer < WRITERS; writer++) begin
        if (write_bank[writer][bank]) writes++;
        for (int reader = 0; reader < READERS; reader++) begin
          if (read_bank[reader][bank] && write_bank[writer][bank] &&
              read_row[reader] == write_row[writer]) begin
            word_clash[bank] = 1'b1;
          end
        end
        if (write_bank[writer][bank] && write_row[writer][ROW_W-1-:SET_W] == ld0_look_set_c1) begin
          ld0_written[bank] = 1'b1;
        end
        if (write_bank[writer][bank] && write_row[writer][ROW_W-1-:SET_W] == ld1_look_set_c1) begin
          ld1_written[bank] = 1'b1;
        end
        if (busy_bank[writer][bank] && busy_set[writer] == ld0_look_set_c1) ld0_busy[bank] = 1'b1;
        if (busy_bank[writer][bank] && busy_set[writer] == ld1_look_set_c1) ld1_busy[bank] = 1'b1;
      end
      written_twice[bank] = writes > 1;
    end
  end

  // grant by the refusal rules, open from the first cycle after reset
  logic running;
  logic expect_grant0;
  logic expect_grant1;
  logic requests_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  assign requests_known = !$isunknown(
      {ld0_bank_req_c1, ld0_look_set_c1, ld1_bank_req_c1, ld1_look_set_c1}
  );
  assign expect_grant0 = running && !mt_read_m1 && !mt_fill_we_m2 && (ld0_bank_req_c1 & ld0_busy) == '0;
  assign expect_grant1 = running && !mt_read_m1 && !mt_fill_we_m2 && (ld1_bank_req_c1 & ld1_busy) == '0 &&
      (ld0_bank_req_c1 & ld1_bank_req_c1) == '0;

  // reference array, compared in the bytes written since reset
  logic [DATA_W-1:0] ref_word[BANKS][BANK_ROWS];
  logic [DW_BYTES-1:0] ref_known[BANKS][BANK_ROWS];
  logic [BANKS-1:0] read_any;
  logic [BANKS-1:0] read_any_q;
  logic [DATA_W-1:0] expect_word_q[BANKS];
  logic [DATA_W-1:0] expect_bits_q[BANKS];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      read_any[bank] = read_bank[0][bank] || read_bank[1][bank] || read_bank[2][bank];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_any_q <= '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int row = 0; row < BANK_ROWS; row++) ref_known[bank][row] <= '0;
      end
    end else begin
      read_any_q <= read_any;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int writer = WRITERS - 1; writer >= 0; writer--) begin
          if (write_bank[writer][bank]) begin
            for (int byte_index = 0; byte_index < DW_BYTES; byte_index++) begin
              if (write_mask[writer][byte_index]) begin
                ref_word[bank][write_row[writer]][byte_index*8+:8] <=
                    write_data[writer][bank][byte_index*8+:8];
                ref_known[bank][write_row[writer]][byte_index] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // the readout first, then pipe 0, then pipe 1
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [ROW_W-1:0] row;
      row = read_bank[0][bank] ? read_row[0] : read_bank[1][bank] ? read_row[1] : read_row[2];
      expect_word_q[bank] <= ref_word[bank][row];
      for (int byte_index = 0; byte_index < DW_BYTES; byte_index++) begin
        expect_bits_q[bank][byte_index*8+:8] <= {8{ref_known[bank][row][byte_index]}};
      end
    end
  end

  // writes and reads
  a_write_bank_once :
  assert property (@(posedge clk) disable iff (!rst_n) written_twice == '0)
  else $error("chl_l1d_data: two writes to one bank in a cycle, banks %b", $sampled(written_twice));

  a_read_write_word :
  assert property (@(posedge clk) disable iff (!rst_n) word_clash == '0)
  else
    $error("chl_l1d_data: a word is read and written in one cycle, banks %b", $sampled(word_clash));

  a_lane_write_ready0 :
  assert property (@(posedge clk) disable iff (!rst_n) st_write_valid[0] |-> st_busy_valid[0])
  else $error("chl_l1d_data: store lane 0 writes without its registered ready");

  a_lane_write_ready1 :
  assert property (@(posedge clk) disable iff (!rst_n) st_write_valid[1] |-> st_busy_valid[1])
  else $error("chl_l1d_data: store lane 1 writes without its registered ready");

  a_read_granted0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ld0_read_c1 |-> dat_ld0_grant_c1 && ld0_bank_req_c1 != '0)
  else $error("chl_l1d_data: pipe 0 reads without a grant");

  a_read_granted1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ld1_read_c1 |-> dat_ld1_grant_c1 && ld1_bank_req_c1 != '0)
  else $error("chl_l1d_data: pipe 1 reads without a grant");

  generate
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      a_rdata :
      assert property (@(posedge clk) disable iff (!rst_n)
                       read_any_q[bank] |->
                       ((dat_rdata[bank*DATA_W+:DATA_W] ^ expect_word_q[bank]) &
                        expect_bits_q[bank]) == '0)
      else $error("chl_l1d_data: bank %0d read data differs from the reference", bank);
    end
  endgenerate

  // grants
  a_grant_unwritten0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dat_ld0_grant_c1 |-> (ld0_bank_req_c1 & ld0_written) == '0)
  else $error("chl_l1d_data: pipe 0 granted on a bank written at its set");

  a_grant_unwritten1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dat_ld1_grant_c1 |-> (ld1_bank_req_c1 & ld1_written) == '0)
  else $error("chl_l1d_data: pipe 1 granted on a bank written at its set");

  a_pipe1_after_pipe0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dat_ld1_grant_c1 |-> (ld0_bank_req_c1 & ld1_bank_req_c1) == '0)
  else $error("chl_l1d_data: pipe 1 granted on a bank that pipe 0 holds");

  a_grant_rules0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   requests_known |-> dat_ld0_grant_c1 == expect_grant0)
  else $error("chl_l1d_data: pipe 0 grant differs from the refusal rules");

  a_grant_rules1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   requests_known |-> dat_ld1_grant_c1 == expect_grant1)
  else $error("chl_l1d_data: pipe 1 grant differs from the refusal rules");

  // from the second edge of a reset, so that a reset held from time zero has taken effect
  logic reset_held;

  always_ff @(posedge clk) reset_held <= !rst_n;

  a_reset_refuses :
  assert property (@(posedge clk) !rst_n && reset_held |-> !dat_ld0_grant_c1 && !dat_ld1_grant_c1)
  else $error("chl_l1d_data: a load is granted in reset");

  c_refused_by_lane :
  cover property (@(posedge clk) disable iff (!rst_n)
                  running && !mt_read_m1 && (ld0_bank_req_c1 & ld0_busy) != '0 &&
                  st_busy_valid != '0 && !mt_fill_we_m2);

  c_refused_by_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
                  mt_fill_we_m2 && ld0_bank_req_c1 != '0 && !dat_ld0_grant_c1);

  c_pipe1_refused_by_pipe0 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (ld0_bank_req_c1 & ld1_bank_req_c1) != '0 && dat_ld0_grant_c1);

  c_both_pipes_read :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_read_c1 && ld1_read_c1);

  c_read_beside_write :
  cover property (@(posedge clk) disable iff (!rst_n) (read_any & write_bank[0]) != '0);

endmodule

bind chl_l1d_data chl_l1d_data_chk #(
    .L1D_SETS(L1D_SETS),
    .L1D_WAYS(L1D_WAYS),
    .L1D_MSHRS(L1D_MSHRS),
    .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
) u_chl_l1d_data_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ld0_bank_req_c1(ld0_bank_req_c1),
    .ld0_look_set_c1(ld0_look_set_c1),
    .ld0_read_c1(ld0_read_c1),
    .ld0_read_way_c1(ld0_read_way_c1),
    .dat_ld0_grant_c1(dat_ld0_grant_c1),
    .ld1_bank_req_c1(ld1_bank_req_c1),
    .ld1_look_set_c1(ld1_look_set_c1),
    .ld1_read_c1(ld1_read_c1),
    .ld1_read_way_c1(ld1_read_way_c1),
    .dat_ld1_grant_c1(dat_ld1_grant_c1),
    .mt_read_m1(mt_read_m1),
    .mt_read_banks_m1(mt_read_banks_m1),
    .mt_read_set_m1(mt_read_set_m1),
    .mt_read_way_m1(mt_read_way_m1),
    .dat_rdata(dat_rdata),
    .mt_fill_we_m2(mt_fill_we_m2),
    .mt_fill_set_m2(mt_fill_set_m2),
    .mt_fill_way_m2(mt_fill_way_m2),
    .mt_fill_data_m2(mt_fill_data_m2),
    .at_write_valid(at_write_valid),
    .at_write_set(at_write_set),
    .at_write_way(at_write_way),
    .at_write_bank(at_write_bank),
    .at_write_data(at_write_data),
    .at_write_mask(at_write_mask),
    .st_busy_valid(st_busy_valid),
    .st_write_valid(st_write_valid),
    .st_write_set(st_write_set),
    .st_write_way(st_write_way),
    .st_write_bank(st_write_bank),
    .st_write_data(st_write_data),
    .st_write_mask(st_write_mask)
);
