module tb_sq;
`ifdef CHL_REDUCED
  localparam int LQ_ENTRIES = 16;
  localparam int SQ_ENTRIES = 8;
  localparam int SB_ENTRIES = 4;
  localparam int MDP_ENTRIES = 64;
`else
  localparam int LQ_ENTRIES = 96;
  localparam int SQ_ENTRIES = 64;
  localparam int SB_ENTRIES = 16;
  localparam int MDP_ENTRIES = 1024;
`endif
  `include "chl_defs.vh"

  localparam int PIPES = 2;
  localparam int RANDOM_CYCLES = 6000;
  localparam int CYCLE_BUDGET = 40000;
  localparam int MAX_REPORTS = 20;
  localparam int LINE_BYTES = 1 << LINE_OFF_W;

  // dut ports
  logic clk;
  logic rst_n;

  logic alloc_sq_we0;
  logic [SQ_IDX_W-1:0] alloc_sq_idx0;
  logic [ROB_POS_W-1:0] alloc_sq_rob0;
  logic [OP_W-1:0] alloc_sq_op0;
  logic alloc_sq_we1;
  logic [SQ_IDX_W-1:0] alloc_sq_idx1;
  logic [ROB_POS_W-1:0] alloc_sq_rob1;
  logic [OP_W-1:0] alloc_sq_op1;
  logic [SQ_PTR_W-1:0] alloc_sq_head;
  logic [SQ_ENTRIES-1:0] alloc_sq_commit;

  logic sa_valid;
  wire sa_ready;
  logic [SQ_IDX_W-1:0] sa_idx;
  logic [PA_W-1:0] sa_addr;
  logic [PPN_W-1:0] sa_ppn2;
  logic sa_fault;
  logic [CAUSE_W-1:0] sa_cause;
  logic sd_valid;
  wire sd_ready;
  logic [SQ_IDX_W-1:0] sd_idx;
  logic [DATA_W-1:0] sd_data;
  wire sq_sd_fire;

  logic fl_valid;
  logic [ROB_POS_W-1:0] fl_rob;
  wire [SQ_ENTRIES-1:0] sq_kill;

  logic ld_search[PIPES];
  logic [LINE_W-1:0] ld_line[PIPES];
  logic [LINE_OFF_W-1:0] ld_start[PIPES];
  logic [LINE_OFF_W-1:0] ld_end[PIPES];
  logic [SQ_ENTRIES-1:0] ld_mask[PIPES];
  logic [SQ_ENTRIES-1:0] ld_mask_lo[PIPES];
  wire hit[PIPES];
  wire [SQ_ENTRIES-1:0] hit_oh[PIPES];
  wire unknown[PIPES];
  logic [SQ_ENTRIES-1:0] rd_sel[PIPES];
  wire [ROB_POS_W-1:0] rd_rob[PIPES];
  wire [KIND_W-1:0] rd_kind[PIPES];
  wire [LINE_OFF_W-1:0] rd_start[PIPES];
  wire [LINE_OFF_W-1:0] rd_end[PIPES];
  wire rd_split[PIPES];
  wire [DATA_W-1:0] rd_data[PIPES];
  wire rd_data_ready[PIPES];

  wire [SQ_ENTRIES-1:0] sq_addr_ready;
  wire [SQ_ENTRIES-1:0] sq_data_ready;

  wire [OP_W-1:0] sq_head0_op;
  wire [ROB_POS_W-1:0] sq_head0_rob;
  wire [LINE_W-1:0] sq_head0_line;
  wire [LINE_OFF_W-1:0] sq_head0_start;
  wire [DATA_W-1:0] sq_head0_data;
  wire cpl0_valid;
  wire [ROB_POS_W-1:0] cpl0_rob;
  wire cpl0_exc;
  wire [CAUSE_W-1:0] cpl0_cause;
  wire [DATA_W-1:0] cpl0_data;
  wire cpl1_valid;
  wire [ROB_POS_W-1:0] cpl1_rob;
  wire cpl1_exc;
  wire [CAUSE_W-1:0] cpl1_cause;
  wire [DATA_W-1:0] cpl1_data;
  wire sq_at_ready;
  wire [SQ_WINDOW*KIND_W-1:0] sq_window_kind;
  wire [SQ_WINDOW*LINE_W-1:0] sq_window_line;
  wire [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_start;
  wire [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end;
  wire [SQ_WINDOW-1:0] sq_window_split;
  wire [SQ_WINDOW*DATA_W-1:0] sq_window_data;
  wire [SQ_WINDOW*LINE_W-1:0] sq_window_line2;
  wire [SQ_WINDOW*LINE_OFF_W-1:0] sq_window_end2;

  chl_sq #(
      .LQ_ENTRIES (LQ_ENTRIES),
      .SQ_ENTRIES (SQ_ENTRIES),
      .SB_ENTRIES (SB_ENTRIES),
      .MDP_ENTRIES(MDP_ENTRIES)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_sq_we0        (alloc_sq_we0),
      .alloc_sq_idx0       (alloc_sq_idx0),
      .alloc_sq_rob0       (alloc_sq_rob0),
      .alloc_sq_op0        (alloc_sq_op0),
      .alloc_sq_we1        (alloc_sq_we1),
      .alloc_sq_idx1       (alloc_sq_idx1),
      .alloc_sq_rob1       (alloc_sq_rob1),
      .alloc_sq_op1        (alloc_sq_op1),
      .alloc_sq_head       (alloc_sq_head),
      .alloc_sq_commit     (alloc_sq_commit),
      .sa_valid            (sa_valid),
      .sa_ready            (sa_ready),
      .sa_idx              (sa_idx),
      .sa_addr             (sa_addr),
      .sa_ppn2             (sa_ppn2),
      .sa_fault            (sa_fault),
      .sa_cause            (sa_cause),
      .sd_valid            (sd_valid),
      .sd_ready            (sd_ready),
      .sd_idx              (sd_idx),
      .sd_data             (sd_data),
      .sq_sd_fire          (sq_sd_fire),
      .fl_valid            (fl_valid),
      .fl_rob              (fl_rob),
      .sq_kill             (sq_kill),
      .lp0_s1_search       (ld_search[0]),
      .lp0_s1_line         (ld_line[0]),
      .lp0_s1_start        (ld_start[0]),
      .lp0_s1_end          (ld_end[0]),
      .lp0_s1_mask         (ld_mask[0]),
      .lp0_s1_mask_lo      (ld_mask_lo[0]),
      .sq_lp0_s1_hit       (hit[0]),
      .sq_lp0_s1_hit_oh    (hit_oh[0]),
      .sq_lp0_s1_unknown   (unknown[0]),
      .lp0_s2_sq_sel       (rd_sel[0]),
      .sq_lp0_s2_rob       (rd_rob[0]),
      .sq_lp0_s2_kind      (rd_kind[0]),
      .sq_lp0_s2_start     (rd_start[0]),
      .sq_lp0_s2_end       (rd_end[0]),
      .sq_lp0_s2_split     (rd_split[0]),
      .sq_lp0_s2_data      (rd_data[0]),
      .sq_lp0_s2_data_ready(rd_data_ready[0]),
      .lp1_s1_search       (ld_search[1]),
      .lp1_s1_line         (ld_line[1]),
      .lp1_s1_start        (ld_start[1]),
      .lp1_s1_end          (ld_end[1]),
      .lp1_s1_mask         (ld_mask[1]),
      .lp1_s1_mask_lo      (ld_mask_lo[1]),
      .sq_lp1_s1_hit       (hit[1]),
      .sq_lp1_s1_hit_oh    (hit_oh[1]),
      .sq_lp1_s1_unknown   (unknown[1]),
      .lp1_s2_sq_sel       (rd_sel[1]),
      .sq_lp1_s2_rob       (rd_rob[1]),
      .sq_lp1_s2_kind      (rd_kind[1]),
      .sq_lp1_s2_start     (rd_start[1]),
      .sq_lp1_s2_end       (rd_end[1]),
      .sq_lp1_s2_split     (rd_split[1]),
      .sq_lp1_s2_data      (rd_data[1]),
      .sq_lp1_s2_data_ready(rd_data_ready[1]),
      .sq_addr_ready       (sq_addr_ready),
      .sq_data_ready       (sq_data_ready),
      .sq_head0_op         (sq_head0_op),
      .sq_head0_rob        (sq_head0_rob),
      .sq_head0_line       (sq_head0_line),
      .sq_head0_start      (sq_head0_start),
      .sq_head0_data       (sq_head0_data),
      .cpl0_valid          (cpl0_valid),
      .cpl0_rob            (cpl0_rob),
      .cpl0_exc            (cpl0_exc),
      .cpl0_cause          (cpl0_cause),
      .cpl0_data           (cpl0_data),
      .cpl1_valid          (cpl1_valid),
      .cpl1_rob            (cpl1_rob),
      .cpl1_exc            (cpl1_exc),
      .cpl1_cause          (cpl1_cause),
      .cpl1_data           (cpl1_data),
      .sq_at_ready         (sq_at_ready),
      .at_cpl_valid        (1'b0),
      .at_cpl_exc          (1'b0),
      .at_cpl_cause        ('0),
      .at_cpl_data         ('0),
      .sq_window_kind      (sq_window_kind),
      .sq_window_line      (sq_window_line),
      .sq_window_start     (sq_window_start),
      .sq_window_end       (sq_window_end),
      .sq_window_split     (sq_window_split),
      .sq_window_data      (sq_window_data),
      .sq_window_line2     (sq_window_line2),
      .sq_window_end2      (sq_window_end2)
  );

  // reference model of the entries
  bit m_valid[SQ_ENTRIES];
  bit [ROB_POS_W-1:0] m_rob[SQ_ENTRIES];
  bit [OP_W-1:0] m_op[SQ_ENTRIES];
  bit m_addr_ready[SQ_ENTRIES];
  bit m_empty[SQ_ENTRIES];
  bit [LINE_W-1:0] m_line[SQ_ENTRIES];
  bit [LINE_OFF_W-1:0] m_start[SQ_ENTRIES];
  bit [LINE_OFF_W-1:0] m_end[SQ_ENTRIES];
  bit [DATA_W-1:0] m_data[SQ_ENTRIES];
  bit m_data_ready[SQ_ENTRIES];
  int m_commit_cycle[SQ_ENTRIES];
  bit m_exc[SQ_ENTRIES];
  bit [CAUSE_W-1:0] m_cause[SQ_ENTRIES];
  int m_addr_cycle[SQ_ENTRIES];
  int m_data_cycle[SQ_ENTRIES];
  bit m_reported[SQ_ENTRIES];

  // completion registers as the model expects them
  bit exp_cpl_valid[2];
  bit [ROB_POS_W-1:0] exp_cpl_rob[2];
  bit exp_cpl_exc[2];
  bit [CAUSE_W-1:0] exp_cpl_cause[2];

  // queue positions as sequence numbers that never wrap
  int head_seq;
  int tail_seq;
  int pending_allocs;
  bit [ROB_POS_W-1:0] next_rob;

  // the load in each pipe this cycle
  int ld_position[PIPES];
  int ld_head[PIPES];

  // head window expected in this cycle, taken from the entries at the head of the last cycle
  bit win_valid[SQ_WINDOW];
  bit win_addr[SQ_WINDOW];
  bit win_data[SQ_WINDOW];
  int win_entry[SQ_WINDOW];
  bit [KIND_W-1:0] win_kind[SQ_WINDOW];
  bit [LINE_W-1:0] win_line[SQ_WINDOW];
  bit [LINE_OFF_W-1:0] win_start[SQ_WINDOW];
  bit [LINE_OFF_W-1:0] win_end[SQ_WINDOW];
  bit [DATA_W-1:0] win_value[SQ_WINDOW];

  // expected search results of the last checked cycle
  bit exp_hit[PIPES];
  bit [SQ_ENTRIES-1:0] exp_oh[PIPES];
  bit exp_unknown[PIPES];

  // loops over the entries run to this variable so that Verilator does not unroll them
  int entries;

  int cycle;
  int errors;
  int checks;
  int completions;
  string first_error;
  string test_name;
  int seed;

  // line addresses shared by the stores and loads
  bit [LINE_W-1:0] lines[4];

  function automatic int index_of(int seq);
    return seq % SQ_ENTRIES;
  endfunction

  function automatic bit [SQ_PTR_W-1:0] pointer_of(int seq);
    bit [SQ_PTR_W-1:0] pointer;
    pointer[SQ_IDX_W-1:0] = index_of(seq);
    pointer[SQ_IDX_W] = (seq / SQ_ENTRIES) % 2;
    return pointer;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= MAX_REPORTS) $display("cycle %0d: %s", cycle, message);
  endfunction

  // a is older than b
  function automatic bit rob_before(bit [ROB_POS_W-1:0] a, bit [ROB_POS_W-1:0] b);
    if (a[ROB_POS_W-1] == b[ROB_POS_W-1]) return a[ROB_POS_W-2:0] < b[ROB_POS_W-2:0];
    return a[ROB_POS_W-2:0] > b[ROB_POS_W-2:0];
  endfunction

  function automatic bit killed(int i);
    return fl_valid && m_valid[i] && !rob_before(m_rob[i], fl_rob);
  endfunction

  // complete once the address is two cycles old and the data (or a fault) one cycle old
  function automatic bit eligible(int i);
    bit address_old = m_addr_ready[i] && cycle >= m_addr_cycle[i] + 2;
    bit data_old = m_data_ready[i] && cycle >= m_data_cycle[i] + 1;
    return m_valid[i] && !m_reported[i] && address_old && (m_exc[i] || data_old);
  endfunction

  function automatic bit [KIND_W-1:0] kind_of(int i);
    return m_op[i][OP_KIND_LSB+:KIND_W];
  endfunction

  function automatic bit [SIZE_W-1:0] size_of(int i);
    return m_op[i][OP_SIZE_LSB+:SIZE_W];
  endfunction

  function automatic int onehot_index(bit [SQ_ENTRIES-1:0] vector);
    for (int i = 0; i < entries; i++) if (vector[i]) return i;
    return -1;
  endfunction

  // youngest older store that overlaps the load, walking back from the load's position
  function automatic void reference_search(
      input int p, output bit ref_hit, output bit [SQ_ENTRIES-1:0] ref_oh, output bit ref_unknown);
    ref_hit = 0;
    ref_oh = '0;
    ref_unknown = 0;
    if (ld_search[p] !== 1'b1) return;
    for (int seq = ld_position[p] - 1; seq >= ld_head[p]; seq--) begin
      int i = index_of(seq);
      if (!m_addr_ready[i]) ref_unknown = 1;
      else if (!m_empty[i] && m_line[i] == ld_line[p] && m_start[i] <= ld_end[p] &&
               ld_start[p] <= m_end[i]) begin
        if (!ref_hit) ref_oh[i] = 1'b1;
        ref_hit = 1;
      end
    end
  endfunction

  // compare the outputs of this cycle
  function automatic void check_outputs();
    for (int p = 0; p < PIPES; p++) begin
      int i;
      reference_search(p, exp_hit[p], exp_oh[p], exp_unknown[p]);
      checks++;
      if (hit[p] !== exp_hit[p] || hit_oh[p] !== exp_oh[p] || unknown[p] !== exp_unknown[p])
        fail($sformatf(
             "pipe %0d search line %h bytes %0d..%0d head %0d position %0d: hit %b oh %h unknown %b, expected %b %h %b",
             p,
             ld_line[p],
             ld_start[p],
             ld_end[p],
             ld_head[p],
             ld_position[p],
             hit[p],
             hit_oh[p],
             unknown[p],
             exp_hit[p],
             exp_oh[p],
             exp_unknown[p]
             ));

      i = onehot_index(rd_sel[p]);
      if (i < 0) continue;
      checks++;
      if (rd_rob[p] !== m_rob[i] || rd_kind[p] !== kind_of(
              i
          ) || rd_data_ready[p] !== m_data_ready[i])
        fail($sformatf(
             "pipe %0d read of entry %0d: rob %h kind %0d data_ready %b, expected %h %0d %b",
             p,
             i,
             rd_rob[p],
             rd_kind[p],
             rd_data_ready[p],
             m_rob[i],
             kind_of(
                 i
             ),
             m_data_ready[i]
             ));
      if (m_data_ready[i] && rd_data[p] !== m_data[i])
        fail($sformatf(
             "pipe %0d read of entry %0d: data %h, expected %h", p, i, rd_data[p], m_data[i]));
      if (m_addr_ready[i] && !m_empty[i] &&
          (rd_start[p] !== m_start[i] || rd_end[p] !== m_end[i] || rd_split[p] !== 1'b0))
        fail($sformatf(
             "pipe %0d read of entry %0d: bytes %0d..%0d split %b, expected %0d..%0d 0",
             p,
             i,
             rd_start[p],
             rd_end[p],
             rd_split[p],
             m_start[i],
             m_end[i]
             ));
    end

    for (int i = 0; i < entries; i++) begin
      if (sq_kill[i] !== killed(i))
        fail($sformatf("entry %0d: kill %b, expected %b", i, sq_kill[i], killed(i)));
      if (!m_valid[i]) continue;
      if (sq_addr_ready[i] !== m_addr_ready[i] || sq_data_ready[i] !== m_data_ready[i])
        fail($sformatf(
             "entry %0d: addr_ready %b data_ready %b, expected %b %b",
             i,
             sq_addr_ready[i],
             sq_data_ready[i],
             m_addr_ready[i],
             m_data_ready[i]
             ));
    end
    if (sq_sd_fire !== (sd_valid && sd_ready)) fail("sq_sd_fire differs from sd_valid & sd_ready");
    if (sq_at_ready !== 1'b0) fail("sq_at_ready high with only stores in the queue");
    check_completion(0, cpl0_valid, cpl0_rob, cpl0_exc, cpl0_cause, cpl0_data);
    check_completion(1, cpl1_valid, cpl1_rob, cpl1_exc, cpl1_cause, cpl1_data);
    check_head(sq_head0_op, sq_head0_rob, sq_head0_line, sq_head0_start, sq_head0_data);
    check_window();
  endfunction

  function automatic void check_completion(int port, logic valid, logic [ROB_POS_W-1:0] rob,
                                           logic exc, logic [CAUSE_W-1:0] cause,
                                           logic [DATA_W-1:0] data);
    if (valid !== exp_cpl_valid[port])
      fail($sformatf(
           "completion %0d: valid %b, expected %b (rob %h)",
           port,
           valid,
           exp_cpl_valid[port],
           exp_cpl_rob[port]
           ));
    else if (valid) begin
      completions++;
      if (rob !== exp_cpl_rob[port] || exc !== exp_cpl_exc[port] ||
          (exc && cause !== exp_cpl_cause[port]) || data !== '0)
        fail($sformatf(
             "completion %0d: rob %h exc %b cause %0d data %h, expected %h %b %0d 0",
             port,
             rob,
             exc,
             cause,
             data,
             exp_cpl_rob[port],
             exp_cpl_exc[port],
             exp_cpl_cause[port]
             ));
    end
  endfunction

  // head read port shows the entry at the head pointer
  function automatic void check_head(logic [OP_W-1:0] op, logic [ROB_POS_W-1:0] rob,
                                     logic [LINE_W-1:0] line, logic [LINE_OFF_W-1:0] start,
                                     logic [DATA_W-1:0] data);
    int i = index_of(head_seq);
    if (!m_valid[i]) return;
    checks++;
    if (op !== m_op[i] || rob !== m_rob[i])
      fail($sformatf("head (entry %0d): op %h rob %h, expected %h %h", i, op, rob, m_op[i], m_rob[i]));
    if (m_addr_ready[i] && !m_empty[i] && (line !== m_line[i] || start !== m_start[i]))
      fail($sformatf(
           "head (entry %0d): line %h start %0d, expected %h %0d",
           i,
           line,
           start,
           m_line[i],
           m_start[i]
           ));
    if (m_data_ready[i] && data !== m_data[i])
      fail($sformatf("head (entry %0d): data %h, expected %h", i, data, m_data[i]));
  endfunction

  // the window holds the six entries from the head of the last cycle, with the data they held then
  function automatic void expect_window();
    for (int w = 0; w < SQ_WINDOW; w++) begin
      int i = index_of(head_seq + w);
      win_entry[w] = i;
      win_valid[w] = m_valid[i];
      win_kind[w]  = kind_of(i);
      win_addr[w]  = m_valid[i] && m_addr_ready[i] && !m_empty[i];
      win_line[w]  = m_line[i];
      win_start[w] = m_start[i];
      win_end[w]   = m_end[i];
      win_data[w]  = m_valid[i] && !killed(i) && m_data_ready[i];
      win_value[w] = m_data[i];
    end
  endfunction

  function automatic void check_window();
    for (int w = 0; w < SQ_WINDOW; w++) begin
      int i = win_entry[w];
      if (!win_valid[w]) continue;
      checks++;
      if (sq_window_kind[w*KIND_W+:KIND_W] !== win_kind[w])
        fail($sformatf(
             "window %0d (entry %0d): kind %0d, expected %0d",
             w,
             i,
             sq_window_kind[w*KIND_W+:KIND_W],
             win_kind[w]
             ));
      if (win_addr[w] && (sq_window_line[w*LINE_W+:LINE_W] !== win_line[w] ||
                          sq_window_start[w*LINE_OFF_W+:LINE_OFF_W] !== win_start[w] ||
                          sq_window_end[w*LINE_OFF_W+:LINE_OFF_W] !== win_end[w] ||
                          sq_window_split[w] !== 1'b0))
        fail($sformatf(
             "window %0d (entry %0d): line %h bytes %0d..%0d split %b, expected %h %0d..%0d 0",
             w,
             i,
             sq_window_line[w*LINE_W+:LINE_W],
             sq_window_start[w*LINE_OFF_W+:LINE_OFF_W],
             sq_window_end[w*LINE_OFF_W+:LINE_OFF_W],
             sq_window_split[w],
             win_line[w],
             win_start[w],
             win_end[w]
             ));
      if (win_data[w] && sq_window_data[w*DATA_W+:DATA_W] !== win_value[w])
        fail($sformatf(
             "window %0d (entry %0d): data %h, expected %h",
             w,
             i,
             sq_window_data[w*DATA_W+:DATA_W],
             win_value[w]
             ));
    end
  endfunction

  // the transfers of the cycle that ends at this edge
  function automatic void update_model();
    int count = 0;
    int first_killed = tail_seq;
    bit kill[SQ_ENTRIES];
    int found = 0;
    for (int seq = tail_seq - 1; seq >= head_seq; seq--) begin
      kill[index_of(seq)] = killed(index_of(seq));
      if (kill[index_of(seq)]) first_killed = seq;
    end

    // the two oldest entries ready to complete, never one that is being killed
    for (int port = 0; port < 2; port++) exp_cpl_valid[port] = 0;
    for (int seq = head_seq; seq < tail_seq && found < 2; seq++) begin
      int i = index_of(seq);
      if (!eligible(i) || kill[i]) continue;
      exp_cpl_valid[found] = 1;
      exp_cpl_rob[found] = m_rob[i];
      exp_cpl_exc[found] = m_exc[i];
      exp_cpl_cause[found] = m_cause[i];
      m_reported[i] = 1;
      found++;
    end

    if (alloc_sq_commit !== '0) begin
      for (int seq = head_seq; seq < head_seq + 2; seq++) begin
        if (alloc_sq_commit[index_of(seq)]) begin
          m_valid[index_of(seq)] = 0;
          m_commit_cycle[index_of(seq)] = cycle;
          count++;
        end
      end
      head_seq += count;
    end

    if (sa_valid && sa_ready && !kill[sa_idx]) begin
      int i = sa_idx;
      int start = sa_addr[LINE_OFF_W-1:0];
      int last = start + (1 << size_of(i)) - 1;
      m_addr_ready[i] = 1;
      m_line[i] = sa_addr[PA_W-1:LINE_OFF_W];
      m_start[i] = start;
      m_end[i] = last;
      m_empty[i] = sa_fault || last >= LINE_BYTES;
      m_exc[i] = m_empty[i];
      m_cause[i] = sa_fault ? sa_cause : CAUSE_STORE_MISALIGNED;
      m_addr_cycle[i] = cycle;
    end

    if (sd_valid && sd_ready && !kill[sd_idx]) begin
      m_data[sd_idx] = sd_data;
      m_data_ready[sd_idx] = 1;
      m_data_cycle[sd_idx] = cycle;
    end

    if (alloc_sq_we0) begin
      m_valid[alloc_sq_idx0] = 1;
      m_rob[alloc_sq_idx0] = alloc_sq_rob0;
      m_op[alloc_sq_idx0] = alloc_sq_op0;
      m_addr_ready[alloc_sq_idx0] = 0;
      m_data_ready[alloc_sq_idx0] = 0;
      m_reported[alloc_sq_idx0] = 0;
      tail_seq++;
    end
    if (alloc_sq_we1) begin
      m_valid[alloc_sq_idx1] = 1;
      m_rob[alloc_sq_idx1] = alloc_sq_rob1;
      m_op[alloc_sq_idx1] = alloc_sq_op1;
      m_addr_ready[alloc_sq_idx1] = 0;
      m_data_ready[alloc_sq_idx1] = 0;
      m_reported[alloc_sq_idx1] = 0;
      tail_seq++;
    end

    // killed entries leave at the end of the flush cycle and the tail rolls back to the first
    if (fl_valid) begin
      for (int seq = first_killed; seq < tail_seq; seq++) m_valid[index_of(seq)] = 0;
      tail_seq = first_killed;
    end
  endfunction

  // idle inputs for the coming cycle
  task automatic idle();
    alloc_sq_we0 = 0;
    alloc_sq_we1 = 0;
    alloc_sq_idx0 = '0;
    alloc_sq_idx1 = '0;
    alloc_sq_rob0 = '0;
    alloc_sq_rob1 = '0;
    alloc_sq_op0 = '0;
    alloc_sq_op1 = '0;
    alloc_sq_head = pointer_of(head_seq);
    alloc_sq_commit = '0;
    sa_valid = 0;
    sa_idx = '0;
    sa_addr = '0;
    sa_ppn2 = '0;
    sa_fault = 0;
    sa_cause = '0;
    sd_valid = 0;
    sd_idx = '0;
    sd_data = '0;
    fl_valid = 0;
    fl_rob = '0;
    for (int p = 0; p < PIPES; p++) begin
      ld_search[p] = 0;
      ld_line[p] = '0;
      ld_start[p] = '0;
      ld_end[p] = '0;
      ld_mask[p] = '0;
      ld_mask_lo[p] = '0;
      rd_sel[p] = '0;
      ld_position[p] = head_seq;
      ld_head[p] = head_seq;
    end
    pending_allocs = 0;
  endtask

  // check at the falling edge, then take the transfers at the rising edge
  task automatic tick();
    @(negedge clk);
    check_outputs();
    @(posedge clk);
    expect_window();
    update_model();
    cycle++;

    // inputs change just after the edge, so the dut and the model both take the old ones
    #1;
    if (cycle > CYCLE_BUDGET) finish_test("watchdog: cycle budget exceeded");
    idle();
  endtask

  task automatic reset_dut();
    rst_n = 0;
    for (int i = 0; i < entries; i++) begin
      m_valid[i] = 0;
      m_rob[i] = '0;
      m_op[i] = '0;
      m_addr_ready[i] = 0;
      m_empty[i] = 0;
      m_line[i] = '0;
      m_start[i] = '0;
      m_end[i] = '0;
      m_data[i] = '0;
      m_data_ready[i] = 0;
      m_commit_cycle[i] = -100;
      m_exc[i] = 0;
      m_cause[i] = '0;
      m_addr_cycle[i] = 0;
      m_data_cycle[i] = 0;
      m_reported[i] = 0;
    end
    for (int w = 0; w < SQ_WINDOW; w++) win_valid[w] = 0;
    for (int port = 0; port < 2; port++) begin
      exp_cpl_valid[port] = 0;
      exp_cpl_rob[port]   = '0;
      exp_cpl_exc[port]   = 0;
      exp_cpl_cause[port] = '0;
    end
    head_seq = 0;
    tail_seq = 0;
    next_rob = '0;
    idle();
    repeat (3) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    #1;
    idle();
  endtask

  // allocate one store at the tail in this cycle
  task automatic alloc_store(output int seq, input bit [SIZE_W-1:0] size, input int rob_step = 1);
    bit [OP_W-1:0] op = '0;
    seq = tail_seq + pending_allocs;
    if (seq - head_seq >= SQ_ENTRIES || cycle < m_commit_cycle[index_of(
            seq
        )] + 2 || pending_allocs == 2) begin
      fail($sformatf("testbench: no free entry for sequence %0d", seq));
      seq = -1;
      return;
    end
    op[OP_KIND_LSB+:KIND_W] = KIND_STORE;
    op[OP_SIZE_LSB+:SIZE_W] = size;
    next_rob = next_rob + rob_step[ROB_POS_W-1:0];
    if (pending_allocs == 0) begin
      alloc_sq_we0 = 1;
      alloc_sq_idx0 = index_of(seq);
      alloc_sq_rob0 = next_rob;
      alloc_sq_op0 = op;
    end else begin
      alloc_sq_we1 = 1;
      alloc_sq_idx1 = index_of(seq);
      alloc_sq_rob1 = next_rob;
      alloc_sq_op1 = op;
    end
    pending_allocs++;
  endtask

  task automatic store_address(int seq, bit [LINE_W-1:0] line, int offset, bit fault = 0);
    sa_valid = 1;
    sa_idx   = index_of(seq);
    sa_addr  = {line, offset[LINE_OFF_W-1:0]};
    sa_ppn2  = $urandom;
    sa_fault = fault;
    sa_cause = fault ? CAUSE_STORE_PAGE : 5'd0;
  endtask

  task automatic store_data(int seq, bit [DATA_W-1:0] data);
    sd_valid = 1;
    sd_idx   = index_of(seq);
    sd_data  = data;
  endtask

  // kill every store at or younger than the ROB position
  task automatic flush(bit [ROB_POS_W-1:0] rob);
    fl_valid = 1;
    fl_rob   = rob;
    next_rob = rob - 1'b1;
  endtask

  task automatic commit_stores(int count);
    bit [SQ_ENTRIES-1:0] vector = '0;
    for (int seq = head_seq; seq < head_seq + count; seq++) vector[index_of(seq)] = 1'b1;
    alloc_sq_commit = vector;
  endtask

  // a load in pipe p whose own SQ position is the sequence number position
  task automatic search(int p, int position, bit [LINE_W-1:0] line, int start, int bytes,
                        bit enable = 1);
    bit [SQ_ENTRIES-1:0] mask = '0;
    bit [SQ_ENTRIES-1:0] mask_lo = '0;
    for (int seq = head_seq; seq < position; seq++) mask[index_of(seq)] = 1'b1;
    for (int i = 0; i < index_of(position); i++) mask_lo[i] = mask[i];
    ld_search[p] = enable;
    ld_line[p] = line;
    ld_start[p] = start;
    ld_end[p] = start + bytes - 1;
    ld_mask[p] = mask;
    ld_mask_lo[p] = mask_lo;
    ld_position[p] = position;
    ld_head[p] = head_seq;
  endtask

  task automatic read_entry(int p, int seq);
    bit [SQ_ENTRIES-1:0] vector = '0;
    vector[index_of(seq)] = 1'b1;
    rd_sel[p] = vector;
  endtask

  // the outcome the scenario was written for, taken from the last checked cycle
  function automatic void expect_search(int p, bit want_hit, int want_seq, bit want_unknown,
                                        string scenario);
    bit [SQ_ENTRIES-1:0] want_oh = '0;
    if (want_seq >= 0) want_oh[index_of(want_seq)] = 1'b1;
    if (exp_hit[p] !== want_hit || exp_oh[p] !== want_oh || exp_unknown[p] !== want_unknown)
      fail($sformatf(
           "%s: reference gives hit %b oh %h unknown %b, scenario wants %b %h %b",
           scenario,
           exp_hit[p],
           exp_oh[p],
           exp_unknown[p],
           want_hit,
           want_oh,
           want_unknown
           ));
  endfunction

  // store with address and data, written over two cycles
  task automatic full_store(output int seq, input bit [LINE_W-1:0] line, input int offset,
                            input bit [SIZE_W-1:0] size);
    alloc_store(seq, size);
    tick();
    store_address(seq, line, offset);
    store_data(seq, {$urandom, $urandom});
    tick();
  endtask

  task automatic drain_all();
    while (head_seq < tail_seq) begin
      commit_stores((tail_seq - head_seq) >= 2 ? 2 : 1);
      tick();
    end
    tick();
    tick();
  endtask

  // move the head to the given index with stores on an unused line
  task automatic advance_head_to(int index);
    int seq;
    drain_all();
    while (index_of(
        head_seq
    ) != index) begin
      full_store(seq, lines[3], 0, SIZE_DOUBLE);
      commit_stores(1);
      tick();
    end
    tick();
    tick();
  endtask

  task automatic directed();
    int s [12];
    int w [ 8];
    int n;

    // no match, one match, several matches
    full_store(s[0], lines[0], 0, SIZE_DOUBLE);
    full_store(s[1], lines[1], 8, SIZE_DOUBLE);
    full_store(s[2], lines[0], 16, SIZE_DOUBLE);
    search(0, tail_seq, lines[0], 8, 8);
    search(1, tail_seq, lines[2], 0, 8);
    tick();
    expect_search(0, 0, -1, 0, "gap between two stores");
    expect_search(1, 0, -1, 0, "unused line");

    search(1, tail_seq, lines[0], 4, 2);
    tick();
    expect_search(1, 1, s[0], 0, "one match");

    full_store(s[3], lines[0], 0, SIZE_DOUBLE);
    full_store(s[4], lines[0], 4, SIZE_DOUBLE);
    search(0, tail_seq, lines[0], 4, 4);
    search(1, s[4], lines[0], 4, 4);
    tick();
    expect_search(0, 1, s[4], 0, "youngest of three");
    expect_search(1, 1, s[3], 0, "youngest older of two");
    search(0, s[3], lines[0], 4, 4);
    read_entry(1, s[3]);
    tick();
    expect_search(0, 1, s[0], 0, "single older match");

    // younger matches lie outside the mask
    search(1, s[1], lines[0], 16, 8);
    search(0, s[0], lines[0], 0, 8);
    tick();
    expect_search(1, 0, -1, 0, "younger store ignored");
    expect_search(0, 0, -1, 0, "empty mask");

    // search disabled
    search(0, tail_seq, lines[0], 0, 8, 0);
    tick();
    expect_search(0, 0, -1, 0, "search disabled");

    // unknown older address
    alloc_store(s[5], SIZE_WORD);
    tick();
    search(0, tail_seq, lines[0], 0, 8);
    search(1, s[5], lines[0], 0, 8);
    tick();
    expect_search(0, 1, s[4], 1, "older address unknown");
    expect_search(1, 1, s[4], 0, "younger address unknown");

    // address written in the same cycle as the search is not seen
    store_address(s[5], lines[0], 2);
    search(0, tail_seq, lines[0], 2, 1);
    tick();
    expect_search(0, 1, s[3], 1, "address in the search cycle");
    search(0, tail_seq, lines[0], 2, 1);
    tick();
    expect_search(0, 1, s[5], 0, "address one cycle later");

    // data written in S1 is seen by the S2 read
    search(1, tail_seq, lines[0], 3, 1);
    store_data(s[5], 64'h0123_4567_89ab_cdef);
    tick();
    expect_search(1, 1, s[5], 0, "hit on pending data");
    read_entry(1, s[5]);
    tick();

    // byte ranges that touch but do not share a byte
    drain_data();
    full_store(s[6], lines[2], 8, SIZE_WORD);
    full_store(s[7], lines[2], LINE_BYTES - 8, SIZE_DOUBLE);
    search(0, tail_seq, lines[2], 12, 4);
    search(1, tail_seq, lines[2], 4, 4);
    tick();
    expect_search(0, 0, -1, 0, "adjacent above");
    expect_search(1, 0, -1, 0, "adjacent below");
    search(0, tail_seq, lines[2], 11, 4);
    search(1, tail_seq, lines[2], 7, 2);
    tick();
    expect_search(0, 1, s[6], 0, "last byte shared");
    expect_search(1, 1, s[6], 0, "first byte shared");
    search(0, tail_seq, lines[2], LINE_BYTES - 1, 1);
    search(1, tail_seq, lines[2], LINE_BYTES - 9, 1);
    tick();
    expect_search(0, 1, s[7], 0, "last byte of the line");
    expect_search(1, 0, -1, 0, "byte below a store at the line end");

    // a faulting store matches nothing and has a known address
    alloc_store(s[8], SIZE_DOUBLE);
    tick();
    store_address(s[8], lines[2], 8, 1);
    store_data(s[8], {$urandom, $urandom});
    tick();
    search(0, tail_seq, lines[2], 8, 8);
    tick();
    expect_search(0, 1, s[6], 0, "faulting store skipped");

    // commit in the search cycle, then read the committed entry
    drain_all();
    full_store(s[9], lines[1], 0, SIZE_DOUBLE);
    full_store(s[10], lines[1], 0, SIZE_DOUBLE);
    search(0, s[10], lines[1], 0, 8);
    commit_stores(1);
    tick();
    expect_search(0, 1, s[9], 0, "hit on the committing store");
    read_entry(0, s[9]);
    commit_stores(1);
    tick();
    read_entry(1, s[10]);
    tick();

    // entries on both sides of the wrap
    advance_head_to(SQ_ENTRIES - 3);
    for (int k = 0; k < 6; k++) full_store(w[k], lines[1], (k % 2) ? 0 : 8, SIZE_DOUBLE);
    if (index_of(w[3]) != 0) fail("testbench: wrap scenario misplaced");
    search(0, w[5] + 1, lines[1], 0, 16);
    search(1, w[5] + 1, lines[1], 8, 8);
    tick();
    expect_search(0, 1, w[5], 0, "matches on both sides of the wrap");
    expect_search(1, 1, w[4], 0, "youngest below the position");
    search(0, w[3], lines[1], 0, 8);
    search(1, w[4], lines[1], 8, 8);
    tick();
    expect_search(0, 1, w[1], 0, "matches above the position only");
    expect_search(1, 1, w[2], 0, "position at index 1");
    search(0, w[2], lines[1], 8, 8);
    search(1, w[3], lines[1], 8, 1);
    tick();
    expect_search(0, 1, w[0], 0, "oldest entry before the wrap");
    expect_search(1, 1, w[2], 0, "last entry before index 0");

    // flush in the middle of the queue, with a commit in the same cycle
    flush(m_rob[index_of(w[3])]);
    commit_stores(1);
    search(0, w[5] + 1, lines[1], 0, 16);
    tick();
    expect_search(0, 1, w[5], 0, "search in the flush cycle");
    if (tail_seq != w[3] || head_seq != w[1]) fail("testbench: flush scenario misplaced");
    for (int k = 3; k < 6; k++) full_store(w[k], lines[0], 8 * k, SIZE_DOUBLE);
    search(1, tail_seq, lines[1], 0, 8);
    search(0, tail_seq, lines[0], 24, 8);
    tick();
    expect_search(1, 1, w[1], 0, "older entries kept");
    expect_search(0, 1, w[3], 0, "entry written again after the flush");

    // full queue, the load's position equal to the head index
    n = SQ_ENTRIES - (tail_seq - head_seq);
    for (int k = 0; k < n; k++) begin
      int seq;
      alloc_store(seq, SIZE_BYTE);
      tick();
      store_address(seq, lines[2], 40 + (k % 4));
      tick();
    end
    search(0, tail_seq, lines[1], 0, 8);
    search(1, tail_seq, lines[2], 41, 1);
    tick();
    expect_search(0, 1, w[1], 0, "full queue, match above the position");
    expect_search(1, 1, tail_seq - 1 - ((n - 2) % 4), 0, "full queue, youngest byte store");
    drain_data();
  endtask

  // give every store without data its data, then empty the queue
  task automatic drain_data();
    for (int seq = head_seq; seq < tail_seq; seq++) begin
      if (!m_addr_ready[index_of(seq)]) begin
        store_address(seq, lines[3], 0);
        tick();
      end
      if (!m_data_ready[index_of(seq)]) begin
        store_data(seq, {$urandom, $urandom});
        tick();
      end
    end
    drain_all();
  endtask

  function automatic int pick_entry(bit want_addr, bit want_data);
    int candidates[$];
    for (int seq = head_seq; seq < tail_seq; seq++) begin
      int i = index_of(seq);
      if (want_addr && m_addr_ready[i]) continue;
      if (want_data && m_data_ready[i]) continue;
      candidates.push_back(seq);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // random load: a copy of a store's range, a range near it, or any bytes of a shared line
  task automatic random_search(int p);
    int position = head_seq + $urandom_range(tail_seq - head_seq);
    int bytes = 1 << $urandom_range(3);
    int start = $urandom_range(LINE_BYTES - bytes);
    bit [LINE_W-1:0] line = lines[$urandom_range(2)];
    int choice = $urandom_range(9);
    if (choice < 6 && tail_seq > head_seq) begin
      int i = index_of(head_seq + $urandom_range(tail_seq - head_seq - 1));
      if (m_addr_ready[i] && !m_empty[i]) begin
        line  = m_line[i];
        start = m_start[i] + $urandom_range(4) - 2;
        if (start < 0) start = 0;
        if (start > LINE_BYTES - bytes) start = LINE_BYTES - bytes;
      end
    end
    search(p, position, line, start, bytes, $urandom_range(19) != 0);
  endtask

  task automatic random_cycles(int count);
    bit [SQ_ENTRIES-1:0] last_oh[PIPES];
    for (int c = 0; c < count; c++) begin
      int seq;
      int data_seq;
      int flush_seq = tail_seq;

      // an occasional flush from a random entry, with no allocation in its cycle
      if (tail_seq > head_seq && $urandom_range(49) == 0) begin
        flush_seq = head_seq + $urandom_range(tail_seq - head_seq - 1);
        flush(m_rob[index_of(flush_seq)]);
      end

      // allocation
      if (flush_seq == tail_seq)
        repeat ($urandom_range(
            2
        )) begin
          seq = tail_seq + pending_allocs;
          if (seq - head_seq < SQ_ENTRIES && cycle >= m_commit_cycle[index_of(seq)] + 2)
            alloc_store(seq, $urandom_range(3), 1 + $urandom_range(2));
        end

      // addresses in any order
      if ($urandom_range(9) < 6) begin
        seq = pick_entry(1, 0);
        if (seq >= 0) begin
          int bytes = 1 << size_of(index_of(seq));
          int offset = $urandom_range(LINE_BYTES - bytes);
          if ($urandom_range(3) != 0) offset = offset & ~(bytes - 1);
          store_address(seq, lines[$urandom_range(2)], offset, $urandom_range(19) == 0);
        end
      end

      // data in any order
      data_seq = -1;
      if ($urandom_range(9) < 6) begin
        data_seq = pick_entry(0, 1);
        if (data_seq >= 0) store_data(data_seq, {$urandom, $urandom});
      end

      // commit from the head
      if ($urandom_range(1) == 0) begin
        int count_ready = 0;
        for (seq = head_seq; seq < flush_seq && count_ready < 2; seq++) begin
          int i = index_of(seq);
          if (!m_reported[i] || seq == data_seq) break;
          count_ready++;
        end
        if (count_ready > 0) commit_stores(1 + $urandom_range(count_ready - 1));
      end

      // loads and reads
      for (int p = 0; p < PIPES; p++) begin
        random_search(p);
        if (last_oh[p] != '0 && $urandom_range(9) < 7) rd_sel[p] = last_oh[p];
        else if ($urandom_range(4) == 0 && tail_seq > head_seq)
          read_entry(p, head_seq + $urandom_range(tail_seq - head_seq - 1));
      end

      tick();
      for (int p = 0; p < PIPES; p++) last_oh[p] = exp_oh[p];
    end
    drain_data();
  endtask

  task automatic finish_test(string reason);
    if (reason == "" && errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      if (reason == "") reason = $sformatf("%0d mismatches, first: %s", errors, first_error);
      $display("TEST FAILED %s: %s", test_name, reason);
      $error("%s", reason);
    end
    $finish;
  endtask

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  initial begin
    entries = SQ_ENTRIES;
    cycle = 0;
    errors = 0;
    checks = 0;
    completions = 0;
    first_error = "";
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sq_unit";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int k = 0; k < 4; k++) lines[k] = {$urandom, $urandom};
    lines[1][0] = ~lines[0][0];
    lines[2][1] = ~lines[0][1];
    lines[3] = ~lines[0];
    if (test_name != "sq_unit") finish_test($sformatf("unknown test %s", test_name));

    reset_dut();
    directed();
    random_cycles(RANDOM_CYCLES);
    $display("%0d cycles, %0d checks, %0d completions", cycle, checks, completions);
    if (checks == 0 || completions == 0) finish_test("nothing was checked");
    finish_test("");
  end
endmodule
