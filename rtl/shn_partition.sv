// Partition table: way masks, capacity limits, occupancy and memory bandwidth windows
//
// The 64 entries sit in flops. The pipeline looks up the way mask and whether the partition has
// reached its capacity, and reports every allocation and eviction. Memory requests are counted per
// partition in windows of cfg_i.bw_window cycles, and a partition that has sent its limit in the
// current window is flagged until the window ends.
module shn_partition
  import shn_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Only the bandwidth window length is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  shn_cfg_t                                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      wr_valid_i,
    input  shn_part_wr_t                              wr_i,
    input  logic           [  PART_W-1:0]             rd_idx_i,
    output logic           [SLC_WAYS-1:0]             rd_way_mask_o,
    output logic           [        31:0]             rd_limit_o,
    output logic           [        31:0]             rd_bw_limit_o,
    output logic           [        31:0]             rd_occupancy_o,
    input  logic           [  PART_W-1:0]             lk_id_i,
    output shn_part_info_t                            lk_info_o,
    input  logic                                      inc_valid_i,
    input  logic           [  PART_W-1:0]             inc_id_i,
    input  logic                                      dec_valid_i,
    input  logic           [  PART_W-1:0]             dec_id_i,
    input  logic           [         1:0]             bw_evt_valid_i,
    input  logic           [         1:0][PART_W-1:0] bw_evt_part_i,
    output logic           [  N_PART-1:0]             bw_over_o,
    output logic                                      busy_o
);

  `include "shn_assert.svh"

  localparam int unsigned OCC_W = $clog2(SLC_SETS * SLC_WAYS) + 1;
  localparam int unsigned BW_CNT_W = 18;
  localparam logic [31:0] CAP_RESET = 32'(SLC_SETS * SLC_WAYS);

  localparam logic [1:0] FIELD_WAY_MASK = 2'd0;
  localparam logic [1:0] FIELD_CAP_LIMIT = 2'd1;
  localparam logic [1:0] FIELD_BW_LIMIT = 2'd2;

  logic [N_PART-1:0][SLC_WAYS-1:0] way_mask_q;
  logic [N_PART-1:0][        31:0] cap_limit_q;
  logic [N_PART-1:0][        31:0] bw_limit_q;
  logic [N_PART-1:0][   OCC_W-1:0] occupancy_q;
  logic [N_PART-1:0][BW_CNT_W-1:0] bw_count_q;
  logic [      15:0]               window_q;
  logic                            window_end;

  // Configuration writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_mask_q  <= '1;
      cap_limit_q <= {N_PART{CAP_RESET}};
      bw_limit_q  <= '0;
    end else if (wr_valid_i) begin
      unique case (wr_i.field)
        FIELD_WAY_MASK: way_mask_q[wr_i.idx] <= wr_i.data[SLC_WAYS-1:0];
        FIELD_CAP_LIMIT: cap_limit_q[wr_i.idx] <= wr_i.data;
        FIELD_BW_LIMIT: bw_limit_q[wr_i.idx] <= wr_i.data;
        default: ;
      endcase
    end
  end

  // Occupancy: an allocation and an eviction of one partition in a cycle cancel. Both neighbours
  // of every count are formed from the registers, and the late decision only picks one. They are
  // written bit by bit, because synthesis folded the increment and the inverted increment into
  // one ripple adder behind the select.
  logic [N_PART-1:0][OCC_W-1:0] occupancy_up;
  logic [N_PART-1:0][OCC_W-1:0] occupancy_down;

  always_comb begin
    for (int unsigned p = 0; p < N_PART; p++) begin
      for (int unsigned b = 0; b < OCC_W; b++) begin
        logic [OCC_W-1:0] below;
        below = OCC_W'((1 << b) - 1);
        occupancy_up[p][b]   = occupancy_q[p][b] ^ ((occupancy_q[p] | ~below) == '1);
        occupancy_down[p][b] = occupancy_q[p][b] ^ ((occupancy_q[p] & below) == '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      for (int unsigned p = 0; p < N_PART; p++) begin
        logic up;
        logic down;
        up   = inc_valid_i && (inc_id_i == PART_W'(p));
        down = dec_valid_i && (dec_id_i == PART_W'(p));
        if (up != down) begin
          occupancy_q[p] <= up ? occupancy_up[p] : occupancy_down[p];
        end
      end
    end
  end

  // Register read port
  assign rd_way_mask_o      = way_mask_q[rd_idx_i];
  assign rd_limit_o         = cap_limit_q[rd_idx_i];
  assign rd_bw_limit_o      = bw_limit_q[rd_idx_i];
  assign rd_occupancy_o     = 32'(occupancy_q[rd_idx_i]);

  // Pipeline lookup
  assign lk_info_o.way_mask = way_mask_q[lk_id_i];
  assign lk_info_o.at_limit = (32'(occupancy_q[lk_id_i]) >= cap_limit_q[lk_id_i]);

  // Bandwidth windows
  assign window_end         = (cfg_i.bw_window == '0) || (window_q >= cfg_i.bw_window - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else if (window_end) begin
      window_q <= '0;
    end else begin
      window_q <= window_q + 1'b1;
    end
  end

  // Memory requests and the window end are registered before they are counted, because the
  // request valids come late from the memory port. The whole count moves one cycle later, which
  // changes only when a partition yields.
  logic [1:0]             bw_evt_valid_q;
  logic [1:0][PART_W-1:0] bw_evt_part_q;
  logic                   window_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bw_evt_valid_q <= '0;
      bw_evt_part_q  <= '0;
      window_end_q   <= 1'b0;
    end else begin
      bw_evt_valid_q <= bw_evt_valid_i;
      bw_evt_part_q  <= bw_evt_part_i;
      window_end_q   <= window_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bw_count_q <= '0;
    end else begin
      for (int unsigned p = 0; p < N_PART; p++) begin
        logic [1:0] hits;
        hits = 2'(bw_evt_valid_q[0] && (bw_evt_part_q[0] == PART_W'(p)))
             + 2'(bw_evt_valid_q[1] && (bw_evt_part_q[1] == PART_W'(p)));
        if (window_end_q) begin
          bw_count_q[p] <= BW_CNT_W'(hits);
        end else if (bw_count_q[p] <= BW_CNT_W'((1 << BW_CNT_W) - 3)) begin
          bw_count_q[p] <= bw_count_q[p] + BW_CNT_W'(hits);
        end
      end
    end
  end

  // A limit of zero means no limit
  always_comb begin
    for (int unsigned p = 0; p < N_PART; p++) begin
      bw_over_o[p] = (bw_limit_q[p] != '0) && (32'(bw_count_q[p]) >= bw_limit_q[p]);
    end
  end

  // Windows are counted in the unit's clock cycles, so an idle node pauses the window with its
  // counts instead of keeping the clock on until it closes. Only a registered request keeps the
  // clock for the edge that counts it.
  assign busy_o = (bw_evt_valid_q != '0);

  `SHN_ASSERT(
      a_occupancy_no_wrap,
      dec_valid_i && !(inc_valid_i && (inc_id_i == dec_id_i)) |-> occupancy_q[dec_id_i] != '0,
      clk_i, rst_ni)
  `SHN_ASSERT(a_occupancy_bounded, inc_valid_i |-> occupancy_q[inc_id_i] != '1, clk_i, rst_ni)
  `SHN_ASSERT(a_field_known, wr_valid_i |-> wr_i.field != 2'd3, clk_i, rst_ni)

endmodule
