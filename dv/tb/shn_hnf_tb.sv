// Flat-vector shell around the home node for the cocotb testbench
module shn_hnf_tb
  import shn_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 test_en_i,
    input  logic [                    NID_W-1:0] node_id_i,
    output logic                                 req_lnkup_o,
    input  logic                                 req_flitpend_i,
    input  logic                                 req_flitv_i,
    input  logic [ $bits(shn_req_flit_t) - 1:0] req_flit_i,
    output logic                                 req_lcrdv_o,
    output logic                                 rsp_in_lnkup_o,
    input  logic                                 rsp_in_flitpend_i,
    input  logic                                 rsp_in_flitv_i,
    input  logic [ $bits(shn_rsp_flit_t) - 1:0] rsp_in_flit_i,
    output logic                                 rsp_in_lcrdv_o,
    output logic                                 dat_in_lnkup_o,
    input  logic                                 dat_in_flitpend_i,
    input  logic                                 dat_in_flitv_i,
    input  logic [ $bits(shn_dat_flit_t) - 1:0] dat_in_flit_i,
    output logic                                 dat_in_lcrdv_o,
    output logic                                 rsp_out_txact_o,
    input  logic                                 rsp_out_lnkup_i,
    input  logic                                 rsp_out_lcrdv_i,
    output logic                                 rsp_out_flitpend_o,
    output logic                                 rsp_out_flitv_o,
    output logic [ $bits(shn_rsp_flit_t) - 1:0] rsp_out_flit_o,
    output logic                                 snp_out_txact_o,
    input  logic                                 snp_out_lnkup_i,
    input  logic                                 snp_out_lcrdv_i,
    output logic                                 snp_out_flitpend_o,
    output logic                                 snp_out_flitv_o,
    output logic [ $bits(shn_snp_flit_t) - 1:0] snp_out_flit_o,
    output logic                                 dat_out_txact_o,
    input  logic                                 dat_out_lnkup_i,
    input  logic                                 dat_out_lcrdv_i,
    output logic                                 dat_out_flitpend_o,
    output logic                                 dat_out_flitv_o,
    output logic [ $bits(shn_dat_flit_t) - 1:0] dat_out_flit_o,
    output logic                                 mem_req_txact_o,
    input  logic                                 mem_req_lnkup_i,
    input  logic [                    N_MEM-1:0] mem_req_lcrdv_i,
    output logic                                 mem_req_flitpend_o,
    output logic                                 mem_req_flitv_o,
    output logic [ $bits(shn_req_flit_t) - 1:0] mem_req_flit_o,
    output logic                                 mem_dat_out_txact_o,
    input  logic                                 mem_dat_out_lnkup_i,
    output logic                                 mem_dat_out_flitpend_o,
    output logic                                 mem_dat_out_flitv_o,
    output logic [ $bits(shn_dat_flit_t) - 1:0] mem_dat_out_flit_o,
    output logic                                 mem_rsp_in_lnkup_o,
    input  logic                                 mem_rsp_in_flitpend_i,
    input  logic                                 mem_rsp_in_flitv_i,
    input  logic [ $bits(shn_rsp_flit_t) - 1:0] mem_rsp_in_flit_i,
    output logic                                 mem_rsp_in_lcrdv_o,
    output logic                                 mem_dat_in_lnkup_o,
    input  logic                                 mem_dat_in_flitpend_i,
    input  logic                                 mem_dat_in_flitv_i,
    input  logic [ $bits(shn_dat_flit_t) - 1:0] mem_dat_in_flit_i,
    output logic                                 mem_dat_in_lcrdv_o,
    input  logic                                 psel_i,
    input  logic                                 penable_i,
    input  logic                                 pwrite_i,
    input  logic [                         15:0] paddr_i,
    input  logic [                         31:0] pwdata_i,
    input  logic [                          3:0] pstrb_i,
    input  logic [                          2:0] pprot_i,
    output logic                                 pready_o,
    output logic [                         31:0] prdata_o,
    output logic                                 pslverr_o,
    input  logic                                 qreqn_i,
    output logic                                 qacceptn_o,
    output logic                                 qdeny_o,
    output logic                                 qactive_o,
    output logic                                 irq_err_o,
    output logic                                 irq_evt_o,
    output logic [$bits(shn_pwr_e)*N_RAM_GRP-1:0] sram_pwr_o
);

  shn_pwr_e [N_RAM_GRP-1:0] sram_pwr;
  assign sram_pwr_o = sram_pwr;

  // Power-on reset
  // The node gets a falling reset edge at 1 ps and stays in reset until the testbench has driven
  // rst_ni low, and its clock starts at the next falling edge of clk_i after that. A simulator that
  // starts from random values would otherwise clock the reset synchronizer before any reset edge.
  logic power_on_done = 1'b0;
  logic reset_driven = 1'b0;
  logic clock_on = 1'b0;
  logic node_clk;
  logic node_rst_n;

  // The reset synchronizer's output is forced high until the power-on edge and low from there
  // until its own stages have taken the reset, two clock edges later. Its stages start from
  // random values, and the flops behind it would keep theirs through those edges and meet the
  // RAM models' power check there. The specification leaves the outputs unknown in that window.
  initial begin
    force u_dut.u_rst_sync.rst_no = 1'b1;
    #1ps power_on_done = 1'b1;
    force u_dut.u_rst_sync.rst_no = 1'b0;
    wait (rst_ni === 1'b0);
    reset_driven = 1'b1;
    @(negedge clk_i);
    clock_on = 1'b1;
    repeat (2) @(posedge node_clk);
    @(negedge node_clk);
    release u_dut.u_rst_sync.rst_no;
  end

  assign node_clk   = clk_i && clock_on;
  assign node_rst_n = !power_on_done || (rst_ni && reset_driven);

  shn_hnf_top u_dut (
      .clk_i                 (node_clk),
      .rst_ni                (node_rst_n),
      .test_en_i             (test_en_i),
      .node_id_i             (node_id_i),
      .req_lnkup_o           (req_lnkup_o),
      .req_flitpend_i        (req_flitpend_i),
      .req_flitv_i           (req_flitv_i),
      .req_flit_i            (shn_req_flit_t'(req_flit_i)),
      .req_lcrdv_o           (req_lcrdv_o),
      .rsp_in_lnkup_o        (rsp_in_lnkup_o),
      .rsp_in_flitpend_i     (rsp_in_flitpend_i),
      .rsp_in_flitv_i        (rsp_in_flitv_i),
      .rsp_in_flit_i         (shn_rsp_flit_t'(rsp_in_flit_i)),
      .rsp_in_lcrdv_o        (rsp_in_lcrdv_o),
      .dat_in_lnkup_o        (dat_in_lnkup_o),
      .dat_in_flitpend_i     (dat_in_flitpend_i),
      .dat_in_flitv_i        (dat_in_flitv_i),
      .dat_in_flit_i         (shn_dat_flit_t'(dat_in_flit_i)),
      .dat_in_lcrdv_o        (dat_in_lcrdv_o),
      .rsp_out_txact_o(rsp_out_txact_o),
      .rsp_out_lnkup_i       (rsp_out_lnkup_i),
      .rsp_out_lcrdv_i       (rsp_out_lcrdv_i),
      .rsp_out_flitpend_o    (rsp_out_flitpend_o),
      .rsp_out_flitv_o       (rsp_out_flitv_o),
      .rsp_out_flit_o        (rsp_out_flit_o),
      .snp_out_txact_o(snp_out_txact_o),
      .snp_out_lnkup_i       (snp_out_lnkup_i),
      .snp_out_lcrdv_i       (snp_out_lcrdv_i),
      .snp_out_flitpend_o    (snp_out_flitpend_o),
      .snp_out_flitv_o       (snp_out_flitv_o),
      .snp_out_flit_o        (snp_out_flit_o),
      .dat_out_txact_o(dat_out_txact_o),
      .dat_out_lnkup_i       (dat_out_lnkup_i),
      .dat_out_lcrdv_i       (dat_out_lcrdv_i),
      .dat_out_flitpend_o    (dat_out_flitpend_o),
      .dat_out_flitv_o       (dat_out_flitv_o),
      .dat_out_flit_o        (dat_out_flit_o),
      .mem_req_txact_o(mem_req_txact_o),
      .mem_req_lnkup_i       (mem_req_lnkup_i),
      .mem_req_lcrdv_i       (mem_req_lcrdv_i),
      .mem_req_flitpend_o    (mem_req_flitpend_o),
      .mem_req_flitv_o       (mem_req_flitv_o),
      .mem_req_flit_o        (mem_req_flit_o),
      .mem_dat_out_txact_o(mem_dat_out_txact_o),
      .mem_dat_out_lnkup_i   (mem_dat_out_lnkup_i),
      .mem_dat_out_flitpend_o(mem_dat_out_flitpend_o),
      .mem_dat_out_flitv_o   (mem_dat_out_flitv_o),
      .mem_dat_out_flit_o    (mem_dat_out_flit_o),
      .mem_rsp_in_lnkup_o    (mem_rsp_in_lnkup_o),
      .mem_rsp_in_flitpend_i (mem_rsp_in_flitpend_i),
      .mem_rsp_in_flitv_i    (mem_rsp_in_flitv_i),
      .mem_rsp_in_flit_i     (shn_rsp_flit_t'(mem_rsp_in_flit_i)),
      .mem_rsp_in_lcrdv_o    (mem_rsp_in_lcrdv_o),
      .mem_dat_in_lnkup_o    (mem_dat_in_lnkup_o),
      .mem_dat_in_flitpend_i (mem_dat_in_flitpend_i),
      .mem_dat_in_flitv_i    (mem_dat_in_flitv_i),
      .mem_dat_in_flit_i     (shn_dat_flit_t'(mem_dat_in_flit_i)),
      .mem_dat_in_lcrdv_o    (mem_dat_in_lcrdv_o),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (pprot_i),
      .pready_o              (pready_o),
      .prdata_o              (prdata_o),
      .pslverr_o             (pslverr_o),
      .qreqn_i               (qreqn_i),
      .qacceptn_o            (qacceptn_o),
      .qdeny_o               (qdeny_o),
      .qactive_o             (qactive_o),
      .irq_err_o             (irq_err_o),
      .irq_evt_o             (irq_evt_o),
      .sram_pwr_o            (sram_pwr)
  );

endmodule
