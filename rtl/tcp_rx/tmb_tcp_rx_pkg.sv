// =============================================================================
// tmb_tcp_rx_pkg.sv : reorder slots and payload mover commands
// =============================================================================

package tmb_tcp_rx_pkg;

  import tmb_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int SLOT_WORDS = 64;  // 32-byte words per slot
  localparam int SLOT_BYTES = 2048;
  localparam int LEN_W = 12;  // byte counts up to SLOT_BYTES
  localparam int FREE_W = 9;  // ingress words per descriptor
  localparam int MOVER_DEPTH = 40;  // payload descriptors in flight plus one drain per slot
  localparam int ASIDE_DEPTH = 8;  // descriptors set aside behind a removal
  localparam int REMOVE_DEPTH = 8;  // removals waiting for the drain sequencer
  localparam int REMOVE_W = 3;
  localparam int ORD_W = 6;  // ordinals of descriptors with payload, at most 34 unfreed

  // ===========================================================================
  // Session decode
  // ===========================================================================

  localparam int SESSION_PAIRS = SESSION_W / 2;
  localparam int PAIR_ROWS = (SESSION_PAIRS > 0) ? SESSION_PAIRS : 1;
  localparam bit SESSION_ODD = (SESSION_W % 2) != 0;

  // One line per session. The address is predecoded in pairs of bits first,
  // so an address bit drives four gates and a pair line sixteen. An odd
  // width leaves the top bit on its own.
  function automatic logic [SESSIONS-1:0] session_lines(logic [SESSION_W-1:0] session);
    logic [PAIR_ROWS-1:0][3:0] pair;
    logic [ SESSIONS-1:0]      lines;
    pair = '0;
    for (int q = 0; q < SESSION_PAIRS; q++) begin
      for (int v = 0; v < 4; v++) begin
        pair[q][v] = (session[2*q+:2] == 2'(unsigned'(v)));
      end
    end
    for (int e = 0; e < SESSIONS; e++) begin
      lines[e] = 1'b1;
      for (int q = 0; q < SESSION_PAIRS; q++) begin
        lines[e] = lines[e] & pair[q][(e>>(2*q))%4];
      end
      if (SESSION_ODD) begin
        lines[e] = lines[e] & (session[SESSION_W-1] == 1'(unsigned'((e >> (SESSION_W - 1)) % 2)));
      end
    end
    return lines;
  endfunction

  // ===========================================================================
  // Mover commands
  // ===========================================================================

  typedef enum logic [1:0] {
    MV_DELIVER = 2'd0,  // ingress to rxp
    MV_COPY    = 2'd1,  // ingress to a reorder slot
    MV_FREE    = 2'd2,  // ingress words released unread
    MV_DRAIN   = 2'd3   // reorder slot to rxp
  } tmb_mv_op_e;

  // addr is an ingress byte address, or a byte offset inside the slot for
  // MV_DRAIN. Ingress words are freed once the command has read them, in the
  // order of ord, the descriptor's ordinal among those with payload.
  typedef struct packed {
    tmb_mv_op_e                op;
    logic [SESSION_W-1:0]      session;
    logic [SLOT_W-1:0]         slot;
    logic [INGRESS_ADDR_W-1:0] addr;
    logic [LEN_W-1:0]          len;
    logic [FREE_W-1:0]         free_words;
    logic [ORD_W-1:0]          ord;
  } tmb_mv_cmd_t;

  // Received payload beat.
  typedef struct packed {
    logic [63:0]          data;
    logic [7:0]           keep;
    logic                 last;
    logic [SESSION_W-1:0] user;
  } tmb_rxp_beat_t;

  // ===========================================================================
  // Reorder slot bookkeeping
  // ===========================================================================

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     seq;
    logic [SEQ_W-1:0]     seq_end;
    logic [4:0]           offset;   // byte offset of seq in slot word 0
  } tmb_slot_t;

  // ===========================================================================
  // Header stage decisions
  // ===========================================================================

  // Decision for one descriptor, formed in H3 and applied in H4
  typedef struct packed {
    logic              accepted;
    tmb_ack_req_e      ack_req;
    logic              advance;
    logic [SEQ_W-1:0]  rcv_nxt;
    logic              fin_take;
    logic              fin_rcvd;
    logic              alloc;
    logic [SLOTS-1:0]  discard;
    logic [SLOT_W-1:0] slot;
    logic              cmd;
    tmb_mv_cmd_t       mv;
    logic              hand_off;
    logic              unacceptable;
    logic              out_of_order;
    logic              reorder_drop;
    logic              payload_drop;
  } tmb_rx_decide_t;

endpackage
