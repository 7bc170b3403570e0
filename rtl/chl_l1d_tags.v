module chl_l1d_tags (
    clk,
    rst_n,
    ld0_look_set_c1,
    ld0_look_tag_c1,
    ld0_accept_c1,
    tag_ld0_hit_c1,
    tag_ld0_way_c1,
    ld1_look_set_c1,
    ld1_look_tag_c1,
    ld1_accept_c1,
    tag_ld1_hit_c1,
    tag_ld1_way_c1,
    mt_look_valid_m0,
    mt_look_set_m0,
    mt_look_tag_m0,
    st_look_set,
    st_look_tag,
    tag_sh_hit,
    tag_sh_way,
    tag_sh_state,
    tag_sh_victim_way,
    tag_sh_victim_state,
    tag_sh_victim_tag,
    mt_state_we_m1,
    mt_state_set_m1,
    mt_state_way_m1,
    mt_state_m1,
    mt_install_we_m2,
    mt_install_set_m2,
    mt_install_way_m2,
    mt_install_tag_m2,
    mt_install_state_m2,
    st_write_valid,
    st_write_set,
    st_write_way
);
  parameter L1D_SETS = 64;
  parameter L1D_WAYS = 8;
  parameter L1D_MSHRS = 16;
  parameter L1D_WB_ENTRIES = 2;

  `include "chl_l1d_defs.vh"

  input clk;
  input rst_n;
  input [SET_W-1:0] ld0_look_set_c1;
  input [TAG_W-1:0] ld0_look_tag_c1;
  input ld0_accept_c1;
  output tag_ld0_hit_c1;
  output [WAY_W-1:0] tag_ld0_way_c1;
  input [SET_W-1:0] ld1_look_set_c1;
  input [TAG_W-1:0] ld1_look_tag_c1;
  input ld1_accept_c1;
  output tag_ld1_hit_c1;
  output [WAY_W-1:0] tag_ld1_way_c1;
  input mt_look_valid_m0;
  input [SET_W-1:0] mt_look_set_m0;
  input [TAG_W-1:0] mt_look_tag_m0;
  input [SET_W-1:0] st_look_set;
  input [TAG_W-1:0] st_look_tag;
  output tag_sh_hit;
  output [WAY_W-1:0] tag_sh_way;
  output [STATE_W-1:0] tag_sh_state;
  output [WAY_W-1:0] tag_sh_victim_way;
  output [STATE_W-1:0] tag_sh_victim_state;
  output [TAG_W-1:0] tag_sh_victim_tag;
  input mt_state_we_m1;
  input [SET_W-1:0] mt_state_set_m1;
  input [WAY_W-1:0] mt_state_way_m1;
  input [STATE_W-1:0] mt_state_m1;
  input mt_install_we_m2;
  input [SET_W-1:0] mt_install_set_m2;
  input [WAY_W-1:0] mt_install_way_m2;
  input [TAG_W-1:0] mt_install_tag_m2;
  input [STATE_W-1:0] mt_install_state_m2;
  input [2-1:0] st_write_valid;
  input [2*SET_W-1:0] st_write_set;
  input [2*WAY_W-1:0] st_write_way;

endmodule
