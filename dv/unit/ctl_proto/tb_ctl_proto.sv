// =============================================================================
// tb_ctl_proto.sv : unit testbench of the ARP and ICMP echo unit
// =============================================================================

module tb_ctl_proto;

  import tmb_pkg::*;

  typedef byte unsigned bytes_t[$];

  localparam logic [47:0] LOCAL_MAC = 48'h02_11_22_33_44_55;
  localparam logic [31:0] LOCAL_IP = 32'h0A00_0001;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                    clk;
  logic                                    rst_n;
  tmb_glb_cfg_t                            glb_cfg;
  logic                                    ctl_rx_valid;
  tmb_rxb_t                                ctl_rx_beat;
  logic                                    arp_valid;
  logic                                    arp_ready;
  tmb_txd_t                                arp_desc;
  tmb_txb_t                                arp_beat;
  tmb_stat_t                               stat_out;
  logic            [           31:0]       ts_now;

  logic                                    lookup_valid;
  logic                                    lookup_ready;
  tmb_arp_lookup_t                         lookup;
  logic                                    result_valid;
  tmb_arp_result_t                         result;
  logic                                    event_valid;
  tmb_arp_event_t                          entry_event;
  logic            [ARP_ENTRIES-1:0][47:0] entry_mac;
  logic            [ARP_ENTRIES-1:0]       entry_in_use;

  tmb_ctl_proto dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .glb_cfg     (glb_cfg),
      .ts_now      (ts_now),
      .ctl_rx_valid(ctl_rx_valid),
      .ctl_rx_beat (ctl_rx_beat),
      .arp_valid   (arp_valid),
      .arp_ready   (arp_ready),
      .arp_desc    (arp_desc),
      .arp_beat    (arp_beat),
      .lookup_valid(lookup_valid),
      .lookup_ready(lookup_ready),
      .lookup      (lookup),
      .result_valid(result_valid),
      .result      (result),
      .event_valid (event_valid),
      .entry_event (entry_event),
      .entry_mac   (entry_mac),
      .entry_in_use(entry_in_use),
      .stat_out    (stat_out)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(input string msg);
    $display("ERROR %0t: %s", $time, msg);
    $fatal(1, "tb_ctl_proto: %s", msg);
  endtask

  // ===========================================================================
  // Frame construction
  // ===========================================================================

  function automatic void put(ref bytes_t b, input logic [63:0] v, input int n);
    for (int i = n - 1; i >= 0; i--) b.push_back(v[8*i+:8]);
  endfunction

  function automatic logic [15:0] csum(input bytes_t b, input int from, input int len);
    int unsigned acc;
    acc = 0;
    for (int i = 0; i < len; i += 2) acc += 32'({b[from+i], (i + 1 < len) ? b[from+i+1] : 8'h00});
    while (acc > 32'hFFFF) acc = (acc & 32'hFFFF) + (acc >> 16);
    return ~16'(acc);
  endfunction

  function automatic void pad(ref bytes_t b);
    while (b.size() < 60) b.push_back(8'h00);
  endfunction

  // Ethernet header with zero, one or two tags
  function automatic void eth(ref bytes_t b, input logic [47:0] dst, input logic [47:0] src,
                              input int tags, input logic [15:0] ether_type);
    put(b, 64'(dst), 6);
    put(b, 64'(src), 6);
    if (tags == 2) put(b, 64'h88A8_0000 | 64'($urandom % 4096), 4);
    if (tags >= 1) put(b, 64'h8100_0000 | 64'($urandom % 65536), 4);
    put(b, 64'(ether_type), 2);
  endfunction

  function automatic bytes_t arp_request(input int tags, input logic [47:0] sha,
                                         input logic [31:0] spa, input logic [31:0] tpa);
    bytes_t b;
    eth(b, 48'hFFFF_FFFF_FFFF, sha, tags, ETH_ARP);
    put(b, 64'h0001_0800_0604_0001, 8);
    put(b, 64'(sha), 6);
    put(b, 64'(spa), 4);
    put(b, 64'h0, 6);
    put(b, 64'(tpa), 4);
    pad(b);
    return b;
  endfunction

  // IP options: one Record Route, Timestamp or loose source route option
  // with part of its data area filled, then NOPs and End of Option List
  function automatic void ip_options(ref bytes_t b, input int length);
    logic [7:0] kind;
    int         option_len;
    int         used;
    case ($urandom % 3)
      0:       kind = 8'd7;
      1:       kind = 8'd68;
      default: kind = 8'd131;
    endcase
    option_len = (length >= 8) ? 4 + 4 * ($urandom % ((length - 4) / 4 + 1)) : 0;
    if (option_len > length - 1) option_len = length - 1 - (length - 1) % 4;
    if (option_len >= 4) begin
      used = 4 * ($urandom % ((option_len - 4) / 4 + 1));
      b.push_back(kind);
      b.push_back(8'(option_len - 1));
      b.push_back(8'(used + ((kind == 8'd68) ? 5 : 4)));
      b.push_back((kind == 8'd68) ? 8'h01 : 8'($urandom));
      for (int i = 4; i < option_len; i++) b.push_back((i < used + 4) ? 8'($urandom) : 8'h00);
    end else begin
      option_len = 0;
    end
    for (int i = option_len; i < length - 1; i++) b.push_back(8'h01);
    b.push_back(8'h00);
  endfunction

  // Echo request with the given option bytes, a multiple of 4 and at most 40
  function automatic bytes_t icmp_frame(input int tags, input logic [47:0] src_mac,
                                        input logic [31:0] src_ip, input logic [31:0] dst_ip,
                                        input int data_len, input bytes_t options);
    bytes_t        b;
    int            e;
    int            h;
    logic   [15:0] sum;
    eth(b, LOCAL_MAC, src_mac, tags, ETH_IPV4);
    e = b.size();
    h = 20 + options.size();
    put(b, 64'h40 | 64'(h / 4), 1);
    put(b, 64'h00, 1);
    put(b, 64'(h + 8 + data_len), 2);
    put(b, 64'($urandom % 65536), 2);
    put(b, 64'h4000, 2);
    put(b, 64'(32 + $urandom % 200), 1);
    put(b, 64'h01, 1);
    put(b, 64'h0, 2);
    put(b, 64'(src_ip), 4);
    put(b, 64'(dst_ip), 4);
    foreach (options[i]) b.push_back(options[i]);
    put(b, 64'h0800_0000, 4);
    put(b, 64'($urandom), 4);
    for (int i = 0; i < data_len; i++) b.push_back(8'($urandom));
    sum      = csum(b, e, h);
    b[e+10]  = sum[15:8];
    b[e+11]  = sum[7:0];
    sum      = csum(b, e + h, 8 + data_len);
    b[e+h+2] = sum[15:8];
    b[e+h+3] = sum[7:0];
    pad(b);
    return b;
  endfunction

  function automatic bytes_t icmp_request(input int tags, input logic [47:0] src_mac,
                                          input logic [31:0] src_ip, input logic [31:0] dst_ip,
                                          input int data_len, input int ihl = 5);
    bytes_t options;
    if (ihl > 5) ip_options(options, 4 * ihl - 20);
    return icmp_frame(tags, src_mac, src_ip, dst_ip, data_len, options);
  endfunction

  function automatic int l2_len(input bytes_t b);
    int e;
    e = 14;
    if ({b[12], b[13]} == ETH_STAG || {b[12], b[13]} == ETH_CTAG) begin
      e = 18;
      if ({b[16], b[17]} == ETH_CTAG) e = 22;
    end
    return e;
  endfunction

  // Expected replies, every checksum computed from scratch
  function automatic bytes_t arp_reply(input bytes_t q);
    bytes_t r;
    int     e;
    r = q;
    e = l2_len(q);
    for (int i = 0; i < 6; i++) begin
      r[i]      = q[6+i];
      r[6+i]    = LOCAL_MAC[8*(5-i)+:8];
      r[e+8+i]  = LOCAL_MAC[8*(5-i)+:8];
      r[e+18+i] = q[e+8+i];
    end
    r[e+6] = 8'h00;
    r[e+7] = 8'h02;
    for (int i = 0; i < 4; i++) begin
      r[e+14+i] = LOCAL_IP[8*(3-i)+:8];
      r[e+24+i] = q[e+14+i];
    end
    return r;
  endfunction

  int          routes_reversed;
  int          stamps_added;
  int          records_added;

  // Timestamp of the reply rule, taken when the reply is expected; the
  // checker accepts any count up to the one of the reply's first beat
  logic [31:0] stamp_now;
  int          stamp_at;

  function automatic void put_ip(ref bytes_t r, input int at, input logic [31:0] value);
    for (int i = 0; i < 4; i++) r[at+i] = value[8*(3-i)+:8];
  endfunction

  // Option walk of the echo reply rule. A single complete source route is
  // reversed in place, the first Record Route and Timestamp are updated,
  // and every other option byte becomes No Operation, or 0 when nothing is
  // returned. Returns 1 when the request is not answered.
  function automatic logic reply_options(input bytes_t q, input int e, input int h, ref bytes_t r);
    int          b;
    int          where;
    int          routes;
    int          record_at;
    int          time_at;
    int          size;
    int          pointer;
    int          count;
    logic        bad;
    logic        usable;
    logic        drop;
    logic [31:0] source;
    logic [31:0] hops      [$];
    b         = 20;
    where     = 0;
    routes    = 0;
    record_at = -1;
    time_at   = -1;
    bad       = 1'b0;
    drop      = 1'b0;
    stamp_at  = -1;
    while (b < h) begin
      int m;
      if (q[e+b] == 8'd0) break;
      if (q[e+b] == 8'd1) begin
        b++;
        continue;
      end
      if (b + 1 >= h) begin
        bad = 1'b1;
        break;
      end
      m = int'(q[e+b+1]);
      if (m < 2 || b + m > h) begin
        bad = 1'b1;
        break;
      end
      if (q[e+b] == 8'd131 || q[e+b] == 8'd137) begin
        routes++;
        where = b;
      end
      if (q[e+b] == 8'd7 && record_at < 0) record_at = b;
      if (q[e+b] == 8'd68 && time_at < 0) time_at = b;
      b += m;
    end
    source = {q[e+12], q[e+13], q[e+14], q[e+15]};
    put_ip(r, e + 16, source);
    if (bad) begin
      for (int i = 20; i < h; i++) r[e+i] = 8'h00;
      return 1'b0;
    end
    size    = (routes == 1) ? int'(q[e+where+1]) : 0;
    pointer = (routes == 1 && size >= 3) ? int'(q[e+where+2]) : 0;
    usable  = routes == 1 && size >= 3 && (size - 3) % 4 == 0 && pointer == size + 1;
    if (routes == 1 && size >= 3 && pointer >= 4 && pointer <= size) drop = 1'b1;
    for (int i = 20; i < h; i++) begin
      r[e+i] = (usable || record_at >= 0 || time_at >= 0) ? 8'h01 : 8'h00;
    end

    // Source route
    if (usable) begin
      count = (size - 3) / 4;
      for (int k = 0; k < count; k++) begin
        hops.push_back({q[e+where+3+4*k], q[e+where+4+4*k], q[e+where+5+4*k], q[e+where+6+4*k]});
      end
      r[e+where]   = q[e+where];
      r[e+where+1] = 8'(size);
      r[e+where+2] = 8'd4;
      // Return route Rn ... R1, S: Rn is the destination, the rest the option
      hops.push_front(source);
      put_ip(r, e + 16, hops[count]);
      for (int k = 0; k < count; k++) put_ip(r, e + where + 3 + 4 * k, hops[count-1-k]);
      routes_reversed++;
    end

    // Record Route
    if (record_at >= 0) begin
      int m;
      int p;
      m = int'(q[e+record_at+1]);
      for (int i = 0; i < m; i++) r[e+record_at+i] = q[e+record_at+i];
      if (m >= 3) begin
        p = int'(q[e+record_at+2]);
        if (p >= 4 && p + 3 <= m) begin
          put_ip(r, e + record_at + p - 1, LOCAL_IP);
          r[e+record_at+2] = 8'(p + 4);
          records_added++;
        end else if (p >= 4 && p <= m) begin
          drop = 1'b1;
        end
      end
    end

    // Timestamp
    if (time_at >= 0) begin
      int         m;
      int         p;
      int         flag;
      int         over;
      int         entry;
      logic [7:0] flags;
      m = int'(q[e+time_at+1]);
      for (int i = 0; i < m; i++) r[e+time_at+i] = q[e+time_at+i];
      if (m >= 4) begin
        p     = int'(q[e+time_at+2]);
        flags = q[e+time_at+3];
        flag  = int'(flags[3:0]);
        over  = int'(flags[7:4]);
        entry = (flag == 0) ? 4 : 8;
        if (p >= 5 && (flag == 0 || flag == 1 || flag == 3)) begin
          if (p > m) begin
            if (over < 15) r[e+time_at+3] = flags + 8'h10;
            else drop = 1'b1;
          end else if (p + entry - 1 > m) begin
            drop = 1'b1;
          end else if (flag == 0) begin
            put_ip(r, e + time_at + p - 1, stamp_now);
            stamp_at = e + time_at + p - 1;
            r[e+time_at+2] = 8'(p + 4);
          end else if (flag == 1 || {q[e+time_at+p-1], q[e+time_at+p], q[e+time_at+p+1],
                                      q[e+time_at+p+2]} == LOCAL_IP) begin
            if (flag == 1) put_ip(r, e + time_at + p - 1, LOCAL_IP);
            put_ip(r, e + time_at + p + 3, stamp_now);
            stamp_at = e + time_at + p + 3;
            r[e+time_at+2] = 8'(p + 8);
          end
        end
      end
    end
    if (drop) stamp_at = -1;
    else if (stamp_at >= 0) stamps_added++;
    return drop;
  endfunction

  // An empty reply is a request that is not answered
  function automatic bytes_t icmp_reply(input bytes_t q);
    bytes_t        r;
    bytes_t        none;
    int            e;
    int            h;
    int            total;
    logic   [15:0] sum;
    r     = q;
    e     = l2_len(q);
    h     = 4 * int'(q[e][3:0]);
    total = {q[e+2], q[e+3]};
    for (int i = 0; i < 6; i++) begin
      r[i]   = q[6+i];
      r[6+i] = LOCAL_MAC[8*(5-i)+:8];
    end
    r[e+8] = 8'd64;
    for (int i = 0; i < 4; i++) r[e+12+i] = q[e+16+i];
    if (reply_options(q, e, h, r)) return none;
    r[e+10]  = 8'h00;
    r[e+11]  = 8'h00;
    sum      = csum(r, e, h);
    r[e+10]  = sum[15:8];
    r[e+11]  = sum[7:0];
    r[e+h]   = 8'h00;
    r[e+h+2] = 8'h00;
    r[e+h+3] = 8'h00;
    sum      = csum(r, e + h, total - h);
    r[e+h+2] = sum[15:8];
    r[e+h+3] = sum[7:0];
    return r;
  endfunction

  // ===========================================================================
  // Receive driver
  // ===========================================================================

  task automatic send(input bytes_t b, input logic error);
    int beats;
    beats = (b.size() + 7) / 8;
    for (int k = 0; k < beats; k++) begin
      @(negedge clk);
      ctl_rx_valid      = 1'b1;
      ctl_rx_beat       = '0;
      ctl_rx_beat.first = (k == 0);
      ctl_rx_beat.last  = (k == beats - 1);
      ctl_rx_beat.error = error && (k == beats - 1);
      for (int l = 0; l < 8; l++) begin
        if (8 * k + l < b.size()) begin
          ctl_rx_beat.data[8*l+:8] = b[8*k+l];
          ctl_rx_beat.keep[l]      = 1'b1;
        end else begin
          ctl_rx_beat.data[8*l+:8] = 8'($urandom);
        end
      end
    end
    @(negedge clk);
    ctl_rx_valid = 1'b0;
    ctl_rx_beat  = 'x;
    repeat (2) @(negedge clk);
  endtask

  // ===========================================================================
  // Scheduler model and reply checker
  // ===========================================================================

  bytes_t   requests_q     [$];
  tmb_txd_t request_desc_q [$];
  longint   request_cycle_q[$];
  longint   cycle;

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // Timer ticks of 10 cycles, stopped while echo replies are checked exactly
  int   tick_phase;
  logic ticking;

  always @(posedge clk) begin
    if (!ticking) begin
      tick_phase <= 0;
    end else if (tick_phase == 9) begin
      tick_phase <= 0;
      ts_now     <= ts_now + 1;
    end else begin
      tick_phase <= tick_phase + 1;
    end
  end

  // A frame sent by the block with opcode 1 from the local MAC is a request
  function automatic logic is_own_request(input bytes_t b);
    if (b.size() < 42) return 1'b0;
    return ({b[12], b[13]} == ETH_ARP) && ({b[20], b[21]} == 16'h0001) &&
        ({b[6], b[7], b[8], b[9], b[10], b[11]} == LOCAL_MAC);
  endfunction

  bytes_t        expect_q          [$];
  logic          expect_arp        [$];
  int            expect_stamp_at_q [$];
  logic   [31:0] expect_stamp_low_q[$];
  logic   [31:0] first_beat_ts;
  bytes_t        got;
  logic          in_frame;
  logic          hold;
  int            ready_percent;
  int            replies;
  int            stat_arp;
  int            stat_icmp;
  int            stat_drop;
  int            stat_unanswered;
  logic   [15:0] end_history;

  // A timestamp may be any tick count from the request to the reply's first
  // beat. The expected header takes the one seen, and its checksum again.
  task automatic check_stamp(ref bytes_t e, input bytes_t r, input int at, input logic [31:0] low);
    logic [31:0] value;
    int          l2;
    int          h;
    logic [15:0] sum;
    if (at < 0) return;
    if (r.size() < at + 4) fail("reply too short for its timestamp");
    value = {r[at], r[at+1], r[at+2], r[at+3]};
    if (!value[31]) fail("timestamp without its high-order bit");
    if (31'(value[30:0] - low[30:0]) > 31'(first_beat_ts[30:0] - low[30:0])) begin
      fail($sformatf("timestamp %08x outside ticks %08x to %08x", value, low, first_beat_ts));
    end
    for (int i = 0; i < 4; i++) e[at+i] = r[at+i];
    l2 = l2_len(e);
    h = 4 * int'(e[l2][3:0]);
    e[l2+10] = 8'h00;
    e[l2+11] = 8'h00;
    sum = csum(e, l2, h);
    e[l2+10] = sum[15:8];
    e[l2+11] = sum[7:0];
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arp_ready <= 1'b0;
      in_frame  <= 1'b0;
    end else begin
      logic stay;
      stay = (arp_valid && arp_ready && !arp_beat.last) ||
          (in_frame && !(arp_valid && arp_ready && arp_beat.last));
      in_frame  <= stay;
      arp_ready <= stay || (!hold && (($urandom % 100) < ready_percent));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (stat_out[ST_ARP_REPLIES]) stat_arp++;
      if (stat_out[ST_ICMP_REPLIES]) stat_icmp++;
      if (stat_out[ST_RX_CTL_DROP]) stat_drop++;
      // An unanswered request is counted in the 13th cycle after its last beat
      if (stat_out[ST_ICMP_UNANSWERED]) begin
        stat_unanswered++;
        if (!end_history[12]) fail("ST_ICMP_UNANSWERED not 13 cycles after a last beat");
      end
      end_history <= {end_history[14:0], ctl_rx_valid && ctl_rx_beat.last && !ctl_rx_beat.error};
    end else begin
      end_history <= '0;
    end
    if (rst_n && arp_valid && arp_ready) begin
      if (arp_beat.first != (got.size() == 0)) fail("first flag on the wrong beat");
      if (arp_beat.first) first_beat_ts = ts_now;
      for (int l = 0; l < 8; l++) if (arp_beat.keep[l]) got.push_back(arp_beat.data[8*l+:8]);
      if (arp_beat.last && is_own_request(got)) begin
        requests_q.push_back(got);
        $display("cycle %0d request for %02x%02x%02x%02x", cycle, got[38], got[39], got[40],
                 got[41]);
        request_desc_q.push_back(arp_desc);
        request_cycle_q.push_back(cycle);
        got.delete();
      end else if (arp_beat.last) begin
        bytes_t e;
        if (expect_q.size() == 0) fail("reply without a request");
        e = expect_q.pop_front();
        void'(expect_arp.pop_front());
        check_stamp(e, got, expect_stamp_at_q.pop_front(), expect_stamp_low_q.pop_front());
        if (got.size() != e.size())
          fail($sformatf("reply %0d bytes, expected %0d", got.size(), e.size()));
        for (int i = 0; i < e.size() && i < got.size(); i++) begin
          if (got[i] != e[i])
            $display(
                "byte %0d: got %02x, expected %02x (L2 header %0d)", i, got[i], e[i], l2_len(e)
            );
        end
        for (int i = 0; i < e.size(); i++) begin
          if (got[i] != e[i])
            fail($sformatf("reply byte %0d is %02x, expected %02x", i, got[i], e[i]));
        end
        if (int'(arp_desc.len) != e.size()) fail("desc.len");
        if (arp_desc.prio != glb_cfg.urgency[glb_cfg.ctrl_urgency]) fail("desc.prio");
        if (arp_desc.dscp_en != glb_cfg.dscp_en) fail("desc.dscp_en");
        if (arp_desc.tag_mode != TAG_NONE) fail("desc.tag_mode");
        if (arp_desc.spec || arp_beat.spec || arp_beat.patch_en != '0) fail("spec fields set");
        replies++;
        got.delete();
      end
    end
  end

  int exp_unanswered;

  task automatic expect_reply(input bytes_t q, input logic is_arp);
    bytes_t r;
    stamp_now = {1'b1, ts_now[30:0]};
    stamp_at  = -1;
    r         = is_arp ? arp_reply(q) : icmp_reply(q);
    if (r.size() == 0) begin
      exp_unanswered++;
      return;
    end
    expect_q.push_back(r);
    expect_arp.push_back(is_arp);
    expect_stamp_at_q.push_back(stamp_at);
    expect_stamp_low_q.push_back(ts_now);
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (expect_q.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > 5000) fail("expected reply missing");
    end
    repeat (4) @(negedge clk);
  endtask

  // Offer latency of a reply with nothing ahead of it, from the cycle of the
  // request's last beat on ctl_rx
  localparam int REPLY_LATENCY = 16;
  longint last_rx_cycle;
  logic   arp_valid_seen;
  logic   latency_check;
  int     latency_max;
  int     latency_count;

  always @(posedge clk) begin
    arp_valid_seen <= rst_n && arp_valid;
    if (ctl_rx_valid && ctl_rx_beat.last) last_rx_cycle <= cycle;
    if (rst_n && latency_check && arp_valid && !arp_valid_seen) begin
      if (cycle - last_rx_cycle > REPLY_LATENCY) begin
        fail($sformatf("reply offered %0d cycles after its request", cycle - last_rx_cycle));
      end
      if (int'(cycle - last_rx_cycle) > latency_max) latency_max = int'(cycle - last_rx_cycle);
      latency_count++;
    end
  end

  function automatic bytes_t random_request(output logic is_arp, input logic plain = 1'b0);
    int tags;
    tags   = $urandom % 3;
    is_arp = ($urandom % 2) == 1;
    if (is_arp) return arp_request(tags, {16'h0A0C, 32'($urandom)}, $urandom, LOCAL_IP);
    return icmp_request(
        tags,
        {
          16'h0A0C, 32'($urandom)
        },
        $urandom,
        LOCAL_IP,
        int'($urandom % 600),
        (plain || ($urandom % 2) == 1) ? 5 : 6 + int'($urandom % 10)
    );
  endfunction


  // ===========================================================================
  // ARP resolution
  // ===========================================================================

  localparam logic [31:0] IP_A = 32'h0A00_0009;
  localparam logic [31:0] IP_B = 32'h0A00_000B;
  localparam logic [31:0] IP_C = 32'hC0A8_0101;
  localparam logic [31:0] IP_D = 32'hC0A8_0102;
  localparam logic [31:0] IP_E = 32'hC0A8_0103;

  tmb_arp_event_t events_q     [$];
  longint         event_cycle_q[$];
  longint         result_cycle;

  always @(posedge clk) begin
    if (rst_n && event_valid) begin
      events_q.push_back(entry_event);
      event_cycle_q.push_back(cycle);
      $display("cycle %0d event %s entry %0d", cycle, entry_event.kind.name(), entry_event.entry);
    end
  end

  // Request frame of interface section 11.3.6
  function automatic bytes_t own_request(input logic [31:0] ip);
    bytes_t b;
    put(b, 64'hFFFF_FFFF_FFFF, 6);
    put(b, 64'(LOCAL_MAC), 6);
    put(b, 64'(ETH_ARP), 2);
    put(b, 64'h0001_0800_0604_0001, 8);
    put(b, 64'(LOCAL_MAC), 6);
    put(b, 64'(LOCAL_IP), 4);
    put(b, 64'h0, 6);
    put(b, 64'(ip), 4);
    pad(b);
    return b;
  endfunction

  // Answer from the next hop with the tag stack given as TPID and TCI pairs
  function automatic bytes_t arp_answer_stack(input int tags, input logic [15:0] tpid0,
                                              input logic [15:0] tci0, input logic [15:0] tpid1,
                                              input logic [15:0] tci1, input logic [31:0] ip,
                                              input logic [47:0] mac, input logic [15:0] op);
    bytes_t b;
    put(b, (op == 16'd1) ? 64'hFFFF_FFFF_FFFF : 64'(LOCAL_MAC), 6);
    put(b, 64'(mac), 6);
    if (tags >= 1) put(b, {32'h0, tpid0, tci0}, 4);
    if (tags >= 2) put(b, {32'h0, tpid1, tci1}, 4);
    put(b, 64'(ETH_ARP), 2);
    put(b, 64'h0001_0800_0604_0000 | 64'(op), 8);
    put(b, 64'(mac), 6);
    put(b, 64'(ip), 4);
    put(b, (op == 16'd1) ? 64'h0 : 64'(LOCAL_MAC), 6);
    put(b, 64'(LOCAL_IP), 4);
    pad(b);
    return b;
  endfunction

  // Answer on the VLAN of a session, with random PCP and DEI
  function automatic bytes_t arp_answer_on(input tmb_arp_tags_t vlan, input logic [31:0] ip,
                                           input logic [47:0] mac, input logic [15:0] op);
    logic [15:0] tci_c;
    logic [15:0] tci_s;
    tci_c = {4'($urandom), vlan.vid};
    tci_s = {4'($urandom), vlan.svid};
    case (vlan.tag_mode)
      TAG_CTAG: return arp_answer_stack(1, ETH_CTAG, tci_c, 16'h0, 16'h0, ip, mac, op);
      TAG_STAG: return arp_answer_stack(2, ETH_STAG, tci_s, ETH_CTAG, tci_c, ip, mac, op);
      default:  return arp_answer_stack(0, 16'h0, 16'h0, 16'h0, 16'h0, ip, mac, op);
    endcase
  endfunction

  function automatic bytes_t arp_answer(input logic [31:0] ip, input logic [47:0] mac,
                                        input logic [15:0] op);
    return arp_answer_stack(0, 16'h0, 16'h0, 16'h0, 16'h0, ip, mac, op);
  endfunction

  longint lookup_cycle;

  task automatic do_lookup(input int session, input logic [31:0] ip, input tmb_arp_tags_t tags,
                           output tmb_arp_result_t got_result);
    int waited;
    @(negedge clk);
    lookup_valid   = 1'b1;
    lookup.session = SESSION_W'(session);
    lookup.ip      = ip;
    lookup.tags    = tags;
    while (!lookup_ready) @(negedge clk);
    lookup_cycle = cycle;
    @(negedge clk);
    lookup_valid = 1'b0;
    waited       = 0;
    while (!result_valid) begin
      @(negedge clk);
      if (++waited > 50) fail("lookup result missing");
    end
    got_result   = result;
    result_cycle = cycle;
    if (int'(result.session) != session) fail("lookup result for another session");
  endtask

  task automatic wait_requests(input int count, input int limit);
    int waited;
    waited = 0;
    while (requests_q.size() < count) begin
      @(negedge clk);
      if (++waited > limit)
        fail($sformatf(
             "%0d ARP requests expected, %0d seen (cycle %0d, %0d events)",
             count,
             requests_q.size(),
             cycle,
             events_q.size()
             ));
    end
  endtask

  task automatic check_request(input logic [31:0] ip, input tmb_arp_tags_t tags);
    bytes_t   e;
    bytes_t   r;
    tmb_txd_t d;
    e = own_request(ip);
    r = requests_q.pop_front();
    d = request_desc_q.pop_front();
    if (r.size() != e.size()) fail($sformatf("request %0d bytes", r.size()));
    for (int i = 0; i < e.size(); i++) begin
      if (r[i] != e[i]) fail($sformatf("request byte %0d is %02x, expected %02x", i, r[i], e[i]));
    end
    if (int'(d.len) != 60) fail("request desc.len");
    if (d.prio != glb_cfg.urgency[glb_cfg.ctrl_urgency]) fail("request desc.prio");
    if (d.dscp_en != glb_cfg.dscp_en) fail("request desc.dscp_en");
    if (d.tag_mode != tags.tag_mode || d.vid != tags.vid || d.svid != tags.svid) begin
      fail("request tags");
    end
  endtask

  task automatic wait_event(input tmb_arp_event_e kind, input int entry, input int limit);
    int waited;
    waited = 0;
    while (events_q.size() == 0) begin
      @(negedge clk);
      if (++waited > limit) fail($sformatf("event %s of entry %0d missing", kind.name(), entry));
    end
    if (events_q[0].kind != kind || int'(events_q[0].entry) != entry) begin
      fail($sformatf(
           "event %s of entry %0d, expected %s of %0d",
           events_q[0].kind.name(),
           events_q[0].entry,
           kind.name(),
           entry
           ));
    end
    void'(events_q.pop_front());
    void'(event_cycle_q.pop_front());
  endtask


  // Events of other entries may come first when ages meet
  task automatic wait_event_of(input tmb_arp_event_e kind, input int entry, input int limit);
    int waited;
    waited = 0;
    forever begin
      for (int i = 0; i < events_q.size(); i++) begin
        if (int'(events_q[i].entry) == entry) begin
          if (events_q[i].kind != kind) begin
            fail($sformatf(
                 "event %s of entry %0d, expected %s", events_q[i].kind.name(), entry, kind.name()
                 ));
          end
          events_q.delete(i);
          event_cycle_q.delete(i);
          return;
        end
      end
      @(negedge clk);
      if (++waited > limit) fail($sformatf("event %s of entry %0d missing", kind.name(), entry));
    end
  endtask

  // ===========================================================================
  // Source route cases
  // ===========================================================================

  function automatic void add(ref bytes_t b, input bytes_t piece);
    foreach (piece[i]) b.push_back(piece[i]);
  endfunction

  function automatic void add_address(ref bytes_t b);
    put(b, {32'd0, 8'h0A, 8'($urandom % 200 + 1), 16'($urandom)}, 4);
  endfunction

  // Source route with its pointer, or complete when pointer is -1
  function automatic bytes_t route(input logic [7:0] kind, input int count, input int pointer = -1);
    bytes_t b;
    b.push_back(kind);
    b.push_back(8'(3 + 4 * count));
    b.push_back(8'((pointer < 0) ? 4 + 4 * count : pointer));
    for (int k = 0; k < count; k++) add_address(b);
    return b;
  endfunction

  function automatic bytes_t record(input int slots, input int used);
    bytes_t b;
    b.push_back(8'd7);
    b.push_back(8'(3 + 4 * slots));
    b.push_back(8'(4 + 4 * used));
    for (int k = 0; k < slots; k++) begin
      if (k < used) add_address(b);
      else put(b, 64'h0, 4);
    end
    return b;
  endfunction

  function automatic bytes_t timestamp(input int slots, input int used);
    bytes_t b;
    b.push_back(8'd68);
    b.push_back(8'(4 + 4 * slots));
    b.push_back(8'(5 + 4 * used));
    b.push_back(8'h00);
    for (int k = 0; k < slots; k++) put(b, (k < used) ? 64'($urandom) : 64'h0, 4);
    return b;
  endfunction

  // Option of any length and pointer, data bytes random
  function automatic bytes_t option_of(input logic [7:0] kind, input int size, input int pointer);
    bytes_t b;
    b.push_back(kind);
    b.push_back(8'(size));
    if (size >= 3) b.push_back(8'(pointer));
    while (b.size() < size) b.push_back(8'($urandom));
    return b;
  endfunction

  // Timestamp with flag, overflow count and pointer, LOCAL_IP placed at the
  // pointer when listed
  function automatic bytes_t stamp_option(input int flag, input int over, input int size,
                                          input int pointer, input logic listed = 1'b0);
    bytes_t b;
    b = option_of(8'd68, size, pointer);
    if (size >= 4) b[3] = 8'({4'(over), 4'(flag)});
    if (listed && pointer + 2 < size) begin
      for (int i = 0; i < 4; i++) b[pointer-1+i] = LOCAL_IP[8*(3-i)+:8];
    end
    return b;
  endfunction

  // Pad to a multiple of 4 with the given byte
  function automatic bytes_t padded(input bytes_t b, input logic [7:0] fill);
    while (b.size() % 4 != 0) b.push_back(fill);
    return b;
  endfunction

  function automatic bytes_t bytes_of(input int n, input logic [7:0] value);
    bytes_t b;
    for (int i = 0; i < n; i++) b.push_back(value);
    return b;
  endfunction

  // Random pieces, cut or filled to the length, so cut options and odd
  // pointers come up as well as well-formed lists
  function automatic bytes_t random_options(input int length);
    bytes_t b;
    // Half the lists hold one route that fits, between NOPs and other options
    if ($urandom % 2 == 0) begin
      int room;
      if ($urandom % 2 == 0) add(b, bytes_of($urandom % 4, 8'd1));
      if ($urandom % 3 == 0 && length - b.size() >= 11) add(b, record(1 + $urandom % 2, 0));
      room = (length - int'(b.size()) - 3) / 4;
      if (room >= 0) begin
        add(b, route(
            ($urandom % 2 == 1) ? 8'd131 : 8'd137,
            int'($urandom % (room + 1)),
            ($urandom % 5 != 0) ? -1 : 4 + 4 * int'($urandom % (room + 1))
            ));
      end
    end
    while (b.size() < length) begin
      int pick;
      pick = $urandom % 100;
      if (pick < 25) b.push_back(8'd1);
      else if (pick < 30) b.push_back(8'd0);
      else if (pick < 40) add(b, record($urandom % 4 + 1, $urandom % 3));
      else if (pick < 44) add(b, timestamp($urandom % 3 + 1, $urandom % 2));
      else if (pick < 48) begin
        int flag;
        int size;
        flag = $urandom % 4;
        size = 4 + 4 * ($urandom % 5);
        add(b, stamp_option(
            flag,
            ($urandom % 3 == 0) ? 15 : int'($urandom % 15),
            size,
            5 + 4 * int'($urandom % ((size - 4) / 4 + 2)),
            ($urandom % 2) == 1
            ));
      end else if (pick < 85) begin
        int count;
        count = $urandom % 10;
        add(b, route(
            ($urandom % 2 == 1) ? 8'd131 : 8'd137,
            count,
            ($urandom % 4 != 0) ? -1 : 4 + 4 * ($urandom % (count + 2))
            ));
      end else if (pick < 92) begin
        b.push_back(8'($urandom % 256));
        b.push_back(8'($urandom % 8));
      end else begin
        b.push_back(8'($urandom % 256));
      end
    end
    while (b.size() > length) void'(b.pop_back());
    return b;
  endfunction

  // Two frames with no idle cycle between them
  task automatic send_pair(input bytes_t a, input bytes_t b);
    bytes_t frames[2];
    frames[0] = a;
    frames[1] = b;
    for (int f = 0; f < 2; f++) begin
      int beats;
      beats = (frames[f].size() + 7) / 8;
      for (int k = 0; k < beats; k++) begin
        @(negedge clk);
        ctl_rx_valid      = 1'b1;
        ctl_rx_beat       = '0;
        ctl_rx_beat.first = (k == 0);
        ctl_rx_beat.last  = (k == beats - 1);
        for (int l = 0; l < 8; l++) begin
          if (8 * k + l < frames[f].size()) begin
            ctl_rx_beat.data[8*l+:8] = frames[f][8*k+l];
            ctl_rx_beat.keep[l]      = 1'b1;
          end
        end
      end
    end
    @(negedge clk);
    ctl_rx_valid = 1'b0;
    ctl_rx_beat  = 'x;
    repeat (2) @(negedge clk);
  endtask

  // A frame followed at once by one-beat frames, which end while the route
  // of the first is still being formed
  task automatic send_with_runts(input bytes_t a, input int runts);
    int beats;
    beats = (a.size() + 7) / 8;
    for (int k = 0; k < beats + runts; k++) begin
      @(negedge clk);
      ctl_rx_valid      = 1'b1;
      ctl_rx_beat       = '0;
      ctl_rx_beat.first = (k == 0) || (k >= beats);
      ctl_rx_beat.last  = (k >= beats - 1);
      ctl_rx_beat.keep  = 8'hFF;
      for (int l = 0; l < 8; l++) begin
        ctl_rx_beat.data[8*l+:8] = (k < beats && 8 * k + l < a.size()) ? a[8*k+l] : 8'($urandom);
        if (k == beats - 1 && 8 * k + l >= a.size()) ctl_rx_beat.keep[l] = 1'b0;
      end
    end
    @(negedge clk);
    ctl_rx_valid = 1'b0;
    ctl_rx_beat  = 'x;
    repeat (2) @(negedge clk);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int exp_arp;
  int exp_icmp;
  int exp_drop;

  localparam logic [7:0] ROUTE_KINDS[2] = '{8'd131, 8'd137};
  localparam int ROUTE_COUNTS[4] = '{0, 1, 2, 9};
  logic [7:0] route_kinds[2] = ROUTE_KINDS;
  int route_counts[4] = ROUTE_COUNTS;

  initial begin
    bytes_t q;
    logic   is_arp;
    glb_cfg              = '0;
    glb_cfg.local_mac    = LOCAL_MAC;
    glb_cfg.local_ip     = LOCAL_IP;
    glb_cfg.ctrl_urgency = 3'd5;
    for (int u = 0; u < 8; u++) glb_cfg.urgency[u] = '{pcp: 3'(u + 2), dei: u[0], dscp: 6'(9 * u + 4)};
    ctl_rx_valid         = 1'b0;
    ctl_rx_beat          = 'x;
    lookup_valid         = 1'b0;
    ts_now               = 32'h1234_5678;
    tick_phase           = 0;
    ticking              = 1'b0;
    latency_check        = 1'b0;
    lookup               = '0;
    entry_in_use         = '0;
    hold                 = 1'b0;
    ready_percent        = 40;
    rst_n                = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // One at a time, every kind, length and tag count
    latency_check = 1'b1;
    for (int n = 0; n < 200; n++) begin
      q = random_request(is_arp);
      expect_reply(q, is_arp);
      if (is_arp) exp_arp++;
      else exp_icmp++;
      send(q, 1'b0);
      drain();
    end
    drain();
    latency_check = 1'b0;
    $display("single requests: %0d replies, offered at most %0d cycles after the last beat",
             replies, latency_max);

    // Largest echo, and back-to-back requests with two slots
    for (int n = 0; n < 20; n++) begin
      q = icmp_request(n % 3, 48'h0A0C_0000_0001, $urandom, LOCAL_IP, 1472 - 8 * (n % 3));
      expect_reply(q, 1'b0);
      exp_icmp++;
      send(q, 1'b0);
      drain();
    end
    $display("full-size echoes: %0d replies", replies);

    // Every IHL with every tag count, shortest and longer echo data, and the
    // reply's IP header checksum checked over the whole header here as well
    for (int ihl = 5; ihl <= 15; ihl++) begin
      for (int tags = 0; tags < 3; tags++) begin
        for (int n = 0; n < 4; n++) begin
          bytes_t r;
          int     e;
          q = icmp_request(
              tags,
              48'h0A0C_0000_0008,
              $urandom,
              LOCAL_IP,
              (n == 0) ? 0 : int'($urandom % 100) + 8 * n,
              ihl
          );
          r = icmp_reply(q);
          if (r.size() != 0) begin
            e = l2_len(r);
            if (csum(r, e, 4 * ihl) != 16'h0000) begin
              fail("expected reply has a bad IP header checksum");
            end
            if (csum(r, e + 4 * ihl, {r[e+2], r[e+3]} - 4 * ihl) != 16'h0000) begin
              fail("expected reply has a bad ICMP checksum");
            end
          end
          expect_reply(q, 1'b0);
          exp_icmp++;
          send(q, 1'b0);
          drain();
        end
      end
    end
    $display("echoes with IP options: %0d replies", replies);

    // An ICMP header cut off by the end of the frame gets no reply
    for (int ihl = 12; ihl <= 15; ihl++) begin
      q = icmp_request(2, 48'h0A0C_0000_0009, $urandom, LOCAL_IP, 0, ihl);
      while (q.size() > 22 + 4 * ihl + 1) void'(q.pop_back());
      while (q.size() < 60) q.push_back(8'h00);
      if (q.size() > 22 + 4 * ihl + 1) continue;
      send(q, 1'b0);
    end
    drain();
    if (replies != exp_arp + exp_icmp - exp_unanswered) fail("reply to an echo request cut short");

    // Source routes: counts 0, 1, 2 and 9 of both kinds, with NOPs, Record
    // Route and Timestamp around them, every tag count
    begin
      bytes_t cases           [$];
      int     reversed_before;
      reversed_before = routes_reversed;
      foreach (route_kinds[k]) begin
        foreach (route_counts[c]) begin
          cases.push_back(padded(route(route_kinds[k], route_counts[c]), 8'd0));
          cases.push_back(padded(route(route_kinds[k], route_counts[c]), 8'd1));
        end
        cases.push_back(padded({bytes_of(3, 8'd1), route(route_kinds[k], 2)}, 8'd0));
        cases.push_back(padded({record(2, 1), route(route_kinds[k], 2)}, 8'd0));
        cases.push_back(padded({route(route_kinds[k], 1), timestamp(2, 1)}, 8'd1));
        cases.push_back(
            padded(
            {record(1, 0), bytes_of(1, 8'd1), route(route_kinds[k], 3), timestamp(1, 0)}, 8'd0));
        cases.push_back(padded({route(route_kinds[k], 2), bytes_of(1, 8'd0), route(8'd131, 1)}, 8'd0
                        ));
        cases.push_back(padded({route(route_kinds[k], 8), bytes_of(1, 8'd1)}, 8'd1));
      end
      foreach (cases[i]) begin
        for (int tags = 0; tags < 3; tags++) begin
          q = icmp_frame(
              tags,
              48'h0A0C_0000_0010,
              $urandom,
              LOCAL_IP,
              (tags == 1) ? 0 : int'($urandom % 80),
              cases[i]
          );
          expect_reply(q, 1'b0);
          exp_icmp++;
          send(q, 1'b0);
          drain();
        end
      end
      if (routes_reversed - reversed_before != 3 * cases.size()) begin
        fail("a route case was not reversible");
      end
      $display("source routes: %0d replies with a reversed route",
               routes_reversed - reversed_before);
    end

    // Requests answered without a route: incomplete, malformed, two routes,
    // a route after End of Option List
    begin
      bytes_t cases           [$];
      int     reversed_before;
      reversed_before = routes_reversed;
      cases.push_back(padded(route(8'd131, 2, 4), 8'd0));
      cases.push_back(padded(route(8'd137, 2, 8), 8'd0));
      cases.push_back(padded(route(8'd131, 2, 11), 8'd0));
      cases.push_back(padded(route(8'd131, 9, 36), 8'd0));
      cases.push_back(padded(route(8'd131, 1, 5), 8'd0));
      cases.push_back(padded(route(8'd137, 1, 0), 8'd0));
      cases.push_back(padded(route(8'd131, 1, 13), 8'd0));
      cases.push_back(padded({route(8'd131, 1), 8'd7, 8'd1}, 8'd0));
      cases.push_back(padded({route(8'd131, 1), 8'd68, 8'd0}, 8'd0));
      cases.push_back({8'd131, 8'd2, 8'd1, 8'd1});
      cases.push_back({8'd131, 8'd5, 8'd6, 8'd10, 8'd0, 8'd1, 8'd1, 8'd0});
      cases.push_back(padded({route(8'd131, 1), 8'd7, 8'd20, 8'd4}, 8'd0));
      cases.push_back({route(8'd137, 1), 8'd7});
      cases.push_back(padded({route(8'd131, 1), route(8'd137, 1)}, 8'd0));
      cases.push_back(padded({route(8'd137, 2), route(8'd137, 1)}, 8'd1));
      cases.push_back(padded({bytes_of(1, 8'd0), route(8'd131, 2)}, 8'd0));
      cases.push_back({8'd1, 8'd1, 8'd131, 8'd40, bytes_of(4, 8'd0)});
      foreach (cases[i]) begin
        if (cases[i].size() % 4 != 0 || cases[i].size() > 40) fail("bad option case");
        for (int tags = 0; tags < 3; tags++) begin
          q = icmp_frame(tags, 48'h0A0C_0000_0011, $urandom, LOCAL_IP, int'($urandom % 40),
                         cases[i]);
          expect_reply(q, 1'b0);
          exp_icmp++;
          send(q, 1'b0);
          drain();
        end
      end
      if (routes_reversed != reversed_before) fail("a route was reversed in a case without one");
      $display("requests without a usable route checked");
    end

    // Record Route and Timestamp: room, full, bad pointers, part of an
    // entry, the overflow count, every flag, together with routes
    begin
      bytes_t cases             [$];
      int     records_before;
      int     stamps_before;
      int     unanswered_before;
      records_before    = records_added;
      stamps_before     = stamps_added;
      unanswered_before = exp_unanswered;
      cases.push_back(padded(record(1, 0), 8'd0));
      cases.push_back(padded(record(2, 1), 8'd1));
      cases.push_back(padded(record(9, 8), 8'd0));
      cases.push_back(padded(record(9, 9), 8'd0));
      cases.push_back(padded(option_of(8'd7, 7, 3), 8'd0));
      cases.push_back(padded(option_of(8'd7, 7, 6), 8'd0));
      cases.push_back(padded(option_of(8'd7, 8, 8), 8'd0));
      cases.push_back(padded(option_of(8'd7, 9, 5), 8'd1));
      cases.push_back(padded(option_of(8'd7, 2, 0), 8'd1));
      cases.push_back(padded(stamp_option(0, 0, 12, 5), 8'd0));
      cases.push_back(padded(stamp_option(0, 3, 12, 9), 8'd0));
      cases.push_back(padded(stamp_option(0, 0, 12, 13), 8'd0));
      cases.push_back(padded(stamp_option(0, 14, 12, 13), 8'd0));
      cases.push_back(padded(stamp_option(0, 15, 12, 13), 8'd0));
      cases.push_back(padded(stamp_option(0, 0, 12, 11), 8'd0));
      cases.push_back(padded(stamp_option(0, 0, 40, 37), 8'd0));
      cases.push_back(padded(stamp_option(1, 0, 20, 5), 8'd0));
      cases.push_back(padded(stamp_option(1, 2, 20, 13), 8'd1));
      cases.push_back(padded(stamp_option(1, 2, 20, 21), 8'd1));
      cases.push_back(padded(stamp_option(1, 0, 20, 17), 8'd0));
      cases.push_back(padded(stamp_option(3, 0, 20, 5, 1'b1), 8'd0));
      cases.push_back(padded(stamp_option(3, 0, 20, 13, 1'b0), 8'd0));
      cases.push_back(padded(stamp_option(3, 0, 20, 13, 1'b1), 8'd0));
      cases.push_back(padded(stamp_option(3, 15, 20, 21), 8'd0));
      cases.push_back(padded(stamp_option(2, 0, 12, 5), 8'd0));
      cases.push_back(padded(stamp_option(0, 0, 12, 4), 8'd0));
      cases.push_back(padded(option_of(8'd68, 3, 5), 8'd0));
      cases.push_back(padded({route(8'd131, 2), record(2, 0), stamp_option(1, 0, 12, 5)}, 8'd1));
      cases.push_back(padded({stamp_option(0, 1, 8, 5), route(8'd137, 1), record(1, 1)}, 8'd0));
      cases.push_back(padded({record(1, 0), route(8'd131, 1, 4), stamp_option(0, 0, 8, 5)}, 8'd0));
      cases.push_back(padded({record(1, 0), record(1, 0), stamp_option(0, 0, 8, 5)}, 8'd0));
      cases.push_back(padded({stamp_option(0, 0, 8, 5), stamp_option(0, 0, 8, 5)}, 8'd1));
      cases.push_back(padded({bytes_of(1, 8'd0), record(1, 0)}, 8'd0));
      cases.push_back(padded({record(1, 0), 8'd7, 8'd1}, 8'd0));
      cases.push_back(padded({route(8'd131, 1), route(8'd137, 1), record(1, 0)}, 8'd0));
      cases.push_back(padded({8'd130, 8'd3, 8'd0, record(1, 0)}, 8'd1));
      foreach (cases[i]) begin
        if (cases[i].size() % 4 != 0 || cases[i].size() > 40) fail("bad option case");
        for (int tags = 0; tags < 3; tags++) begin
          q = icmp_frame(tags, 48'h0A0C_0000_0016, $urandom, LOCAL_IP, int'($urandom % 40),
                         cases[i]);
          expect_reply(q, 1'b0);
          exp_icmp++;
          send(q, 1'b0);
          drain();
        end
      end
      if (records_added == records_before || stamps_added == stamps_before) begin
        fail("no Record Route or Timestamp was updated");
      end
      $display(
          "Record Route and Timestamp: %0d addresses and %0d timestamps added, %0d not answered",
          records_added - records_before, stamps_added - stamps_before,
          exp_unanswered - unanswered_before);
    end

    // Timestamps taken from a running tick count across the bit-31 wrap,
    // with the offer latency checked
    ticking       = 1'b1;
    ts_now        = 32'h7FFF_FFFA;
    latency_check = 1'b1;
    for (int n = 0; n < 24; n++) begin
      q = icmp_frame(
          n % 3,
          48'h0A0C_0000_0017,
          $urandom,
          LOCAL_IP,
          int'($urandom % 200),
          padded(
              stamp_option(n % 2, 0, 12 + 4 * (n % 2), 5), 8'd0)
      );
      expect_reply(q, 1'b0);
      exp_icmp++;
      send(q, 1'b0);
      drain();
    end
    latency_check = 1'b0;
    ticking       = 1'b0;
    $display(
        "running timestamps checked, %0d replies offered at most %0d cycles after the last beat",
        latency_count, latency_max);

    // Random option lists
    begin
      int reversed_before;
      reversed_before = routes_reversed;
      for (int n = 0; n < 300; n++) begin
        q = icmp_frame(
            $urandom % 3,
            48'h0A0C_0000_0012,
            $urandom,
            LOCAL_IP,
            int'($urandom % 100),
            random_options(
                4 * (1 + $urandom % 10))
        );
        expect_reply(q, 1'b0);
        exp_icmp++;
        send(q, 1'b0);
        drain();
      end
      $display("random option lists: %0d of 300 with a reversed route",
               routes_reversed - reversed_before);
      if (routes_reversed - reversed_before < 15)
        fail("too few random lists with a reversible route");
    end

    // Back-to-back pairs with and without routes, the shortest frames first
    for (int n = 0; n < 60; n++) begin
      bytes_t pair[2];
      for (int f = 0; f < 2; f++) begin
        case ((n + f) % 4)
          0:
          pair[f] = icmp_frame(0, 48'h0A0C_0000_0013, $urandom, LOCAL_IP, 0,
                               padded(route(8'd131, 3), 8'd1));
          1:
          pair[f] =
              icmp_request(n % 3, 48'h0A0C_0000_0013, $urandom, LOCAL_IP, int'($urandom % 30));
          2:
          pair[f] = icmp_frame(
              n % 3,
              48'h0A0C_0000_0013,
              $urandom,
              LOCAL_IP,
              int'($urandom % 30),
              random_options(
                  4 * (1 + $urandom % 10))
          );
          default: pair[f] = arp_request(n % 3, 48'h0A0C_0000_0014, $urandom, LOCAL_IP);
        endcase
        expect_reply(pair[f], (n + f) % 4 == 3);
        if ((n + f) % 4 == 3) exp_arp++;
        else exp_icmp++;
      end
      if (n >= 40) ready_percent = 100;
      send_pair(pair[0], pair[1]);
      drain();
    end
    ready_percent = 40;
    $display("back-to-back pairs with routes checked");

    // Runts right after a routed echo end inside its route steps
    for (int n = 0; n < 12; n++) begin
      q = icmp_frame(
          n % 3,
          48'h0A0C_0000_0015,
          $urandom,
          LOCAL_IP,
          int'($urandom % 20),
          padded(
              route((n % 2 == 1) ? 8'd137 : 8'd131, 1 + n % 4), 8'd1)
      );
      expect_reply(q, 1'b0);
      exp_icmp++;
      send_with_runts(q, 1 + n % 9);
      drain();
    end
    $display("runts during the route steps checked");

    // Errored and foreign frames leave no reply and are not counted
    for (int n = 0; n < 40; n++) begin
      q = random_request(is_arp);
      if (n % 2 == 0) begin
        send(q, 1'b1);
      end else begin
        q = is_arp ? arp_request(n % 3, 48'h0A0C_0000_0002, $urandom, LOCAL_IP + 1) :
            icmp_request(n % 3, 48'h0A0C_0000_0002, $urandom, LOCAL_IP + 1, 64);
        send(q, 1'b0);
      end
    end
    drain();
    if (replies != exp_arp + exp_icmp - exp_unanswered)
      fail("reply to an errored or foreign frame");
    $display("errored and foreign frames dropped");

    // No room: two slots held by a blocked scheduler, the third frame drops
    hold = 1'b1;
    for (int n = 0; n < 3; n++) begin
      q = random_request(is_arp, 1'b1);
      if (n < 2) begin
        expect_reply(q, is_arp);
        if (is_arp) exp_arp++;
        else exp_icmp++;
      end else begin
        exp_drop++;
      end
      send(q, 1'b0);
    end
    repeat (10) @(negedge clk);
    hold = 1'b0;
    drain();

    // No room in the buffer: a second full-size echo does not fit
    hold = 1'b1;
    q = icmp_request(0, 48'h0A0C_0000_0003, $urandom, LOCAL_IP, 1400);
    expect_reply(q, 1'b0);
    exp_icmp++;
    send(q, 1'b0);
    q = icmp_request(0, 48'h0A0C_0000_0003, $urandom, LOCAL_IP, 1400);
    exp_drop++;
    send(q, 1'b0);
    repeat (10) @(negedge clk);
    hold = 1'b0;
    drain();
    $display("drops for lack of room checked");

    // A frame is stored while a reply streams from the same buffer
    ready_percent = 100;
    for (int n = 0; n < 10; n++) begin
      q = icmp_request(n % 3, 48'h0A0C_0000_0004, $urandom, LOCAL_IP, 1200);
      expect_reply(q, 1'b0);
      exp_icmp++;
      send(q, 1'b0);
      wait (arp_valid && arp_ready);
      q = random_request(is_arp);
      expect_reply(q, is_arp);
      if (is_arp) exp_arp++;
      else exp_icmp++;
      send(q, 1'b0);
      if (!arp_valid) fail("second frame did not overlap the reply stream");
      drain();
    end
    $display("store while sending checked");

    // Reset in mid-traffic, then a request in the first cycle after release
    ready_percent = 100;
    q = icmp_request(1, 48'h0A0C_0000_0005, $urandom, LOCAL_IP, 900);
    expect_reply(q, 1'b0);
    send(q, 1'b0);
    wait (arp_valid && arp_ready);
    fork
      send(icmp_request(0, 48'h0A0C_0000_0006, $urandom, LOCAL_IP, 300), 1'b0);
      begin
        repeat (10) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    @(negedge clk);
    if (arp_valid || stat_out != '0) fail("outputs active in reset");
    ctl_rx_valid = 1'b0;
    expect_q.delete();
    expect_arp.delete();
    expect_stamp_at_q.delete();
    expect_stamp_low_q.delete();
    got.delete();
    @(negedge clk);
    rst_n = 1'b1;
    q = arp_request(2, 48'h0A0C_0000_0007, 32'h0A00_0063, LOCAL_IP);
    expect_reply(q, 1'b1);
    exp_arp++;
    send(q, 1'b0);
    drain();
    $display("reset in mid-traffic checked");


    // ARP resolution: every cache rule of interface section 11.3 in turn
    begin
      tmb_arp_result_t r;
      tmb_arp_tags_t   ctag;
      tmb_arp_tags_t   none;
      int              entry_a;
      int              entry_b;
      int              entry_d;
      longint          first_cycle;
      longint          last_cycle;
      ready_percent        = 100;
      none                 = '0;
      ctag                 = '{tag_mode: TAG_CTAG, vid: 12'd5, svid: 12'd0};
      ts_now               = 32'h00FF_FFC0;  // 24-bit tick wrap within the run
      ticking              = 1'b1;
      glb_cfg.arp_interval = 16'd3;
      glb_cfg.arp_retries  = 4'd2;
      glb_cfg.arp_lifetime = TICK_W'(80);
      glb_cfg.arp_refresh  = TICK_W'(40);
      repeat (4) @(negedge clk);
      requests_q.delete();
      request_desc_q.delete();
      request_cycle_q.delete();
      events_q.delete();

      // Miss, one tagged request, answer, then a hit
      do_lookup(3, IP_A, ctag, r);
      if (r.result != ARP_WAIT) fail("first lookup not WAIT");
      entry_a = int'(r.entry);
      wait_requests(1, 100);
      if (request_cycle_q[0] - lookup_cycle > 48 + 8) fail("first request late");
      check_request(IP_A, ctag);
      send(arp_answer_on(ctag, IP_A, 48'h0A0C_0000_00A1, 16'd2), 1'b0);
      wait_event(ARP_EV_RESOLVED, entry_a, 20);
      if (entry_mac[entry_a] != 48'h0A0C_0000_00A1) fail("entry MAC after the answer");
      do_lookup(4, IP_A, ctag, r);
      if (r.result != ARP_HIT || int'(r.entry) != entry_a) fail("second lookup not a hit");
      $display("ARP miss, request and hit checked");

      // Two lookups of one address share the entry and its one request
      do_lookup(5, IP_B, none, r);
      entry_b = int'(r.entry);
      do_lookup(6, IP_B, none, r);
      if (r.result != ARP_WAIT || int'(r.entry) != entry_b) fail("second lookup took a new entry");
      wait_requests(1, 100);
      check_request(IP_B, none);
      send(arp_answer(IP_B, 48'h0A0C_0000_00B1, 16'd2), 1'b0);
      wait_event(ARP_EV_RESOLVED, entry_b, 20);
      repeat (20) @(negedge clk);
      if (requests_q.size() != 0) fail("second request for a shared entry");
      $display("shared entry checked");

      // Every request lost: 1 + COUNT requests INTERVAL ticks apart, then FAILED
      do_lookup(7, IP_C, none, r);
      wait_requests(3, 200);
      first_cycle = request_cycle_q[0];
      for (int k = 1; k < 3; k++) begin
        longint gap;
        gap = request_cycle_q[k] - request_cycle_q[k-1];
        if (gap < 20 || gap > 30 + 48) fail($sformatf("retry gap %0d cycles", gap));
      end
      last_cycle = request_cycle_q[2];
      for (int k = 0; k < 3; k++) check_request(IP_C, none);
      wait_event(ARP_EV_FAILED, int'(r.entry), 100);
      if (cycle - last_cycle < 20) fail("failure reversed_before the last interval");
      repeat (60) @(negedge clk);
      if (requests_q.size() != 0) fail("request after the failure");
      $display("lost requests and failure checked");

      // Reply lost once: the retry is answered
      do_lookup(8, IP_D, none, r);
      entry_d = int'(r.entry);
      wait_requests(2, 200);
      send(arp_answer(IP_D, 48'h0A0C_0000_00D1, 16'd2), 1'b0);
      wait_event(ARP_EV_RESOLVED, entry_d, 20);
      repeat (80) @(negedge clk);
      if (requests_q.size() != 2) fail("requests after the answer");
      requests_q.delete();
      request_desc_q.delete();
      request_cycle_q.delete();
      $display("lost reply checked");

      // Refresh of an entry in use and a changed MAC. Entry B is not in use
      // and expires without a request.
      send(arp_answer_on(ctag, IP_A, 48'h0A0C_0000_00A1, 16'd2), 1'b0);
      send(arp_answer(IP_D, 48'h0A0C_0000_00D1, 16'd2), 1'b0);
      if (events_q.size() != 0) fail("event for an unchanged MAC");
      entry_in_use = '0;
      entry_in_use[entry_a] = 1'b1;
      entry_in_use[entry_d] = 1'b1;
      first_cycle = cycle;
      wait_requests(2, 40 * 10 + 100);
      if (request_cycle_q[0] - first_cycle < 39 * 10 - 40) fail("refresh too early");
      check_request(IP_A, ctag);
      check_request(IP_D, none);
      send(arp_answer_on(ctag, IP_A, 48'h0A0C_0000_00A2, 16'd2), 1'b0);
      wait_event_of(ARP_EV_CHANGED, entry_a, 20);
      if (entry_mac[entry_a] != 48'h0A0C_0000_00A2) fail("entry MAC after the change");
      // A request to us from the next hop teaches the cache and is answered
      begin
        bytes_t q;
        q = arp_answer(IP_D, 48'h0A0C_0000_00D2, 16'd1);
        expect_reply(q, 1'b1);
        exp_arp++;
        send(q, 1'b0);
        drain();
      end
      wait_event_of(ARP_EV_CHANGED, entry_d, 20);
      wait_event_of(ARP_EV_EXPIRED, entry_b, 80 * 10);
      $display("refresh, change and expiry checked");

      // Refresh unanswered: retries end and the entry expires in use. Entry
      // D leaves use and expires on its own, later than A.
      // Retries of either refresh may have left while the answers were sent,
      // the last one queued reversed_before the answer was learned
      repeat (20) @(negedge clk);
      while (requests_q.size() != 0) begin
        bytes_t r;
        r = requests_q.pop_front();
        void'(request_desc_q.pop_front());
        void'(request_cycle_q.pop_front());
        if ({r[38], r[39], r[40], r[41]} != IP_A && {r[38], r[39], r[40], r[41]} != IP_D) begin
          fail("request for another address during the refresh");
        end
      end
      entry_in_use[entry_d] = 1'b0;
      wait_requests(3, 80 * 10 + 200);
      for (int k = 0; k < 3; k++) check_request(IP_A, ctag);
      wait_event_of(ARP_EV_EXPIRED, entry_a, 80 * 10);
      wait_event_of(ARP_EV_EXPIRED, entry_d, 80 * 10);
      if (requests_q.size() != 0) begin
        fail($sformatf(
             "request for %02x%02x%02x%02x after the refresh retries",
             requests_q[0][38],
             requests_q[0][39],
             requests_q[0][40],
             requests_q[0][41]
             ));
      end
      $display("refresh retries and expiry in use checked");
    end

    // Key of VLAN and address (interface section 11.3.3): one next hop on
    // four VLANs takes four entries, and an answer fills only the entry of
    // its own VLAN
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    requests_q.delete();
    request_desc_q.delete();
    request_cycle_q.delete();
    events_q.delete();
    event_cycle_q.delete();
    glb_cfg.arp_interval = 16'd60000;
    glb_cfg.arp_lifetime = TICK_W'(1000000);
    glb_cfg.arp_refresh  = TICK_W'(1000000);
    entry_in_use         = '0;
    begin
      tmb_arp_tags_t          vlan      [4];
      logic            [47:0] mac       [4];
      int                     entry     [4];
      logic            [ 3:0] requested;
      tmb_arp_tags_t          probe;
      tmb_arp_result_t        r;
      vlan[0] = '0;
      vlan[1] = '{tag_mode: TAG_CTAG, vid: 12'd10, svid: 12'd0};
      vlan[2] = '{tag_mode: TAG_CTAG, vid: 12'd11, svid: 12'd0};
      vlan[3] = '{tag_mode: TAG_STAG, vid: 12'd10, svid: 12'd300};
      for (int v = 0; v < 4; v++) mac[v] = 48'h0A0C_0000_0E00 | 48'(v);

      // Four lookups, four entries, one request on each VLAN
      for (int v = 0; v < 4; v++) begin
        do_lookup(50 + v, IP_E, vlan[v], r);
        if (r.result != ARP_WAIT) fail($sformatf("lookup on VLAN %0d not WAIT", v));
        entry[v] = int'(r.entry);
        for (int u = 0; u < v; u++) begin
          if (entry[u] == entry[v]) fail($sformatf("VLANs %0d and %0d share an entry", u, v));
        end
      end
      wait_requests(4, 400);
      requested = '0;
      for (int k = 0; k < 4; k++) begin
        bytes_t   q;
        tmb_txd_t d;
        q = requests_q.pop_front();
        d = request_desc_q.pop_front();
        void'(request_cycle_q.pop_front());
        if ({q[38], q[39], q[40], q[41]} != IP_E) fail("request for another address");
        for (int v = 0; v < 4; v++) begin
          if (d.tag_mode == vlan[v].tag_mode && d.vid == vlan[v].vid && d.svid == vlan[v].svid) begin
            requested[v] = 1'b1;
          end
        end
      end
      if (requested != 4'hF) fail($sformatf("requests on VLANs %b, expected all four", requested));

      // Answers whose tags name no session's VLAN, or another VID, are not learned
      send(arp_answer_stack(1, ETH_STAG, 16'h000A, 16'h0, 16'h0, IP_E, 48'h0A0C_0000_0EEE, 16'd2),
           1'b0);
      send(arp_answer_stack(
           2, ETH_CTAG, 16'h012C, ETH_CTAG, 16'h000A, IP_E, 48'h0A0C_0000_0EEE, 16'd2), 1'b0);
      send(arp_answer_stack(
           2, ETH_CTAG, 16'h000A, ETH_STAG, 16'h012C, IP_E, 48'h0A0C_0000_0EEE, 16'd2), 1'b0);
      send(arp_answer_stack(1, ETH_CTAG, 16'h000C, 16'h0, 16'h0, IP_E, 48'h0A0C_0000_0EEE, 16'd2),
           1'b0);
      send(arp_answer_stack(
           2, ETH_STAG, 16'h012D, ETH_CTAG, 16'h000A, IP_E, 48'h0A0C_0000_0EEE, 16'd2), 1'b0);
      repeat (20) @(negedge clk);
      if (events_q.size() != 0) fail("answer on a VLAN of no entry was learned");

      // Each answer resolves only the entry of its VLAN, in an order unlike
      // the lookups
      foreach (vlan[v]) begin
        int w;
        w = (v + 2) % 4;
        send(arp_answer_on(vlan[w], IP_E, mac[w], 16'd2), 1'b0);
        wait_event(ARP_EV_RESOLVED, entry[w], 20);
        repeat (10) @(negedge clk);
        if (events_q.size() != 0) fail($sformatf("answer on VLAN %0d resolved a second entry", w));
      end
      for (int v = 0; v < 4; v++) begin
        if (entry_mac[entry[v]] != mac[v]) fail($sformatf("entry MAC of VLAN %0d", v));
        do_lookup(54 + v, IP_E, vlan[v], r);
        if (r.result != ARP_HIT || int'(r.entry) != entry[v])
          fail($sformatf("VLAN %0d not a hit", v));
      end

      // IDs a tag mode does not use are ignored, and the reserved mode is untagged
      probe = '{tag_mode: TAG_NONE, vid: 12'd10, svid: 12'd300};
      do_lookup(58, IP_E, probe, r);
      if (r.result != ARP_HIT || int'(r.entry) != entry[0]) fail("untagged lookup with IDs set");
      probe = '{tag_mode: tmb_tag_mode_e'(2'd3), vid: 12'd11, svid: 12'd300};
      do_lookup(59, IP_E, probe, r);
      if (r.result != ARP_HIT || int'(r.entry) != entry[0]) fail("lookup in tag mode 3");
      probe = '{tag_mode: TAG_CTAG, vid: 12'd10, svid: 12'd300};
      do_lookup(60, IP_E, probe, r);
      if (r.result != ARP_HIT || int'(r.entry) != entry[1]) fail("C-tag lookup with an S-VID set");

      // A new MAC on one VLAN changes that entry alone
      send(arp_answer_on(vlan[2], IP_E, 48'h0A0C_0000_0EF2, 16'd2), 1'b0);
      wait_event(ARP_EV_CHANGED, entry[2], 20);
      repeat (10) @(negedge clk);
      if (events_q.size() != 0) fail("change on one VLAN reached another entry");
      if (entry_mac[entry[2]] != 48'h0A0C_0000_0EF2) fail("entry MAC after the change");
      for (int v = 0; v < 4; v++) begin
        if (v != 2 && entry_mac[entry[v]] != mac[v]) fail($sformatf("VLAN %0d MAC changed", v));
      end
      $display("ARP cache keyed by VLAN and address checked");
    end

    // Priority tags (interface section 11.3.3): a lone C-tag with VID 0 is
    // untagged in both lookups and answers, while an S-tag and C-tag with VID 0
    // keeps its own key
    begin
      tmb_arp_tags_t   untagged;
      tmb_arp_tags_t   priority_tag;
      tmb_arp_tags_t   stacked;
      tmb_arp_result_t r;
      int              entry_d;
      int              entry_c;
      int              entry_a;
      untagged     = '0;
      priority_tag = '{tag_mode: TAG_CTAG, vid: 12'd0, svid: 12'd300};
      stacked      = '{tag_mode: TAG_STAG, vid: 12'd0, svid: 12'd300};

      // Priority-tagged lookup, untagged request and answer
      do_lookup(61, IP_D, priority_tag, r);
      if (r.result != ARP_WAIT) fail("priority-tagged lookup not WAIT");
      entry_d = int'(r.entry);
      wait_requests(1, 200);
      check_request(IP_D, untagged);
      void'(request_cycle_q.pop_front());
      send(arp_answer_on(untagged, IP_D, 48'h0A0C_0000_0ED1, 16'd2), 1'b0);
      wait_event(ARP_EV_RESOLVED, entry_d, 20);
      if (entry_mac[entry_d] != 48'h0A0C_0000_0ED1) fail("entry MAC of the priority-tagged lookup");
      do_lookup(62, IP_D, untagged, r);
      if (r.result != ARP_HIT || int'(r.entry) != entry_d) begin
        fail("untagged lookup after a priority tag");
      end
      do_lookup(63, IP_D, priority_tag, r);
      if (r.result != ARP_HIT || int'(r.entry) != entry_d) fail("priority-tagged lookup not a hit");

      // Untagged lookup, answer with a C-tag of VID 0 and random PCP
      do_lookup(61, IP_C, untagged, r);
      if (r.result != ARP_WAIT) fail("untagged lookup not WAIT");
      entry_c = int'(r.entry);
      if (entry_c == entry_d) fail("two addresses share an entry");
      wait_requests(1, 200);
      check_request(IP_C, untagged);
      void'(request_cycle_q.pop_front());
      send(arp_answer_stack(
           1, ETH_CTAG, {4'($urandom), 12'd0}, 16'h0, 16'h0, IP_C, 48'h0A0C_0000_0EC1, 16'd2),
           1'b0);
      wait_event(ARP_EV_RESOLVED, entry_c, 20);
      if (entry_mac[entry_c] != 48'h0A0C_0000_0EC1) fail("entry MAC of the priority-tagged answer");
      do_lookup(62, IP_C, priority_tag, r);
      if (r.result != ARP_HIT || int'(r.entry) != entry_c) fail("priority-tagged lookup of IP_C");

      // S-tag and C-tag with VID 0: answers untagged or with the S-tag alone
      // are not learned, the same stack is
      do_lookup(61, IP_A, stacked, r);
      if (r.result != ARP_WAIT) fail("stacked lookup with VID 0 not WAIT");
      entry_a = int'(r.entry);
      wait_requests(1, 200);
      check_request(IP_A, stacked);
      void'(request_cycle_q.pop_front());
      send(arp_answer_on(untagged, IP_A, 48'h0A0C_0000_0EEE, 16'd2), 1'b0);
      send(arp_answer_stack(1, ETH_STAG, 16'h012C, 16'h0, 16'h0, IP_A, 48'h0A0C_0000_0EEE, 16'd2),
           1'b0);
      repeat (20) @(negedge clk);
      if (events_q.size() != 0) fail("stacked entry with VID 0 learned another VLAN");
      send(arp_answer_on(stacked, IP_A, 48'h0A0C_0000_0EA1, 16'd2), 1'b0);
      wait_event(ARP_EV_RESOLVED, entry_a, 20);
      if (entry_mac[entry_a] != 48'h0A0C_0000_0EA1) fail("entry MAC of the stacked answer");
      repeat (10) @(negedge clk);
      if (events_q.size() != 0 || requests_q.size() != 0) fail("stray event or request");
      $display("priority tags in the ARP key checked");
    end
    requests_q.delete();
    request_desc_q.delete();
    request_cycle_q.delete();
    events_q.delete();
    event_cycle_q.delete();
    glb_cfg.arp_lifetime = TICK_W'(80);
    glb_cfg.arp_refresh = TICK_W'(40);

    // Full cache: pending and in-use entries are never taken
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    requests_q.delete();
    request_desc_q.delete();
    request_cycle_q.delete();
    events_q.delete();
    glb_cfg.arp_interval = 16'd60000;
    entry_in_use = '1;
    begin
      tmb_arp_result_t r;
      for (int k = 0; k < ARP_ENTRIES; k++) begin
        do_lookup(k, 32'h0B00_0000 + 32'(k), '0, r);
        if (r.result != ARP_WAIT || int'(r.entry) != k) fail("lowest free entry not taken");
      end
      do_lookup(20, 32'h0B00_0100, '0, r);
      if (r.result != ARP_FULL) fail("lookup with every entry busy not FULL");
      wait_requests(ARP_ENTRIES, 2000);
      send(arp_answer(32'h0B00_0005, 48'h0A0C_0000_0005, 16'd2), 1'b0);
      wait_event(ARP_EV_RESOLVED, 5, 20);
      do_lookup(21, 32'h0B00_0101, '0, r);
      if (r.result != ARP_FULL) fail("resolved entry in use taken");
      entry_in_use[5] = 1'b0;
      repeat (4) @(negedge clk);
      do_lookup(22, 32'h0B00_0102, '0, r);
      if (r.result != ARP_WAIT || int'(r.entry) != 5) fail("idle resolved entry not taken");
      entry_in_use = '0;
    end
    requests_q.delete();
    $display("full cache checked");

    // A lookup that meets the answer for its pending entry, at every offset
    // around the learn: either a hit, or a wait that the answer then ends
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    glb_cfg.arp_interval = 16'd60000;
    entry_in_use = '0;
    begin
      int hits;
      int waits;
      hits  = 0;
      waits = 0;
      for (int k = 0; k < 16; k++) begin
        tmb_arp_result_t        r;
        tmb_arp_result_t        first;
        logic            [31:0] ip;
        int                     resolved;
        longint                 resolved_cycle;
        ip = 32'h0C00_0000 + 32'(k);
        requests_q.delete();
        request_desc_q.delete();
        request_cycle_q.delete();
        events_q.delete();
        event_cycle_q.delete();
        do_lookup(30, ip, '0, first);
        if (first.result != ARP_WAIT) fail("race setup lookup not WAIT");
        wait_requests(1, 100);
        fork
          send(arp_answer(ip, 48'h0A0C_0000_0C00 | 48'(k), 16'd2), 1'b0);
          begin
            repeat (k) @(negedge clk);
            do_lookup(31, ip, '0, r);
          end
        join
        repeat (10) @(negedge clk);
        resolved = 0;
        resolved_cycle = 0;
        for (int i = 0; i < events_q.size(); i++) begin
          if (events_q[i].kind == ARP_EV_RESOLVED && events_q[i].entry == first.entry) begin
            resolved++;
            resolved_cycle = event_cycle_q[i];
          end
        end
        if (resolved != 1) fail($sformatf("offset %0d: %0d RESOLVED events", k, resolved));
        if (int'(r.entry) != int'(first.entry)) fail("racing lookup took another entry");
        if (r.result == ARP_HIT) begin
          hits++;
          if (resolved_cycle >= result_cycle) fail("hit reversed_before the entry was resolved");
        end else if (r.result == ARP_WAIT) begin
          waits++;
          if (resolved_cycle < result_cycle) fail("wait after the entry was resolved");
        end else begin
          fail("racing lookup FULL");
        end
      end
      if (hits == 0 || waits == 0) fail("race sweep did not reach both outcomes");
      $display("lookup meeting an answer: %0d hits, %0d waits", hits, waits);
    end
    requests_q.delete();
    events_q.delete();
    event_cycle_q.delete();

    // Lookups around a failure and around an expiry of their entry: every
    // WAIT is ended by a later event of its entry, and every HIT comes
    // reversed_before any expiry of its entry, so no session is left on a freed entry
    glb_cfg.arp_interval = 16'd3;
    glb_cfg.arp_retries  = 4'd0;
    glb_cfg.arp_lifetime = TICK_W'(20);
    glb_cfg.arp_refresh  = TICK_W'(1000);
    entry_in_use         = '0;
    begin
      int outcomes[tmb_arp_result_e];
      int close_calls;
      close_calls = 0;
      for (int pass = 0; pass < 2; pass++) begin
        for (int k = 0; k < 48; k++) begin
          tmb_arp_result_t        first;
          tmb_arp_result_t        r;
          logic            [31:0] ip;
          longint                 started;
          longint                 seen_at;
          int                     ended;
          ip = 32'h0D00_0000 + 32'(pass * 256 + k);
          requests_q.delete();
          request_desc_q.delete();
          request_cycle_q.delete();
          events_q.delete();
          event_cycle_q.delete();
          do_lookup(40, ip, '0, first);
          wait_requests(1, 100);
          if (pass == 1) begin
            send(arp_answer(ip, 48'h0A0C_0000_0D00 | 48'(k), 16'd2), 1'b0);
            wait_event_of(ARP_EV_RESOLVED, int'(first.entry), 20);
            started = cycle;
            while (cycle < started + 170 + k) @(negedge clk);
          end else begin
            started = request_cycle_q[0];
            while (cycle < started + k) @(negedge clk);
          end
          do_lookup(41, ip, '0, r);
          seen_at = result_cycle;
          outcomes[r.result]++;
          repeat (120) @(negedge clk);
          ended = 0;
          for (int i = 0; i < events_q.size(); i++) begin
            if (int'(events_q[i].entry) != int'(r.entry)) continue;
            if (r.result == ARP_HIT && events_q[i].kind == ARP_EV_EXPIRED &&
                event_cycle_q[i] <= seen_at) begin
              fail($sformatf("pass %0d offset %0d: HIT on an entry that had expired", pass, k));
            end
            if (event_cycle_q[i] > seen_at) ended++;
            if ((events_q[i].kind == ARP_EV_FAILED || events_q[i].kind == ARP_EV_EXPIRED) &&
                (event_cycle_q[i] + 4 >= seen_at) && (event_cycle_q[i] <= seen_at + 4)) begin
              close_calls++;
            end
          end
          if (r.result == ARP_WAIT && ended == 0) begin
            fail($sformatf("pass %0d offset %0d: WAIT never ended", pass, k));
          end
          if (r.result == ARP_FULL) fail("FULL with free entries");
          // Let every entry of this round fail or expire
          repeat (250) @(negedge clk);
        end
      end
      $display("lookups around failure and expiry: %0d hits, %0d waits, %0d within 4 cycles",
               outcomes[ARP_HIT], outcomes[ARP_WAIT], close_calls);
      if (close_calls == 0) fail("no lookup met the failure or expiry of its entry");
    end

    repeat (10) @(negedge clk);
    if (stat_arp != exp_arp) fail($sformatf("ST_ARP_REPLIES %0d, expected %0d", stat_arp, exp_arp));
    if (stat_icmp != exp_icmp - exp_unanswered) begin
      fail($sformatf("ST_ICMP_REPLIES %0d, expected %0d", stat_icmp, exp_icmp - exp_unanswered));
    end
    if (stat_drop != exp_drop) begin
      fail($sformatf("ST_RX_CTL_DROP %0d, expected %0d", stat_drop, exp_drop));
    end
    if (stat_unanswered != exp_unanswered || exp_unanswered == 0) begin
      fail($sformatf("ST_ICMP_UNANSWERED %0d, expected %0d", stat_unanswered, exp_unanswered));
    end
    $display(
        "PASS tb_ctl_proto: %0d ARP and %0d ICMP replies, %0d drops, %0d unanswered, %0d reversed routes",
        stat_arp, stat_icmp, stat_drop, stat_unanswered, routes_reversed);
    $display("simulated cycles: %0d", cycle);
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "tb_ctl_proto: timeout");
  end

endmodule
