// Random picks, credit returns, link drops and resets on the memory credit harness
module shn_credit_mem_tb;

  import shn_pkg::*;

  logic             clk;
  logic             rst_n;
  logic             enable;
  logic [N_MEM-1:0] want;
  logic [N_MEM-1:0] free;
  logic             waiting;
  int unsigned      sent;

  shn_credit_mem_fv u_fv (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .enable_i(enable),
      .want_i  (want),
      .free_i  (free),
      .wait_i  (waiting)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if (u_fv.flitv) begin
      sent++;
    end
  end

  initial begin
    sent = 0;
    rst_n = 1'b0;
    enable = 1'b0;
    want = '0;
    free = '0;
    waiting = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      @(negedge clk);
      // Link-up drops now and then, for one to four cycles
      enable = ($urandom_range(0, 199) != 0) && (enable || ($urandom_range(0, 3) == 0));
      want = N_MEM'($urandom) & N_MEM'($urandom);
      free = N_MEM'($urandom);
      waiting = $urandom_range(0, 1);
      if ($urandom_range(0, 4999) == 0) begin
        rst_n = 1'b0;
        enable = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    if (sent < 1000) begin
      $error("only %0d requests crossed the link", sent);
    end
    $display("memory credit harness: %0d requests crossed the link", sent);
    $finish;
  end

endmodule
