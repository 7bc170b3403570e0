module chl_l1d_tags_chk (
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

  localparam WRITES = 4;

  input clk;
  input rst_n;
  input [SET_W-1:0] ld0_look_set_c1;
  input [TAG_W-1:0] ld0_look_tag_c1;
  input ld0_accept_c1;
  input tag_ld0_hit_c1;
  input [WAY_W-1:0] tag_ld0_way_c1;
  input [SET_W-1:0] ld1_look_set_c1;
  input [TAG_W-1:0] ld1_look_tag_c1;
  input ld1_accept_c1;
  input tag_ld1_hit_c1;
  input [WAY_W-1:0] tag_ld1_way_c1;
  input mt_look_valid_m0;
  input [SET_W-1:0] mt_look_set_m0;
  input [TAG_W-1:0] mt_look_tag_m0;
  input [SET_W-1:0] st_look_set;
  input [TAG_W-1:0] st_look_tag;
  input tag_sh_hit;
  input [WAY_W-1:0] tag_sh_way;
  input [STATE_W-1:0] tag_sh_state;
  input [WAY_W-1:0] tag_sh_victim_way;
  input [STATE_W-1:0] tag_sh_victim_state;
  input [TAG_W-1:0] tag_sh_victim_tag;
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

  typedef logic [L1D_WAYS-1:0][TAG_W-1:0] row_tags_t;
  typedef logic [L1D_WAYS-1:0][STATE_W-1:0] row_states_t;
  typedef logic [L1D_WAYS-1:0] row_lru_t;

  // reference tags, written through the write ports
  // Bit n of a set's lru is node n of the tree, whose children are 2n and 2n+1. Bit 0 is unused.
  row_tags_t ref_tag[L1D_SETS];
  row_states_t ref_state[L1D_SETS];
  row_lru_t ref_lru[L1D_SETS];

  function automatic logic [WAY_W:0] ref_find(row_tags_t tags, row_states_t states,
                                              logic [TAG_W-1:0] tag);
    for (int way = 0; way < L1D_WAYS; way++) begin
      if (states[way] != STATE_I && tags[way] == tag) return {1'b1, WAY_W'(way)};
    end
    return '0;
  endfunction

  function automatic logic [WAY_W-1:0] ref_victim(row_states_t states, row_lru_t lru);
    int node = 1;
    for (int way = 0; way < L1D_WAYS; way++) begin
      if (states[way] == STATE_I) return WAY_W'(way);
    end
    while (node < L1D_WAYS) node = 2 * node + int'(lru[node]);
    return WAY_W'(node - L1D_WAYS);
  endfunction

  function automatic row_lru_t ref_touch(row_lru_t lru, logic [WAY_W-1:0] way);
    int node = 1;
    for (int level = WAY_W - 1; level >= 0; level--) begin
      lru[node] = !way[level];
      node = 2 * node + int'(way[level]);
    end
    return lru;
  endfunction

  // expected lookups
  logic [WAY_W:0] ld0_found;
  logic [WAY_W:0] ld1_found;
  logic [WAY_W:0] sh_found;
  logic [SET_W-1:0] sh_set;
  logic [TAG_W-1:0] sh_tag;
  logic [WAY_W-1:0] sh_victim;
  logic [STATE_W-1:0] sh_found_state;
  logic [STATE_W-1:0] sh_victim_state;
  logic [TAG_W-1:0] sh_victim_tag;
  logic [STATE_W-1:0] lane_state[2];
  logic [STATE_W-1:0] written_state;
  logic ld0_known;
  logic ld1_known;
  logic sh_known;
  logic ld0_touch;
  logic ld1_touch;

  always_comb begin
    sh_set = mt_look_valid_m0 ? mt_look_set_m0 : st_look_set;
    sh_tag = mt_look_valid_m0 ? mt_look_tag_m0 : st_look_tag;
    ld0_known = !$isunknown({ld0_look_set_c1, ld0_look_tag_c1});
    ld1_known = !$isunknown({ld1_look_set_c1, ld1_look_tag_c1});
    sh_known = !$isunknown({sh_set, sh_tag});
    ld0_found = ref_find(ref_tag[ld0_look_set_c1], ref_state[ld0_look_set_c1], ld0_look_tag_c1);
    ld1_found = ref_find(ref_tag[ld1_look_set_c1], ref_state[ld1_look_set_c1], ld1_look_tag_c1);
    sh_found = ref_find(ref_tag[sh_set], ref_state[sh_set], sh_tag);
    sh_found_state = sh_found[WAY_W] ? ref_state[sh_set][sh_found[WAY_W-1:0]] : STATE_I;
    sh_victim = ref_victim(ref_state[sh_set], ref_lru[sh_set]);
    sh_victim_state = ref_state[sh_set][sh_victim];
    sh_victim_tag = ref_tag[sh_set][sh_victim];
    for (int lane = 0; lane < 2; lane++) begin
      lane_state[lane] = ref_state[st_write_set[lane*SET_W+:SET_W]][st_write_way[lane*WAY_W+:WAY_W]];
    end
    written_state = ref_state[mt_state_set_m1][mt_state_way_m1];
    ld0_touch = ld0_accept_c1 && ld0_found[WAY_W];
    ld1_touch = ld1_accept_c1 && ld1_found[WAY_W];
  end

  // writes of the cycle, keyed by set and way
  // Both store lanes can write one line, on two banks, and their writes to M are then one write.
  logic [WRITES-1:0] write_valid;
  logic [WRITES*ROW_W-1:0] write_key;
  logic write_clash;

  always_comb begin
    write_valid = {st_write_valid, mt_install_we_m2, mt_state_we_m1};
    write_key = {
      st_write_set[SET_W+:SET_W],
      st_write_way[WAY_W+:WAY_W],
      st_write_set[0+:SET_W],
      st_write_way[0+:WAY_W],
      mt_install_set_m2,
      mt_install_way_m2,
      mt_state_set_m1,
      mt_state_way_m1
    };
    write_clash = 1'b0;
    for (int first = 0; first < WRITES; first++) begin
      for (int second = first + 1; second < WRITES; second++) begin
        if (write_valid[first] && write_valid[second] && !(first == 2 && second == 3) &&
            write_key[first*ROW_W+:ROW_W] == write_key[second*ROW_W+:ROW_W]) begin
          write_clash = 1'b1;
        end
      end
    end
  end

  // lru touches, load hits of the cycle before first and the install last
  logic [1:0] touch_c2;
  logic [SET_W-1:0] touch_set_c2[2];
  logic [WAY_W-1:0] touch_way_c2[2];
  row_lru_t lru_next[L1D_SETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) touch_c2 <= '0;
    else touch_c2 <= {ld1_touch, ld0_touch};
  end

  always_ff @(posedge clk) begin
    touch_set_c2[0] <= ld0_look_set_c1;
    touch_set_c2[1] <= ld1_look_set_c1;
    touch_way_c2[0] <= ld0_found[WAY_W-1:0];
    touch_way_c2[1] <= ld1_found[WAY_W-1:0];
  end

  always_comb begin
    for (int set = 0; set < L1D_SETS; set++) lru_next[set] = ref_lru[set];
    for (int pipe = 0; pipe < 2; pipe++) begin
      if (touch_c2[pipe]) begin
        lru_next[touch_set_c2[pipe]] = ref_touch(lru_next[touch_set_c2[pipe]], touch_way_c2[pipe]);
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (st_write_valid[lane]) begin
        lru_next[st_write_set[lane*SET_W+:SET_W]] =
            ref_touch(lru_next[st_write_set[lane*SET_W+:SET_W]], st_write_way[lane*WAY_W+:WAY_W]);
      end
    end
    if (mt_install_we_m2) begin
      lru_next[mt_install_set_m2] = ref_touch(lru_next[mt_install_set_m2], mt_install_way_m2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < L1D_SETS; set++) begin
        ref_state[set] <= '0;
        ref_lru[set]   <= '0;
      end
    end else begin
      for (int set = 0; set < L1D_SETS; set++) ref_lru[set] <= lru_next[set];
      for (int lane = 0; lane < 2; lane++) begin
        if (st_write_valid[lane]) begin
          ref_state[st_write_set[lane*SET_W+:SET_W]][st_write_way[lane*WAY_W+:WAY_W]] <= STATE_M;
        end
      end
      if (mt_state_we_m1) ref_state[mt_state_set_m1][mt_state_way_m1] <= mt_state_m1;
      if (mt_install_we_m2) begin
        ref_state[mt_install_set_m2][mt_install_way_m2] <= mt_install_state_m2;
        ref_tag[mt_install_set_m2][mt_install_way_m2]   <= mt_install_tag_m2;
      end
    end
  end

  // one valid copy of a line in its set after each install
  logic [SET_W-1:0] installed_set;
  logic installed;
  logic installed_twice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) installed <= 1'b0;
    else installed <= mt_install_we_m2;
  end

  always_ff @(posedge clk) installed_set <= mt_install_set_m2;

  always_comb begin
    installed_twice = 1'b0;
    for (int first = 0; first < L1D_WAYS; first++) begin
      for (int second = first + 1; second < L1D_WAYS; second++) begin
        if (ref_state[installed_set][first] != STATE_I &&
            ref_state[installed_set][second] != STATE_I &&
            ref_tag[installed_set][first] == ref_tag[installed_set][second]) begin
          installed_twice = 1'b1;
        end
      end
    end
  end

  // writes
  a_write_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !write_clash)
  else $error("chl_l1d_tags: two writes name one set and way in a cycle");

  a_store_owned0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   st_write_valid[0] |-> lane_state[0] inside {STATE_E, STATE_M})
  else $error("chl_l1d_tags: store lane 0 writes a way that is not in E or M");

  a_store_owned1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   st_write_valid[1] |-> lane_state[1] inside {STATE_E, STATE_M})
  else $error("chl_l1d_tags: store lane 1 writes a way that is not in E or M");

  a_state_write_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mt_state_we_m1 && mt_state_m1 != STATE_I |-> written_state != STATE_I)
  else $error("chl_l1d_tags: a state write makes an invalid way valid without its tag");

  a_install_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mt_install_we_m2 |-> mt_install_state_m2 != STATE_I)
  else $error("chl_l1d_tags: a line is installed in I");

  a_one_copy :
  assert property (@(posedge clk) disable iff (!rst_n) installed |-> !installed_twice)
  else $error("chl_l1d_tags: an install left two valid copies of one tag in its set");

  // lookups
  a_accept_known0 :
  assert property (@(posedge clk) disable iff (!rst_n) ld0_accept_c1 |-> ld0_known)
  else $error("chl_l1d_tags: pipe 0 accepted a load with an unknown address");

  a_accept_known1 :
  assert property (@(posedge clk) disable iff (!rst_n) ld1_accept_c1 |-> ld1_known)
  else $error("chl_l1d_tags: pipe 1 accepted a load with an unknown address");

  a_lookup0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ld0_known |-> tag_ld0_hit_c1 == ld0_found[WAY_W] &&
                   (!tag_ld0_hit_c1 || tag_ld0_way_c1 == ld0_found[WAY_W-1:0]))
  else $error("chl_l1d_tags: pipe 0 lookup differs from the reference");

  a_lookup1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ld1_known |-> tag_ld1_hit_c1 == ld1_found[WAY_W] &&
                   (!tag_ld1_hit_c1 || tag_ld1_way_c1 == ld1_found[WAY_W-1:0]))
  else $error("chl_l1d_tags: pipe 1 lookup differs from the reference");

  a_shared_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sh_known |-> tag_sh_hit == sh_found[WAY_W] && tag_sh_state == sh_found_state &&
                   (!tag_sh_hit || tag_sh_way == sh_found[WAY_W-1:0]))
  else $error("chl_l1d_tags: shared lookup differs from the reference");

  a_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sh_known |-> tag_sh_victim_way == sh_victim &&
                   tag_sh_victim_state == sh_victim_state &&
                   (sh_victim_state == STATE_I || tag_sh_victim_tag == sh_victim_tag))
  else $error("chl_l1d_tags: victim differs from the reference");

  c_victim_by_lru :
  cover property (@(posedge clk) disable iff (!rst_n)
                  mt_look_valid_m0 && sh_victim_state != STATE_I);

  c_both_loads_hit :
  cover property (@(posedge clk) disable iff (!rst_n) ld0_touch && ld1_touch);

  c_install_and_store_one_set :
  cover property (@(posedge clk) disable iff (!rst_n)
                  mt_install_we_m2 && st_write_valid[0] &&
                  st_write_set[0+:SET_W] == mt_install_set_m2);

  c_state_write_beside_install :
  cover property (@(posedge clk) disable iff (!rst_n) mt_state_we_m1 && mt_install_we_m2);

