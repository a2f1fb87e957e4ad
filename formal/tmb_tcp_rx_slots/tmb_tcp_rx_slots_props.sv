// =============================================================================
// tmb_tcp_rx_slots_props.sv : reorder slot ownership of tmb_tcp_rx_hdr
// =============================================================================

module tmb_tcp_rx_slots_props
  import tmb_pkg::*;
  import tmb_tcp_rx_pkg::*;
(
    input logic                                          clk,
    // Assertions use rst_n in disable iff.
    // verilator lint_off SYNCASYNCNET
    input logic                                          rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                                          mv_push,
    // verilator lint_off UNUSEDSIGNAL
    input tmb_mv_cmd_t                                   mv_cmd,
    input logic                                          copy_done_valid,
    input logic        [      SLOT_W-1:0]                copy_done_slot,
    input logic                                          drain_done_valid,
    input logic        [      SLOT_W-1:0]                drain_done_slot,
    input logic                                          rx_ctl_valid,
    input tmb_rx_ctl_t                                   rx_ctl,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                          release_valid,
    input logic        [      SLOT_W-1:0]                release_slot,
    input logic        [   SESSION_W-1:0]                release_session,
    input logic        [       SLOTS-1:0]                discard,
    input logic        [   SESSION_W-1:0]                discard_session,
    input logic        [       SEQ_W-1:0]                alloc_seq,
    input logic        [       SEQ_W-1:0]                alloc_seq_end,
    input logic        [       SLOTS-1:0]                slot_valid,
    input logic        [       SLOTS-1:0]                slot_copy,
    input logic        [       SLOTS-1:0]                slot_drain,
    input tmb_slot_t                                     slot_rec        [SLOTS],
    input logic        [             3:0]                stage,
    input logic                                          reissue_h1,
    input logic        [             3:0][SESSION_W-1:0] stage_session,
    input logic                                          fill_wait,
    input logic        [   SESSION_W-1:0]                fill_session,
    input logic        [  REMOVE_DEPTH:0]                bound_valid,
    input logic        [  REMOVE_DEPTH:0][SESSION_W-1:0] bound_session,
    input logic        [REMOVE_DEPTH-1:0]                remove_valid,
    input logic        [    REMOVE_W-1:0]                remove_head,
    input logic        [    REMOVE_W-1:0]                remove_tail,
    input logic                                          remove_push,
    input logic                                          remove_pop,
    input logic                                          fill_move,
    input logic                                          held_send,
    input logic                                          drain_start,
    input logic                                          drain_run
);

  // ===========================================================================
  // Reference owners
  // ===========================================================================

  // A slot belongs to its session from the copy command until a drain
  // command or a release by the drain sequencer, a discard by the header
  // stage or a control change of that session. The copy and the drain each belong to the mover until it
  // reports them done. A slot is free only when it has no owner.
  logic      [SLOTS-1:0] own_q;
  logic      [SLOTS-1:0] copy_q;
  logic      [SLOTS-1:0] drain_q;
  tmb_slot_t             rec_q     [SLOTS];
  logic                  alloc;
  logic                  drain_cmd;
  tmb_slot_t             alloc_rec;

  assign alloc = mv_push && (mv_cmd.op == MV_COPY);
  assign drain_cmd = mv_push && (mv_cmd.op == MV_DRAIN);
  assign alloc_rec = '{
          session: mv_cmd.session,
          seq: alloc_seq,
          seq_end: alloc_seq_end,
          offset: mv_cmd.addr[4:0]
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q   <= '0;
      copy_q  <= '0;
      drain_q <= '0;
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        if (copy_done_valid && copy_done_slot == SLOT_W'(k)) copy_q[k] <= 1'b0;
        if (drain_done_valid && drain_done_slot == SLOT_W'(k)) drain_q[k] <= 1'b0;
        if (rx_ctl_valid && rec_q[k].session == rx_ctl.session) own_q[k] <= 1'b0;
        if (release_valid && release_slot == SLOT_W'(k)) own_q[k] <= 1'b0;
        if (discard[k]) own_q[k] <= 1'b0;
        if (drain_cmd && mv_cmd.slot == SLOT_W'(k)) begin
          own_q[k]   <= 1'b0;
          drain_q[k] <= 1'b1;
        end
        if (alloc && mv_cmd.slot == SLOT_W'(k)) begin
          own_q[k]  <= 1'b1;
          copy_q[k] <= 1'b1;
        end
      end
    end
  end

  // Slot records are not reset, as in the design.
  always_ff @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (rst_n && alloc && mv_cmd.slot == SLOT_W'(k)) rec_q[k] <= alloc_rec;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [SLOTS-1:0] owned;
  logic [SLOTS-1:0] record_held;
  logic             alloc_free;
  logic             drain_owned;
  logic             release_owned;
  logic             discard_owned;
  logic             copy_done_held;
  logic             drain_done_held;

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    assign owned[k] = own_q[k] || copy_q[k] || drain_q[k];
    assign record_held[k] = !owned[k] || (slot_rec[k] == rec_q[k]);
  end

  assign alloc_free = !alloc || !owned[mv_cmd.slot];
  assign drain_owned = !drain_cmd ||
      (own_q[mv_cmd.slot] && rec_q[mv_cmd.slot].session == mv_cmd.session);
  assign release_owned = !release_valid ||
      (own_q[release_slot] && rec_q[release_slot].session == release_session);

  always_comb begin
    discard_owned = 1'b1;
    for (int k = 0; k < SLOTS; k++) begin
      if (discard[k] && !(own_q[k] && rec_q[k].session == discard_session)) discard_owned = 1'b0;
    end
  end

  // Mover rule: a completion names a command the mover holds
  assign copy_done_held  = !copy_done_valid || copy_q[copy_done_slot];
  assign drain_done_held = !drain_done_valid || drain_q[drain_done_slot];

  // ===========================================================================
  // Removals
  // ===========================================================================

  // A session is bound while its hole-fill event is held for the drain
  // sequencer (entry 0) or waits in the removal queue (entries 1 and up).
  function automatic logic is_bound(logic [SESSION_W-1:0] session);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b <= REMOVE_DEPTH; b++) begin
      if (bound_valid[b] && bound_session[b] == session) hit = 1'b1;
    end
    return hit;
  endfunction

  logic bound_apart;
  logic fill_apart;
  logic bound_distinct;
  logic start_idle;
  logic push_free;
  logic pop_full;

  // No descriptor of a bound session is in H2 to H4, and a descriptor
  // re-issued from the set-aside buffer is not bound in H1.
  always_comb begin
    bound_apart = !stage[0] || !reissue_h1 || !is_bound(stage_session[0]);
    for (int k = 1; k < 4; k++) begin
      if (stage[k] && is_bound(stage_session[k])) bound_apart = 1'b0;
    end
  end

  assign fill_apart = !fill_wait || !is_bound(fill_session);

  always_comb begin
    bound_distinct = 1'b1;
    for (int a = 0; a <= REMOVE_DEPTH; a++) begin
      for (int b = a + 1; b <= REMOVE_DEPTH; b++) begin
        if (bound_valid[a] && bound_valid[b] && bound_session[a] == bound_session[b]) begin
          bound_distinct = 1'b0;
        end
      end
    end
  end

  // Reference count of hole-fill events that have moved on from the event
  // register and not yet been sent from the held register
  logic [REMOVE_W:0] removals_q;
  logic [REMOVE_W:0] removals_seen;
  logic              removals_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) removals_q <= '0;
    else removals_q <= removals_q + (REMOVE_W + 1)'(fill_move) - (REMOVE_W + 1)'(held_send);
  end

  always_comb begin
    removals_seen = '0;
    for (int b = 0; b <= REMOVE_DEPTH; b++) begin
      removals_seen = removals_seen + (REMOVE_W + 1)'(bound_valid[b]);
    end
  end

  assign removals_kept = removals_seen == removals_q;
  assign start_idle    = !drain_start || !drain_run;
  assign push_free     = !remove_push || !remove_valid[remove_tail];
  assign pop_full      = !remove_pop || remove_valid[remove_head];

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
    if (rst_n) begin
      assume (copy_done_held);
      assume (drain_done_held);
      assert (alloc_free);
      assert (drain_owned);
      assert (release_owned);
      assert (discard_owned);
      assert (start_idle);
      assert (push_free);
      assert (pop_full);
      if (!first_q) begin
        assert (bound_apart);
        assert (fill_apart);
        assert (bound_distinct);
        assert (removals_kept);
        assert (slot_valid == own_q);
        assert (slot_copy == copy_q);
        assert (slot_drain == drain_q);
        assert (record_held == '1);
      end
    end
  end
`else
  a_copy_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) copy_done_held)
  else $error("tmb_tcp_rx_slots_props: copy completion for a slot without a copy");

  a_drain_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done_held)
  else $error("tmb_tcp_rx_slots_props: drain completion for a slot without a drain");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_free)
  else $error("tmb_tcp_rx_slots_props: slot handed out while owned");

  a_drain_owned :
  assert property (@(posedge clk) disable iff (!rst_n) drain_owned)
  else $error("tmb_tcp_rx_slots_props: drain of a slot its session does not own");

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) release_owned)
  else $error("tmb_tcp_rx_slots_props: release of a slot its session does not own");

  a_discard_owned :
  assert property (@(posedge clk) disable iff (!rst_n) discard_owned)
  else $error("tmb_tcp_rx_slots_props: discard of a slot its session does not own");

  a_owners :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid == own_q && slot_copy == copy_q && slot_drain == drain_q)
  else $error("tmb_tcp_rx_slots_props: slot state differs from its owners");

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) record_held == '1)
  else $error("tmb_tcp_rx_slots_props: slot range or session changed while owned");

  a_bound_apart :
  assert property (@(posedge clk) disable iff (!rst_n) bound_apart)
  else $error("tmb_tcp_rx_slots_props: descriptor of a bound session past H1");

  a_fill_apart :
  assert property (@(posedge clk) disable iff (!rst_n) fill_apart)
  else $error("tmb_tcp_rx_slots_props: hole fill of a bound session");

  a_bound_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) bound_distinct)
  else $error("tmb_tcp_rx_slots_props: two removals of one session");

  a_removals_kept :
  assert property (@(posedge clk) disable iff (!rst_n) removals_kept)
  else $error("tmb_tcp_rx_slots_props: removal lost or duplicated");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_idle)
  else $error("tmb_tcp_rx_slots_props: drain started while another runs");

  a_push_free :
  assert property (@(posedge clk) disable iff (!rst_n) push_free)
  else $error("tmb_tcp_rx_slots_props: removal queue overflow");

  a_pop_full :
  assert property (@(posedge clk) disable iff (!rst_n) pop_full)
  else $error("tmb_tcp_rx_slots_props: removal taken from an empty entry");

  c_drained :
  cover property (@(posedge clk) disable iff (!rst_n) drain_done_valid);

  c_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) |discard);

  c_queued :
  cover property (@(posedge clk) disable iff (!rst_n) remove_push && drain_run);

  c_queue_start :
  cover property (@(posedge clk) disable iff (!rst_n) remove_pop && drain_start);

  c_reset_owned :
  cover property (@(posedge clk) disable iff (!rst_n) rx_ctl_valid && |own_q);
`endif

endmodule
