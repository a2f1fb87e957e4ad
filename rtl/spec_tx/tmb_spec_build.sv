// =============================================================================
// tmb_spec_build.sv : order frame builder, merge, patch and capture
// =============================================================================

module tmb_spec_build
  import tmb_pkg::*;
  import tmb_spec_pkg::*;
#(
    parameter tmb_cfg_t CFG = TMB_CFG,
    parameter type cap_t = tmb_cap_t,
    parameter type beat_t = tmb_txb_t
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Configuration of this cycle, ahead of the unit's copy of glb_cfg
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_glb_cfg_t                                      glb_now,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [          31:0]                   ts_now,
    // State for the load and grant formed in tmb_spec_ctx, and the load
    output logic                                              state_idle,
    output logic                                              state_last,
    output logic                                              state_offer,
    output logic                                              state_first,
    input  logic                                              offer_hold,
    output logic           [     CTX_W-1:0]                   frame_ctx,
    output logic           [  CONTEXTS-1:0]                   frame_sel,
    input  logic                                              load_valid,
    input  logic                                              load_try,
    input  tmb_spec_load_t                                    load,
    // Abort of the frame in the builder
    input  logic           [  CONTEXTS-1:0]                   abort,
    // Spec source
    output logic                                              spec_valid,
    input  logic                                              spec_ready,
    output tmb_txd_t                                          spec_desc,
    output beat_t                                             spec_beat,
    output logic           [          15:0]                   spec_patch,
    // Events
    output logic                                              bind_valid,
    output logic           [     CTX_W-1:0]                   bind_ctx,
    output logic           [ SESSION_W-1:0]                   bind_session,
    output logic           [  SESSIONS-1:0]                   bind_sel,
    input  logic           [     SEQ_W-1:0]                   bind_seq,
    output logic                                              cap_end_valid,
    output logic           [     CTX_W-1:0]                   cap_end_ctx,
    // Field port, for the merge into the next beat
    input  logic                                              port_valid,
    input  logic           [     TAG_W-1:0]                   port_tag,
    input  logic           [           2:0]                   port_index,
    input  logic           [          63:0]                   port_value,
    // Late fields, stored and staged
    input  logic           [  CONTEXTS-1:0][FIELDS-1:0]       fld_arrived,
    input  logic           [  CONTEXTS-1:0][FIELDS-1:0][63:0] fld_value,
    input  logic           [  CONTEXTS-1:0]                   byp_store,
    input  logic           [           2:0]                   byp_index,
    input  logic           [          63:0]                   byp_value,
    input  logic           [  CONTEXTS-1:0][      15:0]       delta_acc,
    input  logic                                              pend_valid,
    input  logic           [     CTX_W-1:0]                   pend_ctx,
    input  logic           [           3:0][      15:0]       pend_words,
    input  logic           [          15:0]                   pend_old,
    // Template RAM
    output logic                                              bld_rd,
    output logic           [TPL_ADDR_W-1:0]                   bld_addr,
    input  logic           [         255:0]                   bld_data,
    // Capture
    output logic                                              cap_valid,
    output cap_t                                              cap
);

  typedef enum logic [1:0] {
    B_IDLE,
    B_OFFER,
    B_STREAM
  } build_state_e;

  localparam int BEAT_W = FRAME_BEAT_W;
  localparam int FLEN8_W = FRAME_LEN_W;

  // Header sum constants: protocol 6 and the TCP length of the pseudo-header,
  // and the fixed IP words with the IP length less the payload
  localparam logic [15:0] IP_FIXED = tmb_hdr_pkg::IP_FIXED_SUM;
  localparam logic [15:0] TCP_CONST = 16'h0006 + 16'(tmb_hdr_pkg::hdr_tcp_bytes(1'b0));
  localparam logic [15:0] TCP_CONST_TS = 16'h0006 + 16'(tmb_hdr_pkg::hdr_tcp_bytes(1'b1));
  localparam logic [15:0] IP_CONST = IP_FIXED + 16'(tmb_hdr_pkg::hdr_ip_bytes(1'b0));
  localparam logic [15:0] IP_CONST_TS = IP_FIXED + 16'(tmb_hdr_pkg::hdr_ip_bytes(1'b1));

  // Checksum patch word in beat CSUM_BEAT
  localparam int CSUM_WORD = (tmb_hdr_pkg::TCP_CSUM_BYTE % 8) / 2;

  // ===========================================================================
  // Frame registers
  // ===========================================================================

  build_state_e                               state_q;
  logic           [   BEAT_W-1:0]             cnt_q;
  logic           [          1:0]             phase_q;
  logic           [    CTX_W-1:0]             ctx_q;
  logic           [    CTX_W-1:0]             data_ctx_q;
  logic           [ CONTEXTS-1:0]             ctx_sel_q;
  logic           [ CONTEXTS-1:0]             frame_sel_q;
  logic           [    TAG_W-1:0]             tag_q;
  logic           [SESSION_W-1:0]             sess_q;
  logic           [ SESSIONS-1:0]             sess_sel_q;
  logic           [    TPL_W-1:0]             tpl_q;
  logic                                       ts_q;
  // verilator lint_off UNUSEDSIGNAL
  tmb_spec_desc_t                             desc_q;
  // verilator lint_on UNUSEDSIGNAL
  tmb_txd_t                                   txd_q;
  logic           [  FLEN8_W-1:0]             hlen_q;
  logic           [   BEAT_W-1:0]             last_beat_q;
  logic           [          7:0]             last_keep_q;
  logic           [   BEAT_W-1:0]             first_pld_q;
  logic           [   BEAT_W-1:0]             last_pld_q;
  logic           [   BEAT_W-1:0]             comp_beat_q;
  logic           [          1:0]             comp_lane_q;
  logic           [          5:0]             comp_off_q;
  logic           [          3:0][BEAT_W-1:0] read_at_q;
  logic           [          1:0]             last_word_q;
  logic           [         47:0]             peer_mac_q;
  logic           [         47:0]             local_mac_q;
  logic           [         31:0]             local_ip_q;
  logic           [         31:0]             peer_ip_q;
  logic           [         15:0]             sport_q;
  logic           [         15:0]             dport_q;
  logic           [         31:0]             ack_q;
  logic           [         15:0]             window_q;
  logic           [         31:0]             tsecr_q;
  logic           [         31:0]             tsoff_q;
  logic           [         31:0]             ts_now_q;
  logic           [         31:0]             tsval_q;
  logic           [         15:0]             ip_csum_q;
  logic           [         15:0]             tcp_a_q;
  logic           [         15:0]             tcp_b_q;
  logic           [         15:0]             hsum_b_q;
  logic           [         15:0]             hsum_q;
  logic           [    SEQ_W-1:0]             seq_q;
  logic                                       seq_add_q;
  logic           [         15:0]             comp_old_q;
  logic           [         15:0]             base_q;
  logic           [          1:0][     255:0] slot_q;
  logic                                       rd_pend_q;
  logic                                       rd_slot_q;

  // Output beat, the lane selects of the next beat and the patch
  logic           [          7:0][       7:0] beat0_q;
  logic           [          7:0][       7:0] beat_q;
  logic           [          7:0]             fsel_valid_q;
  logic           [          7:0][       2:0] fsel_field_q;
  logic           [          7:0][       2:0] fsel_byte_q;
  logic           [         15:0]             patch_q;

  logic                                       transfer;
  logic                                       abort_cur;
  logic                                       last_now;
  logic                                       free_now;

  // An offer whose class was paused in the cycle before its first offer
  // cycle is withdrawn in that cycle and never shown, because the scheduler
  // may have picked the order source ahead without seeing its class
  logic                                       first_q;

  assign spec_valid   = (state_q != B_IDLE) && !(first_q && offer_hold);
  assign transfer     = spec_valid && spec_ready;
  assign abort_cur    = |(abort & ctx_sel_q) && (state_q != B_IDLE);
  assign last_now     = (cnt_q == last_beat_q);
  // A started frame is never stalled, so its last beat transfers without
  // looking at spec_ready. The frame registers load whenever the builder is
  // free, so the load and abort terms reach the state registers only.
  assign free_now     = (state_q == B_IDLE) || ((state_q == B_STREAM) && last_now);

  // Registered state only. tmb_spec_ctx forms can_load and the grant from
  // it, so no port passes through the builder to another port.
  assign state_idle   = (state_q == B_IDLE);
  assign state_last   = (state_q == B_STREAM) && last_now;
  assign state_offer  = (state_q == B_OFFER);
  assign state_first  = first_q;
  assign frame_ctx    = ctx_q;
  assign frame_sel    = frame_sel_q;
  assign bind_valid   = (state_q == B_STREAM) && (cnt_q == BEAT_W'(3'd3));
  assign bind_ctx     = ctx_q;
  assign bind_session = sess_q;
  assign bind_sel     = sess_sel_q;

  // ===========================================================================
  // Load-time values
  // ===========================================================================

  // The lengths and beat positions come with the load, formed for every
  // source ahead of the start-order select, so the pick meets no adder here
  logic [7:0][7:0] load_beat0;

  // Beat 0 holds the addresses only
  always_comb begin
    tmb_hdr_pkg::tmb_hdr_t fields;
    fields           = '0;
    fields.peer_mac  = load.hdr.peer_mac;
    fields.local_mac = glb_now.local_mac;
    load_beat0       = tmb_hdr_pkg::hdr_beat(tmb_hdr_pkg::hdr_place_ts(fields, 1'b0, '0, '0), 4'd0);
  end

  // ===========================================================================
  // Header bytes
  // ===========================================================================

  logic [tmb_hdr_pkg::HDR_MAX_BYTES-1:0][7:0] hdr;
  logic [                           7:0][7:0] hdr_next;
  logic [                     SEQ_W-1:0]      hdr_seq;
  logic [                          15:0]      doff_flags;

  assign hdr_seq    = bind_valid ? bind_seq : seq_q;
  assign doff_flags = {tmb_hdr_pkg::hdr_doff(ts_q), 4'd0, tmb_hdr_pkg::TCP_PSH_ACK};

  // Compensation mode sends the predicted checksum in the data, in-time mode
  // a zero that the patch replaces
  always_comb begin
    tmb_hdr_pkg::tmb_hdr_t fields;
    fields.peer_mac   = peer_mac_q;
    fields.local_mac  = local_mac_q;
    fields.ip_len     = 16'(hlen_q) - 16'(tmb_hdr_pkg::ETH_HDR_BYTES) + 16'(desc_q.plen);
    fields.ip_csum    = ip_csum_q;
    fields.local_ip   = local_ip_q;
    fields.peer_ip    = peer_ip_q;
    fields.local_port = sport_q;
    fields.peer_port  = dport_q;
    fields.seq        = hdr_seq;
    fields.ack        = ack_q;
    fields.doff       = tmb_hdr_pkg::hdr_doff(ts_q);
    fields.flags      = tmb_hdr_pkg::TCP_PSH_ACK;
    fields.window     = window_q;
    fields.tcp_csum   = desc_q.comp_mode ? ~hsum_q : 16'd0;
    hdr               = tmb_hdr_pkg::hdr_place_ts(fields, ts_q, tsval_q, tsecr_q);
  end

  // ===========================================================================
  // Next beat: header, template bytes, pad and field selects
  // ===========================================================================

  logic [BEAT_W-1:0]      next_k;
  logic [BEAT_W-1:0]      sel_k;
  logic [       7:0][7:0] next_beat;
  logic [       7:0]      sel_valid;
  logic [       7:0][2:0] sel_field;
  logic [       7:0][2:0] sel_byte;

  assign next_k   = cnt_q + 1'b1;
  assign sel_k    = cnt_q + BEAT_W'(2);
  assign hdr_next = tmb_hdr_pkg::hdr_beat(hdr, next_k[3:0]);

  always_comb begin
    logic [7:0] frame_byte;
    logic [7:0] offset;
    for (int j = 0; j < 8; j++) begin
      frame_byte   = {next_k, 3'(unsigned'(j))};
      offset       = frame_byte - hlen_q;
      next_beat[j] = '0;
      if (frame_byte < hlen_q) begin
        next_beat[j] = hdr_next[j];
      end else if (offset < desc_q.plen) begin
        next_beat[j] = slot_q[offset[5]][offset[4:0]*8+:8];
      end
    end
  end

  // Field lanes of the beat after the next one, registered so that the port
  // field meets only an index compare and a byte select
  always_comb begin
    logic [7:0] frame_byte;
    logic [7:0] offset;
    logic [7:0] field_last;
    field_last = '0;
    for (int j = 0; j < 8; j++) begin
      frame_byte   = {sel_k, 3'(unsigned'(j))};
      offset       = frame_byte - hlen_q;
      sel_valid[j] = 1'b0;
      sel_field[j] = '0;
      sel_byte[j]  = '0;
      if ((frame_byte >= hlen_q) && (offset < desc_q.plen)) begin
        for (int i = 0; i < FIELDS; i++) begin
          field_last = 8'(desc_q.field[i].offset) + 8'(desc_q.field[i].len_m1);
          if (desc_q.mask[i] && (offset >= 8'(desc_q.field[i].offset)) &&
              (offset <= field_last)) begin
            sel_valid[j] = 1'b1;
            sel_field[j] = 3'(unsigned'(i));
            sel_byte[j]  = 3'(offset - 8'(desc_q.field[i].offset));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Output beat: field merge and checksum patch
  // ===========================================================================

  logic [15:0]      csum_patch;
  logic [15:0]      comp_patch;

  // Each field lane of the next beat takes the field on the port in this
  // cycle, or the field staged in the last cycle, or the field register of
  // the frame's context, or the template. The port is compared with the
  // frame's own tag register, so it meets no context state here. A field for
  // a frame whose context is no longer open is merged, because the frame is
  // then aborted or past its last beat.
  logic             port_take;
  logic             byp_take;
  logic [ 7:0]      port_lane;
  logic [ 7:0]      byp_lane;
  logic [ 7:0]      stored_lane;
  logic [ 7:0][7:0] merged;

  assign port_take = port_valid && (port_tag == tag_q);
  assign byp_take  = |(byp_store & ctx_sel_q);

  always_comb begin
    for (int j = 0; j < 8; j++) begin
      port_lane[j]   = port_take && fsel_valid_q[j] && (port_index == fsel_field_q[j]);
      byp_lane[j]    = byp_take && fsel_valid_q[j] && (byp_index == fsel_field_q[j]);
      stored_lane[j] = fsel_valid_q[j] && fld_arrived[data_ctx_q][fsel_field_q[j]];
      if (port_lane[j]) begin
        merged[j] = port_value[fsel_byte_q[j]*8+:8];
      end else if (byp_lane[j]) begin
        merged[j] = byp_value[fsel_byte_q[j]*8+:8];
      end else if (stored_lane[j]) begin
        merged[j] = fld_value[data_ctx_q][fsel_field_q[j]][fsel_byte_q[j]*8+:8];
      end else begin
        merged[j] = next_beat[j];
      end
    end
  end

  // The base register holds the header sum plus the accumulated deltas (in
  // time) or the compensation field's template value less them, as of the
  // next cycle. A field taken in the previous cycle is still pending and is
  // added here from its words, which leaves one carry-save tree and one adder
  // between the field register and the patch. Compensation mode adds the
  // complement of every term. A compensation value that sums to 0xFFFF is
  // sent as 0x0000, the form a checksum computed from scratch takes.
  logic              pend_here;
  logic [ 5:0][15:0] base_terms;
  logic [ 5:0][15:0] time_terms;
  logic [ 5:0][15:0] comp_terms;
  logic [15:0]       base_next;
  logic [15:0]       time_sum;
  logic [15:0]       comp_sum;

  assign pend_here = pend_valid && (pend_ctx == data_ctx_q);

  always_comb begin
    for (int w = 0; w < 4; w++) begin
      time_terms[w] = pend_words[w];
      comp_terms[w] = ~pend_words[w];
    end
    time_terms[4] = ~pend_old;
    comp_terms[4] = pend_old;
    time_terms[5] = base_q;
    comp_terms[5] = base_q;
    base_terms    = desc_q.comp_mode ? comp_terms : time_terms;
    if (!pend_here) base_terms[4:0] = '0;
    base_terms[5] = desc_q.comp_mode ? ~delta_acc[data_ctx_q] : delta_acc[data_ctx_q];
  end

  assign base_next = oc_sum8({desc_q.comp_mode ? comp_old_q : hsum_q, 16'd0, base_terms});

  // Both modes sum the pending field in a tree of their own, and the mode
  // and the context compare select only the results. The sum without a
  // pending field is the base register itself.
  assign time_sum  = oc_sum6(time_terms);
  assign comp_sum  = oc_sum6(comp_terms);

  always_comb begin
    if (desc_q.comp_mode) begin
      csum_patch = '0;
      comp_patch = pend_here ? comp_sum : base_q;
      if (comp_patch == 16'hFFFF) comp_patch = '0;
    end else begin
      csum_patch = pend_here ? ~time_sum : ~base_q;
      comp_patch = '0;
    end
  end

  // The lanes of the patch are decoded for the next beat when it is built.
  // The patch is registered in the cycle its beat leaves and written into
  // the beat by tmb_tag one cycle later. It is in lane order, so the
  // big-endian sum is byte-swapped.
  logic [3:0] patch_en_next;
  logic [3:0] patch_en_q;

  always_comb begin
    patch_en_next = '0;
    if (!desc_q.comp_mode && (next_k == BEAT_W'(unsigned'(CSUM_BEAT)))) begin
      patch_en_next = 4'b0001 << CSUM_WORD;
    end
    if (desc_q.comp_mode && (next_k == comp_beat_q)) patch_en_next = 4'b0001 << comp_lane_q;
  end

  always_ff @(posedge clk) begin
    if ((state_q == B_STREAM) && (patch_en_q != '0)) begin
      patch_q <= desc_q.comp_mode ? swap16(comp_patch) : swap16(csum_patch);
    end
  end

  assign spec_patch = patch_q;

  always_comb begin
    spec_beat          = '0;
    spec_beat.data     = (state_q == B_OFFER) ? beat0_q : beat_q;
    spec_beat.keep     = last_now ? last_keep_q : 8'hFF;
    spec_beat.first    = (state_q == B_OFFER);
    spec_beat.last     = last_now;
    spec_beat.spec     = 1'b1;
    spec_beat.ctx      = txd_q.ctx;
    spec_beat.patch_en = patch_en_q;
  end

  assign spec_desc = txd_q;

  // ===========================================================================
  // Template reads
  // ===========================================================================

  logic [1:0] read_word;

  always_comb begin
    bld_rd    = 1'b0;
    read_word = '0;
    for (int w = 0; w < 4; w++) begin
      if ((state_q == B_STREAM) && (cnt_q == read_at_q[w]) && (2'(unsigned'(w)) <= last_word_q)) begin
        bld_rd    = 1'b1;
        read_word = 2'(unsigned'(w));
      end
    end
  end

  assign bld_addr = {sess_q, tpl_q, read_word};

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= B_IDLE;
      cnt_q       <= '0;
      phase_q     <= '0;
      ctx_q       <= '0;
      // The field selects of the merge and the patch read a copy of the
      // context register, which resets to another value so that synthesis
      // keeps it apart. Nothing reads it before the first load.
      data_ctx_q  <= '1;
      ctx_sel_q   <= '0;
      // The copy for tmb_spec_ctx resets to another value, so synthesis keeps
      // it apart from ctx_sel_q. Nothing reads it before the first load.
      frame_sel_q <= '1;
      tag_q       <= '0;
      first_q     <= 1'b0;
      rd_pend_q   <= 1'b0;
      rd_slot_q   <= 1'b0;
    end else begin
      rd_pend_q <= bld_rd;
      first_q   <= load_valid;
      rd_slot_q <= read_word[0];
      if (phase_q != 2'd3) phase_q <= phase_q + 2'd1;

      case (state_q)
        B_OFFER:  if (transfer) state_q <= B_STREAM;
        B_STREAM: if (transfer && last_now) state_q <= B_IDLE;
        default:  ;
      endcase
      if (transfer) cnt_q <= next_k;
      if (abort_cur) state_q <= B_IDLE;

      if (load_valid) state_q <= B_OFFER;

      // The frame's context and count also take a load whose order is
      // refused in the same cycle, because nothing reads them while the
      // builder is idle
      if (load_try) begin
        cnt_q <= '0;
        phase_q <= 2'd1;
        ctx_q <= load.ctx;
        data_ctx_q <= load.ctx;
        ctx_sel_q <= CONTEXTS'(1'b1) << load.ctx;
        frame_sel_q <= CONTEXTS'(1'b1) << load.ctx;
        tag_q <= load.tag;
      end
    end
  end

  // ===========================================================================
  // Frame data
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rd_pend_q) slot_q[rd_slot_q] <= bld_data;

    // The next beat is built in every cycle. A started frame is never
    // stalled, and an offered frame shows beat 0 from a register of its own
    // while beat 1, which carries no field, is built again in every cycle, so
    // spec_ready reaches only the state and the beat count.
    beat_q       <= merged;
    fsel_valid_q <= sel_valid;
    fsel_field_q <= sel_field;
    fsel_byte_q  <= sel_byte;
    patch_en_q   <= patch_en_next;

    // Header sums after the load, then the sequence number one cycle after
    // it is bound, so the bind select feeds no adder
    if (phase_q == 2'd1) begin
      tcp_a_q <= oc_sum8(
          {
            local_ip_q[31:16],
            local_ip_q[15:0],
            peer_ip_q[31:16],
            peer_ip_q[15:0],
            sport_q,
            dport_q,
            ack_q[31:16],
            ack_q[15:0]
          }
      );
      tcp_b_q <= oc_sum8(
          {
            ts_q ? TCP_CONST_TS : TCP_CONST,
            16'(desc_q.plen),
            doff_flags,
            window_q,
            ts_q ? tmb_hdr_pkg::TS_OPT_FIXED_SUM : 16'd0,
            ts_q ? tsecr_q[31:16] : 16'd0,
            ts_q ? tsecr_q[15:0] : 16'd0,
            16'd0
          }
      );
      ip_csum_q <= ~oc_sum6(
          {
            ts_q ? IP_CONST_TS : IP_CONST,
            16'(desc_q.plen),
            local_ip_q[31:16],
            local_ip_q[15:0],
            peer_ip_q[31:16],
            peer_ip_q[15:0]
          }
      );
      ts_now_q <= ts_now;
    end
    // ts_now is taken in O+1 and added in O+2, so the port meets no adder. The
    // third phase holds, and its sum is read only in S+4.
    if (phase_q == 2'd2) tsval_q <= ts_now_q + tsoff_q;
    if (phase_q == 2'd3) begin
      hsum_b_q <= oc_sum6(
          {
            tcp_a_q,
            tcp_b_q,
            desc_q.sum,
            ts_q ? tsval_q[31:16] : 16'd0,
            ts_q ? tsval_q[15:0] : 16'd0,
            16'd0
          }
      );
    end
    seq_add_q <= bind_valid;
    if (bind_valid) seq_q <= bind_seq;
    if (seq_add_q) hsum_q <= oc_sum4({hsum_b_q, seq_q[31:16], seq_q[15:0], 16'd0});

    // Compensation field template bytes, from the slot that holds them
    comp_old_q <= {
      slot_q[comp_off_q[5]][comp_off_q[4:0]*8+:8],
      slot_q[comp_off_q[5]][(comp_off_q[4:0]+5'd1)*8+:8]
    };
    base_q <= base_next;

    if (free_now) begin
      sess_q         <= load.session;
      sess_sel_q     <= SESSIONS'(1'b1) << load.session;
      tpl_q          <= load.tpl;
      ts_q           <= load.ts;
      desc_q         <= load.desc;
      hlen_q         <= load.geom.hlen;
      last_beat_q    <= load.geom.last_beat;
      last_keep_q    <= load.geom.last_keep;
      first_pld_q    <= load.geom.first_pld;
      last_pld_q     <= load.geom.last_pld;
      comp_beat_q    <= load.geom.comp_beat;
      comp_lane_q    <= load.geom.comp_lane;
      comp_off_q     <= load.desc.comp_off[5:0];
      last_word_q    <= load.geom.last_word;
      read_at_q      <= load.geom.read_at;
      peer_mac_q     <= load.hdr.peer_mac;
      local_mac_q    <= glb_now.local_mac;
      local_ip_q     <= glb_now.local_ip;
      peer_ip_q      <= load.hdr.peer_ip;
      sport_q        <= load.hdr.local_port;
      dport_q        <= load.hdr.peer_port;
      ack_q          <= load.hdr.rcv_nxt;
      window_q       <= glb_now.rcv_window;
      tsecr_q        <= load.hdr.ts_recent;
      tsoff_q        <= load.hdr.ts_offset;
      beat0_q        <= load_beat0;
      fsel_valid_q   <= '0;
      patch_en_q     <= '0;
      txd_q          <= '0;
      txd_q.prio     <= glb_now.urgency[load.urgency];
      txd_q.dscp_en  <= glb_now.dscp_en;
      txd_q.tag_mode <= load.hdr.tag_mode;
      txd_q.vid      <= load.hdr.vid;
      txd_q.svid     <= load.hdr.svid;
      txd_q.spec     <= 1'b1;
      txd_q.ctx      <= load.ctx;
      txd_q.session  <= load.session;
      txd_q.len      <= FLEN_W'(load.geom.len);
    end
  end

  // ===========================================================================
  // Retransmit capture
  // ===========================================================================

  // A beat is copied into the capture stage in the cycle after it leaves,
  // when the registered patch of the same beat is ready, and patched into
  // cap one cycle later
  logic [ 7:0] pld_keep;
  logic        stage_q;
  cap_t        stage;
  logic [ 3:0] stage_patch_en;
  logic [63:0] patched;

  always_comb begin
    logic [7:0] frame_byte;
    for (int j = 0; j < 8; j++) begin
      frame_byte  = {cnt_q, 3'(unsigned'(j))};
      pld_keep[j] = (frame_byte >= hlen_q) && (frame_byte < hlen_q + desc_q.plen);
    end
    patched = beat_patch(stage.data, stage_patch_en, patch_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q        <= 1'b0;
      stage          <= '0;
      stage_patch_en <= '0;
      cap_valid      <= 1'b0;
      cap            <= '0;
      cap_end_valid  <= 1'b0;
      cap_end_ctx    <= '0;
    end else begin
      stage_q       <= 1'b0;
      cap_valid     <= stage_q;
      cap_end_valid <= stage_q && stage.last;
      if ((state_q == B_STREAM) && !abort_cur && (cnt_q >= first_pld_q) &&
          (cnt_q <= last_pld_q)) begin
        stage_q        <= 1'b1;
        stage.session  <= sess_q;
        stage.seq      <= seq_q + SEQ_W'({cnt_q, 3'd0}) - SEQ_W'(hlen_q);
        stage.data     <= beat_q;
        stage.keep     <= pld_keep;
        stage.first    <= (cnt_q == first_pld_q);
        stage.last     <= (cnt_q == last_pld_q);
        stage.ctx      <= ctx_q;
        stage_patch_en <= patch_en_q;
      end
      if (stage_q) begin
        cap         <= stage;
        cap.data    <= patched;
        cap_end_ctx <= stage.ctx;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    if (CFG.template_bytes > 128) $error("tmb_spec_build: templates longer than 128 bytes");
  end

  a_frame_sel :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q != B_IDLE) |-> frame_sel_q == ctx_sel_q)
  else $error("tmb_spec_build: copy of the frame context differs");

  a_data_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q != B_IDLE) |-> data_ctx_q == ctx_q && txd_q.ctx == ctx_q)
  else $error("tmb_spec_build: copy of the frame context differs");

  a_hold_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == B_OFFER) && !spec_ready && !abort_cur |=> spec_valid &&
                   $stable(
      spec_desc
  ) && $stable(
      spec_beat.data
  ))
  else $error("tmb_spec_build: offer changed before the grant");

  a_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == B_STREAM) |-> spec_ready)
  else $error("tmb_spec_build: scheduler stalled a started frame");

  logic can_load;

  assign can_load = (state_q == B_IDLE) || ((state_q == B_STREAM) && last_now && !abort_cur);

  a_try_load :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> load_try)
  else $error("tmb_spec_build: load without its try");

  a_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> can_load)
  else $error("tmb_spec_build: load while a frame is in the builder");

  a_read_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) bld_rd |-> !rd_pend_q)
  else $error("tmb_spec_build: template reads in consecutive cycles");
`endif

endmodule
