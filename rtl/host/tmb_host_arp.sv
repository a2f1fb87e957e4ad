// =============================================================================
// tmb_host_arp.sv : next-hop resolution of opens in ARP mode
// =============================================================================

module tmb_host_arp
  import tmb_pkg::*;
#(
    parameter type LOOKUP_T = tmb_arp_lookup_t,
    parameter type RESULT_T = tmb_arp_result_t,
    parameter type EVENT_T  = tmb_arp_event_t,
    parameter type CMD_T    = tmb_cmd_t
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  tmb_glb_cfg_t                          glb_cfg,
    input  logic                                  open_valid,
    output logic                                  open_ready,
    input  logic          [  SESSION_W-1:0]       open_session,
    input  logic                                  host_cmd_valid,
    input  CMD_T                                  host_cmd,
    input  logic          [   SESSIONS-1:0]       idle,
    // Only the peer address and the tags are used.
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_sess_cfg_t                         open_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                  lookup_valid,
    input  logic                                  lookup_ready,
    output LOOKUP_T                               lookup,
    input  logic                                  result_valid,
    input  RESULT_T                               result,
    input  logic                                  event_valid,
    input  EVENT_T                                entry_event,
    input  logic          [ARP_ENTRIES-1:0][47:0] entry_mac,
    output logic          [ARP_ENTRIES-1:0]       entry_in_use,
    output logic                                  mac_wr_valid,
    input  logic                                  mac_wr_ready,
    output logic          [  SESSION_W-1:0]       mac_wr_session,
    output logic          [           47:0]       mac_wr_mac,
    output logic                                  open_cmd_valid,
    input  logic                                  open_cmd_ready,
    output logic          [  SESSION_W-1:0]       open_cmd_session,
    output logic                                  fail_valid,
    input  logic                                  fail_ready,
    output logic          [  SESSION_W-1:0]       fail_session,
    output logic          [   SESSIONS-1:0]       release_open
);

  // ===========================================================================
  // Input registers
  // ===========================================================================

  // Results and entry events are registered before the per-session compare
  // of 64 entry indexes. Both take the same cycle, so their order is kept.
  logic    res_valid_q;
  RESULT_T res_q;
  logic    ev_valid_q;
  EVENT_T  ev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
      res_q       <= '0;
      ev_valid_q  <= 1'b0;
      ev_q        <= '0;
    end else begin
      res_valid_q <= result_valid;
      ev_valid_q  <= event_valid;
      if (result_valid) res_q <= result;
      if (event_valid) ev_q <= entry_event;
    end
  end

  typedef enum logic [1:0] {
    LINK_NONE   = 2'd0,
    LINK_LOOKUP = 2'd1,
    LINK_WAIT   = 2'd2,
    LINK_BOUND  = 2'd3
  } link_e;

  // Lowest set bit as a two-level search over groups of eight, with no
  // carry chain across the 64 bits
  localparam int GROUP = 8;
  localparam int GROUPS = SESSIONS / GROUP;
  localparam int GROUP_W = 3;
  localparam int GROUP_SEL_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  function automatic logic [GROUP_W-1:0] lowest_of_eight(input logic [GROUP-1:0] bits);
    logic [GROUP_W-1:0] index;
    index = '0;
    for (int i = GROUP - 1; i >= 0; i--) begin
      if (bits[i]) index = GROUP_W'(unsigned'(i));
    end
    return index;
  endfunction

  function automatic logic [SESSION_W-1:0] lowest_session(input logic [SESSIONS-1:0] vector);
    logic [ GROUPS-1:0]              any;
    logic [ GROUPS-1:0][GROUP_W-1:0] inner;
    logic [GROUP_SEL_W-1:0]          group;
    for (int g = 0; g < GROUPS; g++) begin
      any[g]   = |vector[GROUP*g+:GROUP];
      inner[g] = lowest_of_eight(vector[GROUP*g+:GROUP]);
    end
    group = GROUP_SEL_W'(lowest_of_eight(GROUP'(any)));
    return SESSION_W'({group, inner[group]});
  endfunction

  // ===========================================================================
  // Per-session state
  // ===========================================================================

  link_e [SESSIONS-1:0]                  link_q;
  logic  [SESSIONS-1:0][ARP_INDEX_W-1:0] entry_q;
  logic  [SESSIONS-1:0]                  write_due_q;
  logic  [SESSIONS-1:0]                  open_after_q;
  logic  [SESSIONS-1:0]                  open_due_q;
  logic  [SESSIONS-1:0]                  fail_due_q;

  // ===========================================================================
  // Lookup of the next hop
  // ===========================================================================

  logic                                  look_valid_q;
  logic                                  look_wait_q;
  logic                                  open_take;
  logic  [        31:0]                  next_hop;

  assign open_ready = !look_valid_q && !look_wait_q;
  // open_cfg is the registered read of the open's session, so the next hop
  // is formed from flops with no 64:1 select here
  assign open_take = open_valid && open_ready;
  assign next_hop   = (((open_cfg.peer_ip ^ glb_cfg.local_ip) & glb_cfg.subnet_mask) == '0) ?
      open_cfg.peer_ip : glb_cfg.gateway;

  // One lookup is outstanding at a time, so a result always belongs to the
  // session still marked LOOKUP unless a CLOSE or RESET cancelled it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
      look_wait_q  <= 1'b0;
    end else begin
      if (open_take) look_valid_q <= 1'b1;
      else if (lookup_ready) look_valid_q <= 1'b0;
      if (look_valid_q && lookup_ready) look_wait_q <= 1'b1;
      else if (res_valid_q) look_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (open_take) begin
      lookup.session       <= open_session;
      lookup.ip            <= next_hop;
      lookup.tags.tag_mode <= open_cfg.tag_mode;
      lookup.tags.vid      <= open_cfg.vid;
      lookup.tags.svid     <= open_cfg.svid;
    end
  end

  assign lookup_valid = look_valid_q;

  // ===========================================================================
  // Writes of the resolved MAC
  // ===========================================================================

  logic                 wr_valid_q;
  logic [SESSION_W-1:0] wr_session_q;
  logic [         47:0] wr_mac_q;
  logic                 wr_pick;
  logic [SESSION_W-1:0] wr_pick_session;
  logic                 wr_done;

  assign wr_pick         = (!wr_valid_q || wr_done) && (write_due_q != '0);
  assign wr_pick_session = lowest_session(write_due_q);
  assign wr_done         = mac_wr_valid && mac_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q   <= 1'b0;
      wr_session_q <= '0;
      wr_mac_q     <= '0;
    end else if (wr_pick) begin
      wr_valid_q   <= 1'b1;
      wr_session_q <= wr_pick_session;
      wr_mac_q     <= entry_mac[entry_q[wr_pick_session]];
    end else if (wr_done) begin
      wr_valid_q <= 1'b0;
    end
  end

  // The MAC is taken from the entry at the pick, so the write leaves from
  // flops. A change after the pick makes the write due again.
  assign mac_wr_valid   = wr_valid_q;
  assign mac_wr_session = wr_session_q;
  assign mac_wr_mac     = wr_mac_q;

  // ===========================================================================
  // OPEN commands after the write
  // ===========================================================================

  logic                 stop_pending;
  logic                 oc_valid_q;
  logic [SESSION_W-1:0] oc_session_q;
  logic                 oc_pick;
  logic [SESSION_W-1:0] oc_pick_session;
  logic                 oc_done;

  // No OPEN is picked while a CLOSE or RESET of the APB slave waits, so a
  // cancel never misses a session that is just being picked
  assign oc_pick          = (!oc_valid_q || oc_done) && (open_due_q != '0) && !stop_pending;
  assign oc_pick_session  = lowest_session(open_due_q);
  assign oc_done          = open_cmd_valid && open_cmd_ready;
  assign open_cmd_valid   = oc_valid_q;
  assign open_cmd_session = oc_session_q;

  // ===========================================================================
  // Failure events
  // ===========================================================================

  logic                 fl_valid_q;
  logic [SESSION_W-1:0] fl_session_q;
  logic                 fl_pick;
  logic [SESSION_W-1:0] fl_pick_session;
  logic                 fl_done;

  assign fl_pick         = (!fl_valid_q || fl_done) && (fail_due_q != '0);
  assign fl_pick_session = lowest_session(fail_due_q);
  assign fl_done         = fail_valid && fail_ready;
  assign fail_valid      = fl_valid_q;
  assign fail_session    = fl_session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_valid_q   <= 1'b0;
      fl_session_q <= '0;
    end else if (fl_pick) begin
      fl_valid_q   <= 1'b1;
      fl_session_q <= fl_pick_session;
    end else if (fl_done) begin
      fl_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Cancel by CLOSE or RESET
  // ===========================================================================

  // A CLOSE or RESET of the APB slave ends the wait while the OPEN has not
  // reached tmb_tcp_state. It is seen while it waits for the command port,
  // before it reaches tmb_tcp_state. An OPEN taken in the same cycle has
  // reached it, and the command then follows it as for any open session.
  logic                 cancel;
  logic [SESSION_W-1:0] cancel_session;
  logic                 cancel_waiting;

  assign cancel_session = host_cmd.session;
  assign cancel_waiting = (link_q[cancel_session] == LINK_LOOKUP) ||
      (link_q[cancel_session] == LINK_WAIT) || open_after_q[cancel_session] ||
      open_due_q[cancel_session] || (oc_valid_q && (oc_session_q == cancel_session));
  assign stop_pending = host_cmd_valid && (host_cmd.op != CMD_OPEN);
  assign cancel = stop_pending && cancel_waiting && !(oc_done && (oc_session_q == cancel_session));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oc_valid_q   <= 1'b0;
      oc_session_q <= '0;
    end else if (oc_pick) begin
      oc_valid_q   <= 1'b1;
      oc_session_q <= oc_pick_session;
    end else if (oc_done || (cancel && (oc_session_q == cancel_session))) begin
      oc_valid_q <= 1'b0;
    end
  end

  always_comb begin
    release_open = '0;
    if (fl_done && (link_q[fl_session_q] == LINK_NONE)) release_open[fl_session_q] = 1'b1;
    if (cancel) release_open[cancel_session] = 1'b1;
  end

  // ===========================================================================
  // Session state updates
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q       <= '{default: LINK_NONE};
      entry_q      <= '0;
      write_due_q  <= '0;
      open_after_q <= '0;
      open_due_q   <= '0;
      fail_due_q   <= '0;
    end else begin
      // Sessions released when they become idle
      for (int s = 0; s < SESSIONS; s++) begin
        if (idle[s] && (link_q[s] == LINK_BOUND)) link_q[s] <= LINK_NONE;
      end

      // Entry events reach every session on the entry
      if (ev_valid_q) begin
        for (int s = 0; s < SESSIONS; s++) begin
          if (entry_q[s] == ev_q.entry) begin
            case (ev_q.kind)
              ARP_EV_RESOLVED: begin
                if (link_q[s] == LINK_WAIT) begin
                  link_q[s]       <= LINK_BOUND;
                  write_due_q[s]  <= 1'b1;
                  open_after_q[s] <= 1'b1;
                end
              end
              ARP_EV_CHANGED: begin
                if (link_q[s] == LINK_BOUND) write_due_q[s] <= 1'b1;
              end
              ARP_EV_FAILED: begin
                if (link_q[s] == LINK_WAIT) begin
                  link_q[s]     <= LINK_NONE;
                  fail_due_q[s] <= 1'b1;
                end
              end
              default: begin
                if (link_q[s] == LINK_BOUND) link_q[s] <= LINK_NONE;
              end
            endcase
          end
        end
      end

      // Result of the one outstanding lookup
      if (res_valid_q && (link_q[res_q.session] == LINK_LOOKUP)) begin
        entry_q[res_q.session] <= res_q.entry;
        case (res_q.result)
          ARP_HIT: begin
            link_q[res_q.session]       <= LINK_BOUND;
            write_due_q[res_q.session]  <= 1'b1;
            open_after_q[res_q.session] <= 1'b1;
          end
          ARP_WAIT: link_q[res_q.session] <= LINK_WAIT;
          default: begin
            link_q[res_q.session]     <= LINK_NONE;
            fail_due_q[res_q.session] <= 1'b1;
          end
        endcase
      end

      if (open_take) link_q[open_session] <= LINK_LOOKUP;
      if (wr_pick) write_due_q[wr_pick_session] <= 1'b0;
      if (wr_done && open_after_q[wr_session_q]) begin
        open_after_q[wr_session_q] <= 1'b0;
        open_due_q[wr_session_q]   <= 1'b1;
      end
      if (oc_pick) open_due_q[oc_pick_session] <= 1'b0;
      if (fl_pick) fail_due_q[fl_pick_session] <= 1'b0;

      if (cancel) begin
        link_q[cancel_session]       <= LINK_NONE;
        open_after_q[cancel_session] <= 1'b0;
        open_due_q[cancel_session]   <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Entries in use
  // ===========================================================================

  logic [ARP_ENTRIES-1:0] in_use_next;

  always_comb begin
    in_use_next = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      if ((link_q[s] == LINK_WAIT) || (link_q[s] == LINK_BOUND)) begin
        in_use_next[entry_q[s]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_in_use <= '0;
    end else begin
      entry_in_use <= in_use_next;
    end
  end

  // Configuration fields this unit does not use
  logic unused_cfg;
  assign unused_cfg = ^glb_cfg;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_lookup_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup
  ))
  else $error("tmb_host_arp: lookup withdrawn before it was taken");

  a_one_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) !(look_valid_q && look_wait_q))
  else $error("tmb_host_arp: second lookup while one is outstanding");

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_q |-> look_wait_q)
  else $error("tmb_host_arp: lookup result without a lookup");

  a_open_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_cmd_valid && !open_cmd_ready && !cancel |=> open_cmd_valid && $stable(
      open_cmd_session
  ))
  else $error("tmb_host_arp: OPEN withdrawn before it was taken");

  a_open_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) oc_pick |-> !open_after_q[oc_pick_session])
  else $error("tmb_host_arp: OPEN picked before its MAC write");
`endif

endmodule
