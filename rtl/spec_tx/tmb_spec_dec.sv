// =============================================================================
// tmb_spec_dec.sv : decision port and direct wire abort
// =============================================================================

module tmb_spec_dec
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter type dec_t = tmb_ord_dec_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Decision port
    input  logic                                      ord_dec_tvalid,
    // Valid before the ready, for the wire outputs only
    input  logic                                      wire_valid,
    // The template of a change is taken by the context state
    // verilator lint_off UNUSEDSIGNAL
    input  dec_t                                      ord_dec_tdata,
    // verilator lint_on UNUSEDSIGNAL
    // Context state
    input  logic            [CONTEXTS-1:0]            ctx_live,
    input  logic            [CONTEXTS-1:0]            ctx_open,
    input  logic            [CONTEXTS-1:0]            ctx_on_wire,
    input  logic            [CONTEXTS-1:0][TAG_W-1:0] ctx_tag,
    input  logic            [CONTEXTS-1:0][TAG_W-1:0] ctx_tag_n,
    input  logic            [CONTEXTS-1:0]            ctx_commit,
    input  logic            [CONTEXTS-1:0]            ctx_aborted,
    // Aborts from the field unit and the context state
    input  logic            [CONTEXTS-1:0]            late_hit,
    input  logic            [CONTEXTS-1:0]            offer_abort,
    // Offer withdrawn for a pause, formed from registers
    input  logic            [CONTEXTS-1:0]            pause_wd,
    // Decoded decision
    output logic            [CONTEXTS-1:0]            dec_hit,
    output logic            [CONTEXTS-1:0]            late_wire,
    // Wire control
    output logic            [CONTEXTS-1:0]            abort_sel,
    output tmb_spec_abort_t                           spec_abort,
    output logic            [CONTEXTS-1:0]            spec_commit
);

  // ===========================================================================
  // Tag match
  // ===========================================================================

  // The armed and commit terms are decoded from the context registers, so the
  // port meets the tag compare, the operation decode and one AND per context.
  // The port is compared with an inverted copy of each tag, whose XOR is the
  // equal bit, so each tag bit of the port has one load per context. The
  // wire outputs take their own valid and operation terms, so the AND that
  // drives them is not the one that fans out into the context state.
  logic [CONTEXTS-1:0] tag_equal;
  logic [CONTEXTS-1:0] wire_equal;
  logic [CONTEXTS-1:0] armed;
  logic [CONTEXTS-1:0] commit_held;
  logic [CONTEXTS-1:0] dec_wire;
  logic [CONTEXTS-1:0] out_abort;
  logic                op_abort;
  logic                wire_abort;
  logic                wire_commit;

  assign op_abort = ord_dec_tvalid && (ord_dec_tdata.op != DEC_COMMIT);

  // The ready is low only in reset and in the first cycle after it, when
  // every context is free, so the wire outputs leave it out and their valid
  // has no load but them
  assign wire_abort = wire_valid && (ord_dec_tdata.op != DEC_COMMIT);
  assign wire_commit = wire_valid && (ord_dec_tdata.op == DEC_COMMIT);

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      wire_equal[c]  = &(ctx_tag_n[c] ^ ord_dec_tdata.tag);
      tag_equal[c]   = wire_equal[c];
      armed[c]       = ctx_open[c] && ctx_on_wire[c];
      commit_held[c] = ctx_commit[c] && !ctx_aborted[c] && ctx_live[c];
      dec_hit[c]     = ord_dec_tvalid && ctx_open[c] && tag_equal[c];
      dec_wire[c]    = op_abort && armed[c] && tag_equal[c];
      out_abort[c]   = wire_abort && armed[c] && wire_equal[c];
      late_wire[c]   = late_hit[c] && !dec_wire[c];
    end
  end

  // ===========================================================================
  // Wire outputs
  // ===========================================================================

  // Late fields and withdrawals of an offer leave one cycle after their cause.
  // Only the decision tag match reaches spec_abort and spec_commit without a
  // register, so that an abort is on the wire in the next beat and a commit
  // taken in the cycle the MAC samples it counts.
  logic [CONTEXTS-1:0] internal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) internal_q <= '0;
    else internal_q <= late_wire | offer_abort;
  end

  assign spec_abort.select = out_abort | internal_q | pause_wd;
  assign abort_sel         = dec_wire | internal_q | pause_wd;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      spec_commit[c] = commit_held[c] || (wire_commit && ctx_open[c] && wire_equal[c]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_abort_on_wire :
  assert property (@(posedge clk) disable iff (!rst_n) (spec_abort.select & ~ctx_live) == '0)
  else $error("tmb_spec_dec: wire abort for a free context");

  a_pause_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pause_wd))
  else $error("tmb_spec_dec: two offers withdrawn for a pause");

  a_wire_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wire_valid && !ord_dec_tvalid |-> ctx_open == '0 && ctx_live == '0)
  else $error("tmb_spec_dec: decision outside its ready meets a live context");

  a_tag_copy :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_tag_n ^ ctx_tag) == '1)
  else $error("tmb_spec_dec: inverted tag copy differs from the tag");

  a_abort_copy :
  assert property (@(posedge clk) disable iff (!rst_n) abort_sel == spec_abort.select)
  else $error("tmb_spec_dec: wire abort differs from the internal abort");

  a_tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dec_hit))
  else $error("tmb_spec_dec: decision tag matches two contexts");

  a_internal_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (late_wire | offer_abort) != '0 |=> (spec_abort.select & $past(
      late_wire | offer_abort
  )) == $past(
      late_wire | offer_abort
  ))
  else $error("tmb_spec_dec: internal abort not sent in the next cycle");
`endif

endmodule
