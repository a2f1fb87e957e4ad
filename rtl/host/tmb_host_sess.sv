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
    input  logic                             sel,
    input  tmb_host_req_t                    req,
    output tmb_host_rsp_t                    rsp,
    output logic                             cmd_hold,
    output CMD_T                             cmd_next,
    output logic                             rd_valid,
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
    output tmb_sess_cfg_t    [ SESSIONS-1:0] cfg_entries,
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

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      idle[s] = (sess_state[s] == TCP_CLOSED) && !open_pending_q[s];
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
  tmb_sess_cfg_t [SESSIONS-1:0] cfg_tab;
  tmb_sess_cfg_t                cfg_rd;
  tmb_sess_cfg_t                cfg_next;
  logic          [SESSIONS-1:0] tag_reserved_q;

  logic                         read_only;
  logic                         locked;
  logic                         write_ok;
  logic                         config_word;

  assign read_only = (word == S_STATE) || (word == S_SND_UNA) || (word == S_SND_MAX) ||
      (word == S_RCV_NXT) || (word == S_CREDIT);
  assign locked = ((word == S_PEER_IP) || (word == S_PORTS)) && !idle[session];
  assign write_ok = sel && req.write && !rsp.error;
  assign config_word = (word == S_PEER_MAC_LO) || (word == S_PEER_MAC_HI) ||
      (word == S_PEER_IP) || (word == S_PORTS) || (word == S_VLAN) || (word == S_MODE);

  // A taken write is registered in its setup cycle and applied in the access
  // cycle, so the write-back leaves from flops and no path runs from paddr
  // or pwdata into the copies of other units. No other transfer can meet it.
  logic                   wr_valid_q;
  logic   [SESSION_W-1:0] wr_session_q;
  sword_e                 wr_word_q;
  logic   [         31:0] wr_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q   <= 1'b0;
      wr_session_q <= '0;
      wr_word_q    <= S_NONE;
      wr_data_q    <= '0;
    end else begin
      wr_valid_q <= write_ok && config_word;
      if (write_ok && config_word) begin
        wr_session_q <= session;
        wr_word_q    <= word;
        wr_data_q    <= req.wdata;
      end
    end
  end

  // A resolved MAC from the ARP resolver is written in a cycle with no
  // register write to apply
  logic                 mac_write;
  logic [SESSION_W-1:0] table_session;

  assign mac_wr_ready  = !wr_valid_q;
  assign mac_write     = mac_wr_valid && !wr_valid_q;
  assign table_session = wr_valid_q ? wr_session_q : mac_wr_session;

  always_comb begin
    cfg_next = cfg_tab[table_session];
    if (mac_write) cfg_next.peer_mac = mac_wr_mac;
    case (wr_valid_q ? wr_word_q : S_NONE)
      S_PEER_MAC_LO: cfg_next.peer_mac[31:0] = wr_data_q;
      S_PEER_MAC_HI: cfg_next.peer_mac[47:32] = wr_data_q[15:0];
      S_PEER_IP:     cfg_next.peer_ip = wr_data_q;
      S_PORTS:       cfg_next.peer_port = wr_data_q[15:0];
      S_VLAN: begin
        cfg_next.vid  = wr_data_q[11:0];
        cfg_next.svid = wr_data_q[27:16];
        case (wr_data_q[29:28])
          2'd1:    cfg_next.tag_mode = TAG_CTAG;
          2'd2:    cfg_next.tag_mode = TAG_STAG;
          default: cfg_next.tag_mode = TAG_NONE;
        endcase
      end
      S_MODE: begin
        cfg_next.spec_en = wr_data_q[0];
        cfg_next.ts_en   = wr_data_q[1];
        cfg_next.ws_en   = wr_data_q[2];
        cfg_next.urgency = wr_data_q[10:8];
      end
      default:       ;
    endcase
  end

  assign scfg_wr_valid = wr_valid_q || mac_write;
  assign scfg_wr       = '{session: table_session, rec: cfg_next};
  assign cfg_entries   = cfg_tab;

  tmb_sess_table #(
      .T    (tmb_sess_cfg_t),
      .RESET(SESS_CFG_RESET)
  ) u_cfg_tab (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (scfg_wr_valid),
      .wr_session(table_session),
      .wr_data   (cfg_next),
      .entries   (cfg_tab),
      .rd_session(session),
      .rd_data   (cfg_rd)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_reserved_q <= '0;
    end else if (wr_valid_q && (wr_word_q == S_VLAN)) begin
      tag_reserved_q[wr_session_q] <= (wr_data_q[29:28] == 2'd3);
    end
  end

  // ARP mode is kept here, because no other unit reads it
  logic [SESSIONS-1:0] arp_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arp_en_q <= '0;
    end else if (wr_valid_q && (wr_word_q == S_MODE)) begin
      arp_en_q[wr_session_q] <= wr_data_q[4];
    end
  end

  assign arp_en = arp_en_q;

  // ===========================================================================
  // Read data and errors
  // ===========================================================================

  // Every read address drives the registered read ports of the own table and
  // of the mirrors in the setup cycle. The word is selected from their data
  // in the access cycle, so no 64:1 mux runs from paddr to the response, and
  // each read returns the tables as they stood in the setup cycle.
  sword_e word_q;
  logic   tag_reserved_rd_q;
  logic   arp_en_rd_q;

  assign mir_rd_session = session;
  assign rxm_rd_session = session;

  always_comb begin
    rsp.error = (word == S_NONE) || (req.write && (read_only || locked)) ||
        (req.write && (word == S_CMD) && !cmd_legal);
    rsp.rdata = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid          <= 1'b0;
      word_q            <= S_NONE;
      tag_reserved_rd_q <= 1'b0;
      arp_en_rd_q       <= 1'b0;
    end else begin
      rd_valid <= sel && !req.write && !rsp.error;
      if (sel) begin
        word_q            <= word;
        tag_reserved_rd_q <= tag_reserved_q[session];
        arp_en_rd_q       <= arp_en_q[session];
      end
    end
  end

  always_comb begin
    rd_data = '0;
    case (word_q)
      S_PEER_MAC_LO: rd_data = cfg_rd.peer_mac[31:0];
      S_PEER_MAC_HI: rd_data[15:0] = cfg_rd.peer_mac[47:32];
      S_PEER_IP:     rd_data = cfg_rd.peer_ip;
      S_PORTS:       rd_data = {mir_rd.local_port, cfg_rd.peer_port};
      S_VLAN: begin
        rd_data[11:0]  = cfg_rd.vid;
        rd_data[27:16] = cfg_rd.svid;
        rd_data[29:28] = tag_reserved_rd_q ? 2'd3 : cfg_rd.tag_mode;
      end
      S_MODE: begin
        rd_data[0]    = cfg_rd.spec_en;
        rd_data[1]    = cfg_rd.ts_en;
        rd_data[2]    = cfg_rd.ws_en;
        rd_data[4]    = arp_en_rd_q;
        rd_data[10:8] = cfg_rd.urgency;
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
      |-> rsp.error)
  else $error("tmb_host_sess: 4-tuple written while the session is open");

  a_open_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_hold && (cmd_next.op == CMD_OPEN) |-> idle[session])
  else $error("tmb_host_sess: OPEN passed for a session that is not idle");

  a_write_back_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) scfg_wr_valid && !mac_write |-> $past(
      sel && req.write && config_word && !rsp.error
  ))
  else $error("tmb_host_sess: configuration write-back without a taken write");

  // A read never starts while a write is still to be applied
  a_no_read_behind_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_q |-> !sel)
  else $error("tmb_host_sess: session access in the cycle a write is applied");

  a_mac_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) mac_write |-> !wr_valid_q)
  else $error("tmb_host_sess: resolved MAC written with a register write");

  a_reserved_is_untagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_reserved_q[session] && !wr_valid_q |-> cfg_tab[session].tag_mode == TAG_NONE)
  else $error("tmb_host_sess: reserved tag mode not stored as untagged");
`endif

endmodule
