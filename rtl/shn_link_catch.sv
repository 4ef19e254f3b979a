// Link-up catch: keeps a fall of a partner's link-up that no clock edge saw
//
// While clk_i runs, lnkup_o follows lnkup_i in the same cycle. A partner may lower and raise its
// link-up while clk_i is stopped, and the flop set by the low level then holds lnkup_o low until
// the first edge after the clock restarts, so the sender and the link watch see the fall there.
module shn_link_catch (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic lnkup_i,
    output logic lnkup_o
);

  `include "shn_assert.svh"

  logic low_q;
  logic up_q;

  // Set by the level of lnkup_i, so it needs no edge. It matters only while up_q is high, and it
  // is cleared at the same edge that raises up_q, so it needs no reset of its own.
  always_ff @(posedge clk_i or negedge lnkup_i) begin
    if (!lnkup_i) begin
      low_q <= 1'b1;
    end else begin
      low_q <= 1'b0;
    end
  end

  // Link-up at the last edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= lnkup_i;
    end
  end

  assign lnkup_o = lnkup_i && !(low_q && up_q);

  // A caught fall holds the link-up low for one cycle only
  `SHN_ASSERT(a_catch_one_cycle, lnkup_i && !lnkup_o |=> lnkup_o == lnkup_i, clk_i, rst_ni)
  `SHN_COVER(c_catch_held, lnkup_i && !lnkup_o, clk_i, rst_ni)

endmodule
