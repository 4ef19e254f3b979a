// Clock gate wrapper with registers on both sides of it
module shn_clk_gate_tb (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       en_d_i,
    input  logic       test_en_i,
    output logic [7:0] count_o,
    output logic [7:0] gated_o,
    output logic [7:0] expected_o,
    output logic [7:0] gated_edges_o,
    output logic [7:0] open_cycles_o
);

  logic       en_q;
  logic       gclk;
  logic [7:0] count_q;
  logic [7:0] gated_q;
  logic [7:0] expected_q;
  logic [7:0] gated_edges_q;
  logic [7:0] open_cycles_q;

  // Registered enable, as the power controller drives it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= 1'b1;
      count_q <= '0;
      expected_q <= '0;
      open_cycles_q <= '0;
    end else begin
      en_q <= en_d_i;
      count_q <= count_q + 1'b1;
      if (en_q || test_en_i) begin
        expected_q <= count_q;
        open_cycles_q <= open_cycles_q + 1'b1;
      end
    end
  end

  shn_clk_gate u_cg (
      .clk_i    (clk_i),
      .en_i     (en_q),
      .test_en_i(test_en_i),
      .clk_o    (gclk)
  );

  // Behind the gate: samples a register that changes on the same edge
  always_ff @(posedge gclk or negedge rst_ni) begin
    if (!rst_ni) begin
      gated_q <= '0;
      gated_edges_q <= '0;
    end else begin
      gated_q <= count_q;
      gated_edges_q <= gated_edges_q + 1'b1;
    end
  end

  assign count_o       = count_q;
  assign gated_o       = gated_q;
  assign expected_o    = expected_q;
  assign gated_edges_o = gated_edges_q;
  assign open_cycles_o = open_cycles_q;

endmodule
