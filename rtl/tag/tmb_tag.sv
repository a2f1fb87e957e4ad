// =============================================================================
// tmb_tag.sv : VLAN tag insertion and DSCP rewrite
// =============================================================================

module tmb_tag
  import tmb_pkg::*;
#(
    parameter tmb_cfg_t CFG     = TMB_CFG,
    parameter type      beat_t  = tmb_txb_t,
    parameter type      desc_t  = tmb_txd_t,
    parameter type      abort_t = tmb_spec_abort_t
) (
    input  logic         clk,
    input  logic         rst_n,
    input  tmb_glb_cfg_t glb_cfg,
    input  logic         in_valid,
    input  beat_t        in_beat,
    input  desc_t        in_desc,
    input  abort_t       spec_abort,
    input  logic  [15:0] spec_patch,
    output logic         out_valid,
    output beat_t        out_beat
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam logic [2:0] BEAT_HEAD = 3'd0;
  localparam logic [2:0] BEAT_TYPE = 3'd1;
  localparam logic [2:0] BEAT_CHECKSUM = 3'd3;
  localparam logic [2:0] BEAT_BODY = 3'd4;

  // ===========================================================================
  // Frame state
  // ===========================================================================

  logic                      active_q;
  logic          [      2:0] index_q;
  tmb_tag_mode_e             mode_q;
  logic          [     15:0] ctag_tci_q;
  logic          [     15:0] stag_tci_q;
  logic          [      5:0] dscp_q;
  logic                      dscp_en_q;
  logic                      ipv4_q;
  logic          [     15:0] delta_q;
  logic          [     63:0] carry_q;
  logic                      tail_valid_q;
  logic          [      7:0] tail_keep_q;
  logic                      spec_q;
  logic          [CTX_W-1:0] ctx_q;
  logic       [CONTEXTS-1:0] ctx_sel_q;

  logic          [      2:0] index;
  logic                      take;
  logic                      tail_take;

  // Beat 0 starts the frame, the index saturates past the IPv4 checksum
  assign index = in_beat.first ? BEAT_HEAD : index_q;
  // The abort is one-hot by context and meets one AND-OR against the beat's
  // decoded context
  logic [CONTEXTS-1:0] in_sel;

  assign in_sel    = CONTEXTS'(1'b1) << in_beat.ctx;
  assign take      = in_valid && !(in_beat.spec && |(spec_abort.select & in_sel));
  assign tail_take = tail_valid_q && !(spec_q && |(spec_abort.select & ctx_sel_q));

  // ===========================================================================
  // DSCP rewrite and incremental IPv4 checksum
  // ===========================================================================

  logic [15:0] ether_type;
  logic        ipv4;
  logic [ 7:0] tos_new;
  logic [15:0] word_old;
  logic [15:0] word_new;
  logic [15:0] delta;
  logic [15:0] checksum_old;
  logic [15:0] checksum_new;
  logic [63:0] data;

  assign ether_type = {in_beat.data[39:32], in_beat.data[47:40]};
  assign ipv4 = dscp_en_q && (ether_type == ETH_IPV4);
  assign tos_new = {dscp_q, in_beat.data[57:56]};
  assign word_old = {in_beat.data[55:48], in_beat.data[63:56]};
  assign word_new = {in_beat.data[55:48], tos_new};

  // RFC 1624 eqn. 3: HC' = ~(~HC + ~m + m')
  assign delta = oc_add(~word_old, word_new);
  assign checksum_old = {in_beat.data[7:0], in_beat.data[15:8]};
  assign checksum_new = ~oc_add(~checksum_old, delta_q);

  // The checksum patch of an order beat is registered in tmb_spec_tx in the
  // cycle its beat leaves there, so it arrives here with the beat. The
  // patch beat is never the type or checksum beat.
  always_comb begin
    data = beat_patch(in_beat.data, in_beat.patch_en, spec_patch);
    if (index == BEAT_TYPE && ipv4) begin
      data[63:56] = tos_new;
    end
    if (index == BEAT_CHECKSUM && ipv4_q) begin
      data[7:0]  = checksum_new[15:8];
      data[15:8] = checksum_new[7:0];
    end
  end

  // ===========================================================================
  // Tag insertion and realignment
  // ===========================================================================

  logic     [31:0] ctag_word;
  logic     [31:0] stag_word;
  logic     [ 3:0] in_bytes;
  tmb_txb_t        beat_d;
  logic            valid_d;
  logic            tail_d;
  logic     [ 7:0] tail_keep_d;
  logic     [63:0] carry_d;

  // TPID and TCI, first byte in the lowest lane
  assign ctag_word = {ctag_tci_q[7:0], ctag_tci_q[15:8], ETH_CTAG[7:0], ETH_CTAG[15:8]};
  assign stag_word = {stag_tci_q[7:0], stag_tci_q[15:8], ETH_STAG[7:0], ETH_STAG[15:8]};

  always_comb begin
    in_bytes = '0;
    for (int lane = 0; lane < 8; lane++) begin
      in_bytes = in_bytes + 4'(in_beat.keep[lane]);
    end
  end

  always_comb begin
    valid_d     = 1'b0;
    beat_d      = '0;
    tail_d      = 1'b0;
    tail_keep_d = '0;
    carry_d     = carry_q;

    // The abort gates only the valid and frame state. The beat itself is
    // built from in_valid, so the abort port does not fan out to the data.
    if (in_valid) begin
      valid_d      = take;
      beat_d.data  = data;
      beat_d.keep  = in_beat.keep;
      beat_d.first = in_beat.first;
      beat_d.last  = in_beat.last;
      beat_d.spec  = in_beat.spec;
      beat_d.ctx   = in_beat.ctx;

      if (index != BEAT_HEAD) begin
        unique case (mode_q)
          TAG_CTAG: begin
            if (index == BEAT_TYPE) begin
              beat_d.data = {ctag_word, data[31:0]};
            end else begin
              beat_d.data = {data[31:0], carry_q[31:0]};
            end
            carry_d[31:0] = data[63:32];
            if (in_beat.last) begin
              // Four bytes ride over into an extra beat when more than four arrive
              if (in_bytes > 4'd4) begin
                beat_d.keep = 8'hFF;
                beat_d.last = 1'b0;
                tail_d      = 1'b1;
                tail_keep_d = 8'hFF >> (4'd12 - in_bytes);
              end else begin
                beat_d.keep = 8'hFF >> (4'd4 - in_bytes);
              end
            end
          end

          TAG_STAG: begin
            if (index == BEAT_TYPE) begin
              beat_d.data = {stag_word, data[31:0]};
              carry_d     = {data[63:32], ctag_word};
            end else begin
              beat_d.data = carry_q;
              carry_d     = data;
            end
            if (in_beat.last) begin
              beat_d.keep = 8'hFF;
              beat_d.last = 1'b0;
              tail_d      = 1'b1;
              tail_keep_d = in_beat.keep;
            end
          end

          TAG_NONE: ;

          default: ;
        endcase
      end
    end else if (tail_valid_q) begin
      valid_d     = tail_take;
      beat_d.keep = tail_keep_q;
      beat_d.last = 1'b1;
      beat_d.spec = spec_q;
      beat_d.ctx  = ctx_q;
      if (mode_q == TAG_CTAG) begin
        beat_d.data = {32'h0, carry_q[31:0]};
      end else begin
        beat_d.data = carry_q;
      end
    end

    // Lanes past keep are zero
    for (int lane = 0; lane < 8; lane++) begin
      if (!beat_d.keep[lane]) beat_d.data[8*lane+:8] = '0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      index_q      <= BEAT_HEAD;
      mode_q       <= TAG_NONE;
      ctag_tci_q   <= '0;
      stag_tci_q   <= '0;
      dscp_q       <= '0;
      dscp_en_q    <= 1'b0;
      ipv4_q       <= 1'b0;
      delta_q      <= '0;
      carry_q      <= '0;
      tail_valid_q <= 1'b0;
      tail_keep_q  <= '0;
      spec_q       <= 1'b0;
      ctx_q        <= '0;
      ctx_sel_q    <= '0;
      out_valid    <= 1'b0;
      out_beat     <= '0;
    end else begin
      out_valid    <= valid_d;
      out_beat     <= beat_d;
      tail_valid_q <= tail_d && take;
      tail_keep_q  <= tail_keep_d;
      carry_q      <= carry_d;

      if (take) begin
        active_q <= !in_beat.last;
        index_q  <= (index == BEAT_BODY) ? BEAT_BODY : index + 1'b1;
        if (index == BEAT_HEAD) begin
          mode_q     <= in_desc.tag_mode;
          ctag_tci_q <= {in_desc.prio.pcp, in_desc.prio.dei, in_desc.vid};
          stag_tci_q <= {in_desc.prio.pcp, in_desc.prio.dei, in_desc.svid};
          dscp_q     <= in_desc.prio.dscp;
          dscp_en_q  <= in_desc.dscp_en;
          spec_q     <= in_beat.spec;
          ctx_q      <= in_beat.ctx;
          ctx_sel_q  <= in_sel;
          ipv4_q     <= 1'b0;
        end
        if (index == BEAT_TYPE) begin
          ipv4_q  <= ipv4;
          delta_q <= delta;
        end
      end else if (in_valid) begin
        // Aborted order frame
        active_q <= 1'b0;
        index_q  <= BEAT_HEAD;
      end
    end
  end

  // No configuration field, and part of the descriptor
  logic unused_cfg;
  assign unused_cfg = ^{glb_cfg, in_desc};

  if (CFG.contexts != unsigned'(CONTEXTS)) begin : g_contexts_check
    $error("tmb_tag: CFG.contexts must equal CONTEXTS");
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_tail_free :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid_q |-> !in_valid)
  else $error("tmb_tag: next frame arrived before the extra tail beat left");

  a_first_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !active_q |-> in_beat.first)
  else $error("tmb_tag: frame without its first beat");

  a_no_first_inside :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && active_q |-> !in_beat.first)
  else $error("tmb_tag: first beat inside a frame");

  a_patch_order_body :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && (in_beat.patch_en != '0) |-> in_beat.spec && (index == BEAT_BODY))
  else $error("tmb_tag: checksum patch outside the body of an order frame");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_beat.keep != '0) && ((out_beat.keep & (out_beat.keep + 8'd1)) == '0))
  else $error("tmb_tag: keep not contiguous from lane 0");
`endif

endmodule
