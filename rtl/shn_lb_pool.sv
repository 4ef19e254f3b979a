// Line-buffer pool: allocation, byte-valid state and the two beat banks
//
// Beat 0 and beat 1 of every buffer live in separate 1R1W RAMs, so each bank takes one write and
// one read a cycle. A write that must keep valid bytes of the row (byte enables, or a merge around
// bytes that are already valid) reads the row and writes the merged row in the next cycle, which
// holds the bank's write port for both cycles. Write port N_WR-1 has fixed priority, the others share
// the rest round robin. Reads are round robin over all ports and return data one cycle later.
// A write with its commit bit low goes through arbitration as usual but changes nothing.
module shn_lb_pool
  import shn_pkg::*;
#(
    parameter int unsigned N_WR = 4,
    parameter int unsigned N_RD = 4,
    // A write from one of these ports to a buffer marked in fill_lb_i fills only the bytes that
    // are not yet valid, so an old line read in after partial write data merges under it
    parameter logic [N_WR-1:0] FILL_PORTS = '0
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  shn_pwr_e                          pwr_i,
    input  logic                              alloc_req_i,
    input  logic                              alloc_pair_i,
    output logic                              alloc_ready_o,
    output logic                              alloc_pair_ready_o,
    output logic         [LB_W-1:0]           alloc_idx_o,
    output logic         [LB_W-1:0]           alloc_pair_idx_o,
    input  logic         [     1:0]           free_valid_i,
    input  logic         [     1:0][LB_W-1:0] free_idx_i,
    input  logic         [N_LB-1:0]           fill_lb_i,
    input  logic         [N_WR-1:0]           wr_valid_i,
    input  shn_lb_wr_t   [N_WR-1:0]           wr_i,
    input  logic         [N_WR-1:0]           wr_commit_i,
    output logic         [N_WR-1:0]           wr_ready_o,
    input  logic         [N_RD-1:0]           rd_valid_i,
    input  shn_lb_rd_t   [N_RD-1:0]           rd_i,
    output logic         [N_RD-1:0]           rd_ready_o,
    output shn_lb_data_t [N_RD-1:0]           rd_data_o,
    output logic         [BEATS-1:0]          fixed_ready_o,
    output logic                              busy_o
);

  `include "shn_assert.svh"

  localparam int unsigned WR_IDX_W = $clog2(N_WR);
  localparam int unsigned RD_IDX_W = $clog2(N_RD);
  localparam int unsigned ROW_W = $bits(shn_lb_data_t);

  typedef struct packed {
    logic                      valid;
    logic [LB_W-1:0]           lb;
    logic [BE_W-1:0]           mask;
    logic [BE_W-1:0]           keep;
    logic [BE_W-1:0]           be;
    logic [DATA_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] poison;
    shn_resp_err_e             err;
  } rmw_t;

  // Allocation
  logic [N_LB-1:0] free_q;
  logic [N_LB-1:0] free_d;
  logic [LB_W-1:0] pick;
  logic [LB_W-1:0] pick_high;

  // A pair takes the lowest and the highest free buffer, which differ whenever two are free
  always_comb begin
    pick = '0;
    pick_high = '0;
    for (int i = N_LB - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        pick = LB_W'(i);
      end
    end
    for (int i = 0; i < N_LB; i++) begin
      if (free_q[i]) begin
        pick_high = LB_W'(i);
      end
    end
  end

  // The requester forms the grant from the request and a registered ready, so that no path runs
  // from the request port to a port of this unit.
  // Both readies are registered from the next free set, so each one is exact for its cycle: a
  // free only adds a buffer for the next cycle, and one grant a cycle is all that takes one.
  logic alloc_gnt;
  logic alloc_pair_gnt;
  logic alloc_ready_q;
  logic alloc_pair_ready_q;

  assign alloc_gnt = alloc_req_i && (alloc_pair_i ? alloc_pair_ready_q : alloc_ready_q);
  assign alloc_pair_gnt = alloc_gnt && alloc_pair_i;
  assign alloc_ready_o = alloc_ready_q;
  assign alloc_pair_ready_o = alloc_pair_ready_q;
  assign alloc_idx_o = pick;
  assign alloc_pair_idx_o = pick_high;

  always_comb begin
    free_d = free_q;
    if (alloc_gnt) begin
      free_d[pick] = 1'b0;
    end
    if (alloc_pair_gnt) begin
      free_d[pick_high] = 1'b0;
    end
    for (int unsigned p = 0; p < 2; p++) begin
      if (free_valid_i[p]) begin
        free_d[free_idx_i[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      alloc_ready_q <= 1'b1;
      alloc_pair_ready_q <= 1'b1;
    end else begin
      free_q <= free_d;
      alloc_ready_q <= (free_d != '0);
      alloc_pair_ready_q <= (free_d & (free_d - N_LB'(1))) != '0;
    end
  end

  // Byte-valid state of both beats of every buffer
  logic         [BEATS-1:0][    N_LB-1:0][BE_W-1:0] valid_q;

  // Banks
  logic         [BEATS-1:0]                         wr_any;
  logic         [BEATS-1:0]                         wr_fixed;
  logic         [BEATS-1:0]                         wr_rr_any;
  logic         [BEATS-1:0][    N_WR-1:0]           wr_req;
  logic         [BEATS-1:0][    N_WR-1:0]           wr_rr_gnt;
  logic         [BEATS-1:0][    N_WR-1:0]           wr_gnt;
  logic         [BEATS-1:0][WR_IDX_W-1:0]           wr_sel;
  logic         [BEATS-1:0][WR_IDX_W-1:0]           wr_rr_idx;
  logic         [BEATS-1:0][    BE_W-1:0]           wr_mask;
  logic         [BEATS-1:0][    BE_W-1:0]           wr_valid_new;
  logic         [BEATS-1:0]                         wr_full;
  logic         [BEATS-1:0]                         wr_partial;
  logic         [BEATS-1:0]                         wr_commit;
  rmw_t         [BEATS-1:0]                         rmw_q;
  logic         [BEATS-1:0][    N_RD-1:0]           rd_req;
  logic         [BEATS-1:0][    N_RD-1:0]           rd_gnt;
  logic         [BEATS-1:0][RD_IDX_W-1:0]           rd_sel;
  logic         [BEATS-1:0]                         rd_any;
  logic         [BEATS-1:0]                         ram_we;
  logic         [BEATS-1:0][    LB_W-1:0]           ram_waddr;
  shn_lb_data_t [BEATS-1:0]                         ram_wdata;
  logic         [BEATS-1:0]                         ram_re;
  logic         [BEATS-1:0][    LB_W-1:0]           ram_raddr;
  shn_lb_data_t [BEATS-1:0]                         ram_rdata;
  shn_lb_data_t [BEATS-1:0]                         merged;

  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    always_comb begin
      for (int unsigned i = 0; i < N_WR; i++) begin
        wr_req[b][i] = wr_valid_i[i] && (wr_i[i].beat == 1'(b)) && !rmw_q[b].valid;
      end
    end

    shn_rr_arb #(
        .N(N_WR - 1)
    ) u_wr_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (wr_req[b][N_WR-2:0]),
        .advance_i  (!wr_fixed[b]),
        .gnt_o      (wr_rr_gnt[b][N_WR-2:0]),
        .gnt_idx_o  (wr_rr_idx[b][$clog2(N_WR-1)-1:0]),
        .gnt_valid_o(wr_rr_any[b])
    );

    assign wr_rr_gnt[b][N_WR-1] = 1'b0;
    if (WR_IDX_W > $clog2(N_WR - 1)) begin : g_idx_pad
      assign wr_rr_idx[b][WR_IDX_W-1:$clog2(N_WR-1)] = '0;
    end
    assign wr_fixed[b] = wr_req[b][N_WR-1];
    assign wr_any[b]   = wr_fixed[b] || wr_rr_any[b];
    assign wr_gnt[b]   = wr_fixed[b] ? (N_WR'(1) << (N_WR - 1)) : wr_rr_gnt[b];
    assign wr_sel[b]   = wr_fixed[b] ? WR_IDX_W'(N_WR - 1) : wr_rr_idx[b];

    // Bytes this write really changes
    // Only the index, merge flag and byte enables decide the mask
    /* verilator lint_off UNUSEDSIGNAL */
    shn_lb_wr_t req;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BE_W-1:0] row_valid;
    // Words of a plain write that take its poison bits
    logic [WORDS_PER_BEAT-1:0] words;

    always_comb begin
      req = wr_i[wr_sel[b]];
      wr_mask[b] = (req.merge || (FILL_PORTS[wr_sel[b]] && fill_lb_i[req.lb]))
                 ? (req.be & ~valid_q[b][req.lb]) : req.be;
      wr_valid_new[b] = valid_q[b][req.lb] | req.be;
      // A write that keeps no valid byte of the row needs no read first, whatever its enables
      wr_full[b] = ((valid_q[b][req.lb] & ~wr_mask[b]) == '0);
      for (int unsigned w = 0; w < WORDS_PER_BEAT; w++) begin
        words[w] = (wr_mask[b][w*8+:8] != '0);
      end
      wr_partial[b] = wr_any[b] && !wr_full[b] && (wr_mask[b] != '0);
    end

    // The commit bit can come late in the cycle. It leaves the grants, the read-first decision and
    // the read arbitration alone and only gates what is written, so a write that is not committed
    // may cost its bank a read cycle but writes no byte or valid bit.
    assign wr_commit[b] = wr_commit_i[wr_sel[b]];
    assign row_valid = valid_q[b][req.lb];

    // Row merge for a partial write, one cycle after its read. Bytes from a side that came as
    // NDERR hold no data, so they are zeroed and their words poisoned. The row then carries DERR
    // when the other side brought bytes, which keeps written bytes from being dropped as NDERR.
    logic new_void;
    logic old_void;

    always_comb begin
      new_void = (rmw_q[b].err == ERR_NDERR);
      old_void = (ram_rdata[b].err == ERR_NDERR);
      merged[b].be = rmw_q[b].be;
      for (int unsigned i = 0; i < BE_W; i++) begin
        if (rmw_q[b].mask[i]) begin
          merged[b].data[i*8+:8] = new_void ? 8'h00 : rmw_q[b].data[i*8+:8];
        end else begin
          merged[b].data[i*8+:8] = old_void ? 8'h00 : ram_rdata[b].data[i*8+:8];
        end
      end
      for (int unsigned w = 0; w < WORDS_PER_BEAT; w++) begin
        // Old poison survives only with old valid bytes in the word
        merged[b].poison[w] = ((rmw_q[b].mask[w*8+:8] != '0) && (rmw_q[b].poison[w] || new_void))
                            || ((rmw_q[b].keep[w*8+:8] != '0) && (ram_rdata[b].poison[w] || old_void));
      end
      // Both sides hold bytes here, so either side's error marks the row
      if (new_void && old_void) begin
        merged[b].err = ERR_NDERR;
      end else if (new_void || old_void || (rmw_q[b].err == ERR_DERR)
                   || (ram_rdata[b].err == ERR_DERR)) begin
        merged[b].err = ERR_DERR;
      end else begin
        merged[b].err = ERR_OK;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rmw_q[b] <= '0;
      end else begin
        rmw_q[b].valid <= wr_partial[b] && wr_commit[b];
        if (wr_partial[b]) begin
          rmw_q[b].lb     <= wr_i[wr_sel[b]].lb;
          rmw_q[b].mask   <= wr_mask[b];
          rmw_q[b].keep   <= valid_q[b][wr_i[wr_sel[b]].lb] & ~wr_mask[b];
          rmw_q[b].be     <= wr_valid_new[b];
          rmw_q[b].data   <= wr_i[wr_sel[b]].data;
          rmw_q[b].poison <= wr_i[wr_sel[b]].poison;
          rmw_q[b].err    <= wr_i[wr_sel[b]].err;
        end
      end
    end

    // Reads: a merging write's own read comes first
    always_comb begin
      for (int unsigned i = 0; i < N_RD; i++) begin
        rd_req[b][i] = rd_valid_i[i] && (rd_i[i].beat == 1'(b)) && !wr_partial[b];
      end
    end

    shn_rr_arb #(
        .N(N_RD)
    ) u_rd_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (rd_req[b]),
        .advance_i  (1'b1),
        .gnt_o      (rd_gnt[b]),
        .gnt_idx_o  (rd_sel[b]),
        .gnt_valid_o(rd_any[b])
    );

    always_comb begin
      ram_we[b] = 1'b0;
      ram_waddr[b] = wr_i[wr_sel[b]].lb;
      ram_wdata[b] = '{
          be: wr_valid_new[b],
          data: wr_i[wr_sel[b]].data,
          poison: wr_i[wr_sel[b]].poison & words,
          err: wr_i[wr_sel[b]].err
      };
      if (rmw_q[b].valid) begin
        ram_we[b] = 1'b1;
        ram_waddr[b] = rmw_q[b].lb;
        ram_wdata[b] = merged[b];
      end else if (wr_any[b] && wr_full[b] && wr_commit[b]) begin
        ram_we[b] = 1'b1;
      end
      ram_re[b] = wr_partial[b] || rd_any[b];
      ram_raddr[b] = wr_partial[b] ? wr_i[wr_sel[b]].lb : rd_i[rd_sel[b]].lb;
    end

    shn_ram_1r1w #(
        .WIDTH(ROW_W),
        .DEPTH(N_LB)
    ) u_ram (
        .clk_i  (clk_i),
        .pwr_i  (pwr_i),
        .we_i   (ram_we[b]),
        .waddr_i(ram_waddr[b]),
        .wdata_i(ram_wdata[b]),
        .re_i   (ram_re[b]),
        .raddr_i(ram_raddr[b]),
        .rdata_o(ram_rdata[b])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[b] <= '0;
      end else begin
        if (wr_any[b] && wr_commit[b]) begin
          valid_q[b][wr_i[wr_sel[b]].lb] <= wr_valid_new[b];
        end
        if (alloc_gnt) begin
          valid_q[b][pick] <= '0;
        end
        if (alloc_pair_gnt) begin
          valid_q[b][pick_high] <= '0;
        end
      end
    end

    `SHN_ASSERT(a_wr_onehot, $onehot0(wr_gnt[b]), clk_i, rst_ni)
    `SHN_ASSERT(a_wr_gnt_valid, (wr_gnt[b] != '0) == wr_any[b], clk_i, rst_ni)
    `SHN_ASSERT_NEVER(a_wr_unallocated, wr_any[b] && free_q[wr_i[wr_sel[b]].lb], clk_i, rst_ni)
    `SHN_ASSERT_NEVER(a_rd_unallocated, rd_any[b] && free_q[rd_i[rd_sel[b]].lb], clk_i, rst_ni)
    `SHN_ASSERT_NEVER(a_rmw_bank_idle, rmw_q[b].valid && wr_any[b], clk_i, rst_ni)
    `SHN_ASSERT(a_uncommitted_unwritten, wr_any[b] && !wr_commit[b] |-> !ram_we[b], clk_i, rst_ni)
    `SHN_ASSERT(a_uncommitted_unchanged,
                wr_any[b] && !wr_commit[b]
                |=> !rmw_q[b].valid && (valid_q[b][$past(req.lb)] == $past(row_valid)), clk_i,
                rst_ni)
  end

  // Handshakes
  always_comb begin
    wr_ready_o = '0;
    rd_ready_o = '0;
    for (int unsigned b = 0; b < BEATS; b++) begin
      wr_ready_o = wr_ready_o | wr_gnt[b];
      rd_ready_o = rd_ready_o | rd_gnt[b];
    end
  end

  // Read data returns from the bank each port read. A row keeps the byte enables and error of its
  // last owner until it is written again, so both are masked with the byte-valid state of the read.
  logic [N_RD-1:0]           rd_bank_q;
  logic [N_RD-1:0][BE_W-1:0] rd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q  <= '0;
      rd_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N_RD; i++) begin
        if (rd_ready_o[i]) begin
          rd_bank_q[i]  <= rd_i[i].beat;
          rd_valid_q[i] <= valid_q[rd_i[i].beat][rd_i[i].lb];
        end
      end
    end
  end

  for (genvar i = 0; i < N_RD; i++) begin : g_rd_data
    assign rd_data_o[i] = '{
            be: ram_rdata[rd_bank_q[i]].be & rd_valid_q[i],
            data: ram_rdata[rd_bank_q[i]].data,
            poison: ram_rdata[rd_bank_q[i]].poison,
            err: (rd_valid_q[i] != '0) ? ram_rdata[rd_bank_q[i]].err : ERR_OK
        };
  end

  assign busy_o = (rmw_q[0].valid || rmw_q[1].valid);

  // The fixed-priority port is taken in every bank that finishes no merge
  always_comb begin
    for (int unsigned b = 0; b < BEATS; b++) begin
      fixed_ready_o[b] = !rmw_q[b].valid;
    end
  end

  // Checks
  for (genvar p = 0; p < 2; p++) begin : g_free_chk
    `SHN_ASSERT_NEVER(a_free_twice, free_valid_i[p] && free_q[free_idx_i[p]], clk_i, rst_ni)
  end
  `SHN_ASSERT_NEVER(a_free_same,
                    free_valid_i[0] && free_valid_i[1] && free_idx_i[0] == free_idx_i[1], clk_i,
                    rst_ni)
  `SHN_ASSERT(a_alloc_free, alloc_gnt |-> free_q[alloc_idx_o], clk_i, rst_ni)
  `SHN_ASSERT(a_alloc_ready, alloc_ready_o == (free_q != '0), clk_i, rst_ni)
  `SHN_ASSERT(a_alloc_pair_ready, alloc_pair_ready_o == ($countones(free_q) >= 2), clk_i, rst_ni)
  `SHN_ASSERT(a_alloc_pair_free,
              alloc_pair_gnt |-> free_q[alloc_pair_idx_o] && (alloc_pair_idx_o != alloc_idx_o),
              clk_i, rst_ni)
  `SHN_ASSERT(a_alloc_within_free,
              alloc_gnt |-> $countones(free_q) >= (alloc_pair_i ? 2 : 1), clk_i, rst_ni)
  for (genvar b = 0; b < BEATS; b++) begin : g_fixed_chk
    `SHN_ASSERT(a_fixed_ready, wr_valid_i[N_WR-1] && (wr_i[N_WR-1].beat == 1'(b)) && fixed_ready_o[b]
                |-> wr_ready_o[N_WR-1], clk_i, rst_ni)
  end
  for (genvar i = 0; i < N_WR; i++) begin : g_wr_chk
    `SHN_ASSERT_HANDSHAKE(a_wr_stable, wr_valid_i[i], wr_ready_o[i], wr_i[i], clk_i, rst_ni)
  end
  for (genvar i = 0; i < N_RD; i++) begin : g_rd_chk
    `SHN_ASSERT_HANDSHAKE(a_rd_stable, rd_valid_i[i], rd_ready_o[i], rd_i[i], clk_i, rst_ni)
  end

endmodule
