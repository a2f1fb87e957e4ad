// =============================================================================
// tmb_host_sess.sv : per-session registers and command checks
// =============================================================================

module tmb_host_sess
  import tmb_pkg::*;
  import tmb_host_pkg::*;
#(
    parameter type CMD_T = tmb_cmd_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    output logic                             ready,
    input  logic                             sel,
    input  logic                             cmd_wait,
    input  logic             [SESSION_W-1:0] port_session,
    input  tmb_host_req_t                    req,
    output logic                             error,
    output logic                             cmd_hold,
    output CMD_T                             cmd_next,
    output logic             [         31:0] rd_data,
    output logic                             scfg_wr_valid,
    output tmb_sess_cfg_wr_t                 scfg_wr,
    input  tmb_tcp_state_e   [ SESSIONS-1:0] sess_state,
    output logic             [SESSION_W-1:0] mir_rd_session,
    // Only the fields shown in the session registers are read.
    // verilator lint_off UNUSEDSIGNAL
    input  tmb_mirror_t                      mir_rd,
    // verilator lint_on UNUSEDSIGNAL
    output logic             [SESSION_W-1:0] rxm_rd_session,
    input  tmb_rx_mirror_t                   rxm_rd,
    output logic             [ SESSIONS-1:0] idle,
    output logic             [ SESSIONS-1:0] arp_en,
    output tmb_sess_cfg_t                    open_cfg,
    input  logic                             mac_wr_valid,
    output logic                             mac_wr_ready,
    input  logic             [SESSION_W-1:0] mac_wr_session,
    input  logic             [         47:0] mac_wr_mac,
    input  logic             [ SESSIONS-1:0] release_open
);

  // ===========================================================================
  // Word decode
  // ===========================================================================

  typedef enum logic [3:0] {
    S_NONE,
    S_PEER_MAC_LO,
    S_PEER_MAC_HI,
    S_PEER_IP,
    S_PORTS,
    S_VLAN,
    S_MODE,
    S_CMD,
    S_STATE,
    S_SND_UNA,
    S_SND_MAX,
    S_RCV_NXT,
    S_CREDIT
  } sword_e;

  logic   [SESSION_W-1:0] session;
  sword_e                 word;

  assign session = req.addr[SESSION_W+5:6];

  always_comb begin
    case (req.addr[5:0])
      SREG_PEER_MAC_LO: word = S_PEER_MAC_LO;
      SREG_PEER_MAC_HI: word = S_PEER_MAC_HI;
      SREG_PEER_IP:     word = S_PEER_IP;
      SREG_PORTS:       word = S_PORTS;
      SREG_VLAN:        word = S_VLAN;
      SREG_MODE:        word = S_MODE;
      SREG_CMD:         word = S_CMD;
      SREG_STATE:       word = S_STATE;
      SREG_SND_UNA:     word = S_SND_UNA;
      SREG_SND_MAX:     word = S_SND_MAX;
      SREG_RCV_NXT:     word = S_RCV_NXT;
      SREG_CREDIT:      word = S_CREDIT;
      default:          word = S_NONE;
    endcase
  end

  // ===========================================================================
  // Idle sessions and pending opens
  // ===========================================================================

  logic        [SESSIONS-1:0] open_pending_q;
  tmb_cmd_op_e                op;
  logic                       op_known;
  logic                       cmd_legal;
  logic                       cmd_write;

  // The CLOSED state of every session is registered, so the idle select and
  // the command checks start from flops. The pending flag clears at the
  // same edge, so no cycle shows a session idle after it left CLOSED.
  logic        [SESSIONS-1:0] closed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= '1;
    end else begin
      for (int s = 0; s < SESSIONS; s++) closed_q[s] <= (sess_state[s] == TCP_CLOSED);
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      idle[s] = closed_q[s] && !open_pending_q[s];
    end
  end

  assign op_known = (req.wdata[1:0] != 2'd3);
  assign op = tmb_cmd_op_e'(req.wdata[1:0]);
  assign cmd_legal = op_known && ((op == CMD_OPEN) == idle[session]);
  assign cmd_write = sel && req.write && (word == S_CMD);
  assign cmd_hold = cmd_write && cmd_legal;
  assign cmd_next = '{session: session, op: op};

  // An OPEN locks the session until the mirror shows it has left CLOSED. A
  // RESET releases the lock so that a session can't stay locked for good.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_pending_q <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (sess_state[s] != TCP_CLOSED) open_pending_q[s] <= 1'b0;
      end
      for (int s = 0; s < SESSIONS; s++) begin
        if (release_open[s]) open_pending_q[s] <= 1'b0;
      end
      if (cmd_hold && (op == CMD_OPEN)) open_pending_q[session] <= 1'b1;
      if (cmd_hold && (op == CMD_RESET)) open_pending_q[session] <= 1'b0;
    end
  end

  // ===========================================================================
  // Configuration table
  // ===========================================================================

  // The table is written only by the write-back, so every copy fed from it
  // equals the registers. A reserved tag mode is stored as untagged, with
  // a flag that keeps the value written for the read back.
  localparam int READS = 2;
  localparam int READ_WRITE = 0;
  localparam int READ_APB = 1;

  tmb_sess_cfg_t [   READS-1:0]                cfg_rd;
  logic          [   READS-1:0]                cfg_rd_valid;
  logic          [   READS-1:0][SESSION_W-1:0] cfg_rd_session;
  tmb_sess_cfg_t                               cfg_next;
  logic          [SESSIONS-1:0]                tag_reserved_q;

  logic                                        read_only;
  logic                                        locked;
  logic                                        write_ok;
  logic                                        config_word;

  assign read_only = (word == S_STATE) || (word == S_SND_UNA) || (word == S_SND_MAX) ||
      (word == S_RCV_NXT) || (word == S_CREDIT);
  assign locked = ((word == S_PEER_IP) || (word == S_PORTS)) && !idle[session];
  assign write_ok = sel && req.write && !error;
  assign config_word = (word == S_PEER_MAC_LO) || (word == S_PEER_MAC_HI) ||
      (word == S_PEER_IP) || (word == S_PORTS) || (word == S_VLAN) || (word == S_MODE);

  // Every write is a read-modify-write of the session's record in two
  // stages. The first addresses the write read port and registers the new
  // field as bits and a mask of the record. The second merges them into the
  // read record, sends it on scfg_wr and loads the table. The read port
  // takes a write of its session in the same cycle, so back-to-back writes
  // of one session never lose a field. An APB write is in its first stage
  // in the first access cycle and is applied at the edge that ends the
  // transfer.
  logic                          apb_slot;
  logic                          mac_take;
  logic                          apb_take;
  logic                          wb_valid_q;
  logic                          wb_apb_q;
  logic          [SESSION_W-1:0] wb_session_q;
  sword_e                        wb_word_q;
  logic                          wb_reserved_q;
  logic                          wb_arp_en_q;
  tmb_sess_cfg_t                 wb_bits;
  tmb_sess_cfg_t                 wb_mask;
  tmb_sess_cfg_t                 wb_bits_q;
  tmb_sess_cfg_t                 wb_mask_q;

  // The resolver waits in the first access cycle of every session write
  assign apb_slot     = sel && req.write;
  assign apb_take     = write_ok && config_word;
  assign mac_wr_ready = !apb_slot;
  assign mac_take     = mac_wr_valid && !apb_slot;

  // New field as record bits and mask
  always_comb begin
    wb_bits = '0;
    wb_mask = '0;
    if (!apb_slot) begin
      wb_bits.peer_mac = mac_wr_mac;
      wb_mask.peer_mac = '1;
    end else begin
      case (word)
        S_PEER_MAC_LO: begin
          wb_bits.peer_mac[31:0] = req.wdata;
          wb_mask.peer_mac[31:0] = '1;
        end
        S_PEER_MAC_HI: begin
          wb_bits.peer_mac[47:32] = req.wdata[15:0];
          wb_mask.peer_mac[47:32] = '1;
        end
        S_PEER_IP: begin
          wb_bits.peer_ip = req.wdata;
          wb_mask.peer_ip = '1;
        end
        S_PORTS: begin
          wb_bits.peer_port = req.wdata[15:0];
          wb_mask.peer_port = '1;
        end
        S_VLAN: begin
          wb_bits.vid  = req.wdata[11:0];
          wb_bits.svid = req.wdata[27:16];
          case (req.wdata[29:28])
            2'd1:    wb_bits.tag_mode = TAG_CTAG;
            2'd2:    wb_bits.tag_mode = TAG_STAG;
            default: wb_bits.tag_mode = TAG_NONE;
          endcase
          wb_mask.vid      = '1;
          wb_mask.svid     = '1;
          wb_mask.tag_mode = tmb_tag_mode_e'('1);
        end
        S_MODE: begin
          wb_bits.spec_en = req.wdata[0];
          wb_bits.ts_en   = req.wdata[1];
          wb_bits.ws_en   = req.wdata[2];
          wb_bits.urgency = req.wdata[10:8];
          wb_mask.spec_en = 1'b1;
          wb_mask.ts_en   = 1'b1;
          wb_mask.ws_en   = 1'b1;
          wb_mask.urgency = '1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q    <= 1'b0;
      wb_apb_q      <= 1'b0;
      wb_session_q  <= '0;
      wb_word_q     <= S_NONE;
      wb_reserved_q <= 1'b0;
      wb_arp_en_q   <= 1'b0;
      wb_bits_q     <= '0;
      wb_mask_q     <= '0;
    end else begin
      wb_valid_q <= apb_take || mac_take;
      if (apb_take || mac_take) begin
        wb_apb_q      <= apb_take;
        wb_session_q  <= apb_take ? session : mac_wr_session;
        wb_word_q     <= apb_take ? word : S_NONE;
        wb_reserved_q <= (req.wdata[29:28] == 2'd3);
        wb_arp_en_q   <= req.wdata[4];
        wb_bits_q     <= wb_bits;
        wb_mask_q     <= wb_mask;
      end
    end
  end

  // The merge stays combinational from the read data, so the record leaves
  // on scfg_wr in the last access cycle and loads every copy at the edge
  // that ends it. A register here would apply the write one edge late.
  assign cfg_next                   = (cfg_rd[READ_WRITE] & ~wb_mask_q) | (wb_bits_q & wb_mask_q);

  assign scfg_wr_valid              = wb_valid_q;
  assign scfg_wr                    = '{session: wb_session_q, rec: cfg_next};
  assign open_cfg                   = cfg_rd[READ_APB];

  // Read ports
  // The APB port is read in the first access cycle of every session
  // transfer and in every cycle a command waits, because an ARP-mode OPEN
  // forms its next hop from the record when the resolver takes it.
  assign cfg_rd_valid[READ_WRITE]   = apb_take || mac_take;
  assign cfg_rd_session[READ_WRITE] = apb_slot ? session : mac_wr_session;
  assign cfg_rd_valid[READ_APB]     = sel || cmd_wait;
  assign cfg_rd_session[READ_APB]   = session;

  tmb_sess_ram #(
      .T      (tmb_sess_cfg_t),
      .ENTRIES(SESSIONS),
      .READS  (READS),
      .RESET  (SESS_CFG_RESET)
  ) u_cfg_tab (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (ready),
      .wr_valid  (wb_valid_q),
      .wr_session(wb_session_q),
      .wr_data   (cfg_next),
      .rd_valid  (cfg_rd_valid),
      .rd_session(cfg_rd_session),
      .rd_data   (cfg_rd)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_reserved_q <= '0;
    end else if (wb_valid_q && (wb_word_q == S_VLAN)) begin
      tag_reserved_q[wb_session_q] <= wb_reserved_q;
    end
  end

  // ARP mode is kept here, because no other unit reads it
  logic [SESSIONS-1:0] arp_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arp_en_q <= '0;
    end else if (wb_valid_q && (wb_word_q == S_MODE)) begin
      arp_en_q[wb_session_q] <= wb_arp_en_q;
    end
  end

  assign arp_en = arp_en_q;

  // ===========================================================================
  // Read data and errors
  // ===========================================================================

  // The session of the registered transfer addresses the read ports of the
  // own table and of the mirrors in every cycle. A read selects its word
  // from their data in the second access cycle, so each read returns the
  // mirrors as they stood in the first access cycle.
  sword_e word_q;
  logic   tag_reserved_rd_q;
  logic   arp_en_rd_q;

  assign mir_rd_session = port_session;
  assign rxm_rd_session = port_session;

  always_comb begin
    error = (word == S_NONE) || (req.write && (read_only || locked)) ||
        (req.write && (word == S_CMD) && !cmd_legal);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q            <= S_NONE;
      tag_reserved_rd_q <= 1'b0;
      arp_en_rd_q       <= 1'b0;
    end else if (sel) begin
      word_q            <= word;
      tag_reserved_rd_q <= tag_reserved_q[session];
      arp_en_rd_q       <= arp_en_q[session];
    end
  end

  always_comb begin
    rd_data = '0;
    case (word_q)
      S_PEER_MAC_LO: rd_data = cfg_rd[READ_APB].peer_mac[31:0];
      S_PEER_MAC_HI: rd_data[15:0] = cfg_rd[READ_APB].peer_mac[47:32];
      S_PEER_IP:     rd_data = cfg_rd[READ_APB].peer_ip;
      S_PORTS:       rd_data = {mir_rd.local_port, cfg_rd[READ_APB].peer_port};
      S_VLAN: begin
        rd_data[11:0]  = cfg_rd[READ_APB].vid;
        rd_data[27:16] = cfg_rd[READ_APB].svid;
        rd_data[29:28] = tag_reserved_rd_q ? 2'd3 : cfg_rd[READ_APB].tag_mode;
      end
      S_MODE: begin
        rd_data[0]    = cfg_rd[READ_APB].spec_en;
        rd_data[1]    = cfg_rd[READ_APB].ts_en;
        rd_data[2]    = cfg_rd[READ_APB].ws_en;
        rd_data[4]    = arp_en_rd_q;
        rd_data[10:8] = cfg_rd[READ_APB].urgency;
      end
      S_STATE: begin
        rd_data[3:0]   = mir_rd.state;
        rd_data[8]     = rxm_rd.fin_rcvd;
        rd_data[31:16] = mir_rd.epoch;
      end
      S_SND_UNA:     rd_data = mir_rd.snd_una;
      S_SND_MAX:     rd_data = mir_rd.snd_max;
      S_RCV_NXT:     rd_data = rxm_rd.rcv_nxt;
      S_CREDIT:      rd_data = mir_rd.win_credit;
      default:       ;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_locked_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel && req.write && ((word == S_PEER_IP) || (word == S_PORTS)) && !idle[session]
      |-> error)
  else $error("tmb_host_sess: 4-tuple written while the session is open");

  a_open_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_hold && (cmd_next.op == CMD_OPEN) |-> idle[session])
  else $error("tmb_host_sess: OPEN passed for a session that is not idle");

  a_write_back_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) scfg_wr_valid && wb_apb_q |-> $past(
      sel && req.write && config_word && !error
  ))
  else $error("tmb_host_sess: configuration write-back without a taken write");

  a_mac_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) scfg_wr_valid && !wb_apb_q |-> $past(
      mac_wr_valid && mac_wr_ready
  ))
  else $error("tmb_host_sess: resolved MAC written without a taken request");

  // The APB write is applied in the last access cycle, never with an access
  a_no_access_behind_write :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid_q && wb_apb_q |-> !sel)
  else $error("tmb_host_sess: session access in the cycle a write is applied");

  a_mac_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) mac_take |-> !(write_ok && config_word))
  else $error("tmb_host_sess: resolved MAC taken with a register write");

  a_read_port_current :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid_q |-> $past(
      cfg_rd_session[READ_WRITE]
  ) == wb_session_q)
  else $error("tmb_host_sess: write-back merged with another session's record");

  a_port_session :
  assert property (@(posedge clk) disable iff (!rst_n) sel |-> port_session == session)
  else $error("tmb_host_sess: mirror read port on another session");

  a_reserved_is_untagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel && tag_reserved_q[session] |=> cfg_rd[READ_APB].tag_mode == TAG_NONE)
  else $error("tmb_host_sess: reserved tag mode not stored as untagged");

  // Reset sweep
  a_no_access_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> !sel && !cmd_wait && !mac_wr_valid)
  else $error("tmb_host_sess: session access before the table is written");

  a_open_cfg_read :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_wait |-> $past(cfg_rd_valid[READ_APB]))
  else $error("tmb_host_sess: command waits without a read of its record");
`endif

endmodule
