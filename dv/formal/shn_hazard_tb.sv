// Random allocations and retirements on the hazard CAM harness, with its assertions live
module shn_hazard_tb;

  import shn_pkg::*;

  logic             clk;
  logic             rst_n;
  logic             alloc_valid;
  logic [TRK_W-1:0] alloc_trk;
  logic [      1:0] alloc_line_sel;
  logic [N_TRK-1:0] retire;
  int unsigned      retired;

  shn_hazard_fv u_fv (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .alloc_valid_i   (alloc_valid),
      .alloc_trk_i     (alloc_trk),
      .alloc_line_sel_i(alloc_line_sel),
      .retire_i        (retire)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Drive on the falling edge: allocate an idle tracker, retire some heads
  initial begin
    retired = 0;
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    alloc_trk = '0;
    alloc_line_sel = '0;
    retire = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      @(negedge clk);
      alloc_trk = TRK_W'($urandom_range(0, N_TRK - 1));
      alloc_valid = !u_fv.busy_q[alloc_trk] && ($urandom_range(0, 1) == 1);
      alloc_line_sel = 2'($urandom);
      for (int t = 0; t < N_TRK; t++) begin
        retire[t] = u_fv.busy_q[t] && u_fv.head[t]
                    && ((u_fv.head_cnt_q[t] >= 2'd3) || ($urandom_range(0, 2) == 0));
        retired += int'(retire[t]);
      end
    end
    if (retired < 1000) begin
      $error("only %0d trackers retired", retired);
    end
    $display("hazard harness: %0d trackers retired", retired);
    $finish;
  end

endmodule
