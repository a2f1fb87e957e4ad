// =============================================================================
// tb_retx_buf.sv : unit testbench of the retransmit buffer
// =============================================================================

module tb_retx_buf;

  import tmb_pkg::*;

  localparam int RING = 4096;
  localparam int TEST_SESSIONS = 4;
  localparam int WRAP_SESSION = SESSIONS - 1;
  localparam int EVEN_SESSION = (SESSIONS > 42) ? 42 : SESSIONS / 4;
  localparam int LATENCY_LIMIT = 15;
  localparam int CAP_DONE_LIMIT = 8;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                              clk;
  logic                              rst_n;
  tmb_glb_cfg_t                      glb_cfg;
  tmb_sess_cfg_t     [ SESSIONS-1:0] sess_cfg;
  tmb_mirror_t       [ SESSIONS-1:0] mirror;
  tmb_rx_mirror_t    [ SESSIONS-1:0] rx_mirror;
  logic                              scfg_wr_valid;
  tmb_sess_cfg_wr_t                  scfg_wr;
  logic                              mirror_wr_valid;
  tmb_mirror_wr_t                    mirror_wr;
  logic              [RXM_LANES-1:0] rxm_wr_valid;
  tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr;
  logic              [         31:0] ts_now;
  logic                              cap_valid;
  tmb_cap_t                          cap;
  logic                              cap_done_valid;
  tmb_cap_done_t                     cap_done;
  logic                              req_valid;
  logic                              req_ready;
  tmb_retx_req_t                     req;
  tmb_retx_pin_t                     pin;
  logic                              retx_valid;
  logic                              retx_ready;
  tmb_txd_t                          retx_desc;
  tmb_txb_t                          retx_beat;
  tmb_stat_t                         stat_out;

  tmb_retx_buf dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .glb_cfg        (glb_cfg),
      .scfg_wr_valid  (scfg_wr_valid),
      .scfg_wr        (scfg_wr),
      .mirror_wr_valid(mirror_wr_valid),
      .mirror_wr      (mirror_wr),
      .rxm_wr_valid   (rxm_wr_valid),
      .rxm_wr         (rxm_wr),
      .ts_now         (ts_now),
      .cap_valid      (cap_valid),
      .cap            (cap),
      .cap_done_valid (cap_done_valid),
      .cap_done       (cap_done),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req            (req),
      .pin            (pin),
      .retx_valid     (retx_valid),
      .retx_ready     (retx_ready),
      .retx_desc      (retx_desc),
      .retx_beat      (retx_beat),
      .stat_out       (stat_out)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned cyc;
  always @(posedge clk) cyc <= cyc + 1;

  // ===========================================================================
  // Table owners
  // ===========================================================================

  // sess_cfg, mirror and rx_mirror stand for the owners' tables. A session
  // whose entry differs from the one last sent goes out on the write-back,
  // the session of a waiting request first, so the unit's copies follow the
  // tables from the next edge on. A reset clears what was sent together with
  // the unit's copies, so every entry is sent again after it.
  tmb_sess_cfg_t  [SESSIONS-1:0] cfg_sent;
  tmb_mirror_t    [SESSIONS-1:0] mir_sent;
  tmb_rx_mirror_t [SESSIONS-1:0] rxm_sent;
  logic                          lane_clash;
  int                            lane_clashes;

  function automatic int pick(input logic [SESSIONS-1:0] differs, input int skip);
    if (req_valid && differs[req.session] && int'(req.session) != skip) return int'(req.session);
    for (int s = 0; s < SESSIONS; s++) if (differs[s] && s != skip) return s;
    return -1;
  endfunction

  // The owners sweep their own tables after reset, in the same cycles as the
  // unit's copies, and send no write-back until the sweep is over.
  int owner_sweep_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_sweep_left <= SESSIONS;
    end else if (owner_sweep_left != 0) begin
      owner_sweep_left <= owner_sweep_left - 1;
    end
  end

  always_comb begin
    logic [SESSIONS-1:0] cfg_differs;
    logic [SESSIONS-1:0] mir_differs;
    logic [SESSIONS-1:0] rxm_differs;
    int                  cfg_s;
    int                  mir_s;
    int                  rxm_s0;
    int                  rxm_s1;
    for (int s = 0; s < SESSIONS; s++) begin
      cfg_differs[s] = (sess_cfg[s] != cfg_sent[s]) && (owner_sweep_left == 0);
      mir_differs[s] = (mirror[s] != mir_sent[s]) && (owner_sweep_left == 0);
      rxm_differs[s] = (rx_mirror[s] != rxm_sent[s]) && (owner_sweep_left == 0);
    end
    cfg_s           = pick(cfg_differs, -1);
    mir_s           = pick(mir_differs, -1);
    rxm_s0          = pick(rxm_differs, -1);
    rxm_s1          = pick(rxm_differs, rxm_s0);
    scfg_wr_valid   = (cfg_s >= 0);
    scfg_wr         = '{session: SESSION_W'(cfg_s), rec: sess_cfg[SESSION_W'(cfg_s)]};
    mirror_wr_valid = (mir_s >= 0);
    mirror_wr       = '{session: SESSION_W'(mir_s), rec: mirror[SESSION_W'(mir_s)]};
    rxm_wr_valid[0] = (rxm_s0 >= 0);
    rxm_wr[0]       = '{session: SESSION_W'(rxm_s0), rec: rx_mirror[SESSION_W'(rxm_s0)]};
    rxm_wr_valid[1] = (rxm_s1 >= 0);
    rxm_wr[1]       = '{session: SESSION_W'(rxm_s1), rec: rx_mirror[SESSION_W'(rxm_s1)]};
    // Now and then one session goes on both lanes, with a wrong record on
    // lane 0, and lane 1 must win
    if (lane_clash && rxm_s0 >= 0 && rxm_s1 < 0) begin
      rxm_wr_valid = '1;
      rxm_wr[1]    = rxm_wr[0];
      rxm_wr[0].rec = ~rxm_wr[1].rec;
    end
  end

  always @(negedge clk) lane_clash <= ($urandom % 4 == 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sent <= {SESSIONS{SESS_CFG_RESET}};
      mir_sent <= '0;
      rxm_sent <= '0;
    end else begin
      if (scfg_wr_valid) cfg_sent[scfg_wr.session] <= scfg_wr.rec;
      if (mirror_wr_valid) mir_sent[mirror_wr.session] <= mirror_wr.rec;
      for (int l = 0; l < RXM_LANES; l++) begin
        if (rxm_wr_valid[l]) rxm_sent[rxm_wr[l].session] <= rxm_wr[l].rec;
      end
      if (&rxm_wr_valid && rxm_wr[0].session == rxm_wr[1].session) lane_clashes <= lane_clashes + 1;
    end
  end

  // ===========================================================================
  // Backdoor view of the bank macros
  // ===========================================================================

  // A reduced build has one macro row per bank. A row it lacks reads as
  // zero, which fails any ring check that reaches it.
  localparam int RAM_ROWS = (tmb_retx_pkg::BANK_DEPTH + 255) / 256;

  for (genvar b = 0; b < 8; b++) begin : g_peek_b
    for (genvar r = 0; r < 4; r++) begin : g_peek_r
      if (r < RAM_ROWS) begin : g_row
        function automatic logic [255:0] peek(input int addr);
          return dut.g_bank[b].u_bank.u_ram.g_256x256.g_row[r].g_col[0].u_macro.storage[addr];
        endfunction
      end else begin : g_row
        function automatic logic [255:0] peek(input int addr);
          return '0;
        endfunction
      end
    end
  end

  function automatic logic [255:0] peek_word(input int bank, input int row);
    int addr;
    addr = row % 256;
    case (bank * 4 + row / 256)
      0: return g_peek_b[0].g_peek_r[0].g_row.peek(addr);
      1: return g_peek_b[0].g_peek_r[1].g_row.peek(addr);
      2: return g_peek_b[0].g_peek_r[2].g_row.peek(addr);
      3: return g_peek_b[0].g_peek_r[3].g_row.peek(addr);
      4: return g_peek_b[1].g_peek_r[0].g_row.peek(addr);
      5: return g_peek_b[1].g_peek_r[1].g_row.peek(addr);
      6: return g_peek_b[1].g_peek_r[2].g_row.peek(addr);
      7: return g_peek_b[1].g_peek_r[3].g_row.peek(addr);
      8: return g_peek_b[2].g_peek_r[0].g_row.peek(addr);
      9: return g_peek_b[2].g_peek_r[1].g_row.peek(addr);
      10: return g_peek_b[2].g_peek_r[2].g_row.peek(addr);
      11: return g_peek_b[2].g_peek_r[3].g_row.peek(addr);
      12: return g_peek_b[3].g_peek_r[0].g_row.peek(addr);
      13: return g_peek_b[3].g_peek_r[1].g_row.peek(addr);
      14: return g_peek_b[3].g_peek_r[2].g_row.peek(addr);
      15: return g_peek_b[3].g_peek_r[3].g_row.peek(addr);
      16: return g_peek_b[4].g_peek_r[0].g_row.peek(addr);
      17: return g_peek_b[4].g_peek_r[1].g_row.peek(addr);
      18: return g_peek_b[4].g_peek_r[2].g_row.peek(addr);
      19: return g_peek_b[4].g_peek_r[3].g_row.peek(addr);
      20: return g_peek_b[5].g_peek_r[0].g_row.peek(addr);
      21: return g_peek_b[5].g_peek_r[1].g_row.peek(addr);
      22: return g_peek_b[5].g_peek_r[2].g_row.peek(addr);
      23: return g_peek_b[5].g_peek_r[3].g_row.peek(addr);
      24: return g_peek_b[6].g_peek_r[0].g_row.peek(addr);
      25: return g_peek_b[6].g_peek_r[1].g_row.peek(addr);
      26: return g_peek_b[6].g_peek_r[2].g_row.peek(addr);
      27: return g_peek_b[6].g_peek_r[3].g_row.peek(addr);
      28: return g_peek_b[7].g_peek_r[0].g_row.peek(addr);
      29: return g_peek_b[7].g_peek_r[1].g_row.peek(addr);
      30: return g_peek_b[7].g_peek_r[2].g_row.peek(addr);
      31: return g_peek_b[7].g_peek_r[3].g_row.peek(addr);
      default: return '0;
    endcase
  endfunction

  // Ring byte of a session as the RAM holds it
  function automatic byte unsigned ram_byte(input int s, input int pos);
    int word;
    logic [255:0] w;
    word = (pos / 32) % 128;
    w = peek_word(word % 8, s * 16 + word / 8);
    return w[8*(pos%32)+:8];
  endfunction

  // ===========================================================================
  // Reference ring contents
  // ===========================================================================

  byte unsigned ring[SESSIONS][RING];
  int test_session[TEST_SESSIONS] = '{5, EVEN_SESSION, WRAP_SESSION, 0};
  int errors;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
    $fatal(1, "tb_retx_buf: %s", msg);
  endtask

  task automatic check_ring(input int s);
    for (int pos = 0; pos < RING; pos++) begin
      if (ram_byte(s, pos) != ring[s][pos]) begin
        fail($sformatf(
             "session %0d ring byte %0d is %02x, expected %02x",
             s,
             pos,
             ram_byte(
                 s, pos
             ),
             ring[s][pos]
             ));
      end
    end
  endtask

  // ===========================================================================
  // Capture driver and completion check
  // ===========================================================================

  logic     [1:0] done_expect   [$];
  int             done_due      [$];
  int             captures_done;
  logic     [1:0] next_ctx;
  semaphore       cap_lock;

  // Beats carry junk outside keep, which must never reach the RAM.
  task automatic capture(input int s, input logic [31:0] seq0, input int len, input int lane0);
    logic [31:0] beat_seq;
    int          beats;
    int          pos;
    logic [ 1:0] ctx;
    cap_lock.get();
    ctx      = next_ctx;
    next_ctx = next_ctx + 1'b1;
    beat_seq = seq0 - 32'(lane0);
    beats    = (lane0 + len + 7) / 8;
    pos      = 0;
    for (int k = 0; k < beats; k++) begin
      @(negedge clk);
      cap_valid   = 1'b1;
      cap.session = SESSION_W'(s);
      cap.seq     = beat_seq + 32'(8 * k);
      cap.first   = (k == 0);
      cap.last    = (k == beats - 1);
      cap.ctx     = ctx;
      cap.keep    = '0;
      for (int l = 0; l < 8; l++) begin
        byte unsigned value;
        value = 8'($urandom);
        cap.data[8*l+:8] = value;
        if ((8 * k + l >= lane0) && (pos < len)) begin
          cap.keep[l] = 1'b1;
          ring[s][(beat_seq+32'(8*k+l))%RING] = value;
          pos++;
        end
      end
    end
    done_expect.push_back(ctx);
    done_due.push_back(int'(cyc) + 1 + CAP_DONE_LIMIT);
    @(negedge clk);
    cap_valid = 1'b0;
    cap       = 'x;
    repeat (2) @(negedge clk);
    cap_lock.put();
  endtask

  always @(posedge clk) begin
    if (rst_n && cap_done_valid) begin
      if (done_expect.size() == 0) fail("cap_done without a capture");
      else begin
        if (cap_done.ctx != done_expect[0]) fail("cap_done ctx out of order");
        if (int'(cyc) > done_due[0]) fail("cap_done later than its bound");
        void'(done_expect.pop_front());
        void'(done_due.pop_front());
        captures_done++;
      end
    end
    if (rst_n && done_due.size() != 0 && int'(cyc) > done_due[0] + 1) fail("cap_done missing");
  end

  // ===========================================================================
  // Retransmit frames: expectation, scheduler model and checker
  // ===========================================================================

  typedef struct {
    int           session;
    byte unsigned bytes[$];
    int           request_cycle;
  } frame_t;

  frame_t       expect_q          [$];
  byte unsigned got               [$];
  logic         in_frame;
  int           frames_seen;
  int           ready_percent;
  int           first_valid_cycle;
  int           last_latency;

  function automatic int unsigned sum16(input byte unsigned b[$], input int from, input int len,
                                        input int unsigned init);
    int unsigned acc;
    acc = init;
    for (int i = 0; i < len; i += 2) begin
      acc += 32'({b[from+i], (i + 1 < len) ? b[from+i+1] : 8'h00});
    end
    while (acc > 32'hFFFF) acc = (acc & 32'hFFFF) + (acc >> 16);
    return acc;
  endfunction

  function automatic void put32(ref byte unsigned b[$], input int at, input logic [31:0] v);
    for (int i = 0; i < 4; i++) b[at+i] = v[8*(3-i)+:8];
  endfunction

  function automatic void put16(ref byte unsigned b[$], input int at, input logic [15:0] v);
    b[at]   = v[15:8];
    b[at+1] = v[7:0];
  endfunction

  // Frame per the order-frame layout, written from the configuration alone
  function automatic frame_t build_frame(input int s, input logic [31:0] start,
                                         input logic [31:0] stop);
    frame_t      f;
    int          hlen;
    int          plen;
    int          flen;
    int unsigned acc;
    plen = int'(stop - start);
    hlen = mirror[s].ts_ok ? 66 : 54;
    if (plen > 1514 - hlen) plen = 1514 - hlen;
    flen = (hlen + plen < 60) ? 60 : hlen + plen;
    f.session = s;
    for (int i = 0; i < flen; i++) f.bytes.push_back(8'h00);
    for (int i = 0; i < 6; i++) begin
      f.bytes[i]   = sess_cfg[s].peer_mac[8*(5-i)+:8];
      f.bytes[6+i] = glb_cfg.local_mac[8*(5-i)+:8];
    end
    put16(f.bytes, 12, 16'h0800);
    f.bytes[14] = 8'h45;
    put16(f.bytes, 16, 16'(hlen - 14 + plen));
    put16(f.bytes, 20, 16'h4000);
    f.bytes[22] = 8'd64;
    f.bytes[23] = 8'd6;
    put32(f.bytes, 26, glb_cfg.local_ip);
    put32(f.bytes, 30, sess_cfg[s].peer_ip);
    put16(f.bytes, 34, mirror[s].local_port);
    put16(f.bytes, 36, sess_cfg[s].peer_port);
    put32(f.bytes, 38, start);
    put32(f.bytes, 42, rx_mirror[s].rcv_nxt);
    f.bytes[46] = (hlen == 66) ? 8'h80 : 8'h50;
    f.bytes[47] = 8'h18;
    put16(f.bytes, 48, glb_cfg.rcv_window);
    if (hlen == 66) begin
      f.bytes[54] = 8'h01;
      f.bytes[55] = 8'h01;
      f.bytes[56] = 8'h08;
      f.bytes[57] = 8'h0A;
      put32(f.bytes, 58, ts_now + mirror[s].ts_offset);
      put32(f.bytes, 62, mirror[s].ts_recent);
    end
    for (int i = 0; i < plen; i++) f.bytes[hlen+i] = ring[s][(start+32'(i))%RING];
    put16(f.bytes, 24, ~16'(sum16(f.bytes, 14, 20, 0)));
    acc = 32'(glb_cfg.local_ip[31:16]) + 32'(glb_cfg.local_ip[15:0]) +
        32'(sess_cfg[s].peer_ip[31:16]) + 32'(sess_cfg[s].peer_ip[15:0]) + 32'd6 + 32'(hlen - 34 + plen);
    put16(f.bytes, 50, ~16'(sum16(f.bytes, 34, hlen - 34 + plen, acc)));
    return f;
  endfunction

  // Scheduler: random grant delay, then ready on every cycle of the frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_ready <= 1'b0;
      in_frame   <= 1'b0;
    end else begin
      logic stay;
      stay = (retx_valid && retx_ready && !retx_beat.last) ||
          (in_frame && !(retx_valid && retx_ready && retx_beat.last));
      in_frame   <= stay;
      retx_ready <= stay || (($urandom % 100) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && retx_valid && first_valid_cycle < 0) first_valid_cycle = int'(cyc) + 1;
    if (rst_n && retx_valid && retx_ready) begin
      if (retx_beat.first != (got.size() == 0)) fail("first flag on the wrong beat");
      for (int l = 0; l < 8; l++) begin
        if (retx_beat.keep[l]) got.push_back(retx_beat.data[8*l+:8]);
      end
      if (retx_beat.last) begin
        frame_t e;
        if (expect_q.size() == 0) fail("retransmit frame without a request");
        e = expect_q.pop_front();
        if (int'(retx_desc.len) != got.size()) begin
          fail($sformatf("desc.len %0d, frame has %0d bytes", retx_desc.len, got.size()));
        end
        if (got.size() != e.bytes.size()) begin
          fail($sformatf("frame length %0d, expected %0d", got.size(), e.bytes.size()));
        end
        for (int i = 0; i < e.bytes.size(); i++) begin
          if (got[i] != e.bytes[i])
            $display("byte %0d: got %02x, expected %02x", i, got[i], e.bytes[i]);
        end
        for (int i = 0; i < e.bytes.size(); i++) begin
          if (got[i] != e.bytes[i]) begin
            fail($sformatf("frame byte %0d is %02x, expected %02x", i, got[i], e.bytes[i]));
          end
        end
        if (retx_desc.session != SESSION_W'(e.session)) fail("desc.session");
        if (retx_desc.prio != glb_cfg.urgency[sess_cfg[e.session].urgency]) fail("desc.prio");
        if (retx_desc.dscp_en != glb_cfg.dscp_en) fail("desc.dscp_en");
        if (retx_desc.tag_mode != sess_cfg[e.session].tag_mode) fail("desc.tag_mode");
        if (retx_desc.vid != sess_cfg[e.session].vid) fail("desc.vid");
        if (retx_desc.spec || retx_beat.spec || retx_beat.patch_en != '0) fail("spec fields set");
        frames_seen++;
        got.delete();
      end
    end
  end

  // ST_RETX_FRAMES pulses once per frame, one cycle after its last beat
  int stat_frames;
  always @(posedge clk) if (rst_n && stat_out[ST_RETX_FRAMES]) stat_frames++;

  // Pin monitor: released exactly one cycle after the last beat
  logic last_seen;
  always @(posedge clk) begin
    last_seen <= rst_n && retx_valid && retx_ready && retx_beat.last;
    if (rst_n && retx_valid && !pin.valid) fail("frame streaming without a pin");
    if (rst_n && last_seen && pin.valid) fail("pin held past the frame end");
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  int   req_cycle;
  logic retx_busy;

  task automatic request(input int s, input logic [31:0] seq, input int len);
    @(negedge clk);
    req_valid   = 1'b1;
    req.session = SESSION_W'(s);
    req.seq     = seq;
    req.len     = PLEN_W'(len);
    while (!req_ready) @(negedge clk);
    req_cycle = int'(cyc) + 1;
    @(negedge clk);
    req_valid = 1'b0;
    req       = 'x;
  endtask

  // Offer budget of the unit's specification, without capture traffic
  function automatic int offer_budget(input int start_offset, input int len,
                                      input logic as_requested);
    int words;
    int per_bank;
    int budget;
    int floor;
    words    = (start_offset + len + 31) / 32;
    per_bank = (words + 7) / 8;
    budget   = (as_requested ? 2 : 4) + per_bank;
    floor    = 7;
    return (budget < floor) ? floor : budget;
  endfunction

  // Request a range and check the frame that comes back
  task automatic retransmit(input int s, input logic [31:0] seq, input int len,
                            input logic expect_frame);
    logic [31:0] start;
    logic [31:0] stop;
    int          frames_before;
    int          waited;
    start = seq;
    stop  = seq + 32'(len);
    if ($signed(mirror[s].snd_una - start) > 0) start = mirror[s].snd_una;
    if ($signed(stop - mirror[s].snd_max) > 0) stop = mirror[s].snd_max;
    retx_busy         = 1'b1;
    frames_before     = frames_seen;
    first_valid_cycle = -1;
    if (expect_frame) expect_q.push_back(build_frame(s, start, stop));
    request(s, seq, len);
    if (expect_frame) begin
      @(negedge clk);
      @(negedge clk);
      if (!pin.valid || pin.start != start || pin.session != SESSION_W'(s)) begin
        fail($sformatf("pin %0d/%08x, expected %08x", pin.valid, pin.start, start));
      end
      retx_busy = 1'b0;
      waited = 0;
      while (frames_seen == frames_before) begin
        @(posedge clk);
        waited++;
        if (waited > 2000) fail("retransmit frame did not arrive");
      end
      last_latency = first_valid_cycle - req_cycle;
    end else begin
      repeat (40) begin
        @(negedge clk);
        if (pin.valid || retx_valid) fail("dropped range raised a pin or a frame");
      end
    end
    retx_busy = 1'b0;
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================

  task automatic configure();
    glb_cfg            = '0;
    glb_cfg.local_mac  = 48'h02_00_5E_10_20_30;
    glb_cfg.local_ip   = 32'hC0A8_0A01;
    glb_cfg.rcv_window = 16'hFAF0;
    for (int u = 0; u < 8; u++) glb_cfg.urgency[u] = '{pcp: 3'(7 - u), dei: u[1], dscp: 6'(5 * u + 3)};
    ts_now             = 32'h1234_5678;
    for (int s = 0; s < SESSIONS; s++) begin
      sess_cfg[s]           = '0;
      sess_cfg[s].peer_mac  = {16'h0A0B, 32'($urandom)};
      sess_cfg[s].peer_ip   = $urandom;
      sess_cfg[s].peer_port = 16'($urandom);
      sess_cfg[s].tag_mode  = tmb_tag_mode_e'(s % 3);
      sess_cfg[s].vid       = 12'($urandom);
      sess_cfg[s].svid      = 12'($urandom);
      sess_cfg[s].urgency   = URG_W'(s);
      mirror[s]             = '0;
      mirror[s].state       = TCP_ESTABLISHED;
      mirror[s].local_port  = 16'($urandom);
      mirror[s].ts_ok       = s[0];
      mirror[s].ts_recent   = $urandom;
      mirror[s].ts_offset   = $urandom;
      mirror[s].snd_una     = $urandom;
      mirror[s].snd_max     = mirror[s].snd_una;
      rx_mirror[s].rcv_nxt  = $urandom;
      rx_mirror[s].fin_rcvd = 1'b0;
    end
    // One session starts near the sequence wrap
    mirror[WRAP_SESSION].snd_una = 32'hFFFF_FA00;
    mirror[WRAP_SESSION].snd_max = 32'hFFFF_FA00;
  endtask

  task automatic reset_pulse(input int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (low_cycles) begin
      @(negedge clk);
      if (req_ready || retx_valid || pin.valid || cap_done_valid) fail("port active in reset");
    end
    rst_n = 1'b1;
  endtask

  // Fill the whole ring with captures, which also commits it
  task automatic prefill(input int s);
    int done;
    done = 0;
    while (done < RING) begin
      int len;
      len = 1 + int'($urandom % 160);
      if (len > RING - done) len = RING - done;
      capture(s, mirror[s].snd_max, len, int'($urandom % 8));
      mirror[s].snd_max += 32'(len);
      done += len;
    end
    repeat (12) @(negedge clk);
    mirror[s].snd_una = mirror[s].snd_max - 32'(RING);
  endtask

  // ===========================================================================
  // Collision phase: captures above snd_max while retransmits read below
  // ===========================================================================

  logic stream_on;
  int   collisions;

  always @(posedge clk) begin
    if (rst_n && dut.u_reader.active &&
        ((dut.u_reader.p2_left != '0 && dut.cap_en[dut.u_reader.p2_word[2:0]]) ||
         ((dut.cap_en & {
      dut.u_reader.p1_left[7] != '0,
      dut.u_reader.p1_left[6] != '0,
      dut.u_reader.p1_left[5] != '0,
      dut.u_reader.p1_left[4] != '0,
      dut.u_reader.p1_left[3] != '0,
      dut.u_reader.p1_left[2] != '0,
      dut.u_reader.p1_left[1] != '0,
      dut.u_reader.p1_left[0] != '0
    }) != '0))) begin
      collisions++;
    end
  end

  // Captured but not yet committed: snd_max follows cap_done
  int          stream_session;
  int          commit_len     [$];
  logic [31:0] cap_top;

  always @(posedge clk) begin
    if (rst_n && stream_on && cap_done_valid && commit_len.size() != 0) begin
      mirror[stream_session].snd_max <= mirror[stream_session].snd_max +
          32'(commit_len.pop_front());
    end
  end

  task automatic capture_stream(input int s);
    stream_session = s;
    cap_top        = mirror[s].snd_max;
    while (stream_on) begin
      int          len;
      logic [31:0] base;
      len  = 1 + int'($urandom % 128);
      base = mirror[s].snd_una;
      if (pin.valid && pin.session == SESSION_W'(s) && $signed(pin.start - base) < 0) begin
        base = pin.start;
      end
      if (int'(cap_top - base) + len <= RING) begin
        commit_len.push_back(len);
        capture(s, cap_top, len, ($urandom % 2 == 1) ? 6 : 2);
        cap_top += 32'(len);
      end else begin
        // Acknowledge data, never past a pinned start or during a request
        if (!retx_busy) begin
          logic [31:0] una;
          una = mirror[s].snd_una + 32'(256 + $urandom % 1024);
          if ($signed(una - mirror[s].snd_max) > 0) una = mirror[s].snd_max;
          if (pin.valid && pin.session == SESSION_W'(s) && $signed(una - pin.start) > 0) begin
            una = pin.start;
          end
          mirror[s].snd_una = una;
        end
        repeat (4) @(negedge clk);
      end
    end
    repeat (12) @(negedge clk);
  endtask

  // Clears that land on first-pass reads, and starts that follow within the sum pipeline
  localparam int SUM_PIPE_DEPTH = 6;

  int clears_in_flight;
  int quick_restarts;
  int since_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_clear <= -1;
    end else begin
      if (dut.u_reader.clear && dut.u_reader.p1_go != '0) begin
        clears_in_flight <= clears_in_flight + 1;
        since_clear <= 0;
      end else if (since_clear >= 0 && since_clear < SUM_PIPE_DEPTH) begin
        since_clear <= since_clear + 1;
      end else begin
        since_clear <= -1;
      end
      if (dut.u_reader.start && since_clear >= 0) quick_restarts <= quick_restarts + 1;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors        = 0;
    retx_busy     = 1'b0;
    ready_percent = 100;
    next_ctx      = '0;
    cap_lock      = new(1);
    cap_valid     = 1'b0;
    cap           = 'x;
    req_valid     = 1'b0;
    req           = 'x;
    rst_n         = 1'b0;
    configure();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Prefill and check the whole ring
    foreach (test_session[i]) prefill(test_session[i]);
    foreach (test_session[i]) check_ring(test_session[i]);
    $display("prefill: %0d captures, rings match", captures_done);

    // Random captures over filled rings; every other byte must stay
    for (int n = 0; n < 400; n++) begin
      int s;
      s = test_session[$urandom%TEST_SESSIONS];
      capture(s, $urandom, 1 + int'($urandom % 200), int'($urandom % 8));
      repeat ($urandom % 6) @(negedge clk);
    end
    repeat (12) @(negedge clk);
    foreach (test_session[i]) check_ring(test_session[i]);
    $display("random captures: %0d done, rings match", captures_done);

    // Retransmits of random ranges, no capture traffic
    ready_percent = 30;
    for (int n = 0; n < 200; n++) begin
      int          s;
      int          len;
      logic [31:0] seq;
      s = test_session[$urandom%TEST_SESSIONS];
      len = (n % 10 == 0) ? 2047 : 1 + int'($urandom % 1460);
      seq = mirror[s].snd_una + 32'($urandom % (RING - len));
      rx_mirror[s].rcv_nxt = $urandom;
      retransmit(s, seq, len, 1'b1);
    end
    $display("retransmit: %0d frames match", frames_seen);

    // Latency from request to offer on an idle buffer
    ready_percent = 100;
    begin
      int worst;
      int short_worst;
      worst = 0;
      short_worst = 0;
      for (int n = 0; n < 64; n++) begin
        int s;
        int len;
        s   = test_session[n%TEST_SESSIONS];
        len = (n < 32) ? 1 + (n % 8) : 1464 - (n % 8);
        retransmit(s, mirror[s].snd_una + 32'($urandom % 2048), len, 1'b1);
        if (last_latency > worst) worst = last_latency;
        if (n < 32 && last_latency > short_worst) short_worst = last_latency;
      end
      $display("latency: request to retx_valid at most %0d cycles (%0d for 1-8 bytes)", worst,
               short_worst);
      if (worst > LATENCY_LIMIT) fail("offer later than the latency limit");
    end

    // Request to retx_valid against the offer budget, every range length
    begin
      int worst_full[2];
      int worst_short;
      int worst_clipped;
      worst_full    = '{0, 0};
      worst_short   = 0;
      worst_clipped = 0;
      for (int k = 0; k < 2; k++) begin
        int s;
        int max_pay;
        s       = test_session[k];
        max_pay = mirror[s].ts_ok ? 1448 : 1460;
        for (int len = 1; len <= 1460; len++) begin
          logic [31:0] seq;
          logic        whole;
          int          budget;
          seq    = mirror[s].snd_una + 32'($urandom % (RING - len));
          whole  = len <= max_pay;
          budget = offer_budget(int'(seq[4:0]), whole ? len : max_pay, 1'b1);
          retransmit(s, seq, len, 1'b1);
          if (last_latency > budget) begin
            fail($sformatf("%0d bytes at offset %0d offered after %0d cycles, budget %0d", len,
                           seq[4:0], last_latency, budget));
          end
          if (len <= 8 && last_latency > worst_short) worst_short = last_latency;
          if (len > max_pay - 8 && last_latency > worst_full[k]) begin
            worst_full[k] = last_latency;
          end
        end
      end
      // Ranges that the clip shortens at either end
      for (int n = 0; n < 100; n++) begin
        int          s;
        int          cut;
        int          len;
        int          max_pay;
        int          sent;
        logic [31:0] seq;
        logic [31:0] start;
        int          budget;
        s       = test_session[n%2];
        max_pay = mirror[s].ts_ok ? 1448 : 1460;
        cut     = 1 + int'($urandom % 64);
        len     = cut + 1 + int'($urandom % 1460);
        if (n % 4 < 2) begin
          seq   = mirror[s].snd_una - 32'(cut);
          start = mirror[s].snd_una;
        end else begin
          seq   = mirror[s].snd_max - 32'(len - cut);
          start = seq;
        end
        sent = len - cut;
        if (sent > max_pay) sent = max_pay;
        budget = offer_budget(int'(start[4:0]), sent, 1'b0);
        retransmit(s, seq, len, 1'b1);
        if (last_latency > budget) begin
          fail($sformatf("clipped range of %0d bytes offered after %0d cycles, budget %0d", sent,
                         last_latency, budget));
        end
        if (last_latency > worst_clipped) worst_clipped = last_latency;
      end
      $display("offer budget: full-size %0d cycles (%0d with timestamps), 1-8 bytes %0d, clipped %0d",
               worst_full[1], worst_full[0], worst_short, worst_clipped);
    end

    // Pin clipping against snd_una
    begin
      int          s;
      logic [31:0] una;
      s = test_session[1];
      una = mirror[s].snd_una;
      mirror[s].snd_una = una + 32'd100;
      retransmit(s, una + 32'd37, 300, 1'b1);
      retransmit(s, una + 32'd101, 20, 1'b1);
      retransmit(s, una, 100, 1'b0);
      retransmit(s, una + 32'd10, 50, 1'b0);
      mirror[s].snd_una = una;
      // snd_una moves after the pin: the frame keeps the pinned start
      fork
        retransmit(s, una + 32'd64, 900, 1'b1);
        begin
          wait (pin.valid);
          @(negedge clk);
          mirror[s].snd_una = una + 32'd500;
        end
      join
      // Wholly acknowledged after the pin but frames_before the offer
      mirror[s].snd_una = una;
      fork
        begin
          request(s, una + 32'd1000, 1200);
        end
        begin
          wait (pin.valid);
          @(negedge clk);
          mirror[s].snd_una = una + 32'd2300;
          repeat (40) begin
            @(negedge clk);
            if (retx_valid) fail("frame offered for a range acknowledged frames_before the offer");
          end
          if (pin.valid) fail("pin kept for a dropped range");
        end
      join
      mirror[s].snd_una = una;
      // Never beyond snd_max
      mirror[s].snd_max = una + 32'd700;
      retransmit(s, una + 32'd600, 400, 1'b1);
      mirror[s].snd_max = una + 32'(RING);
    end
    $display("pin clipping and drops checked");

    // A range dropped in its first cycle, then the next range at once
    begin
      int          s;
      logic [31:0] una;
      logic [31:0] seq;
      int          frames_before;
      int          drop_cycle;
      int          accept_cycle;
      int          restarts_before;
      s               = test_session[1];
      restarts_before = quick_restarts;
      una             = mirror[s].snd_una;
      seq             = una + 32'd2301;
      frames_before   = frames_seen;
      fork
        request(s, una + 32'd1000, 1200);
        begin
          wait (pin.valid);
          @(negedge clk);
          mirror[s].snd_una = una + 32'd2300;
          expect_q.push_back(build_frame(s, seq, seq + 32'd333));
          req_valid   = 1'b1;
          req.session = SESSION_W'(s);
          req.seq     = seq;
          req.len     = PLEN_W'(333);
          @(negedge clk);
          while (pin.valid) @(negedge clk);
          drop_cycle = int'(cyc);
          while (!req_ready) @(negedge clk);
          accept_cycle = int'(cyc);
          @(negedge clk);
          req_valid = 1'b0;
          req       = 'x;
        end
      join
      if (accept_cycle != drop_cycle) begin
        fail($sformatf("second range taken %0d cycles after the drop", accept_cycle - drop_cycle));
      end
      begin
        int waited;
        waited = 0;
        while (frames_seen == frames_before) begin
          @(posedge clk);
          waited++;
          if (waited > 2000) fail("frame after a dropped range did not arrive");
        end
      end
      if (frames_seen != frames_before + 1) fail("dropped range sent a frame");
      if (clears_in_flight == 0 || quick_restarts == restarts_before) begin
        fail("no range started while a dropped range's reads were in the sum pipeline");
      end
      mirror[s].snd_una = una;
    end
    $display("drop then immediate restart checked: %0d restarts after a mid-read clear",
             quick_restarts);

    // Retransmits while captures hit the same banks
    ready_percent = 50;
    foreach (test_session[i]) begin
      int s;
      s = test_session[i];
      mirror[s].snd_una = mirror[s].snd_max - 32'd2048;
    end
    stream_on = 1'b1;
    fork
      capture_stream(test_session[0]);
      begin
        for (int n = 0; n < 150; n++) begin
          int s;
          int len;
          int outstanding;
          s           = test_session[(n%3==0)?1 : 0];
          outstanding = int'(mirror[s].snd_max - mirror[s].snd_una);
          len         = 1 + int'($urandom % ((outstanding < 1460) ? outstanding : 1460));
          retransmit(s, mirror[s].snd_una + 32'($urandom % (outstanding - len + 1)), len, 1'b1);
        end
        stream_on = 1'b0;
      end
    join
    repeat (20) @(negedge clk);
    $display("collision phase: %0d blocked bank cycles, %0d frames", collisions, frames_seen);
    if (collisions == 0) fail("no capture and retransmit collision was exercised");
    foreach (test_session[i]) check_ring(test_session[i]);

    // Reset in mid-traffic, then a request held from the first cycle after release
    begin
      int          s;
      logic [31:0] seq;
      s = test_session[2];
      ready_percent = 100;
      fork
        capture(test_session[3], mirror[test_session[3]].snd_max, 400, 3);
        begin
          @(negedge clk);
          req_valid   = 1'b1;
          req.session = SESSION_W'(s);
          req.seq     = mirror[s].snd_una;
          req.len     = PLEN_W'(1400);
          wait (retx_valid && retx_ready);
          repeat (5) @(negedge clk);
          req_valid = 1'b0;
          reset_pulse(3);
        end
      join_any
      disable fork;
      cap_lock  = new(1);
      cap_valid = 1'b0;
      expect_q.delete();
      got.delete();
      done_expect.delete();
      done_due.delete();
      // The interrupted capture leaves its range unknown, so it is written again
      seq         = mirror[test_session[3]].snd_max;
      // From the first cycle after release the request is held high. It must
      // wait out the reset sweep and be taken in the first cycle after it,
      // together with the write-backs of its session, which the owners send
      // first.
      req_valid   = 1'b1;
      req.session = SESSION_W'(s);
      req.seq     = mirror[s].snd_una + 32'd3;
      req.len     = PLEN_W'(333);
      expect_q.push_back(build_frame(s, req.seq, req.seq + 32'd333));
      begin
        int frames_before;
        int waited;
        frames_before = frames_seen;
        waited        = 0;
        while (!req_ready && waited <= SESSIONS) begin
          @(negedge clk);
          waited++;
        end
        if (waited != SESSIONS) begin
          fail($sformatf("request ready %0d cycles after reset, expected %0d", waited, SESSIONS));
        end
        if (!scfg_wr_valid || scfg_wr.session != SESSION_W'(s) || !mirror_wr_valid ||
            mirror_wr.session != SESSION_W'(s)) begin
          fail("write-backs of the request's session not in its transfer cycle");
        end
        @(negedge clk);
        // Ready falls only once the builder has left idle with this request
        if (req_ready) begin
          fail("request not taken in the first cycle after the sweep");
        end
        req_valid = 1'b0;
        wait (frames_seen != frames_before);
      end
      capture(test_session[3], seq, 400, 3);
      repeat (12) @(negedge clk);
      check_ring(test_session[3]);
    end
    $display("reset in mid-traffic checked");

    repeat (10) @(negedge clk);
    if (expect_q.size() != 0) fail("frames missing at the end");
    if (lane_clashes == 0) fail("no write on both rx_mirror lanes for one session");
    if (stat_frames != frames_seen) begin
      fail($sformatf("ST_RETX_FRAMES counted %0d, frames %0d", stat_frames, frames_seen));
    end
    if (errors == 0)
      $display(
          "PASS tb_retx_buf: %0d captures, %0d frames, %0d lane clashes",
          captures_done,
          frames_seen,
          lane_clashes
      );
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "tb_retx_buf: timeout");
  end

endmodule
