module chl_sb_chk (
    clk,
    rst_n,
    cm_valid,
    cm_ready,
    cm_ld_cnt,
    cm_sq_cnt,
    sb_cm_fire,
    l1st0_valid,
    l1st0_ready,
    l1st0_addr,
    l1st0_data,
    l1st0_mask,
    l1st1_valid,
    l1st1_ready,
    l1st1_addr,
    l1st1_data,
    l1st1_mask,
    lp0_s1_search,
    lp0_s1_line,
    lp0_s1_start,
    lp0_s1_end,
    sb_lp0_s1_hit,
    sb_lp0_s1_hit_oh,
    lp0_s2_sb_sel,
    sb_lp0_s2_data,
    sb_lp0_s2_mask,
    sb_lp0_s2_dw,
    lp1_s1_search,
    lp1_s1_line,
    lp1_s1_start,
    lp1_s1_end,
    sb_lp1_s1_hit,
    sb_lp1_s1_hit_oh,
    lp1_s2_sb_sel,
    sb_lp1_s2_data,
    sb_lp1_s2_mask,
    sb_lp1_s2_dw,
    reg_coalesce_disable,
    sb_valid,
    sb_empty,
    sb_ev_stores,
    sq_window_kind,
    sq_window_line,
    sq_window_start,
    sq_window_end,
    sq_window_split,
    sq_window_data,
    sq_window_line2,
    sq_window_end2,
    sb_head_idx,
    sb_tail_idx,
    sb_count,
    sb_addr,
    sb_data,
    sb_mask,
    head0_cross,
    head0_first,
    head0_second,
    head1_cross,
    head1_first,
    head1_second,
    staged0_kind,
    staged1_kind
);

  parameter LQ_ENTRIES = 96;
  parameter SQ_ENTRIES = 64;
  parameter SB_ENTRIES = 16;
  parameter MDP_ENTRIES = 1024;
  parameter SB_COALESCE = 1;

  `include "chl_defs.vh"

  localparam ENTRY_W = DW_W + DATA_W + DW_BYTES;
  localparam DEPTH = SB_ENTRIES + 8;
  localparam int LINE_BYTES = 1 << LINE_OFF_W;

  input clk;
  input rst_n;
  input cm_valid;
  input cm_ready;
  input [CNT2_W-1:0] cm_ld_cnt;
  input [CNT2_W-1:0] cm_sq_cnt;
  input sb_cm_fire;
  input l1st0_valid;
  input l1st0_ready;
  input [DW_W-1:0] l1st0_addr;
  input [DATA_W-1:0] l1st0_data;
  input [DW_BYTES-1:0] l1st0_mask;
  input l1st1_valid;
  input l1st1_ready;
  input [DW_W-1:0] l1st1_addr;
  input [DATA_W-1:0] l1st1_data;
  input [DW_BYTES-1:0] l1st1_mask;
  input lp0_s1_search;
  input [LINE_W-1:0] lp0_s1_line;
  input [LINE_OFF_W-1:0] lp0_s1_start;
  input [LINE_OFF_W-1:0] lp0_s1_end;
  input sb_lp0_s1_hit;
  input [SB_ENTRIES-1:0] sb_lp0_s1_hit_oh;
  input [SB_ENTRIES-1:0] lp0_s2_sb_sel;
  input [DATA_W-1:0] sb_lp0_s2_data;
  input [DW_BYTES-1:0] sb_lp0_s2_mask;
  input [DW_IN_LINE_W-1:0] sb_lp0_s2_dw;
  input lp1_s1_search;
  input [LINE_W-1:0] lp1_s1_line;
  input [LINE_OFF_W-1:0] lp1_s1_start;
  input [LINE_OFF_W-1:0] lp1_s1_end;
  input sb_lp1_s1_hit;
  input [SB_ENTRIES-1:0] sb_lp1_s1_hit_oh;
  input [SB_ENTRIES-1:0] lp1_s2_sb_sel;
  input [DATA_W-1:0] sb_lp1_s2_data;
  input [DW_BYTES-1:0] sb_lp1_s2_mask;
  input [DW_IN_LINE_W-1:0] sb_lp1_s2_dw;
  input reg_coalesce_disable;
  input [SB_ENTRIES-1:0] sb_valid;
  input sb_empty;
  input [CNT2_W-1:0] sb_ev_stores;

  // head window of the SQ
  input [SQ_WINDOW*KIND_W-1:0] sq_window_kind;
  input [SQ_WINDOW*LINE_W-1:0] sq_window_line;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_start;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end;
  input [SQ_WINDOW-1:0] sq_window_split;
  input [SQ_WINDOW*DATA_W-1:0] sq_window_data;
  input [SQ_WINDOW*LINE_W-1:0] sq_window_line2;
  input [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end2;

  // buffer state
  input [SB_IDX_W-1:0] sb_head_idx;
  input [SB_IDX_W-1:0] sb_tail_idx;
  input [SB_PTR_W-1:0] sb_count;
  input [SB_ENTRIES*DW_W-1:0] sb_addr;
  input [SB_ENTRIES*DATA_W-1:0] sb_data;
  input [SB_ENTRIES*DW_BYTES-1:0] sb_mask;

  // staged images of the two head entries
  input head0_cross;
  input [ENTRY_W-1:0] head0_first;
  input [ENTRY_W-1:0] head0_second;
  input head1_cross;
  input [ENTRY_W-1:0] head1_first;
  input [ENTRY_W-1:0] head1_second;
  input [KIND_W-1:0] staged0_kind;
  input [KIND_W-1:0] staged1_kind;

  function automatic logic [DATA_W-1:0] byte_enables(input logic [DW_BYTES-1:0] mask);
    for (int b = 0; b < DW_BYTES; b++) byte_enables[8*b+:8] = {8{mask[b]}};
  endfunction

  function automatic logic [ENTRY_W-1:0] masked(input logic [ENTRY_W-1:0] image);
    return {
      image[ENTRY_W-1-:DW_W], image[DW_BYTES+:DATA_W] & byte_enables(image[DW_BYTES-1:0]),
      image[DW_BYTES-1:0]
    };
  endfunction

  // bytes of a part written over an entry
  function automatic logic [ENTRY_W-1:0] merge_part(input logic [ENTRY_W-1:0] entry,
                                                    input logic [ENTRY_W-1:0] part);
    merge_part = entry;
    for (int b = 0; b < DW_BYTES; b++) begin
      if (part[b]) begin
        merge_part[b] = 1'b1;
        merge_part[DW_BYTES+8*b+:8] = part[DW_BYTES+8*b+:8];
      end
    end
  endfunction

  // bytes of a store, counted from its range as the window holds no size
  function automatic int range_bytes(input logic [LINE_OFF_W-1:0] first,
                                     input logic [LINE_OFF_W-1:0] last, input logic split,
                                     input logic [LINE_OFF_W-1:0] last2);
    return (split ? LINE_BYTES + int'(last2) : int'(last)) - int'(first) + 1;
  endfunction

  // last byte of a store counted from the start of its line, so bytes past 63 are in line2
  function automatic int store_end(input logic [LINE_OFF_W-1:0] first, input int bytes);
    return int'(first) + bytes - 1;
  endfunction

  function automatic logic store_upper(input logic [LINE_OFF_W-1:0] first, input int bytes);
    return store_end(first, bytes) / DW_BYTES != int'(first) / DW_BYTES;
  endfunction

  // one doubleword of a store, built byte by byte
  function automatic logic [ENTRY_W-1:0] store_part(
      input logic [LINE_W-1:0] line, input logic [LINE_W-1:0] line2,
      input logic [LINE_OFF_W-1:0] first, input int bytes, input logic [DATA_W-1:0] data,
      input logic upper);
    int dw;
    int offset;
    logic [DATA_W-1:0] part_data;
    logic [DW_BYTES-1:0] part_mask;
    dw = int'(first) / DW_BYTES + (upper ? 1 : 0);
    part_data = '0;
    part_mask = '0;
    for (int i = 0; i < bytes; i++) begin
      offset = int'(first) + i;
      if (offset / DW_BYTES == dw) begin
        part_mask[offset%DW_BYTES] = 1'b1;
        part_data[8*(offset%DW_BYTES)+:8] = data[8*i+:8];
      end
    end
    return {(dw * DW_BYTES >= LINE_BYTES) ? line2 : line, DW_IN_LINE_W'(dw), part_data, part_mask};
  endfunction

  // youngest valid entry with a byte in [first, last] of the line
  function automatic logic [SB_ENTRIES-1:0] youngest_match(
      input logic search, input logic [LINE_W-1:0] line, input logic [LINE_OFF_W-1:0] first,
      input logic [LINE_OFF_W-1:0] last, input logic [SB_ENTRIES-1:0] valid,
      input logic [SB_IDX_W-1:0] tail, input logic [SB_ENTRIES*DW_W-1:0] addr,
      input logic [SB_ENTRIES*DW_BYTES-1:0] mask);
    int idx;
    int byte_pos;
    logic [DW_W-1:0] entry_addr;
    youngest_match = '0;
    if (search) begin
      for (int k = 1; k <= SB_ENTRIES; k++) begin
        idx = (int'(tail) + SB_ENTRIES - k) % SB_ENTRIES;
        entry_addr = addr[idx*DW_W+:DW_W];
        if (valid[idx] && youngest_match == '0 && entry_addr[DW_W-1:DW_IN_LINE_W] == line) begin
          for (int b = 0; b < DW_BYTES; b++) begin
            byte_pos = int'(entry_addr[DW_IN_LINE_W-1:0]) * DW_BYTES + b;
            if (mask[idx*DW_BYTES+b] && byte_pos >= int'(first) && byte_pos <= int'(last))
              youngest_match[idx] = 1'b1;
          end
        end
      end
    end
  endfunction

  // head entries, from the window the SQ registered in the previous cycle, past the ops that
  // committed in that cycle
  logic [CNT2_W-1:0] window_slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_slot <= '0;
    else window_slot <= sb_cm_fire ? cm_sq_cnt : '0;
  end

  logic [KIND_W-1:0] entry_kind[2];
  logic [LINE_W-1:0] entry_line[2];
  logic [LINE_OFF_W-1:0] entry_start[2];
  logic [LINE_OFF_W-1:0] entry_end[2];
  logic entry_split[2];
  logic [DATA_W-1:0] entry_data[2];
  logic [LINE_W-1:0] entry_line2[2];
  logic [LINE_OFF_W-1:0] entry_end2[2];
  int entry_bytes[2];

  always_comb begin
    int slot;
    for (int h = 0; h < 2; h++) begin
      slot = int'(window_slot) + h;
      entry_kind[h] = sq_window_kind[slot*KIND_W+:KIND_W];
      entry_line[h] = sq_window_line[slot*LINE_W+:LINE_W];
      entry_start[h] = sq_window_start[slot*LINE_OFF_W+:LINE_OFF_W];
      entry_end[h] = sq_window_end[slot*LINE_OFF_W+:LINE_OFF_W];
      entry_split[h] = sq_window_split[slot];
      entry_data[h] = sq_window_data[slot*DATA_W+:DATA_W];
      entry_line2[h] = sq_window_line2[slot*LINE_W+:LINE_W];
      entry_end2[h] = sq_window_end2[slot*LINE_OFF_W+:LINE_OFF_W];
      entry_bytes[h] = range_bytes(entry_start[h], entry_end[h], entry_split[h], entry_end2[h]);
    end
  end

  // commit
  wire [KIND_W-1:0] head0_kind = entry_kind[0];
  wire [KIND_W-1:0] head1_kind = entry_kind[1];
  wire store0 = sb_cm_fire && cm_sq_cnt >= 2'd1 && head0_kind == KIND_STORE;
  wire store1 = sb_cm_fire && cm_sq_cnt == 2'd2 && head1_kind == KIND_STORE;
  wire store0_upper = store_upper(entry_start[0], entry_bytes[0]);
  wire store1_upper = store_upper(entry_start[1], entry_bytes[1]);
  wire barrier0 = sb_cm_fire && cm_sq_cnt >= 2'd1 && head0_kind != KIND_STORE;
  wire barrier1 = sb_cm_fire && cm_sq_cnt == 2'd2 && head1_kind != KIND_STORE;

  wire [ENTRY_W-1:0] part_image[4];
  assign part_image[0] = store_part(
      entry_line[0], entry_line2[0], entry_start[0], entry_bytes[0], entry_data[0], 1'b0
  );
  assign part_image[1] = store_part(
      entry_line[0], entry_line2[0], entry_start[0], entry_bytes[0], entry_data[0], 1'b1
  );
  assign part_image[2] = store_part(
      entry_line[1], entry_line2[1], entry_start[1], entry_bytes[1], entry_data[1], 1'b0
  );
  assign part_image[3] = store_part(
      entry_line[1], entry_line2[1], entry_start[1], entry_bytes[1], entry_data[1], 1'b1
  );

  // drain
  wire lane0_fire = l1st0_valid && l1st0_ready;
  wire lane1_fire = l1st1_valid && l1st1_ready;
  wire [1:0] drain_count = 2'(lane0_fire) + 2'(lane1_fire);
  wire [ENTRY_W-1:0] lane0_payload = {
    l1st0_addr, l1st0_data & byte_enables(l1st0_mask), l1st0_mask
  };
  wire [ENTRY_W-1:0] lane1_payload = {
    l1st1_addr, l1st1_data & byte_enables(l1st1_mask), l1st1_mask
  };
  int head_next_idx;
  assign head_next_idx = (int'(sb_head_idx) + 1) % SB_ENTRIES;

  // expected doublewords in entry order, and the sequence number each entry was given
  logic [ENTRY_W-1:0] expected[DEPTH];
  int unsigned write_seq;
  int unsigned drain_seq;
  int unsigned entry_seq[SB_ENTRIES];

  // entries numbered below this take no merge, as a barrier committed after them
  int unsigned open_seq;

  // the entries after this cycle's commit, by the coalescing rules
  logic [ENTRY_W-1:0] expected_next[DEPTH];
  int unsigned write_seq_next;
  int unsigned open_seq_next;
  int unsigned entry_seq_next[SB_ENTRIES];
  logic [2:0] write_parts;
  logic [2:0] merged_parts;

  always_comb begin
    logic [ENTRY_W-1:0] part;
    logic present;
    int unsigned youngest;
    part = '0;
    present = 1'b0;
    youngest = 0;
    expected_next = expected;
    entry_seq_next = entry_seq;
    write_seq_next = write_seq;
    open_seq_next = open_seq;
    write_parts = '0;
    merged_parts = '0;
    for (int p = 0; p < 4; p++) begin
      if (p == 2 && barrier0) open_seq_next = write_seq_next;
      if ((p == 0 && store0) || (p == 1 && store0 && store0_upper) || (p == 2 && store1) ||
          (p == 3 && store1 && store1_upper)) begin
        part = part_image[p];

        // youngest entry of the doubleword that was in the buffer at the start of the cycle
        present = 1'b0;
        youngest = 0;
        for (int k = 1; k <= SB_ENTRIES; k++) begin
          if (!present && k <= int'(write_seq - drain_seq) &&
              expected[(write_seq-k)%DEPTH][ENTRY_W-1-:DW_W] == part[ENTRY_W-1-:DW_W]) begin
            present  = 1'b1;
            youngest = write_seq - k;
          end
        end

        if (SB_COALESCE != 0 && !reg_coalesce_disable && present && youngest - drain_seq >= 4 &&
            youngest >= open_seq_next) begin
          expected_next[youngest%DEPTH] = merge_part(expected_next[youngest%DEPTH], part);
          merged_parts++;
        end else begin
          expected_next[write_seq_next%DEPTH] = part;
          entry_seq_next[(int'(sb_tail_idx)+int'(write_parts))%SB_ENTRIES] = write_seq_next;
          write_seq_next++;
          write_parts++;
        end
      end
    end
    if (barrier1) open_seq_next = write_seq_next;
  end

  wire [SB_PTR_W-1:0] occupancy = SB_PTR_W'($countones(sb_valid));
  wire [SB_PTR_W-1:0] occupancy_next = occupancy + SB_PTR_W'(write_parts) - SB_PTR_W'(drain_count);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_seq <= 0;
      drain_seq <= 0;
      open_seq  <= 0;
    end else begin
      expected  <= expected_next;
      entry_seq <= entry_seq_next;
      write_seq <= write_seq_next;
      open_seq  <= open_seq_next;
      drain_seq <= drain_seq + 32'(drain_count);
    end
  end

  wire [ENTRY_W-1:0] expected0 = expected[drain_seq%DEPTH];
  wire [ENTRY_W-1:0] expected1 = expected[(drain_seq+1)%DEPTH];
  wire [ENTRY_W-1:0] expected0_masked = {
    expected0[ENTRY_W-1-:DW_W],
    expected0[DW_BYTES+:DATA_W] & byte_enables(expected0[DW_BYTES-1:0]),
    expected0[DW_BYTES-1:0]
  };
  wire [ENTRY_W-1:0] expected1_masked = {
    expected1[ENTRY_W-1-:DW_W],
    expected1[DW_BYTES+:DATA_W] & byte_enables(expected1[DW_BYTES-1:0]),
    expected1[DW_BYTES-1:0]
  };
  wire lane0_seq_ok = sb_valid[sb_head_idx] && entry_seq[sb_head_idx] == drain_seq;
  wire lane1_seq_ok = sb_valid[head_next_idx] && entry_seq[head_next_idx] == drain_seq + 1;

  // entries written this cycle were free
  logic write_overlaps_pending;
  always_comb begin
    write_overlaps_pending = 1'b0;
    for (int k = 0; k < 4; k++)
    if (k < int'(write_parts) && sb_valid[(int'(sb_tail_idx)+k)%SB_ENTRIES])
      write_overlaps_pending = 1'b1;
  end

  // entries drained last cycle must keep valid low and their payload
  logic [SB_ENTRIES-1:0] drain_oh;
  logic [SB_ENTRIES-1:0] drained_last;
  logic [SB_ENTRIES*ENTRY_W-1:0] payload_last;
  logic drained_entry_reused;
  always_comb begin
    drain_oh = '0;
    if (lane0_fire) drain_oh[sb_head_idx] = 1'b1;
    if (lane1_fire) drain_oh[head_next_idx] = 1'b1;
    drained_entry_reused = 1'b0;
    for (int i = 0; i < SB_ENTRIES; i++)
    if (drained_last[i] && (sb_valid[i] ||
          payload_last[i*ENTRY_W+:ENTRY_W] != {sb_addr[i*DW_W+:DW_W], sb_data[i*DATA_W+:DATA_W], sb_mask[i*DW_BYTES+:DW_BYTES]}))
      drained_entry_reused = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drained_last <= '0;
    else drained_last <= drain_oh;
  end

  always @(posedge clk) begin
    for (int i = 0; i < SB_ENTRIES; i++)
    payload_last[i*ENTRY_W+:ENTRY_W] <= {
      sb_addr[i*DW_W+:DW_W], sb_data[i*DATA_W+:DATA_W], sb_mask[i*DW_BYTES+:DW_BYTES]
    };
  end

  // search
  wire [SB_ENTRIES-1:0] lp0_youngest = youngest_match(
      lp0_s1_search, lp0_s1_line, lp0_s1_start, lp0_s1_end, sb_valid, sb_tail_idx, sb_addr, sb_mask
  );
  wire [SB_ENTRIES-1:0] lp1_youngest = youngest_match(
      lp1_s1_search, lp1_s1_line, lp1_s1_start, lp1_s1_end, sb_valid, sb_tail_idx, sb_addr, sb_mask
  );

  // reset
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> !cm_ready && !l1st0_valid && !l1st1_valid)
  else $error("chl_sb: cm_ready or a store lane valid is high in reset");

  // commit handshake
  a_cm_fire :
  assert property (@(posedge clk) disable iff (!rst_n) sb_cm_fire == (cm_valid && cm_ready))
  else $error("chl_sb: sb_cm_fire is not cm_valid and cm_ready");

  a_cm_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) cm_ready |-> occupancy + 4 <= SB_ENTRIES)
  else $error("chl_sb: cm_ready high with fewer than four free entries");

  a_cm_ready_rises :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && occupancy + 4 <= SB_ENTRIES |-> cm_ready)
  else $error("chl_sb: cm_ready low with four or more free entries");

  a_cm_counts :
  assert property (@(posedge clk) disable iff (!rst_n) sb_cm_fire |-> cm_sq_cnt <= 2'd2 && cm_ld_cnt <= 2'd2)
  else $error("chl_sb: commit count above two");

  a_store0_range :
  assert property (@(posedge clk) disable iff (!rst_n) store0 |->
    (entry_bytes[0] == 1 || entry_bytes[0] == 2 || entry_bytes[0] == 4 || entry_bytes[0] == 8) &&
    (!entry_split[0] || int'(entry_end[0]) == LINE_BYTES - 1))
  else $error("chl_sb: committed store in slot 0 has an empty or wrong-sized range or halves");

  a_store1_range :
  assert property (@(posedge clk) disable iff (!rst_n) store1 |->
    (entry_bytes[1] == 1 || entry_bytes[1] == 2 || entry_bytes[1] == 4 || entry_bytes[1] == 8) &&
    (!entry_split[1] || int'(entry_end[1]) == LINE_BYTES - 1))
  else $error("chl_sb: committed store in slot 1 has an empty or wrong-sized range or halves");

  a_head0_image :
  assert property (@(posedge clk) disable iff (!rst_n) store0 |->
    head0_cross == store0_upper && masked(head0_first) == masked(part_image[0]) &&
    (!store0_upper || masked(head0_second) == masked(part_image[1])))
  else $error("chl_sb: staged image of head 0 differs from the SQ head entry");

  a_head1_image :
  assert property (@(posedge clk) disable iff (!rst_n) store1 |->
    head1_cross == store1_upper && masked(head1_first) == masked(part_image[2]) &&
    (!store1_upper || masked(head1_second) == masked(part_image[3])))
  else $error("chl_sb: staged image of head 1 differs from the SQ head entry");

  a_head0_kind :
  assert property (@(posedge clk) disable iff (!rst_n) sb_cm_fire && cm_sq_cnt >= 2'd1 |->
    staged0_kind == head0_kind)
  else $error("chl_sb: staged kind of head 0 differs from the SQ head entry");

  a_head1_kind :
  assert property (@(posedge clk) disable iff (!rst_n) sb_cm_fire && cm_sq_cnt == 2'd2 |->
    staged1_kind == head1_kind)
  else $error("chl_sb: staged kind of head 1 differs from the SQ head entry");

  a_ev_stores :
  assert property (@(posedge clk) disable iff (!rst_n) sb_ev_stores == 2'(store0) + 2'(store1))
  else $error("chl_sb: sb_ev_stores differs from the stores retired");

  // occupancy
  a_occupancy_limit :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= SB_ENTRIES && sb_count == occupancy)
  else $error("chl_sb: occupancy above SB_ENTRIES or count differs from the valid entries");

  a_occupancy_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> occupancy == $past(occupancy_next))
  else $error("chl_sb: occupancy did not change by the doublewords written less those drained");

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) !write_overlaps_pending)
  else $error("chl_sb: commit writes an entry that has not drained");

  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) int'(write_seq - drain_seq) == int'(occupancy))
  else $error("chl_sb: committed doublewords not drained differ from the valid entries");

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sb_empty == (sb_valid == '0))
  else $error("chl_sb: sb_empty disagrees with sb_valid");

  // store lanes
  a_lane1_with_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) l1st1_valid |-> l1st0_valid)
  else $error("chl_sb: lane 1 valid without lane 0");

  a_lane0_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    l1st0_valid && !l1st0_ready |=> l1st0_valid && $stable(
      lane0_payload
  ))
  else $error("chl_sb: lane 0 dropped or changed its payload before it was taken");

  a_lane1_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    l1st1_valid && !lane0_fire |=> l1st1_valid && $stable(
      lane1_payload
  ))
  else $error("chl_sb: lane 1 dropped or changed its payload without a lane 0 transfer");

  a_lane1_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane0_fire && l1st1_valid && !lane1_fire |=> l1st0_valid && lane0_payload == $past(
      lane1_payload
  ))
  else $error("chl_sb: lane 1 entry not moved to lane 0 after a lane 0 transfer alone");

  // drain order
  a_lane0_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane0_fire |-> lane0_seq_ok && write_seq - drain_seq >= 1 && lane0_payload == expected0_masked)
  else $error("chl_sb: lane 0 transfer is not the oldest committed doubleword");

  a_lane1_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane1_fire |-> lane1_seq_ok && write_seq - drain_seq >= 2 && lane1_payload == expected1_masked)
  else $error("chl_sb: lane 1 transfer is not the doubleword after lane 0");

  a_drained_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !drained_entry_reused)
  else $error("chl_sb: entry reused or changed in the cycle after its drain");

  // search
  a_lp0_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sb_lp0_s1_hit_oh
  ) && sb_lp0_s1_hit == (sb_lp0_s1_hit_oh != '0))
  else $error("chl_sb: pipe 0 search result is not one-hot or disagrees with its hit");

  a_lp1_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sb_lp1_s1_hit_oh
  ) && sb_lp1_s1_hit == (sb_lp1_s1_hit_oh != '0))
  else $error("chl_sb: pipe 1 search result is not one-hot or disagrees with its hit");

  a_lp0_youngest :
  assert property (@(posedge clk) disable iff (!rst_n) sb_lp0_s1_hit_oh == lp0_youngest)
  else $error("chl_sb: pipe 0 search did not select the youngest overlapping entry");

  a_lp1_youngest :
  assert property (@(posedge clk) disable iff (!rst_n) sb_lp1_s1_hit_oh == lp1_youngest)
  else $error("chl_sb: pipe 1 search did not select the youngest overlapping entry");

  a_lp0_s2_sel :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lp0_s2_sb_sel))
  else $error("chl_sb: pipe 0 read select is not one-hot");

  a_lp1_s2_sel :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lp1_s2_sb_sel))
  else $error("chl_sb: pipe 1 read select is not one-hot");

  // cases worth seeing
  c_split_store0 :
  cover property (@(posedge clk) disable iff (!rst_n) store0 && entry_split[0]);

  c_split_store1 :
  cover property (@(posedge clk) disable iff (!rst_n) store1 && entry_split[1]);

  c_two_split_stores :
  cover property (@(posedge clk) disable iff (!rst_n)
    store0 && entry_split[0] && store1 && entry_split[1]);

  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) merged_parts != 0);

  c_merge_both_stores :
  cover property (@(posedge clk) disable iff (!rst_n) store0 && store1 && write_parts == 0);

  c_merge_after_barrier :
  cover property (@(posedge clk) disable iff (!rst_n) barrier0 && store1 && write_parts != 0 &&
    occupancy > 4);


  // lanes show every entry that has been in the buffer since the previous cycle
  int unsigned settled;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 0;
    else settled <= write_seq - drain_seq - 32'(drain_count);
  end

  a_lane0_settled :
  assert property (@(posedge clk) disable iff (!rst_n) l1st0_valid == (settled >= 1))
  else $error("chl_sb: lane 0 valid disagrees with the entries held since the previous cycle");

  a_lane1_settled :
  assert property (@(posedge clk) disable iff (!rst_n) l1st1_valid == (settled >= 2))
  else $error("chl_sb: lane 1 valid disagrees with the entries held since the previous cycle");

  c_lanes_full :
  cover property (@(posedge clk) disable iff (!rst_n) lane0_fire && lane1_fire && settled >= 4);

endmodule

bind chl_sb chl_sb_chk #(
    .LQ_ENTRIES (LQ_ENTRIES),
    .SQ_ENTRIES (SQ_ENTRIES),
    .SB_ENTRIES (SB_ENTRIES),
    .MDP_ENTRIES(MDP_ENTRIES),
    .SB_COALESCE(SB_COALESCE)
) u_chl_sb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cm_valid(cm_valid),
    .cm_ready(cm_ready),
    .cm_ld_cnt(cm_ld_cnt),
    .cm_sq_cnt(cm_sq_cnt),
    .sb_cm_fire(sb_cm_fire),
    .l1st0_valid(l1st0_valid),
    .l1st0_ready(l1st0_ready),
    .l1st0_addr(l1st0_addr),
    .l1st0_data(l1st0_data),
    .l1st0_mask(l1st0_mask),
    .l1st1_valid(l1st1_valid),
    .l1st1_ready(l1st1_ready),
    .l1st1_addr(l1st1_addr),
    .l1st1_data(l1st1_data),
    .l1st1_mask(l1st1_mask),
    .lp0_s1_search(lp0_s1_search),
    .lp0_s1_line(lp0_s1_line),
    .lp0_s1_start(lp0_s1_start),
    .lp0_s1_end(lp0_s1_end),
    .sb_lp0_s1_hit(sb_lp0_s1_hit),
    .sb_lp0_s1_hit_oh(sb_lp0_s1_hit_oh),
    .lp0_s2_sb_sel(lp0_s2_sb_sel),
    .sb_lp0_s2_data(sb_lp0_s2_data),
    .sb_lp0_s2_mask(sb_lp0_s2_mask),
    .sb_lp0_s2_dw(sb_lp0_s2_dw),
    .lp1_s1_search(lp1_s1_search),
    .lp1_s1_line(lp1_s1_line),
    .lp1_s1_start(lp1_s1_start),
    .lp1_s1_end(lp1_s1_end),
    .sb_lp1_s1_hit(sb_lp1_s1_hit),
    .sb_lp1_s1_hit_oh(sb_lp1_s1_hit_oh),
    .lp1_s2_sb_sel(lp1_s2_sb_sel),
    .sb_lp1_s2_data(sb_lp1_s2_data),
    .sb_lp1_s2_mask(sb_lp1_s2_mask),
    .sb_lp1_s2_dw(sb_lp1_s2_dw),
    .reg_coalesce_disable(reg_coalesce_disable),
    .sb_valid(sb_valid),
    .sb_empty(sb_empty),
    .sb_ev_stores(sb_ev_stores),
    .sq_window_kind(sq_window_kind),
    .sq_window_line(sq_window_line),
    .sq_window_start(sq_window_start),
    .sq_window_end(sq_window_end),
    .sq_window_split(sq_window_split),
    .sq_window_data(sq_window_data),
    .sq_window_line2(sq_window_line2),
    .sq_window_end2(sq_window_end2),
    .sb_head_idx(sb_head_idx),
    .sb_tail_idx(sb_tail_idx),
    .sb_count(sb_count),
    .sb_addr(sb_addr),
    .sb_data(sb_data),
    .sb_mask(sb_mask),
    .head0_cross(head0_cross),
    .head0_first(head0_first),
    .head0_second(head0_second),
    .head1_cross(head1_cross),
    .head1_first(head1_first),
    .head1_second(head1_second),
    .staged0_kind(head0_kind),
    .staged1_kind(head1_kind)
);
