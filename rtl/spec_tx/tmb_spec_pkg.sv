// =============================================================================
// tmb_spec_pkg.sv : order frame descriptor types and helpers
// =============================================================================

package tmb_spec_pkg;

  import tmb_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int TPL_ID_W = SESSION_W + TPL_W;  // descriptor RAM address
  localparam int TPL_WORD_W = 2;  // 32-byte words per template
  localparam int TPL_ADDR_W = TPL_ID_W + TPL_WORD_W;  // template RAM address
  localparam int PLD_W = 8;  // payload length 1 .. 128
  localparam int OFF_W = 7;  // payload byte offset
  localparam int FIELDS = 8;
  localparam int POS_W = 6;  // cycles since the grant
  localparam int RES_W = 12;  // reserved bytes per session
  localparam int AVAIL_W = 10;  // saturated credit after reservations
  localparam int OCNT_W = 4;  // commits not yet written back
  localparam int CM_DEPTH = 2 * CONTEXTS;  // commits waiting for capture
  localparam int AGE_W = 16;  // cycles since admission
  localparam int FRAME_BEAT_W = 5;  // beat index of an order frame
  localparam int FRAME_LEN_W = 8;  // frame length before tagging

  localparam int MIN_LEN = 60;
  localparam int CSUM_BEAT = tmb_hdr_pkg::TCP_CSUM_BYTE / 8;

  // ===========================================================================
  // Descriptor RAM entry
  // ===========================================================================

  typedef struct packed {
    logic [2:0]       len_m1;
    logic [OFF_W-1:0] offset;
  } tmb_spec_field_t;

  // Bits [31:0] hold the LAYOUT register as written.
  typedef struct packed {
    logic [15:0]                  sum;
    tmb_spec_field_t [FIELDS-1:0] field;
    logic [FIELDS-1:0]            mask;
    logic                         rsvd1;
    logic [OFF_W-1:0]             comp_off;
    logic [6:0]                   rsvd0;
    logic                         comp_mode;
    logic [PLD_W-1:0]             plen;
  } tmb_spec_desc_t;

  // Template sum of every field's own bytes, one word per field.
  typedef logic [FIELDS-1:0][15:0] tmb_spec_fsum_t;

  // ===========================================================================
  // Local copies of the per-session tables
  // ===========================================================================

  typedef struct packed {
    logic [47:0]   peer_mac;
    logic [31:0]   peer_ip;
    logic [15:0]   peer_port;
    tmb_tag_mode_e tag_mode;
    logic [11:0]   vid;
    logic [11:0]   svid;
    logic          spec_en;
  } tmb_spec_scfg_t;

  // The state is kept as its ESTABLISHED compare and the window credit
  // saturated to the reservation width, both formed at the write.
  typedef struct packed {
    logic              est;
    logic [15:0]       epoch;
    logic [15:0]       local_port;
    logic [SEQ_W-1:0]  snd_max;
    logic [RES_W-1:0]  win_clip;
    logic [RING_W-1:0] ring_credit;
    logic              ts_ok;
    logic [31:0]       ts_recent;
    logic [31:0]       ts_offset;
  } tmb_spec_mir_t;

  // Part of the mirror kept in the register file, read at admission only
  typedef struct packed {
    logic        est;
    logic [15:0] epoch;
    logic [15:0] local_port;
    logic        ts_ok;
    logic [31:0] ts_recent;
    logic [31:0] ts_offset;
  } tmb_spec_mrec_t;

  // Part of the mirror kept in flops: the credit table reads every session
  // in every cycle, and the sequence bind reads snd_max without a register
  typedef struct packed {
    logic [SEQ_W-1:0]  snd_max;
    logic [RES_W-1:0]  win_clip;
    logic [RING_W-1:0] ring_credit;
  } tmb_spec_cred_t;

  // The write-back records carry fields for other units
  // verilator lint_off UNUSEDSIGNAL
  function automatic tmb_spec_scfg_t spec_scfg(input tmb_sess_cfg_t rec);
    tmb_spec_scfg_t out;
    out.peer_mac  = rec.peer_mac;
    out.peer_ip   = rec.peer_ip;
    out.peer_port = rec.peer_port;
    out.tag_mode  = rec.tag_mode;
    out.vid       = rec.vid;
    out.svid      = rec.svid;
    out.spec_en   = rec.spec_en;
    return out;
  endfunction

  function automatic tmb_spec_mir_t spec_mir(input tmb_mirror_t rec);
    tmb_spec_mir_t out;
    out.est         = (rec.state == TCP_ESTABLISHED);
    out.epoch       = rec.epoch;
    out.local_port  = rec.local_port;
    out.snd_max     = rec.snd_max;
    out.win_clip    = (rec.win_credit[31:RES_W] != '0) ? {RES_W{1'b1}} : rec.win_credit[RES_W-1:0];
    out.ring_credit = rec.ring_credit;
    out.ts_ok       = rec.ts_ok;
    out.ts_recent   = rec.ts_recent;
    out.ts_offset   = rec.ts_offset;
    return out;
  endfunction
  function automatic tmb_spec_mrec_t spec_mrec(input tmb_spec_mir_t mir);
    tmb_spec_mrec_t out;
    out.est        = mir.est;
    out.epoch      = mir.epoch;
    out.local_port = mir.local_port;
    out.ts_ok      = mir.ts_ok;
    out.ts_recent  = mir.ts_recent;
    out.ts_offset  = mir.ts_offset;
    return out;
  endfunction

  function automatic tmb_spec_cred_t spec_cred(input tmb_spec_mir_t mir);
    tmb_spec_cred_t out;
    out.snd_max     = mir.snd_max;
    out.win_clip    = mir.win_clip;
    out.ring_credit = mir.ring_credit;
    return out;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  localparam tmb_spec_scfg_t SPEC_SCFG_RESET = spec_scfg(SESS_CFG_RESET);

  // ===========================================================================
  // Session fields of one context
  // ===========================================================================

  // Every field that the header, the start order and the deadline read from
  // the session copies, kept per context
  typedef struct packed {
    logic [47:0]      peer_mac;
    logic [31:0]      peer_ip;
    logic [15:0]      peer_port;
    tmb_tag_mode_e    tag_mode;
    logic [11:0]      vid;
    logic [11:0]      svid;
    logic             est;
    logic [15:0]      local_port;
    logic [31:0]      ts_recent;
    logic [31:0]      ts_offset;
    logic [SEQ_W-1:0] rcv_nxt;
  } tmb_spec_hdr_t;

  // ===========================================================================
  // Frame load bundle from the contexts to the builder
  // ===========================================================================

  // Beat positions and lengths of a frame, formed from the timestamp option
  // and the descriptor of each load source
  typedef struct packed {
    logic [FRAME_LEN_W-1:0]       hlen;
    logic [FRAME_LEN_W-1:0]       len;
    logic [FRAME_BEAT_W-1:0]      last_beat;
    logic [7:0]                   last_keep;
    logic [FRAME_BEAT_W-1:0]      first_pld;
    logic [FRAME_BEAT_W-1:0]      last_pld;
    logic [FRAME_BEAT_W-1:0]      comp_beat;
    logic [1:0]                   comp_lane;
    logic [1:0]                   last_word;
    logic [3:0][FRAME_BEAT_W-1:0] read_at;
  } tmb_spec_geom_t;

  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [TAG_W-1:0]     tag;
    logic [SESSION_W-1:0] session;
    logic [TPL_W-1:0]     tpl;
    logic [URG_W-1:0]     urgency;
    logic                 ts;
    tmb_spec_desc_t       desc;
    tmb_spec_geom_t       geom;
    tmb_spec_hdr_t        hdr;
  } tmb_spec_load_t;

  function automatic tmb_spec_geom_t spec_geom(input logic ts, input logic [PLD_W-1:0] plen,
                                               input logic [OFF_W-1:0] comp_off);
    tmb_spec_geom_t                   out;
    logic           [FRAME_LEN_W-1:0] pld_end;
    logic           [FRAME_LEN_W-1:0] comp_byte;
    out.hlen = FRAME_LEN_W'(tmb_hdr_pkg::hdr_bytes(ts));
    pld_end = out.hlen + plen;
    out.len       = (pld_end < FRAME_LEN_W'(unsigned'(MIN_LEN))) ? FRAME_LEN_W'(unsigned'(MIN_LEN)) : pld_end;
    comp_byte = out.hlen + FRAME_LEN_W'(comp_off);
    out.last_beat = FRAME_BEAT_W'((out.len - 8'd1) >> 3);
    out.last_keep = 8'hFF >> (3'd7 - 3'(out.len - 8'd1));
    out.first_pld = FRAME_BEAT_W'(out.hlen >> 3);
    out.last_pld = FRAME_BEAT_W'((pld_end - 8'd1) >> 3);
    out.comp_beat = FRAME_BEAT_W'(comp_byte >> 3);
    out.comp_lane = comp_byte[2:1];
    out.last_word = 2'((plen - 8'd1) >> 5);
    for (int w = 0; w < 4; w++) begin
      out.read_at[w] = FRAME_BEAT_W'(((out.hlen + FRAME_LEN_W'(unsigned'(32 * w))) >> 3) - 8'd4);
    end
    return out;
  endfunction

  // ===========================================================================
  // Outcome records
  // ===========================================================================

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [TAG_W-1:0] tag;
    tmb_end_code_e    code;
    logic [SEQ_W-1:0] seq;
  } tmb_spec_end_t;

  // Pause state of an urgency class
  function automatic logic is_paused(input logic [URG_W-1:0] urgency,
                                     input tmb_urgency_t [7:0] table_in, input logic [7:0] prio);
    return prio[table_in[urgency].pcp];
  endfunction

endpackage
