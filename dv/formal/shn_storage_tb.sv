// Random reads and writes into the set array harness, with its assertion live
module shn_storage_tb;

  import shn_pkg::*;

  localparam int unsigned ROW_W = 3;
  localparam int unsigned SETS = 8;
  localparam int unsigned SET_W = $clog2(SETS);

  logic             clk;
  logic             rst_n;
  logic             on;
  logic             rd_valid;
  logic [SET_W-1:0] rd_set;
  logic             wr_valid;
  logic [SET_W-1:0] wr_set;
  logic [ROW_W-1:0] wr_row;
  logic [SET_W-1:0] track_set;
  int unsigned      checked;
  int unsigned      forwarded;

  shn_storage_fv #(
      .ROW_W(ROW_W),
      .SETS (SETS)
  ) u_fv (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .on_i       (on),
      .rd_valid_i (rd_valid),
      .rd_set_i   (rd_set),
      .wr_valid_i (wr_valid),
      .wr_set_i   (wr_set),
      .wr_row_i   (wr_row),
      .track_set_i(track_set)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Count reads of the tracked set that come back with a written row
  always @(posedge clk) begin
    if (rst_n && u_fv.check_q && (u_fv.expect_q != '0)) begin
      checked++;
      if ((u_fv.track_q[0] ? u_fv.u_array.g_bank[1].u_bank.fwd_hit
                           : u_fv.u_array.g_bank[0].u_bank.fwd_hit) != '0) begin
        forwarded++;
      end
    end
  end

  // Drive on the falling edge. Reads favour a few sets, so that rows meet in the buffers, and
  // each read is written back three cycles later with a high chance.
  initial begin
    checked = 0;
    forwarded = 0;
    rst_n = 1'b0;
    on = 1'b1;
    rd_valid = 1'b0;
    rd_set = '0;
    wr_valid = 1'b0;
    wr_set = '0;
    wr_row = '0;
    track_set = SET_W'($urandom);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 100000; cycle++) begin
      @(negedge clk);
      if ($urandom_range(0, 9999) == 0) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      on = ($urandom_range(0, 19) != 0);
      rd_valid = ($urandom_range(0, 3) != 0);
      rd_set = ($urandom_range(0, 1) == 0) ? track_set : SET_W'($urandom);
      wr_valid = u_fv.fly_valid_q[2] && ($urandom_range(0, 3) != 0);
      wr_set = u_fv.fly_set_q[2];
      wr_row = ROW_W'($urandom);
    end
    if ((checked < 1000) || (forwarded < 100)) begin
      $error("only %0d checked reads, %0d of them forwarded", checked, forwarded);
    end
    $display("storage harness: %0d checked reads, %0d forwarded from a write buffer", checked,
             forwarded);
    $finish;
  end

endmodule
