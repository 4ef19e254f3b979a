// Netlist from unknown state: after reset every control output must be known
module shn_gate_reset_tb;

  import shn_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 400;

  logic                              clk;
  logic                              rst_n;
  logic                              links_up;
  logic [$bits(shn_req_flit_t)-1:0] req_flit_out;
  logic [$bits(shn_rsp_flit_t)-1:0] rsp_flit_out;
  logic [$bits(shn_snp_flit_t)-1:0] snp_flit_out;
  logic [$bits(shn_dat_flit_t)-1:0] dat_flit_out;
  logic [$bits(shn_dat_flit_t)-1:0] mem_dat_flit_out;
  logic [                     31:0] prdata;

  logic req_lnkup, req_lcrdv, rsp_in_lnkup, rsp_in_lcrdv, dat_in_lnkup, dat_in_lcrdv;
  logic rsp_out_txact, rsp_out_flitpend, rsp_out_flitv;
  logic snp_out_txact, snp_out_flitpend, snp_out_flitv;
  logic dat_out_txact, dat_out_flitpend, dat_out_flitv;
  logic mem_req_txact, mem_req_flitpend, mem_req_flitv;
  logic mem_dat_out_txact, mem_dat_out_flitpend, mem_dat_out_flitv;
  logic mem_rsp_in_lnkup, mem_rsp_in_lcrdv, mem_dat_in_lnkup, mem_dat_in_lcrdv;
  logic pready, pslverr, qacceptn, qdeny, qactive, irq_err, irq_evt;
  logic [N_RAM_GRP*$bits(shn_pwr_e)-1:0] sram_pwr;

  shn_hnf_top u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .test_en_i             (1'b0),
      .node_id_i             ('0),
      .req_lnkup_o           (req_lnkup),
      .req_flitpend_i        (1'b0),
      .req_flitv_i           (1'b0),
      .req_flit_i            ('0),
      .req_lcrdv_o           (req_lcrdv),
      .rsp_in_lnkup_o        (rsp_in_lnkup),
      .rsp_in_flitpend_i     (1'b0),
      .rsp_in_flitv_i        (1'b0),
      .rsp_in_flit_i         ('0),
      .rsp_in_lcrdv_o        (rsp_in_lcrdv),
      .dat_in_lnkup_o        (dat_in_lnkup),
      .dat_in_flitpend_i     (1'b0),
      .dat_in_flitv_i        (1'b0),
      .dat_in_flit_i         ('0),
      .dat_in_lcrdv_o        (dat_in_lcrdv),
      .rsp_out_txact_o       (rsp_out_txact),
      .rsp_out_lnkup_i       (links_up),
      .rsp_out_lcrdv_i       (1'b0),
      .rsp_out_flitpend_o    (rsp_out_flitpend),
      .rsp_out_flitv_o       (rsp_out_flitv),
      .rsp_out_flit_o        (rsp_flit_out),
      .snp_out_txact_o       (snp_out_txact),
      .snp_out_lnkup_i       (links_up),
      .snp_out_lcrdv_i       (1'b0),
      .snp_out_flitpend_o    (snp_out_flitpend),
      .snp_out_flitv_o       (snp_out_flitv),
      .snp_out_flit_o        (snp_flit_out),
      .dat_out_txact_o       (dat_out_txact),
      .dat_out_lnkup_i       (links_up),
      .dat_out_lcrdv_i       (1'b0),
      .dat_out_flitpend_o    (dat_out_flitpend),
      .dat_out_flitv_o       (dat_out_flitv),
      .dat_out_flit_o        (dat_flit_out),
      .mem_req_txact_o       (mem_req_txact),
      .mem_req_lnkup_i       (links_up),
      .mem_req_lcrdv_i       ('0),
      .mem_req_flitpend_o    (mem_req_flitpend),
      .mem_req_flitv_o       (mem_req_flitv),
      .mem_req_flit_o        (req_flit_out),
      .mem_dat_out_txact_o   (mem_dat_out_txact),
      .mem_dat_out_lnkup_i   (links_up),
      .mem_dat_out_flitpend_o(mem_dat_out_flitpend),
      .mem_dat_out_flitv_o   (mem_dat_out_flitv),
      .mem_dat_out_flit_o    (mem_dat_flit_out),
      .mem_rsp_in_lnkup_o    (mem_rsp_in_lnkup),
      .mem_rsp_in_flitpend_i (1'b0),
      .mem_rsp_in_flitv_i    (1'b0),
      .mem_rsp_in_flit_i     ('0),
      .mem_rsp_in_lcrdv_o    (mem_rsp_in_lcrdv),
      .mem_dat_in_lnkup_o    (mem_dat_in_lnkup),
      .mem_dat_in_flitpend_i (1'b0),
      .mem_dat_in_flitv_i    (1'b0),
      .mem_dat_in_flit_i     ('0),
      .mem_dat_in_lcrdv_o    (mem_dat_in_lcrdv),
      .psel_i                (1'b0),
      .penable_i             (1'b0),
      .pwrite_i              (1'b0),
      .paddr_i               ('0),
      .pwdata_i              ('0),
      .pstrb_i               ('0),
      .pprot_i               ('0),
      .pready_o              (pready),
      .prdata_o              (prdata),
      .pslverr_o             (pslverr),
      .qreqn_i               (1'b1),
      .qacceptn_o            (qacceptn),
      .qdeny_o               (qdeny),
      .qactive_o             (qactive),
      .irq_err_o             (irq_err),
      .irq_evt_o             (irq_evt),
      .sram_pwr_o            (sram_pwr)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

  // Each control output of the top by its port name, which the run's script matches against
  // the netlist's output ports
`define SHN_CONTROL(port) \
  if (names) $display("control output %s", `"port`"); \
  if ($isunknown(u_dut.port)) begin \
    unknown++; \
    if (report) $display("%t: %s unknown (%b)", $time, `"port`", u_dut.port); \
  end

  function automatic int unsigned unknown_controls(bit names, bit report);
    int unsigned unknown = 0;
    `SHN_CONTROL(req_lnkup_o)
    `SHN_CONTROL(req_lcrdv_o)
    `SHN_CONTROL(rsp_in_lnkup_o)
    `SHN_CONTROL(rsp_in_lcrdv_o)
    `SHN_CONTROL(dat_in_lnkup_o)
    `SHN_CONTROL(dat_in_lcrdv_o)
    `SHN_CONTROL(rsp_out_txact_o)
    `SHN_CONTROL(rsp_out_flitpend_o)
    `SHN_CONTROL(rsp_out_flitv_o)
    `SHN_CONTROL(snp_out_txact_o)
    `SHN_CONTROL(snp_out_flitpend_o)
    `SHN_CONTROL(snp_out_flitv_o)
    `SHN_CONTROL(dat_out_txact_o)
    `SHN_CONTROL(dat_out_flitpend_o)
    `SHN_CONTROL(dat_out_flitv_o)
    `SHN_CONTROL(mem_req_txact_o)
    `SHN_CONTROL(mem_req_flitpend_o)
    `SHN_CONTROL(mem_req_flitv_o)
    `SHN_CONTROL(mem_dat_out_txact_o)
    `SHN_CONTROL(mem_dat_out_flitpend_o)
    `SHN_CONTROL(mem_dat_out_flitv_o)
    `SHN_CONTROL(mem_rsp_in_lnkup_o)
    `SHN_CONTROL(mem_rsp_in_lcrdv_o)
    `SHN_CONTROL(mem_dat_in_lnkup_o)
    `SHN_CONTROL(mem_dat_in_lcrdv_o)
    `SHN_CONTROL(pready_o)
    `SHN_CONTROL(pslverr_o)
    `SHN_CONTROL(qacceptn_o)
    `SHN_CONTROL(qdeny_o)
    `SHN_CONTROL(qactive_o)
    `SHN_CONTROL(irq_err_o)
    `SHN_CONTROL(irq_evt_o)
    `SHN_CONTROL(sram_pwr_o)
    return unknown;
  endfunction

`undef SHN_CONTROL

  // Reset from unknown state, then the outbound links come up. Every cycle from the end of
  // reset is checked, those before the links come up included.
  initial begin
    int unsigned unknown_cycles;
    int unsigned reported;

    void'(unknown_controls(1'b1, 1'b0));
    rst_n = 1'b0;
    links_up = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    unknown_cycles = 0;
    reported = 0;
    for (int unsigned cycle = 0; cycle < RESET_CYCLES + CHECK_CYCLES; cycle++) begin
      if (cycle == RESET_CYCLES) links_up = 1'b1;
      @(negedge clk);
      if (unknown_controls(1'b0, 1'b0) != 0) begin
        if (reported < 3) begin
          void'(unknown_controls(1'b0, 1'b1));
          reported++;
        end
        unknown_cycles++;
      end
    end
    if (unknown_cycles != 0) begin
      $error("control outputs unknown in %0d of %0d cycles after reset", unknown_cycles,
             RESET_CYCLES + CHECK_CYCLES);
    end else begin
      $display("PASS: every control output known for %0d cycles after reset",
               RESET_CYCLES + CHECK_CYCLES);
    end
    $finish;
  end

endmodule
