// =============================================================================
// tmb_tcp_ctrl_build.sv : control segment header, checksums and beats
// =============================================================================

module tmb_tcp_ctrl_build
  import tmb_pkg::*;
  import tmb_tcp_pkg::*;
#(
    parameter type TXD_T = tmb_txd_t,
    parameter type TXB_T = tmb_txb_t
) (
    input  logic             clk,
    input  logic             rst_n,
    // Gathered fields of the selected session
    input  logic             in_valid,
    input  tmb_ctrl_gather_t in_fields,
    output logic             building,
    // Frame source
    output logic             ctrl_valid,
    input  logic             ctrl_ready,
    output TXD_T             ctrl_desc,
    output TXB_T             ctrl_beat,
    output logic             st_ack,
    output logic             st_dup,
    output logic             st_rst
);

  localparam int OPT_BYTES = 20;
  localparam int FRAME_BYTES = 80;
  localparam int BEAT_W = 4;
  localparam int MIN_LEN = 60;
  localparam int TCP_WORDS = 26;
  localparam int IP_WORDS = 6;

  // ===========================================================================
  // Builder pipeline
  // ===========================================================================

  typedef struct packed {
    tmb_ctrl_seg_e             kind;
    logic [SESSION_W-1:0]      session;
    logic [47:0]               dst_mac;
    logic [47:0]               src_mac;
    logic [31:0]               src_ip;
    logic [31:0]               dst_ip;
    logic [15:0]               src_port;
    logic [15:0]               dst_port;
    logic [31:0]               seq;
    logic [31:0]               ack;
    logic [3:0]                doff;
    logic [7:0]                flags;
    logic [15:0]               window;
    logic [OPT_BYTES-1:0][7:0] opts;
    logic [15:0]               ip_len;
    logic [FLEN_W-1:0]         frame_len;
    logic [15:0]               ip_csum;
    logic [15:0]               tcp_csum;
    tmb_urgency_t              prio;
    logic                      dscp_en;
    tmb_sess_cfg_t             scfg;
  } frame_t;

  logic    p2_valid_q;
  tmb_ctrl_gather_t p2_q;
  logic    p3_valid_q;
  frame_t  p3_q;
  logic    p4_valid_q;
  frame_t  p4_q;
  logic [3:0][18:0] p4_tcp_part_q;
  logic [19:0] p4_ip_part_q;
  logic    p5_valid_q;
  frame_t  p5_q;
  logic [16:0] p5_tcp_fold_q;
  logic [16:0] p5_ip_fold_q;
  logic    p6_valid_q;
  frame_t  p6_q;
  logic    out_valid_q;
  frame_t  out_q;
  logic [BEAT_W-1:0] beat_q;
  logic    out_last;
  logic    out_load;

  // The source starts a frame only while no other is in stages 2 to 6, so a
  // frame never meets another before the hold in stage 6. Stages 2 to 5
  // therefore advance in every cycle, and stage 6 loads whenever stage 5
  // holds a frame. Only the output register and the beat registers wait for
  // ctrl_ready, and stage 6 sees it only in its valid flop.
  assign out_last = ({beat_q, 3'b000} + 7'd8) >= 7'(out_q.frame_len);
  assign out_load = !out_valid_q || (out_last && ctrl_ready);
  assign building = p2_valid_q || p3_valid_q || p4_valid_q || p5_valid_q || p6_valid_q;

  // Stage 1: gathered fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
      p2_q       <= '0;
    end else begin
      p2_valid_q <= in_valid;
      p2_q       <= in_fields;
    end
  end

  // Stage 2: header fields and options
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
      p3_q       <= '0;
    end else begin
      frame_t f;
      logic [31:0] tsval;
      logic [31:0] tsecr;
      logic [4:0] olen;
      tsval      = p2_q.ts_now + p2_q.ts_offset;
      tsecr      = (p2_q.kind == SEG_SYN) ? 32'd0 : p2_q.ts_recent;
      f          = '0;
      f.kind     = p2_q.kind;
      f.session  = p2_q.session;
      f.dst_mac  = p2_q.dst_mac;
      f.src_mac  = p2_q.src_mac;
      f.src_ip   = p2_q.src_ip;
      f.dst_ip   = p2_q.dst_ip;
      f.src_port = p2_q.src_port;
      f.dst_port = p2_q.dst_port;
      f.window   = p2_q.window;
      f.prio     = p2_q.prio;
      f.dscp_en  = p2_q.dscp_en;
      f.scfg     = p2_q.scfg;
      case (p2_q.kind)
        SEG_SYN: begin
          f.seq   = p2_q.snd_una - 32'd1;
          f.ack   = '0;
          f.flags = 8'h02;
        end
        SEG_PROBE: begin
          f.seq   = p2_q.snd_una - 32'd1;
          f.ack   = p2_q.rcv_nxt;
          f.flags = 8'h10;
        end
        SEG_FIN: begin
          f.seq   = p2_q.snd_max;
          f.ack   = p2_q.rcv_nxt;
          f.flags = 8'h11;
        end
        SEG_RST: begin
          f.seq   = p2_q.snd_max + 32'(p2_q.fin_sent);
          f.ack   = '0;
          f.flags = 8'h04;
        end
        default: begin
          f.seq   = p2_q.snd_max + 32'(p2_q.fin_sent);
          f.ack   = p2_q.rcv_nxt;
          f.flags = 8'h10;
        end
      endcase

      // Options
      olen = '0;
      if (p2_q.kind == SEG_SYN) begin
        f.opts[0] = 8'd2;
        f.opts[1] = 8'd4;
        f.opts[2] = p2_q.mss[15:8];
        f.opts[3] = p2_q.mss[7:0];
        olen      = 5'd4;
        if (p2_q.ws_opt) begin
          f.opts[4] = 8'd1;
          f.opts[5] = 8'd3;
          f.opts[6] = 8'd3;
          f.opts[7] = {4'd0, p2_q.wscale};
          olen      = 5'd8;
        end
      end
      if (p2_q.ts_opt) begin
        f.opts[olen+0]  = 8'd1;
        f.opts[olen+1]  = 8'd1;
        f.opts[olen+2]  = 8'd8;
        f.opts[olen+3]  = 8'd10;
        f.opts[olen+4]  = tsval[31:24];
        f.opts[olen+5]  = tsval[23:16];
        f.opts[olen+6]  = tsval[15:8];
        f.opts[olen+7]  = tsval[7:0];
        f.opts[olen+8]  = tsecr[31:24];
        f.opts[olen+9]  = tsecr[23:16];
        f.opts[olen+10] = tsecr[15:8];
        f.opts[olen+11] = tsecr[7:0];
        olen            = olen + 5'd12;
      end
      f.doff      = 4'd5 + 4'(olen >> 2);
      f.ip_len    = 16'd40 + 16'(olen);
      f.frame_len = (olen < 5'd8) ? FLEN_W'(MIN_LEN) : FLEN_W'(54) + FLEN_W'(olen);
      p3_q       <= f;
      p3_valid_q <= p2_valid_q;
    end
  end

  // Stage 3: partial one's-complement sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid_q    <= 1'b0;
      p4_q          <= '0;
      p4_tcp_part_q <= '0;
      p4_ip_part_q  <= '0;
    end else begin
      logic [TCP_WORDS-1:0][15:0] w;
      logic [ IP_WORDS-1:0][15:0] iw;
      w[0]  = p3_q.src_ip[31:16];
      w[1]  = p3_q.src_ip[15:0];
      w[2]  = p3_q.dst_ip[31:16];
      w[3]  = p3_q.dst_ip[15:0];
      w[4]  = 16'h0006;
      w[5]  = p3_q.ip_len - 16'd20;
      w[6]  = p3_q.src_port;
      w[7]  = p3_q.dst_port;
      w[8]  = p3_q.seq[31:16];
      w[9]  = p3_q.seq[15:0];
      w[10] = p3_q.ack[31:16];
      w[11] = p3_q.ack[15:0];
      w[12] = {p3_q.doff, 4'd0, p3_q.flags};
      w[13] = p3_q.window;
      w[14] = '0;
      w[15] = '0;
      for (int i = 0; i < OPT_BYTES / 2; i++) w[16+i] = {p3_q.opts[2*i], p3_q.opts[2*i+1]};
      iw[0] = tmb_hdr_pkg::IP_FIXED_SUM;
      iw[1] = p3_q.ip_len;
      iw[2] = p3_q.src_ip[31:16];
      iw[3] = p3_q.src_ip[15:0];
      iw[4] = p3_q.dst_ip[31:16];
      iw[5] = p3_q.dst_ip[15:0];
      for (int g = 0; g < 4; g++) begin
        logic [18:0] acc;
        acc = '0;
        for (int i = g; i < TCP_WORDS; i += 4) acc = acc + 19'(w[i]);
        p4_tcp_part_q[g] <= acc;
      end
      begin
        logic [19:0] iacc;
        iacc = '0;
        for (int i = 0; i < IP_WORDS; i++) iacc = iacc + 20'(iw[i]);
        p4_ip_part_q <= iacc;
      end
      p4_q       <= p3_q;
      p4_valid_q <= p3_valid_q;
    end
  end

  // Stage 4: total and first fold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_valid_q    <= 1'b0;
      p5_q          <= '0;
      p5_tcp_fold_q <= '0;
      p5_ip_fold_q  <= '0;
    end else begin
      logic [20:0] total;
      total = 21'(p4_tcp_part_q[0]) + 21'(p4_tcp_part_q[1]) + 21'(p4_tcp_part_q[2]) +
              21'(p4_tcp_part_q[3]);
      p5_tcp_fold_q <= 17'(total[15:0]) + 17'(total[20:16]);
      p5_ip_fold_q  <= 17'(p4_ip_part_q[15:0]) + 17'(p4_ip_part_q[19:16]);
      p5_q          <= p4_q;
      p5_valid_q    <= p4_valid_q;
    end
  end

  // Stage 5: end-around carry and complement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p6_valid_q <= 1'b0;
      p6_q       <= '0;
    end else begin
      frame_t f;
      f          = p5_q;
      f.tcp_csum = ~oc_wrap(p5_tcp_fold_q);
      f.ip_csum  = ~oc_wrap(p5_ip_fold_q);
      if (p5_valid_q) p6_q <= f;
      p6_valid_q <= p5_valid_q || (p6_valid_q && !out_load);
    end
  end

  // ===========================================================================
  // Frame output
  // ===========================================================================

  logic [FRAME_BYTES-1:0][7:0] bytes;

  always_comb begin
    tmb_hdr_pkg::tmb_hdr_t fields;
    fields.peer_mac                        = out_q.dst_mac;
    fields.local_mac                       = out_q.src_mac;
    fields.ip_len                          = out_q.ip_len;
    fields.ip_csum                         = out_q.ip_csum;
    fields.local_ip                        = out_q.src_ip;
    fields.peer_ip                         = out_q.dst_ip;
    fields.local_port                      = out_q.src_port;
    fields.peer_port                       = out_q.dst_port;
    fields.seq                             = out_q.seq;
    fields.ack                             = out_q.ack;
    fields.doff                            = out_q.doff;
    fields.flags                           = out_q.flags;
    fields.window                          = out_q.window;
    fields.tcp_csum                        = out_q.tcp_csum;
    bytes                                  = '0;
    bytes[tmb_hdr_pkg::HDR_BASE_BYTES-1:0] = tmb_hdr_pkg::hdr_place(fields);
    for (int i = 0; i < OPT_BYTES; i++) bytes[54+i] = out_q.opts[i];
  end

  // The data of the next beat is selected one cycle ahead into beat_data_q,
  // so the port's data leaves from flops and not through the beat select.
  // The first beat holds only the two MAC addresses of the frame in stage 6.
  logic [ 7:0][7:0] first_bytes;
  logic [ 7:0][7:0] next_bytes;
  logic [BEAT_W-1:0] beat_next;
  logic [      63:0] beat_data_q;

  always_comb begin
    for (int i = 0; i < 6; i++) begin
      first_bytes[i] = p6_q.dst_mac[8*(5-i)+:8];
    end
    first_bytes[6] = p6_q.src_mac[47:40];
    first_bytes[7] = p6_q.src_mac[39:32];
    beat_next      = beat_q + 1'b1;
    for (int i = 0; i < 8; i++) begin
      next_bytes[i] = '0;
      for (int b = 1; b < FRAME_BYTES / 8; b++) begin
        if (beat_next == BEAT_W'(unsigned'(b))) next_bytes[i] = bytes[8*b+i];
      end
    end
  end

  always_comb begin
    ctrl_beat      = '0;
    ctrl_beat.data = beat_data_q;
    for (int i = 0; i < 8; i++) begin
      ctrl_beat.keep[i] = (7'({beat_q, 3'b000}) + 7'(unsigned'(i))) < 7'(out_q.frame_len);
    end
    ctrl_beat.first = (beat_q == '0);
    ctrl_beat.last  = out_last;
  end

  always_comb begin
    ctrl_desc          = '0;
    ctrl_desc.prio     = out_q.prio;
    ctrl_desc.dscp_en  = out_q.dscp_en;
    ctrl_desc.tag_mode = out_q.scfg.tag_mode;
    ctrl_desc.vid      = out_q.scfg.vid;
    ctrl_desc.svid     = out_q.scfg.svid;
    ctrl_desc.session  = out_q.session;
    ctrl_desc.len      = out_q.frame_len;
  end

  assign ctrl_valid = out_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
      beat_q      <= '0;
      beat_data_q <= '0;
    end else begin
      if (out_load) begin
        out_valid_q <= p6_valid_q;
        out_q       <= p6_q;
        beat_q      <= '0;
        beat_data_q <= first_bytes;
      end else if (ctrl_ready) begin
        beat_q      <= beat_next;
        beat_data_q <= next_bytes;
      end
    end
  end

  // Statistics at the first beat
  logic first_fire;
  assign first_fire = ctrl_valid && ctrl_ready && (beat_q == '0);
  assign st_ack = first_fire && (out_q.kind == SEG_ACK || out_q.kind == SEG_PROBE);
  assign st_dup = first_fire && (out_q.kind == SEG_DUP);
  assign st_rst = first_fire && (out_q.kind == SEG_RST);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_beat_data :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid |->
      ctrl_beat.data == bytes[8*int'(beat_q)+:8])
  else $error("tmb_tcp_ctrl_build: registered beat differs from the frame");

  a_last_not_first :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid && out_last |-> beat_q != '0)
  else $error("tmb_tcp_ctrl_build: frame of one beat");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid && !ctrl_ready |=>
      ctrl_valid && $stable(
      ctrl_desc
  ) && $stable(
      ctrl_beat
  ))
  else $error("tmb_tcp_ctrl_build: beat changed or withdrawn while waiting");

  // A check of the scheduler, which holds ready from the first beat to the
  // last. The source itself waits for every transfer.
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid && beat_q != '0 |-> ctrl_ready)
  else $error("tmb_tcp_ctrl_build: ready dropped inside a frame");

  a_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {in_valid, p2_valid_q, p3_valid_q, p4_valid_q, p5_valid_q, p6_valid_q}
  ))
  else $error("tmb_tcp_ctrl_build: two frames in the header stages");

  a_frame_len :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid |->
      ctrl_desc.len >= FLEN_W'(unsigned'(MIN_LEN)) &&
      ctrl_desc.len <= FLEN_W'(unsigned'(FRAME_BYTES)))
  else $error("tmb_tcp_ctrl_build: frame length out of range");
`endif

endmodule
