// =============================================================================
// tmb_host_regs.sv : global registers, interrupt and event queue
// =============================================================================

module tmb_host_regs
  import tmb_pkg::*;
  import tmb_host_pkg::*;
#(
    parameter type SESS_EV_T = tmb_sess_ev_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          rd_sel,
    input  logic                          wr_sel,
    input  tmb_host_req_t                 req,
    output tmb_host_rsp_t                 rsp,
    output tmb_glb_cfg_t                  glb_cfg,
    input  logic          [         63:0] lfsr_state,
    input  logic                          sess_ev_valid,
    input  SESS_EV_T                      sess_ev,
    input  logic                          arp_ev_valid,
    output logic                          arp_ev_ready,
    input  logic          [SESSION_W-1:0] arp_ev_session,
    output logic                          irq
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int URGENCY_CLASSES = 8;
  localparam int IRQ_W = 7;
  localparam int IRQ_OVERFLOW = 4;
  localparam int EVENT_DEPTH = 64;

  // ===========================================================================
  // Word decode
  // ===========================================================================

  typedef enum logic [5:0] {
    W_NONE,
    W_ID,
    W_CTRL,
    W_LOCAL_MAC_LO,
    W_LOCAL_MAC_HI,
    W_LOCAL_IP,
    W_PORT_BASE,
    W_MSS,
    W_RCV_WINDOW,
    W_TICK,
    W_RTO_INIT,
    W_RTO_MIN,
    W_RTO_MAX,
    W_DELACK,
    W_KEEPALIVE,
    W_PERSIST,
    W_TIME_WAIT,
    W_STALE,
    W_PAUSE,
    W_PAUSE_MARKS,
    W_IRQ_STATUS,
    W_IRQ_ENABLE,
    W_SESS_EVENT,
    W_URGENCY,
    W_BUCKET_RATE,
    W_BUCKET_BURST,
    W_LFSR_LO,
    W_LFSR_HI,
    W_SUBNET_MASK,
    W_GATEWAY,
    W_ARP_RETRY,
    W_ARP_LIFETIME,
    W_ARP_REFRESH
  } word_e;

  word_e word;
  logic read_only;
  logic [2:0] urgency_index;
  logic [1:0] bucket_index;

  assign urgency_index = req.addr[4:2];
  assign bucket_index  = req.addr[4:3];

  always_comb begin
    word = W_NONE;
    case (req.addr[8:0])
      REG_ID[8:0]:           word = W_ID;
      REG_CTRL[8:0]:         word = W_CTRL;
      REG_LOCAL_MAC_LO[8:0]: word = W_LOCAL_MAC_LO;
      REG_LOCAL_MAC_HI[8:0]: word = W_LOCAL_MAC_HI;
      REG_LOCAL_IP[8:0]:     word = W_LOCAL_IP;
      REG_PORT_BASE[8:0]:    word = W_PORT_BASE;
      REG_MSS[8:0]:          word = W_MSS;
      REG_RCV_WINDOW[8:0]:   word = W_RCV_WINDOW;
      REG_TICK[8:0]:         word = W_TICK;
      REG_RTO_INIT[8:0]:     word = W_RTO_INIT;
      REG_RTO_MIN[8:0]:      word = W_RTO_MIN;
      REG_RTO_MAX[8:0]:      word = W_RTO_MAX;
      REG_DELACK[8:0]:       word = W_DELACK;
      REG_KEEPALIVE[8:0]:    word = W_KEEPALIVE;
      REG_PERSIST[8:0]:      word = W_PERSIST;
      REG_TIME_WAIT[8:0]:    word = W_TIME_WAIT;
      REG_STALE[8:0]:        word = W_STALE;
      REG_PAUSE[8:0]:        word = W_PAUSE;
      REG_PAUSE_MARKS[8:0]:  word = W_PAUSE_MARKS;
      REG_IRQ_STATUS[8:0]:   word = W_IRQ_STATUS;
      REG_IRQ_ENABLE[8:0]:   word = W_IRQ_ENABLE;
      REG_SESS_EVENT[8:0]:   word = W_SESS_EVENT;
      REG_LFSR_LO[8:0]:      word = W_LFSR_LO;
      REG_LFSR_HI[8:0]:      word = W_LFSR_HI;
      REG_SUBNET_MASK[8:0]:  word = W_SUBNET_MASK;
      REG_GATEWAY[8:0]:      word = W_GATEWAY;
      REG_ARP_RETRY[8:0]:    word = W_ARP_RETRY;
      REG_ARP_LIFETIME[8:0]: word = W_ARP_LIFETIME;
      REG_ARP_REFRESH[8:0]:  word = W_ARP_REFRESH;
      default: begin
        if (req.addr[8:5] == REG_URGENCY[8:5]) begin
          word = W_URGENCY;
        end else if ((req.addr[8:5] == REG_BUCKET[8:5]) && (req.addr[4:3] != 2'd3)) begin
          if (req.addr[2]) word = W_BUCKET_BURST;
          else word = W_BUCKET_RATE;
        end
      end
    endcase
  end

  assign read_only = (word == W_ID) || (word == W_SESS_EVENT) || (word == W_LFSR_LO) ||
      (word == W_LFSR_HI);

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  tmb_glb_cfg_t cfg_q;
  logic [1:0] pause_mode_q;

  // Reserved pause mode acts as off
  function automatic tmb_pause_mode_e pause_mode_decode(logic [1:0] value);
    case (value)
      2'd1:    return PAUSE_X;
      2'd2:    return PAUSE_PFC;
      default: return PAUSE_OFF;
    endcase
  endfunction

  logic write_ok;
  logic read_ok;

  assign write_ok = wr_sel && req.write && !rsp.error;
  assign read_ok  = rd_sel && !req.write && !rsp.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q        <= GLB_CFG_RESET;
      pause_mode_q <= '0;
    end else if (write_ok) begin
      case (word)
        W_CTRL: begin
          pause_mode_q       <= req.wdata[1:0];
          cfg_q.pause_mode   <= pause_mode_decode(req.wdata[1:0]);
          cfg_q.dscp_en      <= req.wdata[4];
          cfg_q.ctrl_urgency <= req.wdata[10:8];
        end
        W_LOCAL_MAC_LO: cfg_q.local_mac[31:0] <= req.wdata;
        W_LOCAL_MAC_HI: cfg_q.local_mac[47:32] <= req.wdata[15:0];
        W_LOCAL_IP:     cfg_q.local_ip <= req.wdata;
        W_PORT_BASE:    cfg_q.port_base <= req.wdata[15:0];
        W_MSS: begin
          cfg_q.mss    <= req.wdata[15:0];
          cfg_q.wscale <= req.wdata[19:16];
        end
        W_RCV_WINDOW:   cfg_q.rcv_window <= req.wdata[15:0];
        W_TICK:         cfg_q.tick_cycles <= req.wdata[15:0];
        W_RTO_INIT:     cfg_q.rto_init <= req.wdata[TICK_W-1:0];
        W_RTO_MIN:      cfg_q.rto_min <= req.wdata[TICK_W-1:0];
        W_RTO_MAX: begin
          cfg_q.rto_max       <= req.wdata[TICK_W-1:0];
          cfg_q.backoff_limit <= req.wdata[27:24];
        end
        W_DELACK: begin
          cfg_q.delack_ticks <= req.wdata[TICK_W-1:0];
          cfg_q.delack_segs  <= req.wdata[27:24];
        end
        W_KEEPALIVE: begin
          cfg_q.keepalive_ticks  <= req.wdata[TICK_W-1:0];
          cfg_q.keepalive_probes <= req.wdata[27:24];
        end
        W_PERSIST:      cfg_q.persist_ticks <= req.wdata[TICK_W-1:0];
        W_TIME_WAIT:    cfg_q.time_wait_ticks <= req.wdata[TICK_W-1:0];
        W_STALE:        cfg_q.stale_cycles <= req.wdata[15:0];
        W_PAUSE:        cfg_q.pause_quanta <= req.wdata[15:0];
        W_PAUSE_MARKS: begin
          cfg_q.xoff_mark <= req.wdata[12:0];
          cfg_q.xon_mark  <= req.wdata[28:16];
        end
        W_URGENCY: begin
          for (int c = 0; c < URGENCY_CLASSES; c++) begin
            if (urgency_index == c[2:0]) begin
              cfg_q.urgency[c].pcp  <= req.wdata[2:0];
              cfg_q.urgency[c].dei  <= req.wdata[3];
              cfg_q.urgency[c].dscp <= req.wdata[13:8];
            end
          end
        end
        W_BUCKET_RATE: begin
          case (bucket_index)
            2'd0:    cfg_q.retx_bucket.rate <= req.wdata;
            2'd1:    cfg_q.ctrl_bucket.rate <= req.wdata;
            default: cfg_q.host_bucket.rate <= req.wdata;
          endcase
        end
        W_BUCKET_BURST: begin
          case (bucket_index)
            2'd0:    cfg_q.retx_bucket.burst <= req.wdata[15:0];
            2'd1:    cfg_q.ctrl_bucket.burst <= req.wdata[15:0];
            default: cfg_q.host_bucket.burst <= req.wdata[15:0];
          endcase
        end
        W_SUBNET_MASK:  cfg_q.subnet_mask <= req.wdata;
        W_GATEWAY:      cfg_q.gateway <= req.wdata;
        W_ARP_RETRY: begin
          cfg_q.arp_interval <= req.wdata[15:0];
          cfg_q.arp_retries  <= req.wdata[19:16];
        end
        W_ARP_LIFETIME: cfg_q.arp_lifetime <= req.wdata[TICK_W-1:0];
        W_ARP_REFRESH:  cfg_q.arp_refresh <= req.wdata[TICK_W-1:0];
        default:        ;
      endcase
    end
  end

  assign glb_cfg = cfg_q;

  // ===========================================================================
  // Session events and interrupt
  // ===========================================================================

  logic         [IRQ_W-1:0] irq_status_q;
  logic         [IRQ_W-1:0] irq_enable_q;
  logic         [IRQ_W-1:0] irq_set;
  logic                     event_any;
  logic                     event_push;
  logic                     event_pop;
  logic                     event_full;
  logic                     event_empty;
  tmb_host_ev_t             event_head;
  tmb_host_ev_t             event_in;
  logic                     arp_push;
  logic         [      6:0] event_count;

  assign event_any = sess_ev.established || sess_ev.closed || sess_ev.reset_rcvd || sess_ev.timeout ||
      sess_ev.keepalive;
  // A failed open waits for a cycle with no connection event
  assign arp_ev_ready = !(sess_ev_valid && event_any);
  assign arp_push = arp_ev_valid && arp_ev_ready;
  assign event_push = ((sess_ev_valid && event_any) || arp_push) && !event_full;

  always_comb begin
    if (arp_push) begin
      event_in            = '0;
      event_in.session    = arp_ev_session;
      event_in.arp_failed = 1'b1;
    end else begin
      event_in = '{
          session: sess_ev.session,
          established: sess_ev.established,
          closed: sess_ev.closed,
          reset_rcvd: sess_ev.reset_rcvd,
          timeout: sess_ev.timeout,
          arp_failed: 1'b0,
          keepalive: sess_ev.keepalive
      };
    end
  end
  // A read takes the queue as it stood in its setup cycle, so an event that
  // arrives in the setup cycle of a read from an empty queue stays queued.
  logic event_shown;
  logic empty_setup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_setup_q <= 1'b1;
    end else begin
      empty_setup_q <= event_empty;
    end
  end

  assign event_shown = !event_empty && !empty_setup_q;
  assign event_pop = read_ok && (word == W_SESS_EVENT) && event_shown;

  assign irq_set = {
    sess_ev_valid && sess_ev.keepalive,
    arp_push,
    ((sess_ev_valid && event_any) || arp_push) && event_full,
    sess_ev_valid && sess_ev.timeout,
    sess_ev_valid && sess_ev.reset_rcvd,
    sess_ev_valid && sess_ev.closed,
    sess_ev_valid && sess_ev.established
  };

  tmb_fifo #(
      .T    (tmb_host_ev_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (event_push),
      .din  (event_in),
      .full (event_full),
      .pop  (event_pop),
      .dout (event_head),
      .empty(event_empty),
      .count(event_count)
  );

  // An event in any cycle of a clearing write keeps its bit set. The write
  // is applied two cycles after its setup cycle, so the events of the two
  // cycles before are kept as well.
  logic [IRQ_W-1:0] irq_set_q;
  logic [IRQ_W-1:0] irq_set_setup_q;
  logic [IRQ_W-1:0] irq_kept;

  assign irq_kept = irq_set | irq_set_q | irq_set_setup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      irq_set_q       <= '0;
      irq_set_setup_q <= '0;
    end else begin
      irq_set_q       <= irq_set;
      irq_set_setup_q <= irq_set_q;
      if (write_ok && (word == W_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~(req.wdata[IRQ_W-1:0] & ~irq_kept)) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (write_ok && (word == W_IRQ_ENABLE)) begin
        irq_enable_q <= req.wdata[IRQ_W-1:0];
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // ===========================================================================
  // LFSR sample
  // ===========================================================================

  // The state is registered every cycle, so a read in the first access cycle
  // returns the state of the setup cycle.
  logic [63:0] lfsr_q;
  logic [31:0] lfsr_hi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q    <= '0;
      lfsr_hi_q <= '0;
    end else begin
      lfsr_q <= lfsr_state;
      if (read_ok && (word == W_LFSR_LO)) lfsr_hi_q <= lfsr_q[63:32];
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  tmb_bucket_t bucket;

  always_comb begin
    case (bucket_index)
      2'd0:    bucket = cfg_q.retx_bucket;
      2'd1:    bucket = cfg_q.ctrl_bucket;
      default: bucket = cfg_q.host_bucket;
    endcase
  end

  always_comb begin
    rsp.error = (word == W_NONE) || (req.write && read_only);
    rsp.rdata = '0;
    case (word)
      W_ID:           rsp.rdata = TMB_ID;
      W_CTRL: begin
        rsp.rdata[1:0]  = pause_mode_q;
        rsp.rdata[4]    = cfg_q.dscp_en;
        rsp.rdata[10:8] = cfg_q.ctrl_urgency;
      end
      W_LOCAL_MAC_LO: rsp.rdata = cfg_q.local_mac[31:0];
      W_LOCAL_MAC_HI: rsp.rdata[15:0] = cfg_q.local_mac[47:32];
      W_LOCAL_IP:     rsp.rdata = cfg_q.local_ip;
      W_PORT_BASE:    rsp.rdata[15:0] = cfg_q.port_base;
      W_MSS:          rsp.rdata[19:0] = {cfg_q.wscale, cfg_q.mss};
      W_RCV_WINDOW:   rsp.rdata[15:0] = cfg_q.rcv_window;
      W_TICK:         rsp.rdata[15:0] = cfg_q.tick_cycles;
      W_RTO_INIT:     rsp.rdata[TICK_W-1:0] = cfg_q.rto_init;
      W_RTO_MIN:      rsp.rdata[TICK_W-1:0] = cfg_q.rto_min;
      W_RTO_MAX:      rsp.rdata[27:0] = {cfg_q.backoff_limit, cfg_q.rto_max};
      W_DELACK:       rsp.rdata[27:0] = {cfg_q.delack_segs, cfg_q.delack_ticks};
      W_KEEPALIVE:    rsp.rdata[27:0] = {cfg_q.keepalive_probes, cfg_q.keepalive_ticks};
      W_PERSIST:      rsp.rdata[TICK_W-1:0] = cfg_q.persist_ticks;
      W_TIME_WAIT:    rsp.rdata[TICK_W-1:0] = cfg_q.time_wait_ticks;
      W_STALE:        rsp.rdata[15:0] = cfg_q.stale_cycles;
      W_PAUSE:        rsp.rdata[15:0] = cfg_q.pause_quanta;
      W_PAUSE_MARKS: begin
        rsp.rdata[12:0]  = cfg_q.xoff_mark;
        rsp.rdata[28:16] = cfg_q.xon_mark;
      end
      W_IRQ_STATUS:   rsp.rdata[IRQ_W-1:0] = irq_status_q;
      W_IRQ_ENABLE:   rsp.rdata[IRQ_W-1:0] = irq_enable_q;
      W_SESS_EVENT: begin
        if (!event_shown) begin
          rsp.rdata[31] = 1'b1;
        end else begin
          rsp.rdata[SESSION_W-1:0] = event_head.session;
          rsp.rdata[8]             = event_head.established;
          rsp.rdata[9]             = event_head.closed;
          rsp.rdata[10]            = event_head.reset_rcvd;
          rsp.rdata[11]            = event_head.timeout;
          rsp.rdata[12]            = event_head.arp_failed;
          rsp.rdata[13]            = event_head.keepalive;
        end
      end
      W_URGENCY: begin
        rsp.rdata[2:0]  = cfg_q.urgency[urgency_index].pcp;
        rsp.rdata[3]    = cfg_q.urgency[urgency_index].dei;
        rsp.rdata[13:8] = cfg_q.urgency[urgency_index].dscp;
      end
      W_BUCKET_RATE:  rsp.rdata = bucket.rate;
      W_BUCKET_BURST: rsp.rdata[15:0] = bucket.burst;
      W_LFSR_LO:      rsp.rdata = lfsr_q[31:0];
      W_LFSR_HI:      rsp.rdata = lfsr_hi_q;
      W_SUBNET_MASK:  rsp.rdata = cfg_q.subnet_mask;
      W_GATEWAY:      rsp.rdata = cfg_q.gateway;
      W_ARP_RETRY:    rsp.rdata[19:0] = {cfg_q.arp_retries, cfg_q.arp_interval};
      W_ARP_LIFETIME: rsp.rdata[TICK_W-1:0] = cfg_q.arp_lifetime;
      W_ARP_REFRESH:  rsp.rdata[TICK_W-1:0] = cfg_q.arp_refresh;
      default:        ;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_sel && wr_sel))
  else $error("tmb_host_regs: read and write in one cycle");

  a_event_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> !event_full)
  else $error("tmb_host_regs: event pushed into a full queue");

  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n) event_empty == (event_count == '0))
  else $error("tmb_host_regs: event queue count and empty disagree");

  a_event_overflow_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((sess_ev_valid && event_any) || arp_push) && event_full |=> irq_status_q[IRQ_OVERFLOW])
  else $error("tmb_host_regs: lost event not flagged");
`endif

endmodule
