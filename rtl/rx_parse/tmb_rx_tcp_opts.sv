// =============================================================================
// tmb_rx_tcp_opts.sv : pipelined TCP option walker
// =============================================================================

module tmb_rx_tcp_opts
  import tmb_pkg::*;
  import tmb_rx_parse_pkg::*;
#(
    parameter type SIDE_T = logic
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  tmb_rx_opt_area_t in_area,
    input  SIDE_T            in_side,
    output logic             out_valid,
    output tmb_tcp_opts_t    out_opts,
    output SIDE_T            out_side
);

  localparam int STAGES = 4;
  localparam int SPAN = OPT_BYTES / STAGES;
  localparam int PAD = OPT_BYTES + 10;

  typedef struct packed {
    logic [OPT_LEN_W-1:0] len;
    logic [PAD*8-1:0]     bytes;
    logic [OPT_BYTES:0]   reach;
    tmb_tcp_opts_t        opts;
    SIDE_T                side;
  } walk_t;

  // ===========================================================================
  // One stage of the walk
  // ===========================================================================

  // Positions base .. base+SPAN-1 are visited in order. An option start
  // marks the start that follows it in reach, so a run of NOPs is a chain
  // of AND-OR terms of depth SPAN inside one cycle.
  function automatic walk_t walk(walk_t cur, int base);
    walk_t       next;
    logic  [7:0] kind;
    logic  [7:0] len;
    logic  [7:0] at   [PAD];
    next = cur;
    for (int i = 0; i < PAD; i++) at[i] = cur.bytes[8*i+:8];
    for (int i = base; i < base + SPAN; i++) begin
      kind = at[i];
      len  = at[i+1];
      if (next.reach[i] && (OPT_LEN_W'(unsigned'(i)) < cur.len)) begin
        if (kind == 8'd1) begin
          next.reach[i+1] = 1'b1;
        end else if (kind >= 8'd2 && len >= 8'd2 && (i + int'(len) <= int'(cur.len))) begin
          next.reach[i+int'(len)] = 1'b1;
          if (kind == 8'd2 && len == 8'd4) begin
            next.opts.mss_valid = 1'b1;
            next.opts.mss       = {at[i+2], at[i+3]};
          end
          if (kind == 8'd3 && len == 8'd3) begin
            next.opts.ws_valid = 1'b1;
            next.opts.ws       = (at[i+2] > 8'd14) ? 4'd14 : at[i+2][3:0];
          end
          if (kind == 8'd8 && len == 8'd10) begin
            next.opts.ts_valid = 1'b1;
            next.opts.tsval    = {at[i+2], at[i+3], at[i+4], at[i+5]};
            next.opts.tsecr    = {at[i+6], at[i+7], at[i+8], at[i+9]};
          end
        end
      end
    end
    return next;
  endfunction

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  // Packed, so synthesis keeps the stages as registers and infers no memory
  logic  [STAGES:0] valid_q;
  walk_t [STAGES:0] stage_q;
  walk_t            first;

  always_comb begin
    first       = '0;
    first.len   = in_area.len;
    first.bytes = {80'd0, in_area.bytes};
    first.reach = (OPT_BYTES + 1)'(1);
    first.side  = in_side;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_q[0] <= first;
    for (int s = 0; s < STAGES; s++) stage_q[s+1] <= walk(stage_q[s], s * SPAN);
  end

  assign out_valid = valid_q[STAGES];
  assign out_opts  = stage_q[STAGES].opts;
  assign out_side  = stage_q[STAGES].side;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_len_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> int'(in_area.len) <= OPT_BYTES)
  else $error("tmb_rx_tcp_opts: option area longer than 40 bytes");
`endif

endmodule
