// Configuration registers, error records, interrupts and event counters
//
// An APB4 slave with no wait states: reads are a mux of flops selected by the
// address in the access phase, and writes land at the end of that phase. Byte
// strobes are honoured everywhere, so the partition window merges a partial
// write with the entry read back through the partition read port. Error
// reports and events are registered once before they are counted.
module shn_cfg_regs
  import shn_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic         [     NID_W-1:0] node_id_i,
    // APB4 slave
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic         [          15:0] paddr_i,
    input  logic         [          31:0] pwdata_i,
    input  logic         [           3:0] pstrb_i,
    input  logic         [           2:0] pprot_i,
    output logic                          pready_o,
    output logic         [          31:0] prdata_o,
    output logic                          pslverr_o,
    // Configuration to the units
    output shn_cfg_t                      cfg_o,
    // Partition table window
    output logic                          part_wr_valid_o,
    output shn_part_wr_t                  part_wr_o,
    output logic         [    PART_W-1:0] part_rd_idx_o,
    input  logic         [  SLC_WAYS-1:0] part_rd_way_mask_i,
    input  logic         [          31:0] part_rd_limit_i,
    input  logic         [          31:0] part_rd_bw_limit_i,
    input  logic         [          31:0] part_rd_occupancy_i,
    // Power and initialization status
    input  logic         [  N_WAYGRP-1:0] pwr_status_i,
    input  logic         [  N_WAYGRP-1:0] grp_off_i,
    input  logic                          init_done_i,
    // Error reports and events
    input  logic         [N_ERR_KIND-1:0] err_valid_i,
    input  shn_err_rec_t [N_ERR_KIND-1:0] err_rec_i,
    input  logic         [     N_EVT-1:0] evt_i,
    // Interrupts
    output logic                          irq_err_o,
    output logic                          irq_evt_o,
    output logic                          busy_o,
    output logic                          keep_clock_o
);

  `include "shn_assert.svh"

  // Register offsets
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_NODE = 16'h0008;
  localparam logic [15:0] A_SIZES = 16'h000C;
  localparam logic [15:0] A_CTRL = 16'h0010;
  localparam logic [15:0] A_SCRUB_INTERVAL = 16'h0014;
  localparam logic [15:0] A_STARVE_THRESH = 16'h0018;
  localparam logic [15:0] A_FLUSH_RATE = 16'h001C;
  localparam logic [15:0] A_BW_WINDOW = 16'h0020;
  localparam logic [15:0] A_PWR_UP_DELAY = 16'h0024;
  localparam logic [15:0] A_WAYGRP_CTRL = 16'h0028;
  localparam logic [15:0] A_WAYGRP_STATUS = 16'h002C;
  localparam logic [15:0] A_STATUS = 16'h0030;
  localparam logic [15:0] A_PART_SEL = 16'h0200;
  localparam logic [15:0] A_PART_WAY_MASK = 16'h0204;
  localparam logic [15:0] A_PART_CAP_LIMIT = 16'h0208;
  localparam logic [15:0] A_PART_BW_LIMIT = 16'h020C;
  localparam logic [15:0] A_PART_OCCUPANCY = 16'h0210;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0400;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0404;

  // Register blocks: memory map at 0x100 (0x20 a region), error records at
  // 0x300 (0x20 a kind), event counters at 0x500 (8 bytes a counter)
  localparam logic [7:0] PAGE_MMAP = 8'h01;
  localparam logic [7:0] PAGE_ERR = 8'h03;
  localparam logic [7:0] PAGE_EVT = 8'h05;

  localparam logic [2:0] MMAP_BASE_LO = 3'd0;
  localparam logic [2:0] MMAP_BASE_HI = 3'd1;
  localparam logic [2:0] MMAP_LIMIT_LO = 3'd2;
  localparam logic [2:0] MMAP_LIMIT_HI = 3'd3;
  localparam logic [2:0] MMAP_CTRL = 3'd4;

  localparam logic [2:0] ERR_STATUS = 3'd0;
  localparam logic [2:0] ERR_COUNT = 3'd1;
  localparam logic [2:0] ERR_ADDR_LO = 3'd2;
  localparam logic [2:0] ERR_ADDR_HI = 3'd3;
  localparam logic [2:0] ERR_INFO = 3'd4;

  // Fixed values
  localparam logic [31:0] ID_VALUE = 32'h5348_4E46;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0009;
  localparam int unsigned ERR_CNT_W = 16;
  localparam int unsigned EVT_CNT_W = 32;
  localparam int unsigned IRQ_EVT_LSB = 8;
  localparam logic [2:0] GRANULE_MAX = 3'd4;
  localparam logic [31:0] IRQ_MASK = 32'h0000_FF3F;

  // Reset values
  localparam logic [3:0] CG_HOLD_RESET = 4'd4;
  localparam logic [15:0] SCRUB_INTERVAL_RESET = 16'h1000;
  localparam logic [15:0] STARVE_THRESH_RESET = 16'h0100;
  localparam logic [7:0] FLUSH_RATE_RESET = 8'h10;
  localparam logic [15:0] BW_WINDOW_RESET = 16'h0400;
  localparam logic [15:0] PWR_UP_DELAY_RESET = 16'h0040;
  localparam logic [31:0] IRQ_ENABLE_RESET = 32'h0000_003E;

  // Partition table fields
  localparam logic [1:0] PF_WAY_MASK = 2'd0;
  localparam logic [1:0] PF_CAP_LIMIT = 2'd1;
  localparam logic [1:0] PF_BW_LIMIT = 2'd2;

  // The protection type carries no meaning here: every access is allowed
  logic [2:0] unused_pprot;
  assign unused_pprot = pprot_i;

  // APB phases
  logic        ready_q;
  logic        access;
  logic        wr_en;
  logic        rd_en;
  logic [31:0] wmask;
  logic [15:0] addr;
  logic [ 7:0] page;
  logic [ 2:0] blk_idx;
  logic [ 2:0] blk_reg;
  logic [ 2:0] evt_idx;
  logic        evt_reg_cnt;

  assign access = psel_i && penable_i && ready_q;
  assign wr_en = access && pwrite_i;
  assign rd_en = access && !pwrite_i;
  assign wmask = {{8{pstrb_i[3]}}, {8{pstrb_i[2]}}, {8{pstrb_i[1]}}, {8{pstrb_i[0]}}};

  // The two low address bits are ignored
  assign addr = {paddr_i[15:2], 2'b00};
  assign page = addr[15:8];
  assign blk_idx = addr[7:5];
  assign blk_reg = addr[4:2];
  assign evt_idx = addr[5:3];
  assign evt_reg_cnt = addr[2];

  // No transfer completes while the unit is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready_o = ready_q;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Control registers
  logic                               dmt_en_q;
  logic                               dct_en_q;
  logic                               instr_alloc_en_q;
  logic                               scrub_en_q;
  logic            [             3:0] cg_hold_q;
  logic            [            15:0] scrub_interval_q;
  logic            [            15:0] starve_thresh_q;
  logic            [             7:0] flush_rate_q;
  logic            [            15:0] bw_window_q;
  logic            [            15:0] pwr_up_delay_q;
  logic            [    N_WAYGRP-1:0] waygrp_off_req_q;
  logic            [      PART_W-1:0] part_sel_q;
  logic            [            31:0] irq_enable_q;
  shn_mem_region_t [N_MEM_REGION-1:0] mem_map_q;

  logic            [            31:0] ctrl_value;
  logic            [            31:0] ctrl_next;

  assign ctrl_value = {20'd0, cg_hold_q, 4'd0, scrub_en_q, instr_alloc_en_q, dct_en_q, dmt_en_q};
  assign ctrl_next  = merge(ctrl_value, pwdata_i, wmask);

  // Reserved bits of a merged write are dropped
  logic unused_ctrl_bits;
  assign unused_ctrl_bits = ^{ctrl_next[31:12], ctrl_next[7:4]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dmt_en_q         <= 1'b1;
      dct_en_q         <= 1'b1;
      instr_alloc_en_q <= 1'b0;
      scrub_en_q       <= 1'b0;
      cg_hold_q        <= CG_HOLD_RESET;
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
      starve_thresh_q  <= STARVE_THRESH_RESET;
      flush_rate_q     <= FLUSH_RATE_RESET;
      bw_window_q      <= BW_WINDOW_RESET;
      pwr_up_delay_q   <= PWR_UP_DELAY_RESET;
      waygrp_off_req_q <= '0;
      part_sel_q       <= '0;
      irq_enable_q     <= IRQ_ENABLE_RESET;
    end else if (wr_en) begin
      unique case (addr)
        A_CTRL: begin
          dmt_en_q         <= ctrl_next[0];
          dct_en_q         <= ctrl_next[1];
          instr_alloc_en_q <= ctrl_next[2];
          scrub_en_q       <= ctrl_next[3];
          cg_hold_q        <= ctrl_next[11:8];
        end
        A_SCRUB_INTERVAL:
        scrub_interval_q <= merge({16'd0, scrub_interval_q}, pwdata_i, wmask) [15:0];
        A_STARVE_THRESH: starve_thresh_q <= merge({16'd0, starve_thresh_q}, pwdata_i, wmask) [15:0];
        A_FLUSH_RATE: flush_rate_q <= merge({24'd0, flush_rate_q}, pwdata_i, wmask) [7:0];
        A_BW_WINDOW: bw_window_q <= merge({16'd0, bw_window_q}, pwdata_i, wmask) [15:0];
        A_PWR_UP_DELAY: pwr_up_delay_q <= merge({16'd0, pwr_up_delay_q}, pwdata_i, wmask) [15:0];
        A_WAYGRP_CTRL: begin
          waygrp_off_req_q <= merge({28'd0, waygrp_off_req_q}, pwdata_i, wmask) [N_WAYGRP-1:0];
        end
        A_PART_SEL: part_sel_q <= merge({26'd0, part_sel_q}, pwdata_i, wmask) [PART_W-1:0];
        A_IRQ_ENABLE: irq_enable_q <= merge(irq_enable_q, pwdata_i, wmask) & IRQ_MASK;
        default: ;
      endcase
    end
  end

  // Memory map
  logic        mmap_wr;
  logic [31:0] mmap_read;

  assign mmap_wr = wr_en && (page == PAGE_MMAP) && (blk_reg <= MMAP_CTRL);

  for (genvar r = 0; r < N_MEM_REGION; r++) begin : g_region
    shn_mem_region_t        region_next;
    logic            [31:0] base_lo;
    logic            [31:0] base_hi;
    logic            [31:0] limit_lo;
    logic            [31:0] limit_hi;
    logic            [31:0] region_ctrl;
    logic            [31:0] region_ctrl_next;
    logic            [ 2:0] granule_next;

    assign base_lo = {mem_map_q[r].base[31:12], 12'd0};
    assign base_hi = {16'd0, mem_map_q[r].base[PA_W-1:32]};
    assign limit_lo = {mem_map_q[r].limit[31:12], 12'd0};
    assign limit_hi = {16'd0, mem_map_q[r].limit[PA_W-1:32]};
    assign region_ctrl = {
      17'd0,
      mem_map_q[r].granule_log2,
      2'd0,
      mem_map_q[r].node_cnt_log2,
      1'b0,
      mem_map_q[r].first_node,
      3'd0,
      mem_map_q[r].valid
    };
    assign region_ctrl_next = merge(region_ctrl, pwdata_i, wmask);

    // Granule codes past 4 KiB are stored as 4 KiB
    logic unused_region_bits;
    assign unused_region_bits = ^{region_ctrl_next[31:15], region_ctrl_next[11:10],
                                  region_ctrl_next[7], region_ctrl_next[3:1]};

    assign granule_next = (region_ctrl_next[14:12] > GRANULE_MAX) ? GRANULE_MAX :
        region_ctrl_next[14:12];

    always_comb begin
      region_next = mem_map_q[r];
      unique case (blk_reg)
        MMAP_BASE_LO: region_next.base[31:12] = merge(base_lo, pwdata_i, wmask) [31:12];
        MMAP_BASE_HI: region_next.base[PA_W-1:32] = merge(base_hi, pwdata_i, wmask) [15:0];
        MMAP_LIMIT_LO: region_next.limit[31:12] = merge(limit_lo, pwdata_i, wmask) [31:12];
        MMAP_LIMIT_HI: region_next.limit[PA_W-1:32] = merge(limit_hi, pwdata_i, wmask) [15:0];
        MMAP_CTRL: begin
          region_next.valid = region_ctrl_next[0];
          region_next.first_node = region_ctrl_next[6:4];
          region_next.node_cnt_log2 = region_ctrl_next[9:8];
          region_next.granule_log2 = granule_next;
        end
        default: ;
      endcase
    end

    // Region 0 maps every address to memory node 0 after reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mem_map_q[r] <= '0;
        if (r == 0) begin
          mem_map_q[r].valid <= 1'b1;
          mem_map_q[r].limit <= '1;
        end
      end else if (mmap_wr && (blk_idx == 3'(r))) begin
        mem_map_q[r] <= region_next;
      end
    end
  end

  always_comb begin
    mmap_read = '0;
    for (int r = 0; r < N_MEM_REGION; r++) begin
      if (blk_idx == 3'(r)) begin
        unique case (blk_reg)
          MMAP_BASE_LO: mmap_read = {mem_map_q[r].base[31:12], 12'd0};
          MMAP_BASE_HI: mmap_read = {16'd0, mem_map_q[r].base[PA_W-1:32]};
          MMAP_LIMIT_LO: mmap_read = {mem_map_q[r].limit[31:12], 12'd0};
          MMAP_LIMIT_HI: mmap_read = {16'd0, mem_map_q[r].limit[PA_W-1:32]};
          MMAP_CTRL: begin
            mmap_read = {
              17'd0,
              mem_map_q[r].granule_log2,
              2'd0,
              mem_map_q[r].node_cnt_log2,
              1'b0,
              mem_map_q[r].first_node,
              3'd0,
              mem_map_q[r].valid
            };
          end
          default: mmap_read = '0;
        endcase
      end
    end
  end

  // Partition window
  logic [31:0] part_read;
  logic [31:0] part_old;
  logic        part_field_wr;

  assign part_rd_idx_o = part_sel_q;

  always_comb begin
    part_old = '0;
    part_wr_o = '0;
    part_field_wr = 1'b1;
    part_wr_o.idx = part_sel_q;
    unique case (addr)
      A_PART_WAY_MASK: begin
        part_old = {{(32 - SLC_WAYS) {1'b0}}, part_rd_way_mask_i};
        part_wr_o.field = PF_WAY_MASK;
      end
      A_PART_CAP_LIMIT: begin
        part_old = part_rd_limit_i;
        part_wr_o.field = PF_CAP_LIMIT;
      end
      A_PART_BW_LIMIT: begin
        part_old = part_rd_bw_limit_i;
        part_wr_o.field = PF_BW_LIMIT;
      end
      default: part_field_wr = 1'b0;
    endcase
    part_wr_o.data = merge(part_old, pwdata_i, wmask);
  end

  assign part_wr_valid_o = wr_en && part_field_wr;
  assign part_read = part_old;

  // Error records, captured from registered reports
  logic         [N_ERR_KIND-1:0]                err_valid_q;
  shn_err_rec_t [N_ERR_KIND-1:0]                err_rec_q;
  logic         [N_ERR_KIND-1:0]                rec_valid_q;
  logic         [N_ERR_KIND-1:0]                rec_ovf_q;
  logic         [N_ERR_KIND-1:0][ERR_CNT_W-1:0] rec_count_q;
  shn_err_rec_t [N_ERR_KIND-1:0]                rec_q;
  logic         [          31:0]                err_read;
  logic                                         err_wr;

  assign err_wr = wr_en && (page == PAGE_ERR) && (blk_idx < 3'(N_ERR_KIND));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
      err_rec_q   <= '0;
    end else begin
      err_valid_q <= err_valid_i;
      err_rec_q   <= err_rec_i;
    end
  end

  for (genvar k = 0; k < N_ERR_KIND; k++) begin : g_err
    logic status_wr;
    logic count_wr;
    logic clear_valid;
    logic clear_ovf;

    assign status_wr = err_wr && (blk_idx == 3'(k)) && (blk_reg == ERR_STATUS);
    assign count_wr = err_wr && (blk_idx == 3'(k)) && (blk_reg == ERR_COUNT);
    assign clear_valid = status_wr && pwdata_i[0] && pstrb_i[0];
    assign clear_ovf = status_wr && pwdata_i[1] && pstrb_i[0];

    // A report in the cycle of a clear starts a new record
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_valid_q[k] <= 1'b0;
        rec_ovf_q[k]   <= 1'b0;
        rec_count_q[k] <= '0;
        rec_q[k]       <= '0;
      end else begin
        if (clear_valid) begin
          rec_valid_q[k] <= 1'b0;
        end
        if (clear_ovf) begin
          rec_ovf_q[k] <= 1'b0;
        end
        if (count_wr) begin
          rec_count_q[k] <= '0;
        end else if (err_valid_q[k] && (rec_count_q[k] != '1)) begin
          rec_count_q[k] <= rec_count_q[k] + 1'b1;
        end
        if (err_valid_q[k]) begin
          if (!rec_valid_q[k] || clear_valid) begin
            rec_valid_q[k] <= 1'b1;
            rec_q[k]       <= err_rec_q[k];
          end else begin
            rec_ovf_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    err_read = '0;
    for (int k = 0; k < N_ERR_KIND; k++) begin
      if (blk_idx == 3'(k)) begin
        unique case (blk_reg)
          ERR_STATUS: err_read = {30'd0, rec_ovf_q[k], rec_valid_q[k]};
          ERR_COUNT: err_read = {{(32 - ERR_CNT_W) {1'b0}}, rec_count_q[k]};
          ERR_ADDR_LO: err_read = rec_q[k].addr[31:0];
          ERR_ADDR_HI: err_read = {16'd0, rec_q[k].addr[PA_W-1:32]};
          ERR_INFO: err_read = {24'd0, rec_q[k].info};
          default: err_read = '0;
        endcase
      end
    end
  end

  // Event counters, counting registered events
  logic [    N_EVT-1:0]                evt_q;
  logic [N_EVT_CNT-1:0][EVT_SEL_W-1:0] evt_sel_q;
  logic [N_EVT_CNT-1:0][EVT_CNT_W-1:0] evt_cnt_q;
  logic [N_EVT_CNT-1:0]                evt_wrap;
  logic [N_EVT_CNT-1:0]                cycles_selected;
  logic [         31:0]                evt_read;
  logic                                evt_wr;

  assign evt_wr = wr_en && (page == PAGE_EVT) && (addr[7:6] == 2'd0);

  // The cycle event counts unregistered. The unit's clock closes at the edge that stops the node,
  // so a registered copy of the last running cycle would only count at the next APB access.
  localparam logic [N_EVT-1:0] CYCLES_BIT = N_EVT'(1) << EVT_CYCLES;
  logic [N_EVT-1:0] evt_count;
  assign evt_count = (evt_q & ~CYCLES_BIT) | (evt_i & CYCLES_BIT);

  // Select codes past the last event count nothing
  logic [2**EVT_SEL_W-1:0] evt_ext;
  assign evt_ext = {{(2 ** EVT_SEL_W - N_EVT) {1'b0}}, evt_count};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_i;
    end
  end

  for (genvar c = 0; c < N_EVT_CNT; c++) begin : g_cnt
    logic sel_wr;
    logic cnt_wr;
    logic hit;

    assign sel_wr = evt_wr && (evt_idx == 3'(c)) && !evt_reg_cnt;
    assign cnt_wr = evt_wr && (evt_idx == 3'(c)) && evt_reg_cnt;
    assign hit = evt_ext[evt_sel_q[c]];
    assign evt_wrap[c] = hit && !cnt_wr && (evt_cnt_q[c] == '1);
    assign cycles_selected[c] = (evt_sel_q[c] == EVT_CYCLES);

    // A write to the counter wins over an event in the same cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        evt_sel_q[c] <= EVT_NONE;
        evt_cnt_q[c] <= '0;
      end else begin
        if (sel_wr) begin
          evt_sel_q[c] <= merge({26'd0, evt_sel_q[c]}, pwdata_i, wmask) [EVT_SEL_W-1:0];
        end
        if (cnt_wr) begin
          evt_cnt_q[c] <= merge(evt_cnt_q[c], pwdata_i, wmask);
        end else if (hit) begin
          evt_cnt_q[c] <= evt_cnt_q[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    evt_read = '0;
    for (int c = 0; c < N_EVT_CNT; c++) begin
      if (evt_idx == 3'(c)) begin
        evt_read = evt_reg_cnt ? evt_cnt_q[c] : {26'd0, evt_sel_q[c]};
      end
    end
  end

  // Interrupt status: a new report wins over a clear in the same cycle
  logic [N_ERR_KIND-1:0] irq_err_q;
  logic [ N_EVT_CNT-1:0] irq_ovf_q;
  logic [          31:0] irq_status;
  logic [          31:0] irq_clear;

  assign irq_status = {
    {(32 - IRQ_EVT_LSB - N_EVT_CNT) {1'b0}},
    irq_ovf_q,
    {(IRQ_EVT_LSB - N_ERR_KIND) {1'b0}},
    irq_err_q
  };
  assign irq_clear = (wr_en && (addr == A_IRQ_STATUS)) ? (pwdata_i & wmask) : '0;

  logic unused_clear_bits;
  assign unused_clear_bits = ^{irq_clear[31:IRQ_EVT_LSB+N_EVT_CNT],
                               irq_clear[IRQ_EVT_LSB-1:N_ERR_KIND]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_err_q <= '0;
      irq_ovf_q <= '0;
    end else begin
      irq_err_q <= (irq_err_q & ~irq_clear[N_ERR_KIND-1:0]) | err_valid_q;
      irq_ovf_q <= (irq_ovf_q & ~irq_clear[IRQ_EVT_LSB+:N_EVT_CNT]) | evt_wrap;
    end
  end

  assign irq_err_o = |(irq_status[N_ERR_KIND-1:0] & irq_enable_q[N_ERR_KIND-1:0]);
  assign irq_evt_o = |(irq_status[IRQ_EVT_LSB+:N_EVT_CNT] & irq_enable_q[IRQ_EVT_LSB+:N_EVT_CNT]);

  // Read mux
  logic [31:0] rdata;
  logic        mapped;

  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    if (page == PAGE_MMAP) begin
      mapped = (blk_reg <= MMAP_CTRL);
      rdata  = mmap_read;
    end else if (page == PAGE_ERR) begin
      mapped = (blk_idx < 3'(N_ERR_KIND)) && (blk_reg <= ERR_INFO);
      rdata  = err_read;
    end else if (page == PAGE_EVT) begin
      mapped = (addr[7:6] == 2'd0);
      rdata  = evt_read;
    end else begin
      unique case (addr)
        A_ID: rdata = ID_VALUE;
        A_VERSION: rdata = VERSION_VALUE;
        A_NODE: rdata = {{(32 - NID_W) {1'b0}}, node_id_i};
        A_SIZES: begin
          rdata[4:0]   = 5'(SLC_SET_W);
          rdata[12:8]  = 5'(SF_SET_W);
          rdata[20:16] = 5'(SLC_WAYS);
          rdata[30:24] = 7'(N_TRK);
        end
        A_CTRL: rdata = ctrl_value;
        A_SCRUB_INTERVAL: rdata = {16'd0, scrub_interval_q};
        A_STARVE_THRESH: rdata = {16'd0, starve_thresh_q};
        A_FLUSH_RATE: rdata = {24'd0, flush_rate_q};
        A_BW_WINDOW: rdata = {16'd0, bw_window_q};
        A_PWR_UP_DELAY: rdata = {16'd0, pwr_up_delay_q};
        A_WAYGRP_CTRL: rdata = {28'd0, waygrp_off_req_q};
        A_WAYGRP_STATUS: rdata = {24'd0, pwr_status_i, grp_off_i};
        A_STATUS: rdata = {31'd0, init_done_i};
        A_PART_SEL: rdata = {26'd0, part_sel_q};
        A_PART_WAY_MASK, A_PART_CAP_LIMIT, A_PART_BW_LIMIT: rdata = part_read;
        A_PART_OCCUPANCY: rdata = part_rd_occupancy_i;
        A_IRQ_STATUS: rdata = irq_status;
        A_IRQ_ENABLE: rdata = irq_enable_q;
        default: mapped = 1'b0;
      endcase
    end
  end

  assign prdata_o  = (rd_en && mapped) ? rdata : '0;
  assign pslverr_o = access && !mapped;

  // Configuration out
  always_comb begin
    cfg_o                = '0;
    cfg_o.dmt_en         = dmt_en_q;
    cfg_o.dct_en         = dct_en_q;
    cfg_o.instr_alloc_en = instr_alloc_en_q;
    cfg_o.scrub_en       = scrub_en_q;
    cfg_o.scrub_interval = scrub_interval_q;
    cfg_o.cg_hold        = cg_hold_q;
    cfg_o.starve_thresh  = starve_thresh_q;
    cfg_o.flush_min_rate = flush_rate_q;
    cfg_o.bw_window      = bw_window_q;
    cfg_o.waygrp_off_req = waygrp_off_req_q;
    cfg_o.pwr_up_delay   = pwr_up_delay_q;
    cfg_o.mem_map        = mem_map_q;
  end

  // A counter on the cycle event keeps the clock running but leaves the unit idle, so that it
  // does not deny a quiescence request
  assign busy_o = psel_i || (|err_valid_q) || (|(evt_q & ~CYCLES_BIT));
  assign keep_clock_o = |cycles_selected;

  // Checks
  `SHN_ASSERT(a_cfg_penable_after_psel, penable_i |-> psel_i, clk_i, rst_ni)
  `SHN_ASSERT(a_cfg_setup_then_access, psel_i && !penable_i && ready_q |=> psel_i && penable_i,
              clk_i, rst_ni)
  // The clock may be off in a setup cycle, so the access is compared with it only when it ran
  logic setup_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_seen_q <= 1'b0;
    end else begin
      setup_seen_q <= psel_i && !penable_i;
    end
  end

  `SHN_ASSERT(a_cfg_stable_in_access, psel_i && penable_i && setup_seen_q |-> $stable(paddr_i)
                                      && $stable(pwrite_i), clk_i, rst_ni)
  `SHN_ASSERT_NEVER(a_cfg_part_wr_while_reading, part_wr_valid_o && !pwrite_i, clk_i, rst_ni)
  `SHN_ASSERT(a_cfg_granule_range, mem_map_q[0].granule_log2 <= GRANULE_MAX, clk_i, rst_ni)
  `SHN_ASSERT_KNOWN(a_cfg_pready_known, pready_o, clk_i, rst_ni)

endmodule
