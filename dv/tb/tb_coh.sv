module tb_coh
  import tb_pkg::*;
(
    input clk,
    input rst_n,
    output logic coh_valid,
    input coh_ready,
    output logic [LINE_W-1:0] coh_line,
    output logic coh_kind
);

  bit pending;
  int sent_cycle;

  task automatic at_rise();
    rng_stream = RNG_COH;
    if (!rst_n) pending = 0;
    else if (reset_applied && coh_valid && coh_ready) begin
      pending = 0;
      sent_cycle = cyc;
      coh_last_cyc = cyc;
    end
  endtask

  // a line with a miss outstanding is left alone, so a fill never meets its own invalidation
  function automatic bit pick(output longint line);
    int n = line_pool.size() + err_pool.size();
    if (n == 0 && remote_pool.size() == 0) return 0;
    for (int tries = 0; tries < 4; tries++) begin
      if (remote_pool.size() > 0 && (n == 0 || pct(50))) line = remote_pool[urand(0, remote_pool.size() - 1)];
      else begin
        int i = urand(0, n - 1);
        line = i < line_pool.size() ? line_pool[i] : err_pool[i-line_pool.size()];
      end
      if (!mshr_pending(line)) return 1;
    end
    return 0;
  endfunction

  task automatic at_fall();
    rng_stream = RNG_COH;
    if (!rst_n || !reset_applied) coh_valid = 0;
    else if (!finished) begin
      if (!pending && coh_next_line >= 0) begin
        pending = 1;
        coh_line = LINE_W'(coh_next_line);
        coh_kind = coh_next_kind;
        coh_next_line = -1;
      end else if (!pending && (coh_force || pml(pml_coh))) begin
        longint line;
        if (pick(line)) begin
          pending = 1;
          coh_force = 0;
          coh_line = LINE_W'(line);
          coh_kind = 1'(rand32());
        end
      end
      coh_valid = pending;
      if (!pending) begin
        coh_line = LINE_W'(urand64());
        coh_kind = 1'(rand32());
      end
    end
  endtask

endmodule
