// =============================================================================
// tmb_retx_builder.sv : retransmit requests, pin and frame stream
// =============================================================================

module tmb_retx_builder
  import tmb_pkg::*;
  import tmb_retx_pkg::*;
#(
    parameter type REQ_T = tmb_retx_req_t,
    parameter type PIN_T = tmb_retx_pin_t,
    parameter type TXD_T = tmb_txd_t,
    parameter type TXB_T = tmb_txb_t
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  tmb_glb_cfg_t                         glb_cfg,
    // Reads of the session copies: the request's session in R1, the pinned
    // session's snd_una in every cycle
    input  tmb_retx_cfg_t                        req_cfg,
    input  tmb_retx_mir_t                        req_mir,
    input  tmb_retx_clip_t                       clip_read,
    input  tmb_retx_clip_t                       clip_write,
    input  logic                                 clip_hit,
    input  logic            [         SEQ_W-1:0] req_rcv_nxt,
    input  logic            [         SEQ_W-1:0] pin_una,
    input  logic            [              31:0] ts_now,
    input  logic                                 req_valid,
    output logic                                 req_ready,
    input  REQ_T                                 req,
    output PIN_T                                 pin,
    output logic                                 retx_valid,
    input  logic                                 retx_ready,
    output TXD_T                                 retx_desc,
    output TXB_T                                 retx_beat,
    output logic                                 range_start,
    output tmb_retx_range_t                      range,
    output logic                                 range_clear,
    output logic                                 range_trim,
    output logic            [        HSUM_W-1:0] hdr_sum,
    input  logic            [              16:0] sum_fold,
    input  logic                                 sum_settled,
    input  logic                                 offer_ok,
    output logic                                 pop,
    input  logic            [        WORD_W-1:0] head_word,
    input  logic            [        WORD_W-1:0] next_word,
    input  logic            [PREFETCH_CNT_W-1:0] fifo_count,
    output logic                                 frame_sent
);

  localparam int HDR_BYTES = 72;  // nine beats cover the longest header
  localparam int HDR_BEATS = HDR_BYTES / 8;
  localparam int HLEN_PLAIN = tmb_hdr_pkg::HDR_BASE_BYTES;
  localparam int HLEN_TS = tmb_hdr_pkg::HDR_MAX_BYTES;
  localparam int MIN_LEN = 60;
  localparam int MAX_LEN = 1514;  // untagged, without FCS
  localparam int MAX_PAY_PLAIN = MAX_LEN - HLEN_PLAIN;
  localparam int MAX_PAY_TS = MAX_LEN - HLEN_TS;
  localparam int CNT_W = 12;  // signed byte counters
  localparam int PTR_W = 7;  // signed window offset
  localparam int CSUM_BEAT = 6;
  localparam int HIGH_W = SEQ_W - RING_BITS;  // sequence bits above the ring
  localparam logic [15:0] OFF_FLAGS_PLAIN = {
    tmb_hdr_pkg::hdr_doff(1'b0), 4'h0, tmb_hdr_pkg::TCP_PSH_ACK
  };
  localparam logic [15:0] OFF_FLAGS_TS = {
    tmb_hdr_pkg::hdr_doff(1'b1), 4'h0, tmb_hdr_pkg::TCP_PSH_ACK
  };
  localparam logic [15:0] TCP_CONST_PLAIN = 16'h0006 + OFF_FLAGS_PLAIN;  // protocol, offset, flags
  localparam logic [15:0] TCP_CONST_TS = 16'h0006 + OFF_FLAGS_TS + tmb_hdr_pkg::TS_OPT_FIXED_SUM;

  typedef enum logic [2:0] {
    ST_IDLE = 3'd0,
    ST_CLIP = 3'd1,
    ST_PREP = 3'd2,
    ST_RUN  = 3'd3,
    ST_SEND = 3'd4
  } state_e;

  // Per-frame values sampled when the pin is set
  typedef struct packed {
    logic [47:0]   peer_mac;
    logic [31:0]   peer_ip;
    logic [15:0]   peer_port;
    tmb_tag_mode_e tag_mode;
    logic [11:0]   vid;
    logic [11:0]   svid;
    tmb_urgency_t  prio;
    logic          dscp_en;
    logic [15:0]   local_port;
    logic          ts_ok;
    logic [31:0]   ts_recent;
    logic [31:0]   ts_offset;
    logic [31:0]   rcv_nxt;
    logic [31:0]   ts_now;
    logic [47:0]   local_mac;
    logic [31:0]   local_ip;
    logic [15:0]   window;
  } snap_t;

  // Clip tests of a request against one send window. The overlap is
  // non-empty exactly when every start precedes every end.
  typedef struct packed {
    logic start_moved;
    logic end_moved;
    logic overlap;
  } clip_test_t;

  function automatic clip_test_t clip_test(
      input logic [SEQ_W-1:0] first, input logic [SEQ_W-1:0] stop, input tmb_retx_clip_t window);
    clip_test_t result;
    result.start_moved = seq_lt(first, window.snd_una);
    result.end_moved = seq_lt(window.snd_max, stop);
    result.overlap = seq_lt(first, window.snd_max) && seq_lt(window.snd_una, stop) &&
        seq_lt(window.snd_una, window.snd_max);
    return result;
  endfunction

  // Words and last byte mask of a range of length bytes from a word offset
  typedef struct packed {
    logic [NWORDS_W-1:0]   words;
    logic [WORD_BYTES-1:0] last_mask;
  } span_t;

  function automatic span_t range_span(input logic [OFF_W-1:0] offset,
                                       input logic [RING_BITS-1:0] length);
    logic  [RING_BITS-1:0] end_byte;
    logic  [    OFF_W-1:0] last;
    span_t                 span;
    end_byte       = RING_BITS'(offset) + length + RING_BITS'(WORD_BYTES - 1);
    last           = offset + length[OFF_W-1:0] - 1'b1;
    span.words     = NWORDS_W'(end_byte >> OFF_W);
    span.last_mask = '1 >> (OFF_W'(WORD_BYTES - 1) - last);
    return span;
  endfunction

  state_e state;
  logic   idle;
  logic   accept;
  logic   offer_go;
  logic   drop_late;
  logic   advance;
  logic   last_out;

  assign idle     = (state == ST_IDLE);
  assign accept   = req_valid && req_ready;
  assign advance  = retx_valid && retx_ready && !retx_beat.last;
  assign last_out = retx_valid && retx_ready && retx_beat.last;

  // ===========================================================================
  // Request and clip
  // ===========================================================================

  logic [SESSION_W-1:0] rq_session;
  logic [    SEQ_W-1:0] rq_seq;
  logic [    SEQ_W-1:0] rq_end;
  logic                 rq_nonzero;
  logic                 rq_over_ts;
  logic                 rq_early;
  logic                 early_ok;

  // The first pass starts from the request as given when it fits a plain
  // frame. The clip restarts it only when it moves either end.
  assign early_ok = (req.len != '0) && (req.len <= PLEN_W'(unsigned'(MAX_PAY_PLAIN)));

  // The end is registered as a low sum and its carry, because the request
  // port leaves too little of the cycle for a 32-bit add. The upper bits are
  // incremented in R1 from the register, while the session copies are read.
  logic [  RING_BITS:0] end_low;
  logic [RING_BITS-1:0] rq_end_low;
  logic                 rq_end_carry;
  logic [   HIGH_W-1:0] rq_seq_next;

  assign end_low     = {1'b0, req.seq[RING_BITS-1:0]} + (RING_BITS + 1)'(req.len);
  assign rq_seq_next = rq_seq[SEQ_W-1:RING_BITS] + 1'b1;
  assign rq_end      = {rq_end_carry ? rq_seq_next : rq_seq[SEQ_W-1:RING_BITS], rq_end_low};

  // The request registers load in every idle cycle and hold from the
  // transfer, so req_valid drives no enable of the request's fields.
  always_ff @(posedge clk) begin
    if (idle) begin
      rq_session   <= req.session;
      rq_seq       <= req.seq;
      rq_end_low   <= end_low[RING_BITS-1:0];
      rq_end_carry <= end_low[RING_BITS];
      rq_nonzero   <= (req.len != '0);
      rq_over_ts   <= (req.len > PLEN_W'(unsigned'(MAX_PAY_TS)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_early <= 1'b0;
    end else if (accept) begin
      rq_early <= early_ok;
    end
  end

  tmb_retx_mir_t             sel_mirror;
  tmb_retx_cfg_t             sel_cfg;
  logic          [SEQ_W-1:0] clip_start;
  logic          [SEQ_W-1:0] clip_end;
  logic                      clip_keep;
  logic                      start_moved;
  logic                      end_moved;
  logic                      restart;
  logic                      early_cancel;
  logic                      trim_now;
  logic                      late_start;

  assign sel_mirror = req_mir;
  assign sel_cfg = req_cfg;

  // The compares run on the register file read and on the record written
  // in the read's cycle, and the bypass hit picks one set of results. The
  // pick is an AND-OR, so synthesis does not share one set of comparators
  // and put the late hit back ahead of them.
  clip_test_t test_read;
  clip_test_t test_write;
  clip_test_t test;

  assign test_read = clip_test(rq_seq, rq_end, clip_read);
  assign test_write = clip_test(rq_seq, rq_end, clip_write);
  assign test = clip_test_t'((test_write & {3{clip_hit}}) | (test_read & {3{!clip_hit}}));

  assign start_moved = test.start_moved;
  assign end_moved = test.end_moved;
  assign clip_start = start_moved ? sel_mirror.snd_una : rq_seq;
  assign clip_end = end_moved ? sel_mirror.snd_max : rq_end;
  assign clip_keep = rq_nonzero && test.overlap;

  // Early first pass that the clip invalidates, or that the timestamp limit
  // shortens at its end
  assign restart = start_moved || end_moved;
  assign early_cancel = (state == ST_CLIP) && rq_early && (!clip_keep || restart);
  assign trim_now = (state == ST_CLIP) && rq_early && clip_keep && !restart &&
      sel_mirror.ts_ok && rq_over_ts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_start <= 1'b0;
    end else if (state == ST_CLIP) begin
      late_start <= clip_keep && (!rq_early || restart);
    end
  end

  snap_t             snap;
  logic  [SEQ_W-1:0] range_end;

  always_ff @(posedge clk) begin
    if (state == ST_CLIP) begin
      range_end       <= clip_end;
      snap.peer_mac   <= sel_cfg.peer_mac;
      snap.peer_ip    <= sel_cfg.peer_ip;
      snap.peer_port  <= sel_cfg.peer_port;
      snap.tag_mode   <= sel_cfg.tag_mode;
      snap.vid        <= sel_cfg.vid;
      snap.svid       <= sel_cfg.svid;
      snap.prio       <= glb_cfg.urgency[sel_cfg.urgency];
      snap.dscp_en    <= glb_cfg.dscp_en;
      snap.local_port <= sel_mirror.local_port;
      snap.ts_ok      <= sel_mirror.ts_ok;
      snap.ts_recent  <= sel_mirror.ts_recent;
      snap.ts_offset  <= sel_mirror.ts_offset;
      snap.rcv_nxt    <= req_rcv_nxt;
      snap.ts_now     <= ts_now;
      snap.local_mac  <= glb_cfg.local_mac;
      snap.local_ip   <= glb_cfg.local_ip;
      snap.window     <= glb_cfg.rcv_window;
    end
  end

  // Pin
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin <= '0;
    end else if (state == ST_CLIP) begin
      pin.valid   <= clip_keep;
      pin.session <= rq_session;
      pin.start   <= clip_start;
    end else if (last_out || drop_late) begin
      pin.valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Range preparation
  // ===========================================================================

  logic [   PLEN_W-1:0] clen;
  logic [          6:0] hlen;
  logic [   FLEN_W-1:0] flen;
  logic [         15:0] ip_len;
  logic [         15:0] tcp_len;
  logic [         31:0] tsval;
  logic [RING_BITS-1:0] ring_diff;
  logic [RING_BITS-1:0] max_pay;
  logic                 over_mtu;
  logic                 under_min;
  logic [   PLEN_W-1:0] len_sel;

  // Every value is formed from ring_diff and from the MTU limit in parallel,
  // then selected, to keep the subtract and the compare out of series.
  assign ring_diff = range_end[RING_BITS-1:0] - pin.start[RING_BITS-1:0];
  assign max_pay   = snap.ts_ok ? RING_BITS'(unsigned'(MAX_PAY_TS)) :
                     RING_BITS'(unsigned'(MAX_PAY_PLAIN));
  assign over_mtu = ring_diff > max_pay;
  assign under_min = ring_diff < (snap.ts_ok ? 12'd0 : RING_BITS'(MIN_LEN - HLEN_PLAIN));
  assign len_sel = PLEN_W'(over_mtu ? max_pay : ring_diff);

  always_ff @(posedge clk) begin
    if (state == ST_PREP) begin
      clen <= len_sel;
      hlen <= snap.ts_ok ? 7'(unsigned'(HLEN_TS)) : 7'(unsigned'(HLEN_PLAIN));
      flen       <= over_mtu ? FLEN_W'(MAX_LEN) : under_min ? FLEN_W'(MIN_LEN) :
          FLEN_W'(ring_diff) + (snap.ts_ok ? FLEN_W'(HLEN_TS) : FLEN_W'(HLEN_PLAIN));
      ip_len     <= over_mtu ? 16'(MAX_LEN - 14) :
          16'(ring_diff) + (snap.ts_ok ? 16'(HLEN_TS - 14) : 16'(HLEN_PLAIN - 14));
      tcp_len    <= over_mtu ? 16'(MAX_LEN - 34) :
          16'(ring_diff) + (snap.ts_ok ? 16'(HLEN_TS - 34) : 16'(HLEN_PLAIN - 34));
      tsval <= snap.ts_now + snap.ts_offset;
    end
  end

  tmb_retx_range_t clip_range;
  span_t           span_diff;
  span_t           span_max;
  span_t           span_early;
  span_t           span_trim;

  // Spans of both clip lengths, selected after the adders
  assign span_diff  = range_span(pin.start[OFF_W-1:0], ring_diff);
  assign span_max   = range_span(pin.start[OFF_W-1:0], max_pay);
  assign span_early = range_span(req.seq[OFF_W-1:0], RING_BITS'(req.len));
  assign span_trim  = range_span(rq_seq[OFF_W-1:0], RING_BITS'(MAX_PAY_TS));

  always_comb begin
    clip_range.session    = pin.session;
    clip_range.first_word = pin.start[RING_BITS-1:OFF_W];
    clip_range.words      = over_mtu ? span_max.words : span_diff.words;
    clip_range.first_mask = '1 << pin.start[OFF_W-1:0];
    clip_range.last_mask  = over_mtu ? span_max.last_mask : span_diff.last_mask;
    clip_range.odd        = pin.start[0];
  end

  // Range of the first pass, from the request or from the clip
  always_ff @(posedge clk) begin
    if (idle) begin
      range.session    <= req.session;
      range.first_word <= req.seq[RING_BITS-1:OFF_W];
      range.words      <= span_early.words;
      range.first_mask <= '1 << req.seq[OFF_W-1:0];
      range.last_mask  <= span_early.last_mask;
      range.odd        <= req.seq[0];
    end else if (trim_now) begin
      range.words     <= span_trim.words;
      range.last_mask <= span_trim.last_mask;
    end else if (state == ST_PREP) begin
      range <= clip_range;
    end
  end

  logic prep_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_done <= 1'b0;
    end else begin
      prep_done <= (state == ST_PREP);
    end
  end

  // ===========================================================================
  // Header sums
  // ===========================================================================

  logic [       1:0]       hs_stage;
  logic                    hdr_ready;
  logic [      17:0]       ip_part_a;
  logic [      16:0]       ip_part_b;
  logic [      16:0]       ip_fold;
  logic [      15:0]       ip_csum;
  logic [       4:0][17:0] tcp_part;
  logic [HSUM_W-1:0]       tcp_upper;
  logic [      17:0]       tcp_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_stage  <= '0;
      hdr_ready <= 1'b0;
    end else if (state == ST_IDLE) begin
      hs_stage  <= '0;
      hdr_ready <= 1'b0;
    end else begin
      hs_stage <= {hs_stage[0], prep_done};
      if (hs_stage[1]) hdr_ready <= 1'b1;
    end
  end

  // First stage
  always_ff @(posedge clk) begin
    logic [15:0] tsv_hi;
    logic [15:0] tsv_lo;
    logic [15:0] tse_hi;
    logic [15:0] tse_lo;
    tsv_hi = snap.ts_ok ? tsval[31:16] : 16'h0000;
    tsv_lo = snap.ts_ok ? tsval[15:0] : 16'h0000;
    tse_hi = snap.ts_ok ? snap.ts_recent[31:16] : 16'h0000;
    tse_lo = snap.ts_ok ? snap.ts_recent[15:0] : 16'h0000;
    ip_part_a <= (18'(tmb_hdr_pkg::IP_FIXED_SUM) + 18'(ip_len)) +
                 (18'(snap.local_ip[31:16]) + 18'(snap.local_ip[15:0]));
    ip_part_b <= 17'(snap.peer_ip[31:16]) + 17'(snap.peer_ip[15:0]);
    tcp_part[0] <= (18'(snap.ts_ok ? TCP_CONST_TS : TCP_CONST_PLAIN) + 18'(tcp_len)) +
                   (18'(snap.local_ip[31:16]) + 18'(snap.local_ip[15:0]));
    tcp_part[1] <= (18'(snap.peer_ip[31:16]) + 18'(snap.peer_ip[15:0])) +
                   (18'(snap.local_port) + 18'(snap.peer_port));
    tcp_part[2] <= (18'(pin.start[31:16]) + 18'(pin.start[15:0])) +
                   (18'(snap.rcv_nxt[31:16]) + 18'(snap.rcv_nxt[15:0]));
    tcp_part[3] <= (18'(snap.window) + 18'(tsv_hi)) + (18'(tsv_lo) + 18'(tse_hi));
    tcp_part[4] <= 18'(tse_lo);
  end

  // Second and third stages
  always_ff @(posedge clk) begin
    logic [18:0] ip_sum;
    ip_sum = 19'(ip_part_a) + 19'(ip_part_b);
    ip_fold <= 17'(ip_sum[15:0]) + 17'(ip_sum[18:16]);
    ip_csum <= ~oc_wrap(ip_fold);
    tcp_upper <= (HSUM_W'(tcp_part[0]) + HSUM_W'(tcp_part[1])) +
                 (HSUM_W'(tcp_part[2]) + HSUM_W'(tcp_part[3]));
    tcp_last <= tcp_part[4];
    hdr_sum <= tcp_upper + HSUM_W'(tcp_last);
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  // A range acknowledged in full before the offer is dropped without a frame
  assign drop_late = (state == ST_RUN) && !seq_lt(pin_una, range_end);
  assign offer_go  = (state == ST_RUN) && !drop_late && offer_ok && hdr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      req_ready   <= 1'b0;
      range_start <= 1'b0;
      range_clear <= 1'b0;
      range_trim  <= 1'b0;
      retx_valid  <= 1'b0;
      frame_sent  <= 1'b0;
    end else begin
      range_start <= (accept && early_ok) || ((state == ST_PREP) && late_start);
      range_clear <= drop_late || last_out || early_cancel;
      range_trim  <= trim_now;
      frame_sent  <= last_out;
      case (state)
        ST_IDLE: begin
          req_ready <= !accept;
          if (accept) state <= ST_CLIP;
        end
        ST_CLIP: begin
          req_ready <= !clip_keep;
          state     <= clip_keep ? ST_PREP : ST_IDLE;
        end
        ST_PREP: state <= ST_RUN;
        ST_RUN: begin
          if (drop_late) begin
            state     <= ST_IDLE;
            req_ready <= 1'b1;
          end else if (offer_go) begin
            state      <= ST_SEND;
            retx_valid <= 1'b1;
          end
        end
        ST_SEND: begin
          if (last_out) begin
            state      <= ST_IDLE;
            req_ready  <= 1'b1;
            retx_valid <= 1'b0;
          end
        end
        default: begin
          state     <= ST_IDLE;
          req_ready <= 1'b0;
        end
      endcase
    end
  end

  // Descriptor, loaded until the offer so that the late offer_ok enables
  // no field
  always_ff @(posedge clk) begin
    if (!retx_valid) begin
      retx_desc          <= '0;
      retx_desc.prio     <= snap.prio;
      retx_desc.dscp_en  <= snap.dscp_en;
      retx_desc.tag_mode <= snap.tag_mode;
      retx_desc.vid      <= snap.vid;
      retx_desc.svid     <= snap.svid;
      retx_desc.session  <= pin.session;
      retx_desc.len      <= flen;
    end
  end

  // ===========================================================================
  // Header bytes
  // ===========================================================================

  logic [HDR_BYTES-1:0][7:0] hdr;
  logic [         15:0]      tcp_csum;

  assign tcp_csum = ~oc_wrap(sum_fold);

  always_comb begin
    tmb_hdr_pkg::tmb_hdr_t fields;
    fields.peer_mac = snap.peer_mac;
    fields.local_mac = snap.local_mac;
    fields.ip_len = ip_len;
    fields.ip_csum = ip_csum;
    fields.local_ip = snap.local_ip;
    fields.peer_ip = snap.peer_ip;
    fields.local_port = snap.local_port;
    fields.peer_port = snap.peer_port;
    fields.seq = pin.start;
    fields.ack = snap.rcv_nxt;
    fields.doff = tmb_hdr_pkg::hdr_doff(snap.ts_ok);
    fields.flags = tmb_hdr_pkg::TCP_PSH_ACK;
    fields.window = snap.window;
    fields.tcp_csum = tcp_csum;
    hdr = '0;
    hdr[tmb_hdr_pkg::HDR_MAX_BYTES-1:0] =
        tmb_hdr_pkg::hdr_place_ts(fields, snap.ts_ok, tsval, snap.ts_recent);
  end

  // ===========================================================================
  // Beat builder
  // ===========================================================================

  // Counters describe the beat to be built next, from beat 1 on. Beat 0
  // holds header bytes only and is formed apart.
  logic [           7:0] beat_index;
  logic [     CNT_W-1:0] hdr_left;
  logic [     CNT_W-1:0] pay_left;
  logic [     CNT_W-1:0] len_left;
  logic [     PTR_W-1:0] win_ptr;
  logic [           7:0] lane_hdr;
  logic [           7:0] lane_pay;
  logic [           7:0] lane_keep;
  logic [          63:0] hdr_beat;
  logic [          63:0] pay_beat;
  logic [2*2*WORD_W-1:0] window_twice;
  logic                  beat_last;
  logic                  need_head;
  logic                  need_next;
  logic                  wrap_word;
  TXB_T                  beat_zero;
  TXB_T                  beat_next;

  always_comb begin
    for (int l = 0; l < 8; l++) begin
      lane_hdr[l]  = int'($signed(hdr_left)) > l;
      lane_pay[l]  = !lane_hdr[l] && (int'($signed(pay_left)) > l);
      lane_keep[l] = int'($signed(len_left)) > l;
    end
  end

  assign beat_last    = $signed(len_left) <= 8;
  assign hdr_beat     = (beat_index < 8'(unsigned'(HDR_BEATS))) ? hdr[8*beat_index[3:0]+:8] : '0;
  assign window_twice = {next_word, head_word, next_word, head_word};
  assign pay_beat     = 64'(window_twice >> {win_ptr[5:0], 3'b000});
  assign wrap_word    = (lane_pay != '0) && ($signed(win_ptr) >= 24);

  always_comb begin
    need_head = 1'b0;
    need_next = 1'b0;
    for (int l = 0; l < 8; l++) begin
      if (lane_pay[l] && (int'($signed(win_ptr)) + l < 32)) need_head = 1'b1;
      if (lane_pay[l] && (int'($signed(win_ptr)) + l >= 32)) need_next = 1'b1;
    end
  end

  always_comb begin
    beat_zero       = '0;
    beat_zero.first = 1'b1;
    beat_zero.keep  = '1;
    beat_zero.data  = hdr[7:0];
  end

  always_comb begin
    beat_next      = '0;
    beat_next.last = beat_last;
    beat_next.keep = lane_keep;
    for (int l = 0; l < 8; l++) begin
      beat_next.data[8*l+:8] = lane_hdr[l] ? hdr_beat[8*l+:8] :
                               lane_pay[l] ? pay_beat[8*l+:8] : 8'h00;
    end
  end

  // Beat 0 is loaded in every cycle before the offer, so offer_ok, which
  // comes late from the reader, enables no beat bit and no counter. Beat 0
  // takes no payload, so only a transfer can pop the FIFO. pop is formed
  // from its own terms and not from advance, whose buffer tree over the
  // beat register would sit between retx_ready and the FIFO count.
  assign pop = retx_valid && retx_ready && !retx_beat.last && wrap_word;

  always_ff @(posedge clk) begin
    if (state == ST_PREP) begin
      beat_index <= 8'd1;
    end else if (advance) begin
      beat_index <= beat_index + 1'b1;
    end
    if (!retx_valid) begin
      retx_beat <= beat_zero;
    end else if (retx_ready && !retx_beat.last) begin
      retx_beat <= beat_next;
    end
  end

  // The counters start one cycle after PREP, once hlen and clen are loaded
  always_ff @(posedge clk) begin
    if (prep_done) begin
      hdr_left <= CNT_W'(hlen) - CNT_W'(8);
      pay_left <= CNT_W'(hlen) + CNT_W'(clen) - CNT_W'(8);
      len_left <= CNT_W'(flen) - CNT_W'(8);
      win_ptr  <= PTR_W'(pin.start[OFF_W-1:0]) - PTR_W'(hlen[2:0]);
    end else if (advance) begin
      hdr_left <= hdr_left - CNT_W'(8);
      pay_left <= pay_left - CNT_W'(8);
      len_left <= len_left - CNT_W'(8);
      if (lane_pay != '0) win_ptr <= wrap_word ? win_ptr - PTR_W'(24) : win_ptr + PTR_W'(8);
    end
  end

  // Global fields that a retransmit does not use
  logic unused_inputs;
  assign unused_inputs = ^{glb_cfg};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_hold_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      retx_valid && !retx_ready |=> retx_valid && $stable(
      retx_beat
  ) && $stable(
      retx_desc
  ))
  else $error("tmb_retx_builder: offer withdrawn or changed before ready");

  a_ready_through_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      retx_valid && retx_ready && !retx_beat.last |=> retx_valid && retx_ready)
  else $error("tmb_retx_builder: scheduler dropped ready inside a frame");

  a_pin_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pin.valid && !last_out && !drop_late |=> pin.valid && $stable(
      pin
  ))
  else $error("tmb_retx_builder: pin changed before the frame ended");

  a_pin_covers_frame :
  assert property (@(posedge clk) disable iff (!rst_n) retx_valid |-> pin.valid)
  else $error("tmb_retx_builder: frame offered without a pin");

  a_no_underrun_head :
  assert property (@(posedge clk) disable iff (!rst_n) advance && need_head |-> fifo_count != '0)
  else $error("tmb_retx_builder: prefetch FIFO underrun");

  a_no_underrun_next :
  assert property (@(posedge clk) disable iff (!rst_n) advance && need_next |-> 32'(fifo_count) >= 2)
  else $error("tmb_retx_builder: prefetch FIFO underrun on the second word");

  a_checksum_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && (beat_index == 8'(unsigned'(CSUM_BEAT))) |-> sum_settled)
  else $error("tmb_retx_builder: checksum beat built before the payload sum settled");

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_ready)
  else $error("tmb_retx_builder: req_ready high in reset");

  // The ready flop differs from the idle state only in the first cycle after reset
  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready |-> state == ST_IDLE)
  else $error("tmb_retx_builder: req_ready high outside ST_IDLE");

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_IDLE ##1 state == ST_IDLE |-> req_ready)
  else $error("tmb_retx_builder: idle without req_ready");

  // The copies are read with the request's session in its transfer cycle
  a_clip_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_CLIP |-> $past(accept))
  else $error("tmb_retx_builder: clip not in the cycle after the request");

  // An early first pass that is not restarted reads exactly the range sent
  a_early_range_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_PREP && !late_start |-> range == clip_range)
  else $error("tmb_retx_builder: early first pass kept for a different range");

  a_range_not_below_una :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_CLIP && clip_keep |-> !seq_lt(
      clip_start, sel_mirror.snd_una
  ) && !seq_lt(
      sel_mirror.snd_max, clip_end
  ))
  else $error("tmb_retx_builder: clipped range outside [snd_una, snd_max)");
`endif

endmodule
