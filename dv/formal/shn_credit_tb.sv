// Random traffic and resets on the credit harness, with its assertions live
module shn_credit_tb;

  logic       clk;
  logic       rst_n;
  logic       enable;
  logic       in_valid;
  logic [7:0] in_data;
  logic       out_ready;
  int unsigned popped;

  shn_credit_fv u_fv (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enable_i   (enable),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .out_ready_i(out_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if (u_fv.out_valid && out_ready) begin
      popped++;
    end
  end

  initial begin
    popped = 0;
    rst_n = 1'b0;
    enable = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      @(negedge clk);
      enable = ($urandom_range(0, 9) != 0) || enable;
      in_valid = $urandom_range(0, 3) != 0;
      in_data = 8'($urandom);
      out_ready = $urandom_range(0, 2) != 0;
      // A reset in mid-traffic every few thousand cycles
      if ($urandom_range(0, 2999) == 0) begin
        rst_n = 1'b0;
        enable = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    if (popped < 1000) begin
      $error("only %0d flits crossed the link", popped);
    end
    $display("credit harness: %0d flits crossed the link", popped);
    $finish;
  end

endmodule
