// Age order of N slots; picks the oldest of a request vector
module shn_age_matrix #(
    parameter int unsigned N = 64
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Slots that enter become the youngest, lower index first
    input  logic [N-1:0]        enter_i,
    input  logic [N-1:0]        req_i,
    output logic [N-1:0]        oldest_o,
    // Entry order: older_o[i][j] is set when slot i entered before slot j
    output logic [N-1:0][N-1:0] older_o
);

  `include "shn_assert.svh"

  logic [N-1:0][N-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        for (int unsigned j = 0; j < N; j++) begin
          if (enter_i[i] && enter_i[j]) begin
            older_q[i][j] <= (i < j);
          end else if (enter_i[i]) begin
            older_q[i][j] <= 1'b0;
          end else if (enter_i[j]) begin
            older_q[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // Oldest: no other requester entered before it
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int unsigned j = 0; j < N; j++) begin
        if (j != i && req_i[j] && older_q[j][i]) begin
          beaten = 1'b1;
        end
      end
      oldest_o[i] = req_i[i] && !beaten;
    end
  end

  assign older_o = older_q;

  `SHN_ASSERT(a_age_pick_onehot, (req_i != '0) |-> $onehot(oldest_o), clk_i, rst_ni)

endmodule
