// Random requests, back-invalidations, deciding passes and retirements on the hazard CAM harness,
// with its assertions live
module shn_hazard_tb;

  import shn_pkg::*;

  logic             clk;
  logic             rst_n;
  logic             alloc_valid;
  logic [TRK_W-1:0] alloc_trk;
  logic [      1:0] alloc_line_sel;
  logic             alloc_bi;
  logic [TRK_W-1:0] bi_src;
  logic [N_TRK-1:0] decided;
  logic [N_TRK-1:0] retire;
  int unsigned      retired;
  int unsigned      fronts;
  int unsigned      displaced;

  shn_hazard_fv u_fv (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .alloc_valid_i   (alloc_valid),
      .alloc_trk_i     (alloc_trk),
      .alloc_line_sel_i(alloc_line_sel),
      .alloc_bi_i      (alloc_bi),
      .bi_src_i        (bi_src),
      .decided_i       (decided),
      .retire_i        (retire)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // A tracker of the other line may take a back-invalidation for this one if it is a head about to
  // decide and older than every busy tracker of this line, none of which has decided
  function automatic bit source_fits(int src, logic line);
    if (!u_fv.busy_q[src] || !u_fv.head[src] || u_fv.decided_q[src] || u_fv.line_q[src][0] == line) begin
      return 0;
    end
    for (int u = 0; u < N_TRK; u++) begin
      if (u_fv.busy_q[u] && u_fv.line_q[u][0] == line && (!u_fv.older_q[u][src] || u_fv.decided_q[u])) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // A head that has held its line for a cycle decides now, so that it can retire by the third
  function automatic bit must_decide(int t);
    return u_fv.busy_q[t] && u_fv.head[t] && !u_fv.decided_q[t] && (u_fv.head_cnt_q[t] >= 2'd1);
  endfunction

  // Drive on the falling edge: retire some heads, decide one head, allocate an idle tracker,
  // sometimes as a back-invalidation
  initial begin
    retired = 0;
    fronts = 0;
    displaced = 0;
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    alloc_trk = '0;
    alloc_line_sel = '0;
    alloc_bi = 1'b0;
    bi_src = '0;
    decided = '0;
    retire = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      int forced;
      @(negedge clk);
      for (int t = 0; t < N_TRK; t++) begin
        retire[t] = u_fv.busy_q[t] && u_fv.head[t] && u_fv.decided_q[t]
                    && ((u_fv.head_cnt_q[t] >= 2'd3) || ($urandom_range(0, 2) == 0));
        retired += int'(retire[t]);
      end

      forced = -1;
      for (int t = 0; t < N_TRK; t++) begin
        if (must_decide(t)) begin
          forced = t;
        end
      end

      alloc_trk = TRK_W'($urandom_range(0, N_TRK - 1));
      alloc_valid = !u_fv.busy_q[alloc_trk] && ($urandom_range(0, 1) == 1);
      alloc_line_sel = 2'($urandom);
      alloc_bi = 1'b0;
      bi_src = (forced >= 0) ? TRK_W'(forced) : TRK_W'($urandom_range(0, N_TRK - 1));
      decided = '0;
      if (alloc_valid && ($urandom_range(0, 1) == 1) && source_fits(bi_src, alloc_line_sel[0])) begin
        alloc_bi = 1'b1;
        decided[bi_src] = 1'b1;
        fronts++;
        for (int u = 0; u < N_TRK; u++) begin
          if (u_fv.busy_q[u] && u_fv.line_q[u][0] == alloc_line_sel[0] && u_fv.head[u]) begin
            displaced++;
          end
        end
      end else if (forced >= 0) begin
        decided[forced] = 1'b1;
      end else begin
        for (int t = 0; t < N_TRK; t++) begin
          if (decided == '0 && u_fv.busy_q[t] && u_fv.head[t] && !u_fv.decided_q[t]
              && ($urandom_range(0, 2) == 0)) begin
            decided[t] = 1'b1;
          end
        end
      end
    end
    if (retired < 1000 || fronts < 100 || displaced < 10) begin
      $error("only %0d trackers retired, %0d back-invalidations, %0d heads displaced", retired,
             fronts, displaced);
    end
    $display("hazard harness: %0d trackers retired, %0d back-invalidations, %0d heads displaced",
             retired, fronts, displaced);
    $finish;
  end

endmodule
