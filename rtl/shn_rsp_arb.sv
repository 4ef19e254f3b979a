// RSP out arbiter: RetryAck and PCrdGrant from ingress, and the trackers' Comp, CompDBIDResp and
// DBIDResp, round robin into one output register
module shn_rsp_arb
  import shn_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic          [NID_W-1:0] node_id_i,
    input  logic                      ing_valid_i,
    input  shn_rsp_flit_t             ing_flit_i,
    output logic                      ing_ready_o,
    input  logic                      cmd_valid_i,
    input  shn_rsp_cmd_t              cmd_i,
    output logic                      cmd_ready_o,
    // A tracker's response left; the output waits while the previous one is unreported
    input  logic                      sent_hold_i,
    output logic                      sent_valid_o,
    output logic          [TRK_W-1:0] sent_trk_o,
    output logic                      out_valid_o,
    output shn_rsp_flit_t             out_flit_o,
    input  logic                      out_ready_i,
    output logic                      busy_o
);

  `include "shn_assert.svh"

  logic                      out_valid_q;
  shn_rsp_flit_t             out_flit_q;
  logic                      out_is_cmd_q;
  logic          [TRK_W-1:0] out_trk_q;
  logic                      load;
  logic          [      1:0] req;
  logic          [      1:0] gnt;
  logic                      gnt_idx;
  logic                      gnt_any;
  shn_rsp_flit_t             cmd_flit;

  always_comb begin
    cmd_flit           = '0;
    cmd_flit.qos       = cmd_i.qos;
    cmd_flit.tgt_id    = cmd_i.tgt_id;
    cmd_flit.src_id    = node_id_i;
    cmd_flit.txn_id    = cmd_i.txn_id;
    cmd_flit.resp_err  = cmd_i.resp_err;
    cmd_flit.resp      = cmd_i.resp;
    cmd_flit.dbid      = TXN_W'(cmd_i.trk);
    cmd_flit.pcrd_type = PCRD_GENERAL;
    unique case (cmd_i.kind)
      RC_COMP_DBID: cmd_flit.opcode = RSP_COMP_DBID;
      RC_DBID:      cmd_flit.opcode = RSP_DBID;
      default:      cmd_flit.opcode = RSP_COMP;
    endcase
  end

  assign out_valid_o = out_valid_q && !(out_is_cmd_q && sent_hold_i);
  assign out_flit_o = out_flit_q;
  assign load = !out_valid_q || (out_valid_o && out_ready_i);
  assign req = {cmd_valid_i, ing_valid_i};

  shn_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .advance_i  (load),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_any)
  );

  assign ing_ready_o = load && gnt[0];
  assign cmd_ready_o = load && gnt[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_flit_q   <= '0;
      out_is_cmd_q <= 1'b0;
      out_trk_q    <= '0;
    end else if (load) begin
      out_valid_q  <= gnt_any;
      out_is_cmd_q <= gnt_idx;
      out_trk_q    <= cmd_i.trk;
      out_flit_q   <= gnt_idx ? cmd_flit : ing_flit_i;
    end
  end

  assign sent_valid_o = out_valid_o && out_ready_i && out_is_cmd_q;
  assign sent_trk_o = out_trk_q;
  assign busy_o = out_valid_q;

  `SHN_ASSERT_HANDSHAKE(a_out_stable, out_valid_o, out_ready_i, out_flit_o, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_ing_stable, ing_valid_i, ing_ready_o, ing_flit_i, clk_i, rst_ni)
  `SHN_ASSERT_HANDSHAKE(a_cmd_stable, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, rst_ni)
  `SHN_ASSERT(a_cmd_kind, cmd_valid_i |-> cmd_i.kind inside {RC_COMP, RC_COMP_DBID, RC_DBID},
              clk_i, rst_ni)
  `SHN_ASSERT(a_ing_kind, ing_valid_i |-> ing_flit_i.opcode inside {RSP_RETRY_ACK, RSP_PCRD_GRANT},
              clk_i, rst_ni)

endmodule
