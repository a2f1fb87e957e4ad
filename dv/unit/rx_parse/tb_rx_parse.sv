// =============================================================================
// tb_rx_parse.sv : frame classification, checksums, ingress and rate tests
// =============================================================================

module tb_rx_parse;
  import tmb_pkg::*;

  typedef byte unsigned bytes_t[$];

  localparam logic [47:0] LOCAL_MAC = 48'h02_00_00_00_00_01;
  localparam logic [31:0] LOCAL_IP = 32'h0A_00_00_01;
  localparam int SESSIONS_USED = 64;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  tmb_glb_cfg_t          glb_cfg;
  logic                  rx_valid;
  tmb_rxb_t              rx_beat;
  logic                  cam_wr_valid;
  tmb_cam_wr_t           cam_wr;
  logic                  rxd_valid;
  logic                  rxd_ready;
  tmb_rx_desc_t          rxd;
  logic                  ing_rd_en;
  logic          [  7:0] ing_rd_addr;
  logic          [255:0] ing_rd_data;
  logic                  ing_free_valid;
  logic          [  8:0] ing_free_words;
  logic          [  8:0] ingress_used;
  logic                  raw_rx_valid;
  tmb_rxb_t              raw_rx_beat;
  tmb_hrx_user_t         raw_rx_user;
  logic                  ctl_rx_valid;
  tmb_rxb_t              ctl_rx_beat;
  tmb_stat_t             stat_out;

  always #1 clk = ~clk;

  tmb_rx_parse u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .glb_cfg       (glb_cfg),
      .rx_valid      (rx_valid),
      .rx_beat       (rx_beat),
      .cam_wr_valid  (cam_wr_valid),
      .cam_wr        (cam_wr),
      .rxd_valid     (rxd_valid),
      .rxd_ready     (rxd_ready),
      .rxd_aside     ('0),
      .rxd           (rxd),
      .ing_rd_en     (ing_rd_en),
      .ing_rd_addr   (ing_rd_addr),
      .ing_rd_data   (ing_rd_data),
      .ing_free_valid(ing_free_valid),
      .ing_free_words(ing_free_words),
      .ingress_used  (ingress_used),
      .raw_rx_valid  (raw_rx_valid),
      .raw_rx_beat   (raw_rx_beat),
      .raw_rx_user   (raw_rx_user),
      .ctl_rx_valid  (ctl_rx_valid),
      .ctl_rx_beat   (ctl_rx_beat),
      .stat_out      (stat_out)
  );

  // ===========================================================================
  // Frame description and builder
  // ===========================================================================

  typedef enum int {
    K_TCP,
    K_ICMP,
    K_UDP,
    K_ARP,
    K_OTHER
  } kind_e;

  class frame_c;
    kind_e         kind;
    logic   [47:0] da;
    int            vlans;
    logic   [15:0] etype;
    int            ihl;
    logic   [ 3:0] version;
    logic   [31:0] src;
    logic   [31:0] dst;
    logic          mf;
    logic   [12:0] frag_off;
    logic          bad_ip_csum;
    logic   [15:0] sport;
    logic   [15:0] dport;
    logic   [31:0] seq;
    logic   [31:0] ack;
    logic   [ 7:0] flags;
    logic   [15:0] window;
    bytes_t        tcp_opts;
    bytes_t        payload;
    logic          bad_tcp_csum;
    int            doff_override;
    logic   [ 7:0] icmp_type;
    logic   [31:0] arp_tpa;
    logic          mac_error;
    int            cut;  // keep only this many bytes, 0 keeps all
    // Expected option values
    logic          mss_valid;
    logic   [15:0] mss;
    logic          ws_valid;
    logic   [ 3:0] ws;
    logic          ts_valid;
    logic   [31:0] tsval;
    logic   [31:0] tsecr;

    function new();
      kind = K_TCP;
      da = LOCAL_MAC;
      vlans = 0;
      etype = ETH_IPV4;
      ihl = 5;
      version = 4;
      src = 32'hC0A8_0001;
      dst = LOCAL_IP;
      mf = 0;
      frag_off = 0;
      bad_ip_csum = 0;
      sport = 16'd5000;
      dport = 16'd40000;
      seq = 32'h1000;
      ack = 32'h2000;
      flags = 8'h10;
      window = 16'd1024;
      bad_tcp_csum = 0;
      doff_override = 0;
      icmp_type = 8'd8;
      arp_tpa = LOCAL_IP;
      mac_error = 0;
      cut = 0;
      mss_valid = 0;
      mss = 0;
      ws_valid = 0;
      ws = 0;
      ts_valid = 0;
      tsval = 0;
      tsecr = 0;
    endfunction
  endclass

  function automatic logic [15:0] csum(bytes_t b);
    logic [31:0] sum = 0;
    for (int i = 0; i < b.size(); i += 2) begin
      sum += {b[i], (i + 1 < b.size()) ? b[i+1] : 8'h00};
    end
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return ~sum[15:0];
  endfunction

  function automatic void put16(ref bytes_t b, input logic [15:0] v);
    b.push_back(v[15:8]);
    b.push_back(v[7:0]);
  endfunction

  function automatic void put32(ref bytes_t b, input logic [31:0] v);
    put16(b, v[31:16]);
    put16(b, v[15:0]);
  endfunction

  function automatic bytes_t build(frame_c f);
    bytes_t b;
    bytes_t l3;
    bytes_t l4;
    bytes_t pseudo;
    logic [15:0] c;
    int doff;
    for (int i = 5; i >= 0; i--) b.push_back(f.da[8*i+:8]);
    for (int i = 5; i >= 0; i--) b.push_back(8'h10 + 8'(i));
    if (f.vlans >= 1) begin
      put16(b, (f.vlans == 2) ? ETH_STAG : ETH_CTAG);
      put16(b, 16'h0064);
    end
    if (f.vlans == 2) begin
      put16(b, ETH_CTAG);
      put16(b, 16'h00C8);
    end
    if (f.kind == K_ARP) begin
      put16(b, ETH_ARP);
      put16(b, 16'h0001);
      put16(b, 16'h0800);
      b.push_back(8'd6);
      b.push_back(8'd4);
      put16(b, 16'h0001);
      for (int i = 0; i < 6; i++) b.push_back(8'hA0 + 8'(i));
      put32(b, f.src);
      for (int i = 0; i < 6; i++) b.push_back(8'h00);
      put32(b, f.arp_tpa);
    end else if (f.kind == K_OTHER) begin
      put16(b, f.etype);
      for (int i = 0; i < 50; i++) b.push_back(8'(i * 7));
    end else begin
      put16(b, ETH_IPV4);
      // Transport bytes
      if (f.kind == K_TCP) begin
        doff = (f.doff_override != 0) ? f.doff_override : 5 + (f.tcp_opts.size() + 3) / 4;
        put16(l4, f.sport);
        put16(l4, f.dport);
        put32(l4, f.seq);
        put32(l4, f.ack);
        l4.push_back({4'(doff), 4'h0});
        l4.push_back(f.flags);
        put16(l4, f.window);
        put16(l4, 16'h0000);
        put16(l4, 16'h0000);
        foreach (f.tcp_opts[i]) l4.push_back(f.tcp_opts[i]);
        while (l4.size() < 20 + 4 * (((f.tcp_opts.size() + 3) / 4))) l4.push_back(8'h00);
        foreach (f.payload[i]) l4.push_back(f.payload[i]);
        put32(pseudo, f.src);
        put32(pseudo, f.dst);
        put16(pseudo, 16'd6);
        put16(pseudo, 16'(l4.size()));
        c = csum({pseudo, l4});
        if (f.bad_tcp_csum) c = c ^ 16'h0101;
        l4[16] = c[15:8];
        l4[17] = c[7:0];
      end else if (f.kind == K_ICMP) begin
        l4.push_back(f.icmp_type);
        l4.push_back(8'h00);
        put16(l4, 16'h0000);
        put32(l4, 32'h0001_0002);
        foreach (f.payload[i]) l4.push_back(f.payload[i]);
      end else begin
        put16(l4, 16'd53);
        put16(l4, 16'd53);
        put16(l4, 16'(8 + f.payload.size()));
        put16(l4, 16'h0000);
        foreach (f.payload[i]) l4.push_back(f.payload[i]);
      end
      // Network header
      l3.push_back({f.version, 4'(f.ihl)});
      l3.push_back(8'h00);
      put16(l3, 16'(4 * f.ihl + l4.size()));
      put16(l3, 16'h1234);
      put16(l3, {2'b00, f.mf, f.frag_off});
      l3.push_back(8'd64);
      l3.push_back((f.kind == K_TCP) ? 8'd6 : ((f.kind == K_ICMP) ? 8'd1 : 8'd17));
      put16(l3, 16'h0000);
      put32(l3, f.src);
      put32(l3, f.dst);
      for (int i = 20; i < 4 * f.ihl; i++) l3.push_back((i == 20) ? 8'h01 : 8'h00);
      c = csum(l3);
      if (f.bad_ip_csum) c = c ^ 16'h8000;
      l3[10] = c[15:8];
      l3[11] = c[7:0];
      foreach (l3[i]) b.push_back(l3[i]);
      foreach (l4[i]) b.push_back(l4[i]);
    end
    while (b.size() < 60) b.push_back(8'h00);
    if (f.cut != 0) while (b.size() > f.cut) void'(b.pop_back());
    return b;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    bytes_t bytes;
    bit     err_ok;  // dropped: may appear with error on the last beat or not at all
    int     vlans;
  } exp_frame_t;

  typedef struct {
    tmb_rx_desc_t desc;
    bytes_t       payload;
  } exp_desc_t;

  exp_frame_t                exp_raw        [       $];
  exp_frame_t                exp_ctl        [       $];
  exp_desc_t                 exp_rxd        [       $];
  int                        exp_stat       [  STAT_N];
  int                        got_stat       [  STAT_N];

  // Sessions in the CAM
  logic       [SESSIONS-1:0] cam_valid_m;
  logic       [        31:0] cam_ip_m       [SESSIONS];
  logic       [        15:0] cam_pport_m    [SESSIONS];
  logic       [        15:0] cam_lport_m    [SESSIONS];

  // Ingress occupancy while the reader is paused
  bit                        ingress_paused;
  int                        model_words;
  int                        model_descs;

  function automatic int cam_lookup(frame_c f);
    for (int s = 0; s < SESSIONS; s++) begin
      if (cam_valid_m[s] && cam_ip_m[s] == f.src && cam_pport_m[s] == f.sport &&
          cam_lport_m[s] == f.dport) begin
        return s;
      end
    end
    return -1;
  endfunction

  function automatic void add_raw(bytes_t b, bit err_ok, int vlans, bit ctl);
    exp_frame_t e;
    e.bytes  = b;
    e.err_ok = err_ok;
    e.vlans  = vlans;
    if (ctl) exp_ctl.push_back(e);
    else exp_raw.push_back(e);
  endfunction

  function automatic void expect_frame(frame_c f, bytes_t b);
    bit local_da = (f.da == glb_cfg.local_mac) || f.da[40];
    bit ip_bad_hdr;
    bit to_local;
    int s;
    int tcp_len;
    int doff;
    if (!local_da) return;
    if (f.mac_error) begin
      // Whatever it is, nothing is delivered and nothing is counted here.
      add_raw(b, 1, f.vlans, 0);
      return;
    end
    if (f.kind == K_ARP) begin
      add_raw(b, 0, f.vlans, f.arp_tpa == glb_cfg.local_ip);
      return;
    end
    if (f.kind == K_OTHER) begin
      add_raw(b, 0, f.vlans, 0);
      return;
    end
    ip_bad_hdr = (f.version != 4) || (f.ihl < 5);
    if (ip_bad_hdr || (f.cut != 0)) begin
      exp_stat[ST_RX_NOT_IPV4]++;
      add_raw(b, 1, f.vlans, 0);
      return;
    end
    if (f.bad_ip_csum) begin
      exp_stat[ST_RX_IP_CSUM]++;
      return;
    end
    to_local = (f.dst == glb_cfg.local_ip) && !f.mf && (f.frag_off == 0);
    if (f.kind == K_ICMP && to_local && f.icmp_type == 8) begin
      add_raw(b, 0, f.vlans, 1);
      return;
    end
    if (f.kind != K_TCP || !to_local) begin
      add_raw(b, 0, f.vlans, 0);
      return;
    end
    doff = (f.doff_override != 0) ? f.doff_override : 5 + (f.tcp_opts.size() + 3) / 4;
    tcp_len = 20 + 4 * ((f.tcp_opts.size() + 3) / 4) + f.payload.size();
    if (doff < 5 || 4 * doff > tcp_len) begin
      exp_stat[ST_RX_NOT_IPV4]++;
      add_raw(b, 1, f.vlans, 0);
      return;
    end
    if (f.bad_tcp_csum) begin
      exp_stat[ST_RX_TCP_CSUM]++;
      add_raw(b, 1, f.vlans, 0);
      return;
    end
    s = cam_lookup(f);
    if (s < 0) begin
      exp_stat[ST_RX_CAM_MISS]++;
      add_raw(b, 0, f.vlans, 0);
      return;
    end
    begin
      exp_desc_t e;
      int        l2 = 14 + 4 * f.vlans;
      int        pay_off = l2 + 4 * f.ihl + 4 * doff;
      int        plen = tcp_len - 4 * doff;
      int        words = (plen == 0) ? 0 : ((((pay_off - 2) % 8) + plen + 31) / 32);
      if (plen != 0 && ingress_paused && (model_words + words > 256 || model_descs >= 32)) begin
        exp_stat[ST_RX_INGRESS_DROP]++;
        return;
      end
      if (plen != 0 && ingress_paused) begin
        model_words += words;
        model_descs++;
      end
      e.desc                = '0;
      e.desc.session        = SESSION_W'(s);
      e.desc.seq            = f.seq;
      e.desc.ack            = f.ack;
      e.desc.flags          = f.flags;
      e.desc.window         = f.window;
      e.desc.opts.mss_valid = f.mss_valid;
      e.desc.opts.mss       = f.mss;
      e.desc.opts.ws_valid  = f.ws_valid;
      e.desc.opts.ws        = f.ws;
      e.desc.opts.ts_valid  = f.ts_valid;
      e.desc.opts.tsval     = f.tsval;
      e.desc.opts.tsecr     = f.tsecr;
      e.desc.payload_len    = PLEN_W'(plen);
      for (int i = 0; i < plen; i++) e.payload.push_back(b[pay_off+i]);
      exp_rxd.push_back(e);
    end
  endfunction

  // ===========================================================================
  // MAC side driver
  // ===========================================================================

  int beats_sent;
  bit debug = 0;

  task automatic send(frame_c f, int gap);
    bytes_t b = build(f);
    int     n = (b.size() + 7) / 8;
    expect_frame(f, b);
    if (debug)
      $display("%0t send %0d bytes kind %0d exp_rxd %0d", $time, b.size(), f.kind, exp_rxd.size());
    for (int k = 0; k < n; k++) begin
      rx_valid = 1'b1;
      rx_beat.first = (k == 0);
      rx_beat.last = (k == n - 1);
      rx_beat.error = (k == n - 1) && f.mac_error;
      for (int lane = 0; lane < 8; lane++) begin
        rx_beat.data[8*lane+:8] = (8 * k + lane < b.size()) ? b[8*k+lane] : 8'hEE;
        rx_beat.keep[lane] = (8 * k + lane < b.size());
      end
      @(negedge clk);
      beats_sent++;
    end
    rx_valid = 1'b0;
    rx_beat  = '0;
    repeat (gap) @(negedge clk);
  endtask

  // ===========================================================================
  // Raw and control monitors
  // ===========================================================================

  int errors;
  int raw_frames_ok;
  int ctl_frames_ok;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic void match_stream(input string name, ref exp_frame_t q[$], input bytes_t got,
                                       input bit err, input int vlans);
    while (q.size() != 0) begin
      exp_frame_t e;
      e = q.pop_front();
      if (e.bytes == got && (err ? e.err_ok : !e.err_ok)) begin
        if (!err && vlans >= 0 && vlans != e.vlans)
          fail($sformatf("%s: vlan count %0d, expected %0d", name, vlans, e.vlans));
        return;
      end
      if (!e.err_ok) begin
        fail($sformatf(
             "%s: frame of %0d bytes (error %0d) where a good frame of %0d bytes was due",
             name,
             got.size(),
             err,
             e.bytes.size()
             ));
        return;
      end
    end
    fail($sformatf("%s: unexpected frame of %0d bytes (error %0d)", name, got.size(), err));
  endfunction

  bytes_t raw_cur;
  bytes_t ctl_cur;

  always @(posedge clk) begin
    if (rst_n && raw_rx_valid) begin
      if (raw_rx_beat.first) raw_cur.delete();
      for (int lane = 0; lane < 8; lane++) begin
        if (raw_rx_beat.keep[lane]) raw_cur.push_back(raw_rx_beat.data[8*lane+:8]);
      end
      if (!raw_rx_user.fcs_ok) fail("raw: fcs_ok clear");
      if (raw_rx_beat.last) begin
        match_stream("raw", exp_raw, raw_cur, raw_rx_beat.error, int'(raw_rx_user.vlans));
        if (!raw_rx_beat.error) raw_frames_ok++;
      end
    end
    if (rst_n && ctl_rx_valid) begin
      if (ctl_rx_beat.first) ctl_cur.delete();
      for (int lane = 0; lane < 8; lane++) begin
        if (ctl_rx_beat.keep[lane]) ctl_cur.push_back(ctl_rx_beat.data[8*lane+:8]);
      end
      if (ctl_rx_beat.last) begin
        match_stream("ctl", exp_ctl, ctl_cur, ctl_rx_beat.error, -1);
        if (!ctl_rx_beat.error) ctl_frames_ok++;
      end
    end
    if (rst_n) begin
      for (int i = 0; i < STAT_N; i++) got_stat[i] += int'(stat_out[i]);
    end
  end

  // ===========================================================================
  // Descriptor consumer acting as tmb_tcp_rx
  // ===========================================================================

  typedef struct {
    tmb_rx_desc_t desc;
    bytes_t       payload;
  } pend_t;

  pend_t pend_q[$];
  int    descs_ok;
  bit    reader_hold;

  always @(posedge clk) begin
    if (rst_n && rxd_valid && rxd_ready) begin
      if (exp_rxd.size() == 0) begin
        fail("rxd: unexpected descriptor");
      end else begin
        exp_desc_t e;
        tmb_rx_desc_t got;
        e = exp_rxd.pop_front();
        got = rxd;
        got.payload_ptr = '0;
        if (got != e.desc) begin
          fail($sformatf(
               "rxd: got s%0d seq %h ack %h fl %h win %h len %0d opts %h, expected s%0d seq %h ack %h fl %h win %h len %0d opts %h",
               got.session,
               got.seq,
               got.ack,
               got.flags,
               got.window,
               got.payload_len,
               got.opts,
               e.desc.session,
               e.desc.seq,
               e.desc.ack,
               e.desc.flags,
               e.desc.window,
               e.desc.payload_len,
               e.desc.opts
               ));
        end else begin
          pend_t p;
          p.desc    = rxd;
          p.payload = e.payload;
          if (rxd.payload_len != 0) pend_q.push_back(p);
          descs_ok++;
        end
      end
    end
  end

  task automatic reader();
    forever begin
      @(negedge clk);
      if (pend_q.size() != 0 && !reader_hold && rst_n) begin
        pend_t  p = pend_q.pop_front();
        int     off = int'(p.desc.payload_ptr[4:0]);
        int     words = (off + int'(p.desc.payload_len) + 31) / 32;
        bytes_t got;
        for (int w = 0; w < words; w++) begin
          ing_rd_en   = 1'b1;
          ing_rd_addr = p.desc.payload_ptr[12:5] + 8'(w);
          @(negedge clk);
          ing_rd_en = 1'b0;
          @(negedge clk);
          for (int i = 0; i < 32; i++) got.push_back(ing_rd_data[8*i+:8]);
        end
        for (int i = 0; i < off; i++) void'(got.pop_front());
        while (got.size() > p.payload.size()) void'(got.pop_back());
        if (got != p.payload)
          fail($sformatf("ingress: payload mismatch, %0d bytes", p.payload.size()));
        ing_free_valid = 1'b1;
        ing_free_words = 9'(words);
        @(negedge clk);
        ing_free_valid = 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic cam_write(int s, logic valid, logic [31:0] ip, logic [15:0] pport,
                           logic [15:0] lport);
    cam_wr_valid = 1'b1;
    cam_wr = '{
        session: SESSION_W'(s),
        valid: valid,
        peer_ip: ip,
        peer_port: pport,
        local_port: lport
    };
    @(negedge clk);
    cam_wr_valid = 1'b0;
    cam_valid_m[s] = valid;
    cam_ip_m[s]    = ip;
    cam_pport_m[s] = pport;
    cam_lport_m[s] = lport;
  endtask

  function automatic frame_c session_frame(int s, int plen);
    frame_c f = new();
    f.src = cam_ip_m[s];
    f.sport = cam_pport_m[s];
    f.dport = cam_lport_m[s];
    f.seq = $urandom;
    f.ack = $urandom;
    f.flags = 8'h18;
    f.window = 16'($urandom);
    for (int i = 0; i < plen; i++) f.payload.push_back(8'($urandom));
    return f;
  endfunction

  task automatic drain(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic check_empty(string phase);
    foreach (exp_raw[i]) if (!exp_raw[i].err_ok) fail($sformatf("%s: raw frame missing", phase));
    foreach (exp_ctl[i]) if (!exp_ctl[i].err_ok) fail($sformatf("%s: ctl frame missing", phase));
    if (exp_rxd.size() != 0) fail($sformatf("%s: %0d descriptors missing", phase, exp_rxd.size()));
    exp_raw.delete();
    exp_ctl.delete();
    for (int i = 0; i < STAT_N; i++) begin
      if (exp_stat[i] != got_stat[i]) begin
        fail($sformatf(
             "%s: statistic %0d counted %0d, expected %0d", phase, i, got_stat[i], exp_stat[i]));
      end
    end
  endtask

  function automatic void add_ts(frame_c f, logic [31:0] tsval, logic [31:0] tsecr);
    f.tcp_opts = {
      8'd1,
      8'd1,
      8'd8,
      8'd10,
      tsval[31:24],
      tsval[23:16],
      tsval[15:8],
      tsval[7:0],
      tsecr[31:24],
      tsecr[23:16],
      tsecr[15:8],
      tsecr[7:0]
    };
    f.ts_valid = 1;
    f.tsval = tsval;
    f.tsecr = tsecr;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_directed();
    frame_c f;
    // Plain session segments with 0, 1 and 2 tags
    for (int v = 0; v < 3; v++) begin
      f = session_frame(v, 100 + v);
      f.vlans = v;
      send(f, 3);
      f = session_frame(v + 3, 0);
      f.vlans = v;
      send(f, 0);
    end
    // IP options up to IHL 15, with and without tags
    for (int ihl = 6; ihl <= 15; ihl += 3) begin
      f = session_frame(7, 33);
      f.ihl = ihl;
      f.vlans = ihl % 3;
      send(f, 2);
    end
    // TCP options: SYN-ACK style, timestamps, unknown kinds and EOL
    f = session_frame(8, 0);
    f.flags = 8'h12;
    f.tcp_opts = {
      8'd2,
      8'd4,
      8'h05,
      8'hB4,
      8'd1,
      8'd3,
      8'd3,
      8'd7,
      8'd4,
      8'd2,
      8'd8,
      8'd10,
      8'h11,
      8'h22,
      8'h33,
      8'h44,
      8'h55,
      8'h66,
      8'h77,
      8'h88
    };
    f.mss_valid = 1;
    f.mss = 16'h05B4;
    f.ws_valid = 1;
    f.ws = 7;
    f.ts_valid = 1;
    f.tsval = 32'h11223344;
    f.tsecr = 32'h55667788;
    send(f, 1);
    f = session_frame(9, 17);
    add_ts(f, 32'hDEADBEEF, 32'h01020304);
    f.vlans = 2;
    f.ihl   = 15;
    send(f, 0);
    f = session_frame(10, 5);
    f.tcp_opts = {8'd30, 8'd6, 8'h1, 8'h2, 8'h3, 8'h4, 8'd1, 8'd0, 8'd2, 8'd4, 8'h01, 8'h02};
    send(f, 0);
    f = session_frame(11, 5);
    f.tcp_opts = {8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd3, 8'd3, 8'd20};
    f.ws_valid = 1;
    f.ws = 14;
    send(f, 0);
    f = session_frame(12, 9);
    f.tcp_opts = {8'd2, 8'd1, 8'h05, 8'hB4};  // bad length stops the walk
    send(f, 0);
    // Bad checksums
    f = session_frame(13, 40);
    f.bad_ip_csum = 1;
    send(f, 0);
    f = session_frame(14, 41);
    f.bad_tcp_csum = 1;
    send(f, 0);
    f = session_frame(15, 1);
    f.bad_tcp_csum = 1;
    f.sport = 16'd1;
    send(f, 0);
    // Malformed headers
    f = session_frame(16, 20);
    f.ihl = 4;
    send(f, 0);
    f = session_frame(17, 20);
    f.version = 6;
    send(f, 0);
    f = session_frame(18, 2);
    f.doff_override = 15;
    send(f, 0);
    f = session_frame(19, 2);
    f.doff_override = 3;
    send(f, 0);
    // MAC errors and runts
    f = session_frame(20, 300);
    f.mac_error = 1;
    send(f, 0);
    f = session_frame(21, 0);
    f.mac_error = 1;
    f.cut = 5;
    send(f, 0);
    f = session_frame(21, 0);
    f.mac_error = 1;
    f.cut = 22;
    send(f, 0);
    f = new();
    f.kind = K_UDP;
    f.mac_error = 1;
    send(f, 1);
    // CAM miss
    f = session_frame(22, 12);
    f.dport = f.dport + 1;
    send(f, 0);
    // ARP
    f = new();
    f.kind = K_ARP;
    f.da = '1;
    send(f, 0);
    f = new();
    f.kind = K_ARP;
    f.da = '1;
    f.arp_tpa = LOCAL_IP + 1;
    f.vlans = 1;
    send(f, 0);
    // ICMP
    f = new();
    f.kind = K_ICMP;
    for (int i = 0; i < 56; i++) f.payload.push_back(8'(i));
    send(f, 0);
    f = new();
    f.kind = K_ICMP;
    f.icmp_type = 0;
    send(f, 0);
    f = new();
    f.kind = K_ICMP;
    f.bad_ip_csum = 1;
    send(f, 0);
    f = new();
    f.kind = K_ICMP;
    f.dst = LOCAL_IP + 5;
    f.vlans = 2;
    send(f, 0);
    // Fragments, UDP, other EtherTypes, foreign and multicast addresses
    f = session_frame(23, 30);
    f.mf = 1;
    send(f, 0);
    f = session_frame(24, 30);
    f.frag_off = 13'd100;
    send(f, 0);
    f = new();
    f.kind = K_UDP;
    for (int i = 0; i < 100; i++) f.payload.push_back(8'(i));
    send(f, 0);
    f = new();
    f.kind = K_OTHER;
    f.etype = 16'h86DD;
    f.vlans = 1;
    send(f, 0);
    f = session_frame(25, 10);
    f.da = 48'h02_00_00_00_00_99;
    send(f, 0);
    f = new();
    f.kind = K_UDP;
    f.da = 48'h01_00_5E_00_00_01;
    f.dst = 32'hE000_0001;
    send(f, 0);
    // IPv4 datagram cut short by the MAC without an error flag
    f = session_frame(26, 200);
    f.cut = 120;
    send(f, 0);
    drain(200);
    check_empty("directed");
  endtask

  task automatic test_full_rate(int frames);
    frame_c f;
    int     start_cycle;
    int     drops_before = got_stat[ST_RX_INGRESS_DROP];
    int     descs_before = descs_ok;
    for (int i = 0; i < frames; i++) begin
      f = session_frame($urandom_range(SESSIONS_USED - 1), 6);
      // 60 bytes on the MAC side is a 64-byte frame, 10.5 cycles apart on the wire
      send(f, 2 + (i % 2));
    end
    drain(300);
    if (descs_ok - descs_before != frames) begin
      fail($sformatf("full rate: %0d of %0d segments delivered", descs_ok - descs_before, frames));
    end
    if (got_stat[ST_RX_INGRESS_DROP] != drops_before) fail("full rate: ingress drops");
    check_empty("full rate");
  endtask

  task automatic test_random(int frames);
    frame_c f;
    for (int i = 0; i < frames; i++) begin
      int r = $urandom_range(99);
      if (r < 55) begin
        f = session_frame($urandom_range(SESSIONS_USED - 1),
                          $urandom_range(3) == 0 ? 0 : $urandom_range(1, 700));
        if ($urandom_range(3) == 0) add_ts(f, $urandom, $urandom);
        f.ihl = ($urandom_range(4) == 0) ? $urandom_range(5, 15) : 5;
        if ($urandom_range(20) == 0) f.bad_tcp_csum = 1;
        if ($urandom_range(30) == 0) f.bad_ip_csum = 1;
        if ($urandom_range(30) == 0) f.mac_error = 1;
        if ($urandom_range(25) == 0) f.sport = f.sport ^ 16'h8000;
      end else if (r < 65) begin
        f = new();
        f.kind = K_ARP;
        f.da = '1;
        if ($urandom_range(1)) f.arp_tpa = $urandom;
      end else if (r < 75) begin
        f = new();
        f.kind = K_ICMP;
        for (int k = 0; k < $urandom_range(0, 64); k++) f.payload.push_back(8'($urandom));
      end else if (r < 85) begin
        f = new();
        f.kind = K_UDP;
        for (int k = 0; k < $urandom_range(0, 300); k++) f.payload.push_back(8'($urandom));
      end else if (r < 92) begin
        f = new();
        f.kind = K_OTHER;
        f.etype = 16'(16'h9000 + $urandom_range(100));
      end else begin
        f = new();
        f.kind = K_UDP;
        f.mac_error = 1;
        f.cut = $urandom_range(1, 59);
      end
      f.vlans = $urandom_range(2);
      send(f, $urandom_range(3) == 0 ? 0 : $urandom_range(0, 4));
    end
    drain(400);
    check_empty("random");
  endtask

  task automatic test_ingress_full();
    frame_c f;
    // Payload waits unread; header-only segments must keep passing.
    ingress_paused = 1;
    reader_hold = 1;
    model_words = 0;
    model_descs = 0;
    for (int i = 0; i < 60; i++) begin
      f = session_frame(i % SESSIONS_USED, (i % 3 == 2) ? 0 : 200);
      send(f, 1);
    end
    drain(100);
    if (got_stat[ST_RX_INGRESS_DROP] == 0) fail("ingress full: no drops counted");
    if (ingress_used < 9'd200) fail($sformatf("ingress full: ingress_used %0d", ingress_used));
    reader_hold = 0;
    ingress_paused = 0;
    drain(3000);
    if (ingress_used != 0) fail($sformatf("ingress: %0d words still in use", ingress_used));
    check_empty("ingress full");
  endtask

  task automatic test_reset();
    frame_c f;
    // Reset in the middle of a frame, then traffic from the first cycle after
    fork
      begin
        f = session_frame(1, 500);
        void'(build(f));
        for (int k = 0; k < 30; k++) begin
          rx_valid = 1'b1;
          rx_beat  = '{data: 64'($urandom), keep: 8'hFF, first: (k == 0), last: 1'b0, error: 1'b0};
          @(negedge clk);
        end
      end
      begin
        repeat (12) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    rx_valid = 1'b0;
    repeat (3) @(negedge clk);
    exp_raw.delete();
    exp_ctl.delete();
    exp_rxd.delete();
    pend_q.delete();
    for (int i = 0; i < STAT_N; i++) begin
      exp_stat[i] = 0;
      got_stat[i] = 0;
    end
    cam_valid_m = '0;
    rst_n = 1'b1;
    @(negedge clk);
    // CAM write in the first cycle after reset, then a frame right behind it
    cam_write(5, 1, 32'hC0A8_0105, 16'd7000, 16'd41000);
    f = session_frame(5, 64);
    send(f, 0);
    f = new();
    f.kind = K_ARP;
    f.da = '1;
    send(f, 0);
    drain(200);
    check_empty("reset");
  endtask

  // Reset in the middle of a session frame, with every model cleared
  task automatic reset_in_frame(int beats);
    fork
      begin
        for (int k = 0; k < beats + 8; k++) begin
          rx_valid = 1'b1;
          rx_beat  = '{data: 64'($urandom), keep: 8'hFF, first: (k == 0), last: 1'b0, error: 1'b0};
          @(negedge clk);
        end
      end
      begin
        repeat (beats) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    rx_valid = 1'b0;
    rx_beat  = '0;
    exp_raw.delete();
    exp_ctl.delete();
    exp_rxd.delete();
    pend_q.delete();
    for (int i = 0; i < STAT_N; i++) begin
      exp_stat[i] = 0;
      got_stat[i] = 0;
    end
    cam_valid_m = '0;
  endtask

  // Release reset with the first beat of f in the first cycle after it. A
  // session frame has its CAM entry written in that same cycle.
  task automatic release_with_frame(frame_c f, int session);
    rst_n = 1'b1;
    if (session >= 0) begin
      cam_wr_valid = 1'b1;
      cam_wr = '{
          session: SESSION_W'(session),
          valid: 1'b1,
          peer_ip: f.src,
          peer_port: f.sport,
          local_port: f.dport
      };
      cam_valid_m[session] = 1'b1;
      cam_ip_m[session] = f.src;
      cam_pport_m[session] = f.sport;
      cam_lport_m[session] = f.dport;
    end
    fork
      send(f, 0);
      begin
        @(negedge clk);
        cam_wr_valid = 1'b0;
      end
    join
  endtask

  task automatic test_first_cycle();
    frame_c f;
    tmb_glb_cfg_t cfg_run;
    int raw0;
    int ctl0;
    int descs0;
    cfg_run = glb_cfg;

    // Session segment
    reset_in_frame(9);
    f = new();
    f.src = 32'hC0A8_0133;
    f.sport = 16'd6100;
    f.dport = 16'd42000;
    f.flags = 8'h18;
    for (int i = 0; i < 90; i++) f.payload.push_back(8'($urandom));
    descs0 = descs_ok;
    release_with_frame(f, 17);
    drain(100);
    check_empty("first cycle, session");
    if (descs_ok != descs0 + 1) fail("first cycle: session segment not delivered on rxd");

    // Raw frame
    reset_in_frame(4);
    f = new();
    f.kind = K_UDP;
    f.payload = {8'h11, 8'h22, 8'h33};
    raw0 = raw_frames_ok;
    release_with_frame(f, -1);
    drain(100);
    check_empty("first cycle, raw");
    if (raw_frames_ok != raw0 + 1) fail("first cycle: raw frame not delivered on raw_rx");

    // ARP for the local address
    reset_in_frame(6);
    f = new();
    f.kind = K_ARP;
    f.da = '1;
    ctl0 = ctl_frames_ok;
    release_with_frame(f, -1);
    drain(100);
    check_empty("first cycle, ARP");
    if (ctl_frames_ok != ctl0 + 1) fail("first cycle: ARP frame not delivered on ctl_rx");

    // Configuration at its reset values, as the block holds it after a reset.
    // A unicast frame is then not addressed, and a broadcast one is.
    glb_cfg = '0;
    reset_in_frame(5);
    f = new();
    f.kind = K_OTHER;
    f.etype = 16'h88B5;
    raw0 = raw_frames_ok;
    release_with_frame(f, -1);
    f = new();
    f.kind = K_OTHER;
    f.etype = 16'h88B5;
    f.da = '1;
    send(f, 0);
    f = new();
    f.kind = K_ARP;
    f.da = '1;
    f.arp_tpa = '0;
    ctl0 = ctl_frames_ok;
    send(f, 0);
    drain(100);
    check_empty("first cycle, reset configuration");
    if (raw_frames_ok != raw0 + 1) fail("first cycle: broadcast frame not delivered on raw_rx");
    if (ctl_frames_ok != ctl0 + 1) fail("first cycle: ARP for address 0 not delivered on ctl_rx");
    glb_cfg = cfg_run;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    glb_cfg           = '0;
    glb_cfg.local_mac = LOCAL_MAC;
    glb_cfg.local_ip  = LOCAL_IP;
    rx_valid          = 1'b0;
    rx_beat           = '0;
    cam_wr_valid      = 1'b0;
    cam_wr            = '0;
    rxd_ready         = 1'b1;
    ing_rd_en         = 1'b0;
    ing_rd_addr       = '0;
    ing_free_valid    = 1'b0;
    ing_free_words    = '0;
    cam_valid_m       = '0;
    errors            = 0;
    reader_hold       = 0;
    ingress_paused    = 0;
    for (int i = 0; i < STAT_N; i++) begin
      exp_stat[i] = 0;
      got_stat[i] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      reader();
    join_none
    for (int s = 0; s < SESSIONS_USED; s++) begin
      cam_write(s, 1, 32'hC0A8_0100 + 32'(s % 7), 16'(2000 + s), 16'(40000 + s));
    end

    test_directed();
    $display("directed: raw %0d ctl %0d descriptors %0d errors %0d", raw_frames_ok, ctl_frames_ok,
             descs_ok, errors);
    test_full_rate(3000);
    $display("full rate: descriptors %0d errors %0d", descs_ok, errors);
    test_random(1500);
    $display("random: raw %0d ctl %0d descriptors %0d errors %0d", raw_frames_ok, ctl_frames_ok,
             descs_ok, errors);
    test_ingress_full();
    $display("ingress full: drops %0d errors %0d", got_stat[ST_RX_INGRESS_DROP], errors);
    test_reset();
    $display("reset: errors %0d", errors);
    test_first_cycle();
    $display("first cycle: errors %0d", errors);

    if (errors == 0) begin
      $display("PASS tb_rx_parse: %0d beats, %0d descriptors, %0d raw, %0d ctl", beats_sent,
               descs_ok, raw_frames_ok, ctl_frames_ok);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_rx_parse: %0d errors", errors);
    end
  end

  initial begin
    #2000000;
    $fatal(1, "FAIL tb_rx_parse: timeout");
  end

endmodule
