// Clock gate wrapper
module shn_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SHN_ASAP7_CELLS
  // The ASAP7 platform lists every ICG cell as don't-use, so the layout could never resize one.
  // We build the gate from a latch that is open while the clock is low and an AND, which the
  // layout may size like any other cell.
  logic en_any;
  logic en_latch;

  OR2x2_ASAP7_75t_R u_or (
      .A(en_i),
      .B(test_en_i),
      .Y(en_any)
  );

  DLLx1_ASAP7_75t_R u_latch (
      .CLK(clk_i),
      .D  (en_any),
      .Q  (en_latch)
  );

  AND2x2_ASAP7_75t_R u_and (
      .A(clk_i),
      .B(en_latch),
      .Y(clk_o)
  );
`else
  logic en_latch;

  // Enable latched while the clock is low, so the gated clock has no glitch
  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;
`endif

endmodule
