// Set array at eight sets in two banks: every read returns the row last written for its set
module shn_storage_fv
  import shn_pkg::*;
#(
    parameter int unsigned ROW_W = 3,
    parameter int unsigned SETS = 8,
    parameter int unsigned BANKS = 2,
    parameter int unsigned WB_DEPTH = 4,
    parameter int unsigned WR_LAT = 3,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 on_i,
    input logic                 rd_valid_i,
    input logic     [SET_W-1:0] rd_set_i,
    input logic                 wr_valid_i,
    input logic     [SET_W-1:0] wr_set_i,
    input logic     [ROW_W-1:0] wr_row_i,
    input logic     [SET_W-1:0] track_set_i
);

  shn_pwr_e               pwr;
  logic                   rd_ready;
  logic       [ROW_W-1:0] rd_row;
  logic                   init_done;
  logic                   busy;

  // The power controller puts the tag and SF RAMs only into retention, never off
  assign pwr = on_i ? PWR_ON : PWR_RETAIN;

  shn_set_array #(
      .ROW_W   (ROW_W),
      .SETS    (SETS),
      .BANKS   (BANKS),
      .WB_DEPTH(WB_DEPTH),
      .WR_LAT  (WR_LAT)
  ) u_array (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pwr_i      (pwr),
      .rd_valid_i (rd_valid_i),
      .rd_ready_o (rd_ready),
      .rd_set_i   (rd_set_i),
      .rd_row_o   (rd_row),
      .wr_valid_i (wr_valid_i),
      .wr_set_i   (wr_set_i),
      .wr_row_i   (wr_row_i),
      .init_done_o(init_done),
      .busy_o     (busy)
  );

  // Reads in flight, as the pipeline sees them
  logic                          rd_fire;
  logic [WR_LAT-1:0]             fly_valid_q;
  logic [WR_LAT-1:0][SET_W-1:0]  fly_set_q;

  assign rd_fire = rd_valid_i && rd_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fly_valid_q <= '0;
      fly_set_q   <= '0;
    end else begin
      fly_valid_q <= {fly_valid_q[WR_LAT-2:0], rd_fire};
      fly_set_q   <= {fly_set_q[WR_LAT-2:0], rd_set_i};
    end
  end

  // Shadow of the tracked set. The initialization walk leaves every row zero.
  logic [SET_W-1:0] track_q;
  logic [ROW_W-1:0] shadow_q;
  logic [ROW_W-1:0] expect_q;
  logic             check_q;
  logic [      2:0] age_q;
  logic [      2:0] expect_age_q;

  always_ff @(posedge clk_i) begin
    track_q <= track_set_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q     <= '0;
      expect_q     <= '0;
      check_q      <= 1'b0;
      age_q        <= '1;
      expect_age_q <= '0;
    end else begin
      if (wr_valid_i && (wr_set_i == track_set_i)) begin
        shadow_q <= wr_row_i;
        age_q    <= '0;
      end else if (age_q != '1) begin
        age_q <= age_q + 3'd1;
      end
      check_q <= rd_fire && (rd_set_i == track_set_i);
      if (rd_fire && (rd_set_i == track_set_i)) begin
        expect_q     <= shadow_q;
        expect_age_q <= age_q;
      end
    end
  end

  // Property
  logic row_ok;

  assign row_ok = !check_q || (rd_row == expect_q);

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Environment: reset first, one tracked set, and each write belongs to the read WR_LAT cycles
  // earlier and goes to that read's set. A read need not be followed by a write. The pipeline's
  // set interlock is not assumed, so reads of a set may follow each other in any cycle.
  always_comb begin
    if (first_q) begin
      m_reset : assume (!rst_ni);
    end else begin
      m_track_stable : assume (track_set_i == track_q);
    end
    if (rst_ni) begin
      m_write_after_read : assume (!wr_valid_i || fly_valid_q[WR_LAT-1]);
      m_write_set : assume (!wr_valid_i || (wr_set_i == fly_set_q[WR_LAT-1]));
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_last_written_row : assert (row_ok);
    end
  end

  // A written row read back in the cycle after its write, and one read back later
  always_comb begin
    if (rst_ni) begin
      c_read_after_write : cover (check_q && (expect_q != '0) && (expect_age_q == 3'd0));
      c_read_long_after : cover (check_q && (expect_q != '0) && (expect_age_q == '1));
    end
  end
`else
  a_sva_last_written_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_ok);
`endif

endmodule
