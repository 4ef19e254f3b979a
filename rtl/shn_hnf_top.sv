// Serchio-HNF home node: one SLC slice with its snoop filter and 64 trackers.
// The link buffers, credit counters, reset synchronizer and clock gates sit
// here on the free-running clock; every unit runs on its own gated clock.
module shn_hnf_top
  import shn_pkg::*;
#(
    // Credits each outbound receiver grants after link-up
    parameter int unsigned RSP_OUT_CRD = 8,
    parameter int unsigned SNP_OUT_CRD = 8,
    parameter int unsigned DAT_OUT_CRD = 8,
    parameter int unsigned MEM_REQ_CRD = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          test_en_i,
    input  logic          [    NID_W-1:0] node_id_i,
    // Mesh REQ in
    output logic                          req_lnkup_o,
    input  logic                          req_flitpend_i,
    input  logic                          req_flitv_i,
    input  shn_req_flit_t                 req_flit_i,
    output logic                          req_lcrdv_o,
    // Mesh RSP in
    output logic                          rsp_in_lnkup_o,
    input  logic                          rsp_in_flitpend_i,
    input  logic                          rsp_in_flitv_i,
    input  shn_rsp_flit_t                 rsp_in_flit_i,
    output logic                          rsp_in_lcrdv_o,
    // Mesh DAT in
    output logic                          dat_in_lnkup_o,
    input  logic                          dat_in_flitpend_i,
    input  logic                          dat_in_flitv_i,
    input  shn_dat_flit_t                 dat_in_flit_i,
    output logic                          dat_in_lcrdv_o,
    // Mesh RSP out
    output logic                          rsp_out_txact_o,
    input  logic                          rsp_out_lnkup_i,
    input  logic                          rsp_out_lcrdv_i,
    output logic                          rsp_out_flitpend_o,
    output logic                          rsp_out_flitv_o,
    output shn_rsp_flit_t                 rsp_out_flit_o,
    // Mesh SNP out
    output logic                          snp_out_txact_o,
    input  logic                          snp_out_lnkup_i,
    input  logic                          snp_out_lcrdv_i,
    output logic                          snp_out_flitpend_o,
    output logic                          snp_out_flitv_o,
    output shn_snp_flit_t                 snp_out_flit_o,
    // Mesh DAT out
    output logic                          dat_out_txact_o,
    input  logic                          dat_out_lnkup_i,
    input  logic                          dat_out_lcrdv_i,
    output logic                          dat_out_flitpend_o,
    output logic                          dat_out_flitv_o,
    output shn_dat_flit_t                 dat_out_flit_o,
    // Memory REQ out, one credit counter per memory node
    output logic                          mem_req_txact_o,
    input  logic                          mem_req_lnkup_i,
    input  logic          [    N_MEM-1:0] mem_req_lcrdv_i,
    output logic                          mem_req_flitpend_o,
    output logic                          mem_req_flitv_o,
    output shn_req_flit_t                 mem_req_flit_o,
    // Memory DAT out, covered by the write's REQ credit
    output logic                          mem_dat_out_txact_o,
    input  logic                          mem_dat_out_lnkup_i,
    output logic                          mem_dat_out_flitpend_o,
    output logic                          mem_dat_out_flitv_o,
    output shn_dat_flit_t                 mem_dat_out_flit_o,
    // Memory RSP in
    output logic                          mem_rsp_in_lnkup_o,
    input  logic                          mem_rsp_in_flitpend_i,
    input  logic                          mem_rsp_in_flitv_i,
    input  shn_rsp_flit_t                 mem_rsp_in_flit_i,
    output logic                          mem_rsp_in_lcrdv_o,
    // Memory DAT in
    output logic                          mem_dat_in_lnkup_o,
    input  logic                          mem_dat_in_flitpend_i,
    input  logic                          mem_dat_in_flitv_i,
    input  shn_dat_flit_t                 mem_dat_in_flit_i,
    output logic                          mem_dat_in_lcrdv_o,
    // APB4 configuration port
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic          [         15:0] paddr_i,
    input  logic          [         31:0] pwdata_i,
    input  logic          [          3:0] pstrb_i,
    input  logic          [          2:0] pprot_i,
    output logic                          pready_o,
    output logic          [         31:0] prdata_o,
    output logic                          pslverr_o,
    // Q-channel
    input  logic                          qreqn_i,
    output logic                          qacceptn_o,
    output logic                          qdeny_o,
    output logic                          qactive_o,
    // Interrupts
    output logic                          irq_err_o,
    output logic                          irq_evt_o,
    // SRAM power states to the macro models
    output shn_pwr_e      [N_RAM_GRP-1:0] sram_pwr_o
);

  `include "shn_assert.svh"

  // Reset and clocks
  logic              rst_n;
  logic              run;
  logic [N_UNIT-1:0] unit_clk;
  logic [N_UNIT-1:0] cg_en;
  logic [N_UNIT-1:0] unit_busy;
  logic [N_UNIT-1:0] unit_wake;

  shn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n),
      .run_o (run)
  );

  // Link outputs
  // Each is masked with the reset's own register, because the clear arcs of the reset pins are
  // not timed. The mask makes the fall at a reset a timed path from a clock edge.
  logic [4:0] in_lnkup;
  logic [4:0] in_lcrdv;
  logic [4:0] out_txact;
  logic [4:0] out_flitpend;
  logic [4:0] out_flitv;

  assign {mem_dat_in_lnkup_o, mem_rsp_in_lnkup_o, dat_in_lnkup_o, rsp_in_lnkup_o, req_lnkup_o} =
      in_lnkup & {5{run}};
  assign {mem_dat_in_lcrdv_o, mem_rsp_in_lcrdv_o, dat_in_lcrdv_o, rsp_in_lcrdv_o, req_lcrdv_o} =
      in_lcrdv & {5{run}};
  assign {mem_dat_out_txact_o, mem_req_txact_o, dat_out_txact_o, snp_out_txact_o, rsp_out_txact_o} =
      out_txact & {5{run}};
  assign {mem_dat_out_flitpend_o, mem_req_flitpend_o, dat_out_flitpend_o, snp_out_flitpend_o,
          rsp_out_flitpend_o} = out_flitpend & {5{run}};
  assign {mem_dat_out_flitv_o, mem_req_flitv_o, dat_out_flitv_o, snp_out_flitv_o, rsp_out_flitv_o} =
      out_flitv & {5{run}};

  for (genvar u = 0; u < N_UNIT; u++) begin : g_cg
    shn_clk_gate u_cg (
        .clk_i    (clk_i),
        .en_i     (cg_en[u]),
        .test_en_i(test_en_i),
        .clk_o    (unit_clk[u])
    );
  end

  // Configuration and status
  shn_cfg_t                      cfg;
  logic                          init_done;
  shn_pwr_e     [ N_RAM_GRP-1:0] ram_pwr;
  logic         [  N_WAYGRP-1:0] grp_closed;
  logic         [  N_WAYGRP-1:0] grp_off;
  logic         [     N_EVT-1:0] evt;
  logic         [N_ERR_KIND-1:0] err_valid;
  shn_err_rec_t [N_ERR_KIND-1:0] err_rec;
  shn_part_wr_t                  part_wr;
  logic                          part_wr_valid;
  logic         [    PART_W-1:0] part_rd_idx;
  logic         [          31:0] part_rd_occupancy;
  logic         [  SLC_WAYS-1:0] part_rd_way_mask;
  logic         [          31:0] part_rd_limit;
  logic         [          31:0] part_rd_bw_limit;

  assign sram_pwr_o = ram_pwr;

  // Inbound link buffers
  logic                req_valid;
  shn_req_flit_t       req_flit;
  logic                req_ready;
  logic                req_empty;
  logic                rsp_in_valid;
  shn_rsp_flit_t       rsp_in_flit;
  logic                rsp_in_ready;
  logic                rsp_in_empty;
  logic                dat_in_valid;
  shn_dat_flit_t       dat_in_flit;
  logic                dat_in_ready;
  logic                dat_in_empty;
  logic                mem_rsp_valid;
  shn_rsp_flit_t       mem_rsp_flit;
  logic                mem_rsp_ready;
  logic                mem_rsp_empty;
  logic                mem_dat_valid;
  shn_dat_flit_t       mem_dat_flit;
  logic                mem_dat_ready;
  logic                mem_dat_empty;
  logic          [4:0] rx_pending;
  logic          [4:0] rx_overflow;
  logic                mesh_down;
  logic                mem_down;

  shn_link_rx #(
      .T    (shn_req_flit_t),
      .DEPTH(REQ_RX_DEPTH)
  ) u_req_rx (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (init_done),
      .partner_down_i(mesh_down),
      .lnkup_o       (in_lnkup[0]),
      .flitpend_i    (req_flitpend_i),
      .flitv_i       (req_flitv_i),
      .flit_i        (req_flit_i),
      .lcrdv_o       (in_lcrdv[0]),
      .out_valid_o   (req_valid),
      .out_flit_o    (req_flit),
      .out_ready_i   (req_ready),
      .empty_o       (req_empty),
      .pending_o     (rx_pending[0]),
      .err_overflow_o(rx_overflow[0])
  );

  shn_link_rx #(
      .T    (shn_rsp_flit_t),
      .DEPTH(RSP_RX_DEPTH)
  ) u_rsp_rx (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (init_done),
      .partner_down_i(mesh_down),
      .lnkup_o       (in_lnkup[1]),
      .flitpend_i    (rsp_in_flitpend_i),
      .flitv_i       (rsp_in_flitv_i),
      .flit_i        (rsp_in_flit_i),
      .lcrdv_o       (in_lcrdv[1]),
      .out_valid_o   (rsp_in_valid),
      .out_flit_o    (rsp_in_flit),
      .out_ready_i   (rsp_in_ready),
      .empty_o       (rsp_in_empty),
      .pending_o     (rx_pending[1]),
      .err_overflow_o(rx_overflow[1])
  );

  shn_link_rx #(
      .T    (shn_dat_flit_t),
      .DEPTH(DAT_RX_DEPTH)
  ) u_dat_rx (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (init_done),
      .partner_down_i(mesh_down),
      .lnkup_o       (in_lnkup[2]),
      .flitpend_i    (dat_in_flitpend_i),
      .flitv_i       (dat_in_flitv_i),
      .flit_i        (dat_in_flit_i),
      .lcrdv_o       (in_lcrdv[2]),
      .out_valid_o   (dat_in_valid),
      .out_flit_o    (dat_in_flit),
      .out_ready_i   (dat_in_ready),
      .empty_o       (dat_in_empty),
      .pending_o     (rx_pending[2]),
      .err_overflow_o(rx_overflow[2])
  );

  shn_link_rx #(
      .T    (shn_rsp_flit_t),
      .DEPTH(MEM_RSP_RX_DEPTH)
  ) u_mem_rsp_rx (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (init_done),
      .partner_down_i(mem_down),
      .lnkup_o       (in_lnkup[3]),
      .flitpend_i    (mem_rsp_in_flitpend_i),
      .flitv_i       (mem_rsp_in_flitv_i),
      .flit_i        (mem_rsp_in_flit_i),
      .lcrdv_o       (in_lcrdv[3]),
      .out_valid_o   (mem_rsp_valid),
      .out_flit_o    (mem_rsp_flit),
      .out_ready_i   (mem_rsp_ready),
      .empty_o       (mem_rsp_empty),
      .pending_o     (rx_pending[3]),
      .err_overflow_o(rx_overflow[3])
  );

  shn_link_rx #(
      .T    (shn_dat_flit_t),
      .DEPTH(MEM_DAT_RX_DEPTH)
  ) u_mem_dat_rx (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (init_done),
      .partner_down_i(mem_down),
      .lnkup_o       (in_lnkup[4]),
      .flitpend_i    (mem_dat_in_flitpend_i),
      .flitv_i       (mem_dat_in_flitv_i),
      .flit_i        (mem_dat_in_flit_i),
      .lcrdv_o       (in_lcrdv[4]),
      .out_valid_o   (mem_dat_valid),
      .out_flit_o    (mem_dat_flit),
      .out_ready_i   (mem_dat_ready),
      .empty_o       (mem_dat_empty),
      .pending_o     (rx_pending[4]),
      .err_overflow_o(rx_overflow[4])
  );

  // A receive buffer hands a flit only to a unit whose clock runs in that cycle. The enables are
  // registered, so a flit that lands while its unit sleeps waits one cycle instead of being lost.
  logic req_valid_run;
  logic req_ready_run;
  logic rsp_in_valid_run;
  logic rsp_in_ready_run;
  logic dat_in_valid_run;
  logic dat_in_ready_run;
  logic mem_rsp_valid_run;
  logic mem_rsp_ready_run;
  logic mem_dat_valid_run;
  logic mem_dat_ready_run;

  assign req_valid_run     = req_valid && cg_en[U_INGRESS];
  assign req_ready         = req_ready_run && cg_en[U_INGRESS];
  assign rsp_in_valid_run  = rsp_in_valid && cg_en[U_DBUF];
  assign rsp_in_ready      = rsp_in_ready_run && cg_en[U_DBUF];
  assign dat_in_valid_run  = dat_in_valid && cg_en[U_DBUF];
  assign dat_in_ready      = dat_in_ready_run && cg_en[U_DBUF];
  assign mem_rsp_valid_run = mem_rsp_valid && cg_en[U_MEM];
  assign mem_rsp_ready     = mem_rsp_ready_run && cg_en[U_MEM];
  assign mem_dat_valid_run = mem_dat_valid && cg_en[U_MEM];
  assign mem_dat_ready     = mem_dat_ready_run && cg_en[U_MEM];

  // Outbound credit counters
  logic                      rsp_out_valid;
  shn_rsp_flit_t             rsp_out_flit;
  logic                      rsp_out_ready;
  logic                      snp_out_valid;
  shn_snp_flit_t             snp_out_flit;
  logic                      snp_out_ready;
  logic                      dat_out_valid;
  shn_dat_flit_t             dat_out_flit;
  logic                      dat_out_ready;
  logic                      mem_req_valid;
  shn_req_flit_t             mem_req_flit;
  logic                      mem_req_pend;
  logic          [N_MEM-1:0] mem_crd_avail;
  logic          [N_MEM-1:0] mem_crd_take;
  logic                      mem_wdat_valid;
  shn_dat_flit_t             mem_wdat_flit;
  logic                      mem_wdat_ready;
  logic          [      4:0] tx_idle;
  logic          [      2:0] tx_owed;
  logic                      mem_wdat_drop;
  logic                      mem_wdat_hold;
  logic                      mem_wdat_send;
  logic                      mem_wdat_tx_ready;

  // Outbound link-ups as the node sees them: rsp_out, snp_out, dat_out, mem_req, mem_dat_out
  logic          [      4:0] port_lnkup;
  logic          [      4:0] out_lnkup;

  assign port_lnkup = {
    mem_dat_out_lnkup_i, mem_req_lnkup_i, dat_out_lnkup_i, snp_out_lnkup_i, rsp_out_lnkup_i
  };

  for (genvar c = 0; c < 5; c++) begin : g_catch
    shn_link_catch u_catch (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .lnkup_i(port_lnkup[c]),
        .lnkup_o(out_lnkup[c])
    );
  end

  shn_link_tx #(
      .T       (shn_rsp_flit_t),
      .CRD_MAX (LCRD_MAX),
      .CRD_FULL(RSP_OUT_CRD)
  ) u_rsp_tx (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .in_valid_i(rsp_out_valid),
      .in_flit_i (rsp_out_flit),
      .in_ready_o(rsp_out_ready),
      .idle_o    (tx_idle[0]),
      .owed_o    (tx_owed[0]),
      .txact_o   (out_txact[0]),
      .lnkup_i   (out_lnkup[0]),
      .lcrdv_i   (rsp_out_lcrdv_i),
      .flitpend_o(out_flitpend[0]),
      .flitv_o   (out_flitv[0]),
      .flit_o    (rsp_out_flit_o)
  );

  shn_link_tx #(
      .T       (shn_snp_flit_t),
      .CRD_MAX (LCRD_MAX),
      .CRD_FULL(SNP_OUT_CRD)
  ) u_snp_tx (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .in_valid_i(snp_out_valid),
      .in_flit_i (snp_out_flit),
      .in_ready_o(snp_out_ready),
      .idle_o    (tx_idle[1]),
      .owed_o    (tx_owed[1]),
      .txact_o   (out_txact[1]),
      .lnkup_i   (out_lnkup[1]),
      .lcrdv_i   (snp_out_lcrdv_i),
      .flitpend_o(out_flitpend[1]),
      .flitv_o   (out_flitv[1]),
      .flit_o    (snp_out_flit_o)
  );

  shn_link_tx #(
      .T       (shn_dat_flit_t),
      .CRD_MAX (LCRD_MAX),
      .CRD_FULL(DAT_OUT_CRD)
  ) u_dat_tx (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .in_valid_i(dat_out_valid),
      .in_flit_i (dat_out_flit),
      .in_ready_o(dat_out_ready),
      .idle_o    (tx_idle[2]),
      .owed_o    (tx_owed[2]),
      .txact_o   (out_txact[2]),
      .lnkup_i   (out_lnkup[2]),
      .lcrdv_i   (dat_out_lcrdv_i),
      .flitpend_o(out_flitpend[2]),
      .flitv_o   (out_flitv[2]),
      .flit_o    (dat_out_flit_o)
  );

  shn_mem_req_tx #(
      .CRD_MAX (LCRD_MAX),
      .CRD_FULL(MEM_REQ_CRD)
  ) u_mem_req_tx (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .take_i     (mem_crd_take),
      .pend_i     (mem_req_pend),
      .in_valid_i (mem_req_valid),
      .crd_avail_o(mem_crd_avail),
      .idle_o     (tx_idle[3]),
      .txact_o    (out_txact[3]),
      .lnkup_i    (out_lnkup[3]),
      .lcrdv_i    (mem_req_lcrdv_i),
      .flitpend_o (out_flitpend[3]),
      .flitv_o    (out_flitv[3])
  );

  assign mem_req_flit_o = mem_req_flit;

  // Beats of writes lost with a link drop are taken here and never reach the channel
  assign mem_wdat_send  = mem_wdat_valid && !mem_wdat_drop && !mem_wdat_hold;
  assign mem_wdat_ready = mem_wdat_drop || (mem_wdat_tx_ready && !mem_wdat_hold);

  /* verilator lint_off PINCONNECTEMPTY */
  shn_link_tx #(
      .T          (shn_dat_flit_t),
      .CRD_MAX    (LCRD_MAX),
      .USE_CREDITS(1'b0)
  ) u_mem_dat_tx (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .in_valid_i(mem_wdat_send),
      .in_flit_i (mem_wdat_flit),
      .in_ready_o(mem_wdat_tx_ready),
      .idle_o    (tx_idle[4]),
      .owed_o    (),
      .txact_o   (out_txact[4]),
      .lnkup_i   (out_lnkup[4]),
      .lcrdv_i   (1'b0),
      .flitpend_o(out_flitpend[4]),
      .flitv_o   (out_flitv[4]),
      .flit_o    (mem_dat_out_flit_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Ingress to the POC queue
  logic                                       alloc_valid;
  logic           [    TRK_W-1:0]             alloc_trk;
  shn_trk_alloc_t                             alloc;
  logic           [    N_TRK-1:0]             trk_free;
  logic           [    N_TRK-1:0]             trk_wdata;
  logic                                       bi_req_valid;
  shn_trk_alloc_t                             bi_req;
  logic                                       bi_avail;
  logic                                       ing_rsp_valid;
  shn_rsp_flit_t                              ing_rsp_flit;
  logic                                       ing_rsp_ready;

  // POC queue and pipeline
  logic                                       pass_valid;
  shn_pass_req_t                              pass_req;
  logic                                       pass_ready;
  logic                                       res_valid;
  shn_pass_res_t                              pass_res;
  shn_trk_lock_t  [    N_TRK-1:0]             trk_lock;
  logic           [          1:0]             vcam_valid;
  logic           [          1:0][LINE_W-1:0] vcam_line;
  logic           [          1:0]             vcam_hit;
  logic                                       pass_demoted;
  logic                                       vcam_pass;
  logic           [    TRK_W-1:0]             vcam_next_trk;
  logic           [    N_TRK-1:0][  LB_W-1:0] trk_lb;
  logic           [    N_TRK-1:0][  LB_W-1:0] trk_wdata_lb;
  logic                                       pipe_side_wake;
  logic           [     N_LB-1:0]             lb_fill;

  // POC queue commands and completions
  logic                                       snp_cmd_valid;
  shn_snp_cmd_t                               snp_cmd;
  logic                                       snp_cmd_ready;
  logic                                       snp_done_valid;
  shn_snp_done_t                              snp_done;
  logic                                       mem_cmd_valid;
  shn_mem_cmd_t                               mem_cmd;
  logic                                       mem_cmd_ready;
  logic                                       mem_done_valid;
  shn_mem_done_t                              mem_done;
  logic                                       da_cmd_valid;
  shn_da_cmd_t                                da_cmd;
  logic                                       da_out_ready;
  logic                                       da_read_ready;
  logic                                       da_write_ready;
  logic                                       da_done_valid;
  shn_da_done_t                               da_done;
  logic                                       rsp_cmd_valid;
  shn_rsp_cmd_t                               rsp_cmd;
  logic                                       rsp_cmd_ready;
  logic           [          2:0]             trk_ev_valid;
  shn_trk_ev_t    [          2:0]             trk_ev;
  logic                                       atom_cmd_valid;
  shn_atom_cmd_t                              atom_cmd;
  logic                                       atom_cmd_ready;
  logic                                       atom_done_valid;
  shn_atom_done_t                             atom_done;
  logic                                       lb_alloc_req;
  logic                                       lb_alloc_pair;
  logic                                       lb_alloc_ready;
  logic                                       lb_alloc_pair_ready;
  logic           [     LB_W-1:0]             lb_alloc_idx;
  logic           [     LB_W-1:0]             lb_alloc_pair_idx;
  logic           [          1:0]             lb_free_valid;
  logic           [          1:0][  LB_W-1:0] lb_free_idx;
  logic                                       wbq_release;
  logic                                       turn_wake_valid;
  logic           [    TRK_W-1:0]             turn_wake_trk;
  logic                                       poc_proto_err;
  logic           [          1:0]             snoop_proto_err;
  logic           [          1:0]             dbuf_proto_err;
  logic           [          1:0]             dbuf_proto_idle;
  logic                                       snp_dat_ok;
  logic           [    N_TRK-1:0]             snp_active;
  logic                                       ing_proto_err;
  logic           [          3:0]             ing_proto_code;
  logic           [          3:0]             proto_code;
  // Protocol reports waiting for the record, as wide as its count
  localparam int unsigned PROTO_PEND_W = 16;
  logic           [PROTO_PEND_W-1:0]          proto_pend_q;
  logic           [      TRK_W:0]             trk_occupancy;

  // Snoop filter port of the pipeline
  logic                                       sf_lk_valid;
  logic                                       sf_lk_ready;
  logic           [  SF_WAYS-1:0]             sf_lock_mask;
  logic                                       sf_lk_hit;
  logic           [    WAY_W-1:0]             sf_lk_way;
  shn_sf_entry_t                              sf_lk_entry;
  logic                                       sf_lk_all_used;
  logic                                       sf_vic_valid;
  logic                                       sf_vic_none;
  logic           [    WAY_W-1:0]             sf_vic_way;
  shn_sf_entry_t                              sf_vic_entry;
  logic           [   LINE_W-1:0]             sf_vic_line;
  logic                                       sf_upd_valid;
  logic           [   LINE_W-1:0]             sf_upd_line;
  logic           [    WAY_W-1:0]             sf_upd_way;
  shn_sf_entry_t                              sf_upd_entry;
  logic                                       sf_init_done;

  // Pipeline side ports
  logic           [   PART_W-1:0]             part_lk_id;
  shn_part_info_t                             part_lk_info;
  logic                                       part_inc_valid;
  logic           [   PART_W-1:0]             part_inc_id;
  logic                                       part_dec_valid;
  logic           [   PART_W-1:0]             part_dec_id;
  logic           [   LINE_W-1:0]             wbq_search_line;
  logic                                       wbq_search_hit;
  logic                                       wbq_alloc_valid;
  shn_wbq_alloc_t                             wbq_alloc;
  logic           [ N_WAYGRP-1:0]             wbq_alloc_grp;
  logic           [    WBQ_W-1:0]             wbq_alloc_idx;
  logic                                       wbq_full;
  logic                                       wbq_nearly_full;
  logic                                       excl_valid;
  shn_excl_op_e                               excl_op;
  logic           [     CL_W-1:0]             excl_cluster;
  logic           [   LINE_W-1:0]             excl_line;
  logic           [   LINE_W-1:0]             excl_next_line;
  logic           [N_CLUSTER-1:0]             excl_next_match;
  logic                                       flush_valid;
  logic           [SLC_SET_W-1:0]             flush_set;
  logic           [          1:0]             flush_grp;
  logic                                       flush_ready;
  logic                                       flush_done_valid;
  logic                                       flush_done_whole;
  logic                                       scrub_valid;
  logic           [SLC_SET_W-1:0]             scrub_set;
  logic                                       scrub_ready;
  logic                                       scrub_res_valid;
  logic           [ SLC_WAYS-1:0]             scrub_res_ways;

  // Line buffer ports: 0 data array, 1 memory interface, 2 atomics
  logic           [          2:0]             lb_wr_valid;
  shn_lb_wr_t     [          2:0]             lb_wr;
  logic           [          2:0]             lb_wr_ready;
  logic           [          2:0]             lb_rd_valid;
  shn_lb_rd_t     [          2:0]             lb_rd;
  logic           [          2:0]             lb_rd_ready;
  shn_lb_data_t   [          2:0]             lb_rd_data;

  // Data paths into the response unit and snoop engine
  logic                                       da_dat_valid;
  shn_dat_flit_t                              da_dat_flit;
  logic                                       da_dat_ready;
  logic                                       snp_rsp_valid;
  shn_rsp_flit_t                              snp_rsp_flit;
  logic                                       snp_dat_valid;
  shn_dat_flit_t                              snp_dat_flit;

  // Memory requests in flight, for the link watch
  logic           [    N_TRK-1:0]             mem_rd_waiting;
  logic           [    N_TRK-1:0]             mem_rd_open;
  logic           [    N_TRK-1:0]             mem_rd_dmt;
  logic           [    N_TRK-1:0][ MEM_W-1:0] mem_rd_node;
  logic           [    N_WBQ-1:0]             mem_wr_open;
  logic           [    N_WBQ-1:0][ MEM_W-1:0] mem_wr_node;

  // Power
  logic                                       wbq_empty;
  logic                                       scrub_active;
  logic                                       scrub_busy;
  logic                                       scrub_due;
  logic                                       flush_active;
  logic           [          1:0]             bw_evt_valid;
  logic           [          1:0][PART_W-1:0] bw_evt_part;
  logic           [   N_PART-1:0]             bw_over;
  logic           [ N_WAYGRP-1:0]             wbq_grp_pending;
  logic           [ N_WAYGRP-1:0]             da_grp_pending;
  logic           [          3:0]             pwr_status;

  // Request ingress
  shn_req_ingress u_ingress (
      .clk_i         (unit_clk[U_INGRESS]),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .node_id_i     (node_id_i),
      .req_valid_i   (req_valid_run),
      .req_flit_i    (req_flit),
      .req_ready_o   (req_ready_run),
      .trk_free_i    (trk_free),
      .alloc_valid_o (alloc_valid),
      .alloc_trk_o   (alloc_trk),
      .alloc_o       (alloc),
      .bi_req_valid_i(bi_req_valid),
      .bi_req_i      (bi_req),
      .bi_avail_o    (bi_avail),
      .vcam_valid_i  (vcam_valid),
      .vcam_line_i   (vcam_line),
      .rsp_valid_o   (ing_rsp_valid),
      .rsp_flit_o    (ing_rsp_flit),
      .rsp_ready_i   (ing_rsp_ready),
      .evt_retry_o   (evt[EVT_RETRY]),
      .evt_pcrd_o    (evt[EVT_PCRD_GRANT]),
      .evt_alloc_o   (evt[EVT_TRK_ALLOC]),
      .err_valid_o   (ing_proto_err),
      .err_code_o    (ing_proto_code),
      .busy_o        (unit_busy[U_INGRESS])
  );

  // Point-of-coherence queue
  shn_poc_queue u_poc (
      .clk_i            (unit_clk[U_POC]),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .node_id_i        (node_id_i),
      .alloc_valid_i    (alloc_valid),
      .alloc_trk_i      (alloc_trk),
      .alloc_i          (alloc),
      .trk_free_o       (trk_free),
      .trk_wdata_o      (trk_wdata),
      .pass_valid_o     (pass_valid),
      .pass_o           (pass_req),
      .pass_ready_i     (pass_ready),
      .res_valid_i      (res_valid),
      .res_i            (pass_res),
      .trk_lock_o       (trk_lock),
      .vcam_valid_i     (vcam_valid),
      .vcam_line_i      (vcam_line),
      .vcam_pass_i      (vcam_pass),
      .vcam_next_trk_i  (vcam_next_trk),
      .vcam_hit_o       (vcam_hit),
      .pass_demoted_o   (pass_demoted),
      .trk_lb_o         (trk_lb),
      .trk_wdata_lb_o   (trk_wdata_lb),
      .lb_fill_o        (lb_fill),
      .snp_cmd_valid_o  (snp_cmd_valid),
      .snp_cmd_o        (snp_cmd),
      .snp_cmd_ready_i  (snp_cmd_ready),
      .snp_done_valid_i (snp_done_valid),
      .snp_done_i       (snp_done),
      .mem_cmd_valid_o  (mem_cmd_valid),
      .mem_cmd_o        (mem_cmd),
      .mem_cmd_ready_i  (mem_cmd_ready),
      .mem_done_valid_i (mem_done_valid),
      .mem_done_i       (mem_done),
      .da_cmd_valid_o   (da_cmd_valid),
      .da_cmd_o         (da_cmd),
      .da_out_ready_i   (da_out_ready),
      .da_read_ready_i  (da_read_ready),
      .da_write_ready_i (da_write_ready),
      .da_done_valid_i  (da_done_valid),
      .da_done_i        (da_done),
      .rsp_cmd_valid_o  (rsp_cmd_valid),
      .rsp_cmd_o        (rsp_cmd),
      .rsp_cmd_ready_i  (rsp_cmd_ready),
      .ev_valid_i       (trk_ev_valid),
      .ev_i             (trk_ev),
      .atom_cmd_valid_o (atom_cmd_valid),
      .atom_cmd_o       (atom_cmd),
      .atom_cmd_ready_i (atom_cmd_ready),
      .atom_done_valid_i(atom_done_valid),
      .atom_done_trk_i  (atom_done.trk),
      .atom_illegal_i   (atom_done.illegal),
      .lb_alloc_req_o   (lb_alloc_req),
      .lb_alloc_pair_o  (lb_alloc_pair),
      .lb_alloc_ready_i (lb_alloc_ready),
      .lb_alloc_pair_ready_i(lb_alloc_pair_ready),
      .lb_alloc_idx_i   (lb_alloc_idx),
      .lb_alloc_pair_idx_i(lb_alloc_pair_idx),
      .lb_free_valid_o  (lb_free_valid[0]),
      .lb_free_idx_o    (lb_free_idx[0]),
      .wbq_release_i    (wbq_release),
      .turn_wake_valid_i(turn_wake_valid),
      .turn_wake_trk_i  (turn_wake_trk),
      .occupancy_o      (trk_occupancy),
      .proto_err_o      (poc_proto_err),
      .busy_o           (unit_busy[U_POC])
  );

  // SLC tag pipeline
  shn_tag_pipe u_pipe (
      .clk_i             (unit_clk[U_PIPE]),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .tag_pwr_i         (ram_pwr[RG_TAG]),
      .init_done_o       (init_done),
      .pass_valid_i      (pass_valid),
      .pass_i            (pass_req),
      .pass_ready_o      (pass_ready),
      .res_valid_o       (res_valid),
      .res_o             (pass_res),
      .trk_lock_i        (trk_lock),
      .vcam_valid_o      (vcam_valid),
      .vcam_line_o       (vcam_line),
      .vcam_pass_o       (vcam_pass),
      .vcam_next_trk_o   (vcam_next_trk),
      .vcam_hit_i        (vcam_hit),
      .pass_demoted_i    (pass_demoted),
      .sf_lk_valid_o     (sf_lk_valid),
      .sf_lk_ready_i     (sf_lk_ready),
      .sf_lock_mask_o    (sf_lock_mask),
      .sf_lk_hit_i       (sf_lk_hit),
      .sf_lk_way_i       (sf_lk_way),
      .sf_lk_entry_i     (sf_lk_entry),
      .sf_lk_all_used_i  (sf_lk_all_used),
      .sf_vic_valid_i    (sf_vic_valid),
      .sf_vic_none_i     (sf_vic_none),
      .sf_vic_way_i      (sf_vic_way),
      .sf_vic_entry_i    (sf_vic_entry),
      .sf_vic_line_i     (sf_vic_line),
      .sf_upd_valid_o    (sf_upd_valid),
      .sf_upd_line_o     (sf_upd_line),
      .sf_upd_way_o      (sf_upd_way),
      .sf_upd_entry_o    (sf_upd_entry),
      .sf_init_done_i    (sf_init_done),
      .part_lk_id_o      (part_lk_id),
      .part_lk_info_i    (part_lk_info),
      .part_inc_valid_o  (part_inc_valid),
      .part_inc_id_o     (part_inc_id),
      .part_dec_valid_o  (part_dec_valid),
      .part_dec_id_o     (part_dec_id),
      .wbq_search_line_o (wbq_search_line),
      .wbq_search_hit_i  (wbq_search_hit),
      .wbq_alloc_valid_o (wbq_alloc_valid),
      .wbq_alloc_o       (wbq_alloc),
      .wbq_alloc_grp_o   (wbq_alloc_grp),
      .wbq_alloc_idx_i   (wbq_alloc_idx),
      .wbq_full_i        (wbq_full),
      .wbq_nearly_full_i (wbq_nearly_full),
      .turn_wake_valid_o (turn_wake_valid),
      .turn_wake_trk_o   (turn_wake_trk),
      .bi_req_valid_o    (bi_req_valid),
      .bi_req_o          (bi_req),
      .bi_avail_i        (bi_avail),
      .excl_valid_o      (excl_valid),
      .excl_op_o         (excl_op),
      .excl_cluster_o    (excl_cluster),
      .excl_line_o       (excl_line),
      .excl_next_line_o  (excl_next_line),
      .excl_next_match_i (excl_next_match),
      .grp_closed_i      (grp_closed),
      .grp_off_i         (grp_off),
      .flush_valid_i     (flush_valid),
      .flush_set_i       (flush_set),
      .flush_grp_i       (flush_grp),
      .flush_ready_o     (flush_ready),
      .flush_done_valid_o(flush_done_valid),
      .flush_done_whole_o(flush_done_whole),
      .scrub_valid_i     (scrub_valid),
      .scrub_set_i       (scrub_set),
      .scrub_ready_o     (scrub_ready),
      .scrub_res_valid_o (scrub_res_valid),
      .scrub_res_ways_o  (scrub_res_ways),
      .evt_hit_o         (evt[EVT_SLC_HIT]),
      .evt_miss_o        (evt[EVT_SLC_MISS]),
      .evt_read_hit_o    (evt[EVT_SLC_READ_HIT]),
      .evt_read_miss_o   (evt[EVT_SLC_READ_MISS]),
      .evt_fill_o        (evt[EVT_SLC_FILL]),
      .evt_evict_o       (evt[EVT_SLC_EVICT]),
      .evt_sf_alloc_o    (evt[EVT_SF_ALLOC]),
      .evt_sf_bi_o       (evt[EVT_SF_BACK_INV]),
      .evt_pass_o        (evt[EVT_PIPE_PASS]),
      .evt_replay_o      (evt[EVT_PIPE_REPLAY]),
      .evt_complete_o    (evt[EVT_PIPE_COMPLETE]),
      .evt_set_stall_o   (evt[EVT_SET_STALL]),
      .side_wake_o       (pipe_side_wake),
      .busy_o            (unit_busy[U_PIPE])
  );

  // Snoop filter array
  shn_snoop_filter u_sf (
      .clk_i        (unit_clk[U_SF]),
      .rst_ni       (rst_n),
      .sf_pwr_i     (ram_pwr[RG_SF]),
      .lk_valid_i   (sf_lk_valid),
      .lk_ready_o   (sf_lk_ready),
      .lk_line_i    (pass_req.line),
      .lock_mask_i  (sf_lock_mask),
      .lk_hit_o     (sf_lk_hit),
      .lk_way_o     (sf_lk_way),
      .lk_entry_o   (sf_lk_entry),
      .lk_all_used_o(sf_lk_all_used),
      .vic_valid_o  (sf_vic_valid),
      .vic_none_o   (sf_vic_none),
      .vic_way_o    (sf_vic_way),
      .vic_entry_o  (sf_vic_entry),
      .vic_line_o   (sf_vic_line),
      .upd_valid_i  (sf_upd_valid),
      .upd_line_i   (sf_upd_line),
      .upd_way_i    (sf_upd_way),
      .upd_entry_i  (sf_upd_entry),
      .init_done_o  (sf_init_done),
      .busy_o       (unit_busy[U_SF])
  );

  // SLC data array
  shn_slc_data u_data (
      .clk_i            (unit_clk[U_DATA]),
      .rst_ni           (rst_n),
      .node_id_i        (node_id_i),
      .grp_pwr_i        (ram_pwr[RG_DATA0+:N_WAYGRP]),
      .cmd_valid_i      (da_cmd_valid),
      .cmd_i            (da_cmd),
      .cmd_out_ready_o  (da_out_ready),
      .cmd_read_ready_o (da_read_ready),
      .cmd_write_ready_o(da_write_ready),
      .wbq_alloc_valid_i(wbq_alloc_valid),
      .wbq_alloc_idx_i  (wbq_alloc_idx),
      .wbq_alloc_line_i (wbq_alloc.line),
      .done_valid_o     (da_done_valid),
      .done_o           (da_done),
      .dat_valid_o      (da_dat_valid),
      .dat_flit_o       (da_dat_flit),
      .dat_ready_i      (da_dat_ready),
      .lb_wr_valid_o    (lb_wr_valid[0]),
      .lb_wr_o          (lb_wr[0]),
      .lb_wr_ready_i    (lb_wr_ready[0]),
      .lb_rd_valid_o    (lb_rd_valid[0]),
      .lb_rd_o          (lb_rd[0]),
      .lb_rd_ready_i    (lb_rd_ready[0]),
      .lb_rd_data_i     (lb_rd_data[0]),
      .scrub_valid_o    (scrub_valid),
      .scrub_set_o      (scrub_set),
      .scrub_ready_i    (scrub_ready),
      .scrub_res_valid_i(scrub_res_valid),
      .scrub_res_ways_i (scrub_res_ways),
      .scrub_due_i      (scrub_due),
      .scrub_busy_o     (scrub_busy),
      .scrub_active_o   (scrub_active),
      .grp_pending_o    (da_grp_pending),
      .ce_valid_o       (err_valid[ERRK_ECC_CE]),
      .ce_rec_o         (err_rec[ERRK_ECC_CE]),
      .ue_valid_o       (err_valid[ERRK_ECC_UE]),
      .ue_rec_o         (err_rec[ERRK_ECC_UE]),
      .evt_ce_o         (evt[EVT_ECC_CE]),
      .evt_ue_o         (evt[EVT_ECC_UE]),
      .busy_o           (unit_busy[U_DATA])
  );

  // Snoop engine
  shn_snoop_engine u_snoop (
      .clk_i       (unit_clk[U_SNOOP]),
      .rst_ni      (rst_n),
      .node_id_i   (node_id_i),
      .cmd_valid_i (snp_cmd_valid),
      .cmd_i       (snp_cmd),
      .cmd_ready_o (snp_cmd_ready),
      .done_valid_o(snp_done_valid),
      .done_o      (snp_done),
      .snp_valid_o (snp_out_valid),
      .snp_flit_o  (snp_out_flit),
      .snp_ready_i (snp_out_ready),
      .rsp_valid_i (snp_rsp_valid),
      .rsp_flit_i  (snp_rsp_flit),
      .dat_valid_i (snp_dat_valid),
      .dat_flit_i  (snp_dat_flit),
      .evt_snp_o   (evt[EVT_SNP_SENT]),
      .evt_dct_o   (evt[EVT_DCT]),
      .active_o    (snp_active),
      .dat_ok_o    (snp_dat_ok),
      .proto_err_o (snoop_proto_err),
      .busy_o      (unit_busy[U_SNOOP])
  );

  // Memory interface
  shn_mem_if u_mem (
      .clk_i            (unit_clk[U_MEM]),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .node_id_i        (node_id_i),
      .cmd_valid_i      (mem_cmd_valid),
      .cmd_i            (mem_cmd),
      .cmd_ready_o      (mem_cmd_ready),
      .done_valid_o     (mem_done_valid),
      .done_o           (mem_done),
      .wbq_search_line_i(wbq_search_line),
      .wbq_search_hit_o (wbq_search_hit),
      .wbq_alloc_valid_i(wbq_alloc_valid),
      .wbq_alloc_i      (wbq_alloc),
      .wbq_alloc_grp_i  (wbq_alloc_grp),
      .wbq_alloc_idx_o  (wbq_alloc_idx),
      .wbq_full_o       (wbq_full),
      .wbq_nearly_full_o(wbq_nearly_full),
      .wbq_empty_o      (wbq_empty),
      .wbq_release_o    (wbq_release),
      .wbq_grp_pending_o(wbq_grp_pending),
      .req_valid_o      (mem_req_valid),
      .req_flit_o       (mem_req_flit),
      .req_pend_o       (mem_req_pend),
      .crd_avail_i      (mem_crd_avail),
      .crd_take_o       (mem_crd_take),
      .wdat_valid_o     (mem_wdat_valid),
      .wdat_flit_o      (mem_wdat_flit),
      .wdat_ready_i     (mem_wdat_ready),
      .rsp_valid_i      (mem_rsp_valid_run),
      .rsp_flit_i       (mem_rsp_flit),
      .rsp_ready_o      (mem_rsp_ready_run),
      .dat_valid_i      (mem_dat_valid_run),
      .dat_flit_i       (mem_dat_flit),
      .dat_ready_o      (mem_dat_ready_run),
      .lb_wr_valid_o    (lb_wr_valid[1]),
      .lb_wr_o          (lb_wr[1]),
      .lb_wr_ready_i    (lb_wr_ready[1]),
      .lb_rd_valid_o    (lb_rd_valid[1]),
      .lb_rd_o          (lb_rd[1]),
      .lb_rd_ready_i    (lb_rd_ready[1]),
      .lb_rd_data_i     (lb_rd_data[1]),
      .lb_free_valid_o  (lb_free_valid[1]),
      .lb_free_idx_o    (lb_free_idx[1]),
      .bw_evt_valid_o   (bw_evt_valid[0]),
      .bw_evt_part_o    (bw_evt_part[0]),
      .bw_over_i        (bw_over),
      .unmapped_valid_o (err_valid[ERRK_UNMAPPED]),
      .unmapped_rec_o   (err_rec[ERRK_UNMAPPED]),
      .mem_err_valid_o  (err_valid[ERRK_MEM_ERR]),
      .mem_err_rec_o    (err_rec[ERRK_MEM_ERR]),
      .evt_read_o       (evt[EVT_MEM_READ]),
      .evt_write_o      (evt[EVT_MEM_WRITE]),
      .evt_dmt_o        (evt[EVT_DMT]),
      .rd_waiting_o     (mem_rd_waiting),
      .rd_open_o        (mem_rd_open),
      .rd_dmt_o         (mem_rd_dmt),
      .rd_node_o        (mem_rd_node),
      .wr_open_o        (mem_wr_open),
      .wr_node_o        (mem_wr_node),
      .busy_o           (unit_busy[U_MEM])
  );

  // Link drops
  logic link_wake;

  shn_link_watch u_link_watch (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .lnkup_i(out_lnkup),
      .mesh_down_o(mesh_down),
      .mem_down_o(mem_down),
      .trk_free_i(trk_free),
      .alloc_valid_i(alloc_valid),
      .alloc_trk_i(alloc_trk),
      .alloc_kind_i(alloc.kind),
      .mesh_pend_i({dat_out_flitpend_o, snp_out_flitpend_o, rsp_out_flitpend_o}),
      .mesh_owed_i(tx_owed),
      .mem_rx_empty_i(mem_rsp_empty && mem_dat_empty),
      .rd_waiting_i(mem_rd_waiting),
      .rd_open_i(mem_rd_open),
      .rd_dmt_i(mem_rd_dmt),
      .rd_node_i(mem_rd_node),
      .wr_open_i(mem_wr_open),
      .wr_node_i(mem_wr_node),
      .wdat_valid_i(mem_wdat_valid),
      .wdat_entry_i(mem_wdat_flit.txn_id[WBQ_W-1:0]),
      .wdat_drop_o(mem_wdat_drop),
      .wdat_hold_o(mem_wdat_hold),
      .cfg_en_i(cg_en[U_CFG]),
      .wake_o(link_wake),
      .err_valid_o(err_valid[ERRK_LINK]),
      .err_rec_o(err_rec[ERRK_LINK])
  );

  assign bw_evt_valid[1] = 1'b0;
  assign bw_evt_part[1]  = '0;

  // Line buffers and responses
  shn_data_buf u_dbuf (
      .clk_i          (unit_clk[U_DBUF]),
      .rst_ni         (rst_n),
      .node_id_i      (node_id_i),
      .lb_pwr_i       (ram_pwr[RG_LB]),
      .alloc_req_i    (lb_alloc_req),
      .alloc_pair_i   (lb_alloc_pair),
      .alloc_ready_o  (lb_alloc_ready),
      .alloc_pair_ready_o(lb_alloc_pair_ready),
      .alloc_idx_o    (lb_alloc_idx),
      .alloc_pair_idx_o(lb_alloc_pair_idx),
      .free_valid_i   (lb_free_valid),
      .free_idx_i     (lb_free_idx),
      .wr_valid_i     (lb_wr_valid),
      .wr_i           (lb_wr),
      .wr_ready_o     (lb_wr_ready),
      .rd_valid_i     (lb_rd_valid),
      .rd_i           (lb_rd),
      .rd_ready_o     (lb_rd_ready),
      .rd_data_o      (lb_rd_data),
      .trk_lb_i       (trk_lb),
      .trk_wdata_lb_i (trk_wdata_lb),
      .lb_fill_i      (lb_fill),
      .trk_busy_i     (~trk_free),
      .trk_wdata_i    (trk_wdata),
      .trk_snoop_i    (snp_active),
      .rsp_in_valid_i (rsp_in_valid_run),
      .rsp_in_flit_i  (rsp_in_flit),
      .rsp_in_ready_o (rsp_in_ready_run),
      .dat_in_valid_i (dat_in_valid_run),
      .dat_in_flit_i  (dat_in_flit),
      .dat_in_ready_o (dat_in_ready_run),
      .rsp_cmd_valid_i(rsp_cmd_valid),
      .rsp_cmd_i      (rsp_cmd),
      .rsp_cmd_ready_o(rsp_cmd_ready),
      .ing_rsp_valid_i(ing_rsp_valid),
      .ing_rsp_flit_i (ing_rsp_flit),
      .ing_rsp_ready_o(ing_rsp_ready),
      .da_dat_valid_i (da_dat_valid),
      .da_dat_flit_i  (da_dat_flit),
      .da_dat_ready_o (da_dat_ready),
      .rsp_out_valid_o(rsp_out_valid),
      .rsp_out_flit_o (rsp_out_flit),
      .rsp_out_ready_i(rsp_out_ready),
      .dat_out_valid_o(dat_out_valid),
      .dat_out_flit_o (dat_out_flit),
      .dat_out_ready_i(dat_out_ready),
      .ev_valid_o     (trk_ev_valid),
      .ev_o           (trk_ev),
      .snp_rsp_valid_o(snp_rsp_valid),
      .snp_rsp_flit_o (snp_rsp_flit),
      .snp_dat_valid_o(snp_dat_valid),
      .snp_dat_flit_o (snp_dat_flit),
      .snp_dat_ok_i   (snp_dat_ok),
      .proto_err_o    (dbuf_proto_err),
      .proto_idle_o   (dbuf_proto_idle),
      .busy_o         (unit_busy[U_DBUF])
  );

  // Atomics and exclusive monitors
  shn_atomics u_atom (
      .clk_i            (unit_clk[U_ATOM]),
      .rst_ni           (rst_n),
      .cmd_valid_i      (atom_cmd_valid),
      .cmd_i            (atom_cmd),
      .cmd_ready_o      (atom_cmd_ready),
      .done_valid_o     (atom_done_valid),
      .done_o           (atom_done),
      .lb_wr_valid_o    (lb_wr_valid[2]),
      .lb_wr_o          (lb_wr[2]),
      .lb_wr_ready_i    (lb_wr_ready[2]),
      .lb_rd_valid_o    (lb_rd_valid[2]),
      .lb_rd_o          (lb_rd[2]),
      .lb_rd_ready_i    (lb_rd_ready[2]),
      .lb_rd_data_i     (lb_rd_data[2]),
      .excl_valid_i     (excl_valid),
      .excl_op_i        (excl_op),
      .excl_cluster_i   (excl_cluster),
      .excl_line_i      (excl_line),
      .excl_next_line_i (excl_next_line),
      .excl_next_match_o(excl_next_match),
      .busy_o           (unit_busy[U_ATOM])
  );

  // Partition table
  shn_partition u_part (
      .clk_i         (unit_clk[U_PART]),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .wr_valid_i    (part_wr_valid),
      .wr_i          (part_wr),
      .rd_idx_i      (part_rd_idx),
      .rd_way_mask_o (part_rd_way_mask),
      .rd_limit_o    (part_rd_limit),
      .rd_bw_limit_o (part_rd_bw_limit),
      .rd_occupancy_o(part_rd_occupancy),
      .lk_id_i       (part_lk_id),
      .lk_info_o     (part_lk_info),
      .inc_valid_i   (part_inc_valid),
      .inc_id_i      (part_inc_id),
      .dec_valid_i   (part_dec_valid),
      .dec_id_i      (part_dec_id),
      .bw_evt_valid_i(bw_evt_valid),
      .bw_evt_part_i (bw_evt_part),
      .bw_over_o     (bw_over),
      .busy_o        (unit_busy[U_PART])
  );

  // Unit wake-ups: a valid input or event that the unit must take in this cycle. The pipeline's
  // side requests come late in the cycle from its decision, so a pass in P3 stands for them, from
  // a register.
  assign unit_wake[U_INGRESS] = req_valid | pipe_side_wake;
  assign unit_wake[U_POC] = alloc_valid | res_valid | snp_done_valid | mem_done_valid
                          | da_done_valid | (|trk_ev_valid) | atom_done_valid | wbq_release
                          | turn_wake_valid;
  assign unit_wake[U_PIPE] = pass_valid | flush_valid | flush_active | scrub_valid | ~init_done;
  assign unit_wake[U_SF] = sf_lk_valid | pipe_side_wake | ~sf_init_done;
  assign unit_wake[U_DATA] = da_cmd_valid | scrub_res_valid;
  assign unit_wake[U_SNOOP] = snp_cmd_valid | snp_rsp_valid | snp_dat_valid;
  assign unit_wake[U_MEM] = mem_cmd_valid | pipe_side_wake | mem_rsp_valid | mem_dat_valid;
  assign unit_wake[U_DBUF] = lb_alloc_req | (|lb_free_valid) | (|lb_wr_valid) | (|lb_rd_valid)
                           | rsp_in_valid | dat_in_valid | rsp_cmd_valid | ing_rsp_valid
                           | da_dat_valid;
  assign unit_wake[U_ATOM] = atom_cmd_valid | pipe_side_wake;
  assign unit_wake[U_PART] = part_wr_valid | pipe_side_wake | (|bw_evt_valid);
  assign unit_wake[U_CFG] = psel_i | (|err_valid) | (|evt[EVT_CYCLES-1:EVT_SLC_HIT])
                         | evt[EVT_PIPE_COMPLETE];

  // A flit beyond its credits is seen on the free-running clock, with no warning a cycle ahead, so
  // it is held until the configuration unit runs and can record it
  logic overflow_q;
  logic overflow_report;

  assign overflow_report = overflow_q && cg_en[U_CFG];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= (overflow_q && !cg_en[U_CFG]) || (rx_overflow != '0);
    end
  end

  // Early wake-ups, one cycle ahead: a flit landing in a receive buffer, and an APB setup cycle,
  // whose access may write the partition table or record nothing but needs the clock
  logic [N_UNIT-1:0] unit_early;
  logic              flit_arriving;
  logic              cfg_keep_clock;

  assign flit_arriving = req_flitv_i | rsp_in_flitv_i | dat_in_flitv_i | mem_rsp_in_flitv_i
                       | mem_dat_in_flitv_i;

  always_comb begin
    unit_early = '0;
    unit_early[U_INGRESS] = req_flitv_i;
    unit_early[U_DBUF] = rsp_in_flitv_i | dat_in_flitv_i;
    unit_early[U_MEM] = mem_rsp_in_flitv_i | mem_dat_in_flitv_i;
    unit_early[U_PART] = psel_i;
    // A counter on the cycle event opens the clock here, where it is no deny condition
    unit_early[U_CFG] = psel_i | flit_arriving | overflow_q | link_wake | cfg_keep_clock
                      | (proto_pend_q != '0);
  end

  // Which units drive valids or events into which, from the connections above. The
  // configuration unit is no source here: its outputs are levels, and its one pulse (a partition
  // write) follows an APB setup cycle that wakes the partition unit early.
  function automatic logic [N_UNIT-1:0] unit_bit(input int unsigned unit);
    return N_UNIT'(1) << unit;
  endfunction

  function automatic logic [N_UNIT-1:0][N_UNIT-1:0] feeds_table();
    logic [N_UNIT-1:0][N_UNIT-1:0] feeds;
    feeds = '0;
    feeds[U_INGRESS] = unit_bit(U_POC) | unit_bit(U_PIPE) | unit_bit(U_DBUF);
    feeds[U_POC] = unit_bit(U_INGRESS) | unit_bit(U_PIPE) | unit_bit(U_DATA) | unit_bit(U_SNOOP) |
        unit_bit(U_MEM) | unit_bit(U_DBUF) | unit_bit(U_ATOM);
    feeds[U_PIPE] = unit_bit(U_INGRESS) | unit_bit(U_POC) | unit_bit(U_SF) | unit_bit(U_DATA) |
        unit_bit(U_MEM) | unit_bit(U_ATOM) | unit_bit(U_PART);
    // The pipeline's first stage hands its client's pass to the SF lookup in the same cycle
    feeds[U_SF] = unit_bit(U_PIPE) | feeds[U_PIPE];
    feeds[U_DATA] = unit_bit(U_POC) | unit_bit(U_PIPE) | unit_bit(U_DBUF);
    feeds[U_SNOOP] = unit_bit(U_POC) | unit_bit(U_DBUF);
    feeds[U_MEM] = unit_bit(U_POC) | unit_bit(U_PIPE) | unit_bit(U_DBUF) | unit_bit(U_PART);
    feeds[U_DBUF] = unit_bit(U_INGRESS) | unit_bit(U_POC) | unit_bit(U_DATA) | unit_bit(U_MEM) |
        unit_bit(U_ATOM);
    feeds[U_ATOM] = unit_bit(U_POC) | unit_bit(U_PIPE) | unit_bit(U_DBUF);
    feeds[U_PART] = unit_bit(U_PIPE) | unit_bit(U_MEM);
    feeds[U_CFG] = ~unit_bit(U_CFG);
    return feeds;
  endfunction

  localparam logic [N_UNIT-1:0][N_UNIT-1:0] UNIT_FEEDS = feeds_table();

  // Q-channel active. The flit-pending inputs go straight to the port, outside every unit, so a
  // sender wakes a node whose clock the controller has stopped. Only the buffer and tracker terms
  // come from the power controller's register.
  logic pwr_qactive;

  assign qactive_o = pwr_qactive || (init_done && (rx_pending != '0));

  // Power controller, on the free-running clock
  shn_power_ctrl #(
      .UNIT_FEEDS(UNIT_FEEDS)
  ) u_pwr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .unit_busy_i       (unit_busy),
      .unit_wake_i       (unit_wake),
      .unit_early_i      (unit_early),
      .apb_sel_i         (psel_i),
      .cg_en_o           (cg_en),
      .init_done_i       (init_done),
      .trk_free_i        (trk_free),
      .trk_lock_i        (trk_lock),
      .rx_empty_i        ({mem_dat_empty, mem_rsp_empty, dat_in_empty, rsp_in_empty, req_empty}),
      .tx_idle_i         (tx_idle),
      .wbq_empty_i       (wbq_empty),
      .wbq_grp_pending_i (wbq_grp_pending),
      .da_grp_pending_i  (da_grp_pending),
      .scrub_busy_i      (scrub_busy),
      .scrub_active_i    (scrub_active),
      .scrub_due_o       (scrub_due),
      .qreqn_i           (qreqn_i),
      .qacceptn_o        (qacceptn_o),
      .qdeny_o           (qdeny_o),
      .qactive_o         (pwr_qactive),
      .flush_valid_o     (flush_valid),
      .flush_set_o       (flush_set),
      .flush_grp_o       (flush_grp),
      .flush_ready_i     (flush_ready),
      .flush_done_valid_i(flush_done_valid),
      .flush_done_whole_i(flush_done_whole),
      .flush_active_o    (flush_active),
      .grp_closed_o      (grp_closed),
      .grp_off_o         (grp_off),
      .ram_pwr_o         (ram_pwr),
      .status_o          (pwr_status)
  );

  // Configuration, error records, events and interrupts
  assign evt[EVT_NONE] = 1'b0;
  assign evt[EVT_TRK_OCCUPANCY] = (trk_occupancy != '0);
  // The cycle event stops with the node, also while APB runs the configuration unit's clock
  assign evt[EVT_CYCLES] = qacceptn_o;
  assign evt[N_EVT-1:EVT_PIPE_COMPLETE+1] = '0;
  // Protocol error codes of the specification: 1 illegal opcode, 2 unexpected by its tracker,
  // 3 no live tracker, 4 a cluster-only request from an I/O requester, 5 a flit without a credit.
  // A dropped request also pulses the POC queue's error, so the ingress code wins over 2.
  //
  // Every dropped flit makes its own report, but the record takes one a cycle. We count the
  // reports of a cycle beyond the first and send them one a cycle later on, with the code of the
  // last of them. They only count, unless software cleared the record in between.
  logic [5:0]           proto_src;
  logic [5:0][3:0]      proto_src_code;
  logic [2:0]           proto_now;
  logic                 proto_any;
  logic [3:0]           proto_first_code;
  logic [3:0]           proto_last_code;
  logic [3:0]           proto_pend_code_q;
  logic                 proto_emit;
  logic [PROTO_PEND_W+1:0] proto_pend_sum;

  assign proto_src = {snoop_proto_err, dbuf_proto_err, ing_proto_err || poc_proto_err,
                      overflow_report};
  assign proto_src_code = {4'd2, 4'd2, dbuf_proto_idle[1] ? 4'd3 : 4'd2,
                           dbuf_proto_idle[0] ? 4'd3 : 4'd2, ing_proto_err ? ing_proto_code : 4'd2,
                           4'd5};

  always_comb begin
    proto_now = '0;
    proto_first_code = 4'd0;
    proto_last_code = 4'd0;
    for (int s = 5; s >= 0; s--) begin
      if (proto_src[s]) begin
        proto_first_code = proto_src_code[s];
      end
    end
    for (int s = 0; s < 6; s++) begin
      proto_now = proto_now + 3'(proto_src[s]);
      if (proto_src[s]) begin
        proto_last_code = proto_src_code[s];
      end
    end
  end

  assign proto_any = (proto_src != '0);
  assign proto_emit = proto_any || ((proto_pend_q != '0) && cg_en[U_CFG]);
  assign proto_code = proto_any ? proto_first_code : proto_pend_code_q;
  assign proto_pend_sum = (PROTO_PEND_W + 2)'(proto_pend_q) + (PROTO_PEND_W + 2)'(proto_now)
                        - (PROTO_PEND_W + 2)'(proto_emit);

  // Pending reports saturate with the register's count
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      proto_pend_q      <= '0;
      proto_pend_code_q <= 4'd0;
    end else begin
      proto_pend_q <= (proto_pend_sum > (PROTO_PEND_W + 2)'({PROTO_PEND_W{1'b1}})) ? '1
                    : PROTO_PEND_W'(proto_pend_sum);
      if (proto_now > 3'd1) begin
        proto_pend_code_q <= proto_last_code;
      end
    end
  end

  assign err_valid[ERRK_PROTOCOL] = proto_emit;
  assign err_rec[ERRK_PROTOCOL] = '{addr: '0, info: {4'd0, proto_code}};

  shn_cfg_regs u_cfg (
      .clk_i              (unit_clk[U_CFG]),
      .rst_ni             (rst_n),
      .node_id_i          (node_id_i),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .pready_o           (pready_o),
      .prdata_o           (prdata_o),
      .pslverr_o          (pslverr_o),
      .cfg_o              (cfg),
      .part_wr_valid_o    (part_wr_valid),
      .part_wr_o          (part_wr),
      .part_rd_idx_o      (part_rd_idx),
      .part_rd_way_mask_i (part_rd_way_mask),
      .part_rd_limit_i    (part_rd_limit),
      .part_rd_bw_limit_i (part_rd_bw_limit),
      .part_rd_occupancy_i(part_rd_occupancy),
      .pwr_status_i       (pwr_status),
      .grp_off_i          (grp_off),
      .init_done_i        (init_done),
      .err_valid_i        (err_valid),
      .err_rec_i          (err_rec),
      .evt_i              (evt),
      .irq_err_o          (irq_err_o),
      .irq_evt_o          (irq_evt_o),
      .busy_o             (unit_busy[U_CFG]),
      .keep_clock_o       (cfg_keep_clock)
  );

  `SHN_ASSERT(a_top_no_credit_in_reset, !init_done |-> !req_lcrdv_o, clk_i, rst_n)
  // The configuration unit runs in every cycle that brings it an access, an error or an event
  `SHN_ASSERT(
      a_top_cfg_clocked,
      (psel_i && penable_i) || (err_valid != '0) || (evt[EVT_CYCLES-1:EVT_SLC_HIT] != '0) |-> cg_en[U_CFG],
      clk_i, rst_n)
  // The data array's victim-tag table is written on the data array's clock
  `SHN_ASSERT(a_top_wbq_tag_clocked, wbq_alloc_valid |-> cg_en[U_DATA] || test_en_i, clk_i, rst_n)
  // The PCrdGrant event leaves a register of ingress, so ingress must be clocked while it is high
  // or the event would be counted again in every gated cycle
  `SHN_ASSERT(a_top_pcrd_event_clocked, evt[EVT_PCRD_GRANT] |-> cg_en[U_INGRESS], clk_i, rst_n)

endmodule
