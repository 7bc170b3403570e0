module chl_l1d_data (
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

  input clk;
  input rst_n;
  input [BANKS-1:0] ld0_bank_req_c1;
  input [SET_W-1:0] ld0_look_set_c1;
  input ld0_read_c1;
  input [WAY_W-1:0] ld0_read_way_c1;
  output dat_ld0_grant_c1;
  input [BANKS-1:0] ld1_bank_req_c1;
  input [SET_W-1:0] ld1_look_set_c1;
  input ld1_read_c1;
  input [WAY_W-1:0] ld1_read_way_c1;
  output dat_ld1_grant_c1;
  input mt_read_m1;
  input [BANKS-1:0] mt_read_banks_m1;
  input [SET_W-1:0] mt_read_set_m1;
  input [WAY_W-1:0] mt_read_way_m1;
  output [BANKS*DATA_W-1:0] dat_rdata;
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

  // run flop
  reg dat_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_run <= 1'b0;
    end else begin
      dat_run <= 1'b1;
    end
  end

  // load grant
  // Each write source selects the request bit of its own bank, so that the request address meets
  // only a set compare on its way to the grant. A store lane counts from its registered ready,
  // because its transfer depends on the lane valid of the cycle.
  wire [SET_W-1:0] st0_set = st_write_set[0+:SET_W];
  wire [SET_W-1:0] st1_set = st_write_set[SET_W+:SET_W];
  wire [BANK_W-1:0] st0_bank = st_write_bank[0+:BANK_W];
  wire [BANK_W-1:0] st1_bank = st_write_bank[BANK_W+:BANK_W];

  // A fill refuses every load, not only those of its set, so that the grant does not wait for a
  // set compare behind the clock tree of the fill register. Grants fill one cycle in four at most.
  wire ld0_fill_hit = mt_fill_we_m2;
  wire ld0_at_hit = at_write_valid & (at_write_set == ld0_look_set_c1) &
      ld0_bank_req_c1[at_write_bank];
  wire ld0_st0_hit = st_busy_valid[0] & (st0_set == ld0_look_set_c1) & ld0_bank_req_c1[st0_bank];
  wire ld0_st1_hit = st_busy_valid[1] & (st1_set == ld0_look_set_c1) & ld0_bank_req_c1[st1_bank];
  wire ld1_fill_hit = mt_fill_we_m2;
  wire ld1_at_hit = at_write_valid & (at_write_set == ld1_look_set_c1) &
      ld1_bank_req_c1[at_write_bank];
  wire ld1_st0_hit = st_busy_valid[0] & (st0_set == ld1_look_set_c1) & ld1_bank_req_c1[st0_bank];
  wire ld1_st1_hit = st_busy_valid[1] & (st1_set == ld1_look_set_c1) & ld1_bank_req_c1[st1_bank];
  wire ld1_shares_bank = |(ld0_bank_req_c1 & ld1_bank_req_c1);
  wire dat_ld_open = dat_run & ~mt_read_m1;

  assign dat_ld0_grant_c1 = dat_ld_open & ~ld0_fill_hit & ~ld0_at_hit & ~ld0_st0_hit & ~ld0_st1_hit;
  assign dat_ld1_grant_c1 = dat_ld_open & ~ld1_fill_hit & ~ld1_at_hit & ~ld1_st0_hit & ~ld1_st1_hit &
      ~ld1_shares_bank;

  // banks
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = bank;

      // read: maintenance readout, then pipe 0, then pipe 1
      wire mt_reads = mt_read_m1 & mt_read_banks_m1[bank];
      wire ld0_reads = ld0_read_c1 & ld0_bank_req_c1[bank];
      wire ld1_reads = ld1_read_c1 & ld1_bank_req_c1[bank];
      wire read_enable = mt_reads | ld0_reads | ld1_reads;
      wire [ROW_W-1:0] read_row = mt_reads ? {mt_read_set_m1, mt_read_way_m1} :
          ld0_reads ? {ld0_look_set_c1, ld0_read_way_c1} : {ld1_look_set_c1, ld1_read_way_c1};

      // write: fill, atomic or a store lane, never two of them in one bank
      wire at_writes = at_write_valid & (at_write_bank == BANK);
      wire st0_writes = st_write_valid[0] & (st0_bank == BANK);
      wire st1_writes = st_write_valid[1] & (st1_bank == BANK);
      wire write_enable = mt_fill_we_m2 | at_writes | st0_writes | st1_writes;
      wire [ROW_W-1:0] write_row = ({ROW_W{mt_fill_we_m2}} & {mt_fill_set_m2, mt_fill_way_m2}) |
          ({ROW_W{at_writes}} & {at_write_set, at_write_way}) |
          ({ROW_W{st0_writes}} & {st0_set, st_write_way[0+:WAY_W]}) |
          ({ROW_W{st1_writes}} & {st1_set, st_write_way[WAY_W+:WAY_W]});
      wire [DATA_W-1:0] write_data = ({DATA_W{mt_fill_we_m2}} &
          mt_fill_data_m2[bank*DATA_W+:DATA_W]) | ({DATA_W{at_writes}} & at_write_data) |
          ({DATA_W{st0_writes}} & st_write_data[0+:DATA_W]) |
          ({DATA_W{st1_writes}} & st_write_data[DATA_W+:DATA_W]);
      wire [DW_BYTES-1:0] write_mask = {DW_BYTES{mt_fill_we_m2}} |
          ({DW_BYTES{at_writes}} & at_write_mask) |
          ({DW_BYTES{st0_writes}} & st_write_mask[0+:DW_BYTES]) |
          ({DW_BYTES{st1_writes}} & st_write_mask[DW_BYTES+:DW_BYTES]);

      chl_ram_1r1w #(
          .DEPTH(BANK_ROWS),
          .WIDTH(DATA_W)
      ) u_ram (
          .clk  (clk),
          .ren  (read_enable),
          .raddr(read_row),
          .rdata(dat_rdata[bank*DATA_W+:DATA_W]),
          .wen  (write_enable),
          .waddr(write_row),
          .wdata(write_data),
          .wmask(write_mask)
      );
    end
  endgenerate

endmodule
