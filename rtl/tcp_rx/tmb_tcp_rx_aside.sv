// =============================================================================
// tmb_tcp_rx_aside.sv : descriptors set aside behind a removal
// =============================================================================

module tmb_tcp_rx_aside
  import tmb_pkg::*;
  import tmb_tcp_rx_pkg::*;
#(
    parameter int QUEUED = 1
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  put,
    input  tmb_rx_desc_t                                          put_desc,
    input  logic         [              ORD_W-1:0]                put_ord,
    input  logic                                                  take,
    input  logic                                                  take_held,
    input  logic                                                  commit,
    input  logic                                                  stop,
    input  logic                                                  held_valid,
    input  logic         [          SESSION_W-1:0]                held_session,
    input  logic         [             QUEUED-1:0]                queued_valid,
    input  logic         [             QUEUED-1:0][SESSION_W-1:0] queued_session,
    input  logic         [          SESSION_W-1:0]                query_session,
    output logic                                                  query_match,
    output logic                                                  full,
    output logic         [                    3:0]                count,
    output logic                                                  ready,
    output logic                                                  ready_held,
    output logic         [$clog2(ASIDE_DEPTH)-1:0]                last,
    output logic         [$clog2(ASIDE_DEPTH)-1:0]                last_held,
    output tmb_rx_desc_t                                          take_desc,
    output logic         [              ORD_W-1:0]                take_ord
);

  localparam int IDX_W = $clog2(ASIDE_DEPTH);

  // Entry 0 is the oldest. Entries stay packed from 0, and a taken entry
  // closes its gap, so the lowest ready entry is the oldest of its session.
  logic         [ASIDE_DEPTH-1:0] valid_q;
  logic         [            3:0] count_q;
  tmb_rx_desc_t                   desc_q        [ASIDE_DEPTH];
  logic         [      ORD_W-1:0] ord_q         [ASIDE_DEPTH];

  // ===========================================================================
  // Ready entries
  // ===========================================================================

  // ready_held names the entries that are ready once the held event has
  // left, so one can be taken in the cycle of that transfer. last and
  // last_held are the highest ready entries, which is the number of entries
  // older than them.
  logic         [ASIDE_DEPTH-1:0] by_queue;
  logic         [ASIDE_DEPTH-1:0] by_held;
  logic         [ASIDE_DEPTH-1:0] eligible;
  logic         [ASIDE_DEPTH-1:0] eligible_held;
  logic         [      IDX_W-1:0] pick;
  logic         [      IDX_W-1:0] pick_held;
  logic         [      IDX_W-1:0] pick_sel;
  logic         [      IDX_W-1:0] fill;

  always_comb begin
    for (int k = 0; k < ASIDE_DEPTH; k++) begin
      by_queue[k] = 1'b0;
      for (int b = 0; b < QUEUED; b++) begin
        if (queued_valid[b] && queued_session[b] == desc_q[k].session) by_queue[k] = 1'b1;
      end
      by_held[k]       = held_valid && held_session == desc_q[k].session;
      eligible_held[k] = valid_q[k] && !by_queue[k];
      eligible[k]      = eligible_held[k] && !by_held[k];
    end

    pick      = '0;
    pick_held = '0;
    for (int k = ASIDE_DEPTH - 1; k >= 0; k--) begin
      if (eligible[k]) pick = IDX_W'(unsigned'(k));
      if (eligible_held[k]) pick_held = IDX_W'(unsigned'(k));
    end

    last      = '0;
    last_held = '0;
    for (int k = 0; k < ASIDE_DEPTH; k++) begin
      if (eligible[k]) last = IDX_W'(unsigned'(k));
      if (eligible_held[k]) last_held = IDX_W'(unsigned'(k));
    end

    fill = '0;
    for (int k = 0; k < ASIDE_DEPTH; k++) begin
      if (valid_q[k]) fill = IDX_W'(unsigned'(k + 1));
    end

    query_match = 1'b0;
    for (int k = 0; k < ASIDE_DEPTH; k++) begin
      if (valid_q[k] && desc_q[k].session == query_session) query_match = 1'b1;
    end
  end

  assign pick_sel   = take_held ? pick_held : pick;
  assign full       = valid_q[ASIDE_DEPTH-1];
  assign count      = count_q;
  assign ready      = |eligible;
  assign ready_held = |eligible_held;
  assign take_desc  = desc_q[pick_sel];
  assign take_ord   = ord_q[pick_sel];

  // ===========================================================================
  // Entries
  // ===========================================================================

  // A taken entry stays until the header stage commits it in H3, because
  // a descriptor on rxd can still stop it before then, and it is removed in
  // the cycle after. The take, which can follow seg_ready, reaches only the
  // in-flight flops. The header stage puts and takes nothing while an entry
  // is in flight.
  logic             fly_q;
  logic [IDX_W-1:0] fly_idx_q;
  logic             remove_q;
  logic [IDX_W-1:0] remove_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fly_q        <= 1'b0;
      fly_idx_q    <= '0;
      remove_q     <= 1'b0;
      remove_idx_q <= '0;
    end else begin
      if (take) begin
        fly_q     <= 1'b1;
        fly_idx_q <= pick_sel;
      end else if (commit || stop) begin
        fly_q <= 1'b0;
      end
      remove_q     <= commit;
      remove_idx_q <= fly_idx_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if (remove_q) count_q <= count_q - 1'b1;
    else if (put) count_q <= count_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (remove_q) begin
      for (int k = 0; k < ASIDE_DEPTH; k++) begin
        if (k >= int'(remove_idx_q)) valid_q[k] <= (k < ASIDE_DEPTH - 1) ? valid_q[k+1] : 1'b0;
      end
    end else if (put) begin
      valid_q[fill] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (remove_q) begin
      for (int k = 0; k < ASIDE_DEPTH - 1; k++) begin
        if (k >= int'(remove_idx_q)) begin
          desc_q[k] <= desc_q[k+1];
          ord_q[k]  <= ord_q[k+1];
        end
      end
    end else if (put) begin
      desc_q[fill] <= put_desc;
      ord_q[fill]  <= put_ord;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_put_room :
  assert property (@(posedge clk) disable iff (!rst_n) put |-> !full)
  else $error("tmb_tcp_rx_aside: put into a full buffer");

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (take_held ? ready_held : ready))
  else $error("tmb_tcp_rx_aside: take without a ready entry");

  a_take_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !((put || take) && remove_q) && !(put && take))
  else $error("tmb_tcp_rx_aside: put, take and removal in one cycle");

  a_fly :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(take && fly_q) && (!(commit || stop) || (fly_q && !take)) && !(commit && stop))
  else $error("tmb_tcp_rx_aside: take, commit or stop out of turn");

  a_fly_still :
  assert property (@(posedge clk) disable iff (!rst_n) fly_q |-> !put && !remove_q)
  else $error("tmb_tcp_rx_aside: entries moved while one is in flight");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == 4'(unsigned'($countones(
      valid_q
  ))))
  else $error("tmb_tcp_rx_aside: count differs from the entries");

  a_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((valid_q + 1'b1) & valid_q) == '0)
  else $error("tmb_tcp_rx_aside: entries not packed from 0");
`endif

endmodule
