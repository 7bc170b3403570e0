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

  localparam ENTRIES = L1D_SETS * L1D_WAYS;
  localparam NODES = L1D_WAYS - 1;
  localparam ROW_TAGS_W = L1D_WAYS * TAG_W;
  localparam ROW_STATES_W = L1D_WAYS * STATE_W;
  localparam TOUCHES = 5;
  localparam [ENTRIES-1:0] ENTRY_ONE = 1;
  localparam [L1D_SETS-1:0] SET_ONE = 1;

  function [WAY_W-1:0] encode_way;
    input [L1D_WAYS-1:0] ways;
    integer index;
    begin
      encode_way = {WAY_W{1'b0}};
      for (index = 0; index < L1D_WAYS; index = index + 1) begin
        encode_way = encode_way | ({WAY_W{ways[index]}} & index[WAY_W-1:0]);
      end
    end
  endfunction

  function [WAY_W-1:0] lowest_way;
    input [L1D_WAYS-1:0] ways;
    integer index;
    begin
      lowest_way = {WAY_W{1'b0}};
      for (index = L1D_WAYS - 1; index >= 0; index = index - 1) begin
        if (ways[index]) begin
          lowest_way = index[WAY_W-1:0];
        end
      end
    end
  endfunction

  // node n of the tree has children 2n and 2n+1, and its bit names the half to evict
  function [WAY_W-1:0] lru_way;
    input [NODES-1:0] bits;
    integer level;
    integer position;
    begin
      position = 1;
      for (level = 0; level < WAY_W; level = level + 1) begin
        lru_way[WAY_W-1-level] = bits[position-1];
        position = 2 * position + (bits[position-1] ? 1 : 0);
      end
    end
  endfunction

  wire [ENTRIES*TAG_W-1:0] tag_value;
  wire [ENTRIES*STATE_W-1:0] tag_state;
  reg [L1D_SETS*NODES-1:0] tag_lru;

  // valid ways
  wire [ENTRIES-1:0] tag_valid;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_valid
      assign tag_valid[entry] = tag_state[entry*STATE_W+:STATE_W] != STATE_I;
    end
  endgenerate

  // load lookups
  wire [ROW_TAGS_W-1:0] ld0_row_tags = tag_value[ld0_look_set_c1*ROW_TAGS_W+:ROW_TAGS_W];
  wire [L1D_WAYS-1:0] ld0_row_valid = tag_valid[ld0_look_set_c1*L1D_WAYS+:L1D_WAYS];
  wire [ROW_TAGS_W-1:0] ld1_row_tags = tag_value[ld1_look_set_c1*ROW_TAGS_W+:ROW_TAGS_W];
  wire [L1D_WAYS-1:0] ld1_row_valid = tag_valid[ld1_look_set_c1*L1D_WAYS+:L1D_WAYS];
  wire [L1D_WAYS-1:0] ld0_hit_ways;
  wire [L1D_WAYS-1:0] ld1_hit_ways;

  // shared lookup
  wire [SET_W-1:0] sh_set = mt_look_valid_m0 ? mt_look_set_m0 : st_look_set;
  wire [TAG_W-1:0] sh_tag = mt_look_valid_m0 ? mt_look_tag_m0 : st_look_tag;
  wire [ROW_TAGS_W-1:0] sh_row_tags = tag_value[sh_set*ROW_TAGS_W+:ROW_TAGS_W];
  wire [ROW_STATES_W-1:0] sh_row_states = tag_state[sh_set*ROW_STATES_W+:ROW_STATES_W];
  wire [L1D_WAYS-1:0] sh_row_valid = tag_valid[sh_set*L1D_WAYS+:L1D_WAYS];
  wire [NODES-1:0] sh_row_lru = tag_lru[sh_set*NODES+:NODES];
  wire [L1D_WAYS-1:0] sh_hit_ways;
  reg [STATE_W-1:0] sh_hit_state;

  genvar way;
  generate
    for (way = 0; way < L1D_WAYS; way = way + 1) begin : g_way
      assign ld0_hit_ways[way] = ld0_row_valid[way] &
          (ld0_row_tags[way*TAG_W+:TAG_W] == ld0_look_tag_c1);
      assign ld1_hit_ways[way] = ld1_row_valid[way] &
          (ld1_row_tags[way*TAG_W+:TAG_W] == ld1_look_tag_c1);
      assign sh_hit_ways[way] = sh_row_valid[way] & (sh_row_tags[way*TAG_W+:TAG_W] == sh_tag);
    end
  endgenerate

  assign tag_ld0_hit_c1 = |ld0_hit_ways;
  assign tag_ld0_way_c1 = encode_way(ld0_hit_ways);
  assign tag_ld1_hit_c1 = |ld1_hit_ways;
  assign tag_ld1_way_c1 = encode_way(ld1_hit_ways);

  integer state_way;

  always @(*) begin
    sh_hit_state = STATE_I;
    for (state_way = 0; state_way < L1D_WAYS; state_way = state_way + 1) begin
      sh_hit_state = sh_hit_state |
          ({STATE_W{sh_hit_ways[state_way]}} & sh_row_states[state_way*STATE_W+:STATE_W]);
    end
  end

  assign tag_sh_hit   = |sh_hit_ways;
  assign tag_sh_way   = encode_way(sh_hit_ways);
  assign tag_sh_state = sh_hit_state;

  // victim
  wire sh_any_invalid = ~&sh_row_valid;
  wire [WAY_W-1:0] sh_victim_way = sh_any_invalid ? lowest_way(~sh_row_valid) : lru_way(sh_row_lru);

  assign tag_sh_victim_way   = sh_victim_way;
  assign tag_sh_victim_state = sh_row_states[sh_victim_way*STATE_W+:STATE_W];

  // tags are not reset, so an invalid victim reports tag zero to keep unknowns out of the
  // maintenance pipeline
  assign tag_sh_victim_tag   = {TAG_W{~sh_any_invalid}} & sh_row_tags[sh_victim_way*TAG_W+:TAG_W];

  // entry writes
  wire [ENTRIES-1:0] install_entry = {ENTRIES{mt_install_we_m2}} &
      (ENTRY_ONE << {mt_install_set_m2, mt_install_way_m2});
  wire [ENTRIES-1:0] state_entry = {ENTRIES{mt_state_we_m1}} &
      (ENTRY_ONE << {mt_state_set_m1, mt_state_way_m1});
  wire [ENTRIES-1:0] store0_entry = {ENTRIES{st_write_valid[0]}} &
      (ENTRY_ONE << {st_write_set[0+:SET_W], st_write_way[0+:WAY_W]});
  wire [ENTRIES-1:0] store1_entry = {ENTRIES{st_write_valid[1]}} &
      (ENTRY_ONE << {st_write_set[SET_W+:SET_W], st_write_way[WAY_W+:WAY_W]});

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      reg [STATE_W-1:0] state;
      reg [  TAG_W-1:0] value;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state <= STATE_I;
        end else if (install_entry[entry]) begin
          state <= mt_install_state_m2;
        end else if (state_entry[entry]) begin
          state <= mt_state_m1;
        end else if (store0_entry[entry] | store1_entry[entry]) begin
          state <= STATE_M;
        end
      end

      always @(posedge clk) begin
        if (install_entry[entry]) begin
          value <= mt_install_tag_m2;
        end
      end

      assign tag_state[entry*STATE_W+:STATE_W] = state;
      assign tag_value[entry*TAG_W+:TAG_W] = value;
    end
  endgenerate

  // load touches
  // A load hit touches the lru at the end of C2, which keeps the lookup off the lru registers.
  reg [1:0] tag_touch_c2;
  reg [2*SET_W-1:0] tag_touch_set_c2;
  reg [2*WAY_W-1:0] tag_touch_way_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_touch_c2 <= 2'b00;
    end else begin
      tag_touch_c2 <= {ld1_accept_c1 & tag_ld1_hit_c1, ld0_accept_c1 & tag_ld0_hit_c1};
    end
  end

  always @(posedge clk) begin
    tag_touch_set_c2 <= {ld1_look_set_c1, ld0_look_set_c1};
    tag_touch_way_c2 <= {tag_ld1_way_c1, tag_ld0_way_c1};
  end

  // lru touches, applied in this order so that an install is the most recent
  wire [TOUCHES-1:0] touch_valid = {
    mt_install_we_m2, st_write_valid[1], st_write_valid[0], tag_touch_c2[1], tag_touch_c2[0]
  };
  wire [TOUCHES*SET_W-1:0] touch_set = {
    mt_install_set_m2, st_write_set[SET_W+:SET_W], st_write_set[0+:SET_W], tag_touch_set_c2
  };
  wire [TOUCHES*WAY_W-1:0] touch_way = {
    mt_install_way_m2, st_write_way[WAY_W+:WAY_W], st_write_way[0+:WAY_W], tag_touch_way_c2
  };
  wire [TOUCHES*L1D_SETS-1:0] touch_sets;
  wire [TOUCHES*NODES-1:0] touch_path;
  wire [TOUCHES*NODES-1:0] touch_bits;

  genvar touch;
  genvar node;
  generate
    for (touch = 0; touch < TOUCHES; touch = touch + 1) begin : g_touch
      wire [WAY_W-1:0] touched_way = touch_way[touch*WAY_W+:WAY_W];

      assign touch_sets[touch*L1D_SETS+:L1D_SETS] = {L1D_SETS{touch_valid[touch]}} &
          (SET_ONE << touch_set[touch*SET_W+:SET_W]);

      // the nodes on the way's path point away from it
      for (node = 1; node <= NODES; node = node + 1) begin : g_node
        localparam LEVEL = $clog2(node + 1) - 1;
        localparam [WAY_W-1:0] OFFSET = node - (1 << LEVEL);

        if (LEVEL == 0) begin : g_root
          assign touch_path[touch*NODES+node-1] = 1'b1;
        end else begin : g_inner
          assign touch_path[touch*NODES+node-1] = touched_way[WAY_W-1-:LEVEL] == OFFSET[LEVEL-1:0];
        end
        assign touch_bits[touch*NODES+node-1] = ~touched_way[WAY_W-1-LEVEL];
      end
    end
  endgenerate

  reg [L1D_SETS*NODES-1:0] lru_next;
  integer set;
  integer lru_node;
  integer order;

  always @(*) begin
    lru_next = tag_lru;
    for (order = 0; order < TOUCHES; order = order + 1) begin
      for (set = 0; set < L1D_SETS; set = set + 1) begin
        for (lru_node = 0; lru_node < NODES; lru_node = lru_node + 1) begin
          if (touch_sets[order*L1D_SETS+set] && touch_path[order*NODES+lru_node]) begin
            lru_next[set*NODES+lru_node] = touch_bits[order*NODES+lru_node];
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_lru <= {L1D_SETS * NODES{1'b0}};
    end else begin
      tag_lru <= lru_next;
    end
  end

endmodule