endmodule

bind chl_l1d_tags chl_l1d_tags_chk #(
    .L1D_SETS(L1D_SETS),
    .L1D_WAYS(L1D_WAYS),
    .L1D_MSHRS(L1D_MSHRS),
    .L1D_WB_ENTRIES(L1D_WB_ENTRIES)
) u_chl_l1d_tags_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ld0_look_set_c1(ld0_look_set_c1),
    .ld0_look_tag_c1(ld0_look_tag_c1),
    .ld0_accept_c1(ld0_accept_c1),
    .tag_ld0_hit_c1(tag_ld0_hit_c1),
    .tag_ld0_way_c1(tag_ld0_way_c1),
    .ld1_look_set_c1(ld1_look_set_c1),
    .ld1_look_tag_c1(ld1_look_tag_c1),
    .ld1_accept_c1(ld1_accept_c1),
    .tag_ld1_hit_c1(tag_ld1_hit_c1),
    .tag_ld1_way_c1(tag_ld1_way_c1),
    .mt_look_valid_m0(mt_look_valid_m0),
    .mt_look_set_m0(mt_look_set_m0),
    .mt_look_tag_m0(mt_look_tag_m0),
    .st_look_set(st_look_set),
    .st_look_tag(st_look_tag),
    .tag_sh_hit(tag_sh_hit),
    .tag_sh_way(tag_sh_way),
    .tag_sh_state(tag_sh_state),
    .tag_sh_victim_way(tag_sh_victim_way),
    .tag_sh_victim_state(tag_sh_victim_state),
    .tag_sh_victim_tag(tag_sh_victim_tag),
    .mt_state_we_m1(mt_state_we_m1),
    .mt_state_set_m1(mt_state_set_m1),
    .mt_state_way_m1(mt_state_way_m1),
    .mt_state_m1(mt_state_m1),
    .mt_install_we_m2(mt_install_we_m2),
    .mt_install_set_m2(mt_install_set_m2),
    .mt_install_way_m2(mt_install_way_m2),
    .mt_install_tag_m2(mt_install_tag_m2),
    .mt_install_state_m2(mt_install_state_m2),
    .st_write_valid(st_write_valid),
    .st_write_set(st_write_set),
    .st_write_way(st_write_way)
);
