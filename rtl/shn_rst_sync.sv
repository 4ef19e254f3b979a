// Reset synchronizer: reset enters and leaves the node only at clock edges
//
// A low rst_ni clears the capture flop at once, and the flop stays clear until the first plain
// stage has taken it, so a pulse of any width is kept, also while the clock is stopped, and the
// node's reset lasts at least two cycles. The plain flops hand the capture on, so the reset is
// asserted and released at rising edges of clk_i and no output moves between edges. They have no
// reset of their own, which leaves rst_no unknown at power-on until the second edge with rst_ni
// low.
module shn_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    // Same as rst_no, from a register of its own, for use as data
    output logic run_o
);

  `include "shn_assert.svh"

  logic              held_q;
  logic [STAGES-1:0] sync_q;
  // run_q loads what the last stage loads, and synthesis would join the two. It must stay apart,
  // so that the link outputs that it gates see one flop and not the whole reset tree.
  (* keep *) logic   run_q;

  // Capture, held until the first stage has it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (!sync_q[0]) begin
      held_q <= 1'b1;
    end
  end

  // Edge-aligned assertion and release
  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[STAGES-2:0], held_q};
    run_q  <= sync_q[STAGES-2];
  end

  assign rst_no = sync_q[STAGES-1];
  assign run_o  = run_q;

  `SHN_ASSERT_INIT(a_rst_sync_stages, STAGES >= 2)

endmodule
