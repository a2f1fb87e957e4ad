// =============================================================================
// tb_spec_tx.sv : unit testbench of the speculative order transmit
// =============================================================================

`timescale 1ns / 1ps

module tb_spec_tx;
  import tmb_pkg::*;

  localparam int NSESS = 4;  // sessions the test configures

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.28 clk = ~clk;

  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // The session copies sweep their reset records in the first SESSIONS
  // cycles after reset. The table owners and tmb_host hold their write-backs
  // and the request channel until then, and so does the testbench.
  int since_reset = 0;
  always @(posedge clk) since_reset <= rst_n ? since_reset + 1 : 0;

  task automatic wait_sweep();
    while (since_reset < SESSIONS) @(negedge clk);
  endtask

  logic                              ord_req_tvalid = 1'b0;
  logic                              ord_req_tready;
  tmb_ord_req_t                      ord_req_tdata = '0;
  logic                              ord_fld_tvalid = 1'b0;
  logic                              ord_fld_tready;
  tmb_ord_fld_t                      ord_fld_tdata = '0;
  logic                              ord_dec_tvalid = 1'b0;
  logic                              ord_dec_tready;
  tmb_ord_dec_t                      ord_dec_tdata = '0;
  logic                              ord_sts_tvalid;
  tmb_ord_sts_t                      ord_sts_tdata;
  tmb_glb_cfg_t                      glb_cfg = '0;
  tmb_sess_cfg_t     [ SESSIONS-1:0] sess_cfg = '0;
  tmb_mirror_t       [ SESSIONS-1:0] mirror = '0;
  tmb_rx_mirror_t    [ SESSIONS-1:0] rx_mirror = '0;
  logic                              scfg_wr_valid = 1'b0;
  tmb_sess_cfg_wr_t                  scfg_wr = '0;
  logic                              mirror_wr_valid = 1'b0;
  tmb_mirror_wr_t                    mirror_wr = '0;
  logic              [RXM_LANES-1:0] rxm_wr_valid = '0;
  tmb_rx_mirror_wr_t [RXM_LANES-1:0] rxm_wr = '0;
  logic              [          7:0] pause_prio = '0;
  logic              [         31:0] ts_now = 32'h1000_0000;
  logic                              tpl_req_valid = 1'b0;
  tmb_tpl_req_t                      tpl_req = '0;
  logic                              tpl_rsp_valid;
  tmb_tpl_rsp_t                      tpl_rsp;
  logic                              spec_valid;
  logic                              spec_ready = 1'b0;
  tmb_txd_t                          spec_desc;
  tmb_txb_t                          spec_beat;
  logic              [         15:0] spec_patch;
  tmb_spec_abort_t                   spec_abort;
  logic              [ CONTEXTS-1:0] spec_commit;
  logic                              spec_done_valid = 1'b0;
  tmb_spec_done_t                    spec_done = '0;
  logic                              cap_valid;
  tmb_cap_t                          cap;
  logic                              cap_done_valid = 1'b0;
  tmb_cap_done_t                     cap_done = '0;
  tmb_retx_pin_t                     retx_pin = '0;
  logic                              commit_valid;
  logic                              commit_ready = 1'b0;
  tmb_commit_t                       commit;
  logic                              commit_wb_valid = 1'b0;
  tmb_commit_wb_t                    commit_wb = '0;
  logic              [ SESSIONS-1:0] spec_busy;
  tmb_stat_t                         stat_out;

  tmb_spec_tx dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ord_req_tvalid  (ord_req_tvalid),
      .ord_req_tready  (ord_req_tready),
      .ord_req_tdata   (ord_req_tdata),
      .ord_fld_tvalid  (ord_fld_tvalid),
      .ord_fld_tready  (ord_fld_tready),
      .ord_fld_tdata   (ord_fld_tdata),
      .ord_dec_tvalid  (ord_dec_tvalid),
      .ord_dec_tready  (ord_dec_tready),
      .ord_dec_tdata   (ord_dec_tdata),
      .ord_sts_tvalid  (ord_sts_tvalid),
      .ord_sts_tdata   (ord_sts_tdata),
      .glb_cfg         (glb_cfg),
      .scfg_wr_valid   (scfg_wr_valid),
      .scfg_wr         (scfg_wr),
      .mirror_wr_valid (mirror_wr_valid),
      .mirror_wr       (mirror_wr),
      .rxm_wr_valid    (rxm_wr_valid),
      .rxm_wr          (rxm_wr),
      .pause_prio      (pause_prio),
      .ts_now          (ts_now),
      .tpl_req_valid   (tpl_req_valid),
      .tpl_req         (tpl_req),
      .tpl_rsp_valid   (tpl_rsp_valid),
      .tpl_rsp         (tpl_rsp),
      .spec_valid      (spec_valid),
      .spec_ready      (spec_ready),
      .spec_desc       (spec_desc),
      .spec_beat       (spec_beat),
      .spec_patch      (spec_patch),
      .spec_abort      (spec_abort),
      .spec_commit     (spec_commit),
      .spec_done_valid (spec_done_valid),
      .spec_done       (spec_done),
      .cap_valid       (cap_valid),
      .cap             (cap),
      .cap_done_valid  (cap_done_valid),
      .cap_done        (cap_done),
      .retx_pin        (retx_pin),
      .commit_valid    (commit_valid),
      .commit_ready    (commit_ready),
      .commit          (commit),
      .commit_wb_valid (commit_wb_valid),
      .commit_wb       (commit_wb),
      .spec_busy       (spec_busy),
      .stat_out        (stat_out)
  );

  // ===========================================================================
  // Table owners
  // ===========================================================================

  // sess_cfg, mirror and rx_mirror are the owners' tables. A change made in
  // the testbench goes out as a write-back in the cycle of the change, one
  // session per lane and cycle, and the unit's copy takes it at the edge that
  // ends that cycle. The sent tables follow the copies, including their reset
  // values. The process runs just after the falling edge so that it sees every
  // change made at that edge.
  tmb_sess_cfg_t  [SESSIONS-1:0] scfg_sent;
  tmb_mirror_t    [SESSIONS-1:0] mirror_sent;
  tmb_rx_mirror_t [SESSIONS-1:0] rxm_sent;
  int                            mirror_first = -1;

  always @(negedge clk) begin
    int lane;
    #0.1;
    scfg_wr_valid   = 1'b0;
    mirror_wr_valid = 1'b0;
    rxm_wr_valid    = '0;
    if (!rst_n) begin
      for (int s = 0; s < SESSIONS; s++) begin
        scfg_sent[s]   = SESS_CFG_RESET;
        mirror_sent[s] = '0;
        rxm_sent[s]    = '0;
      end
    end else if (since_reset >= SESSIONS) begin
      for (int s = 0; s < SESSIONS && !scfg_wr_valid; s++) begin
        if (sess_cfg[s] != scfg_sent[s]) begin
          scfg_wr_valid  = 1'b1;
          scfg_wr.session = SESSION_W'(s);
          scfg_wr.rec    = sess_cfg[s];
          scfg_sent[s]   = sess_cfg[s];
        end
      end
      // A commit's write-back goes first, so it meets commit_wb as in tmb_tcp_state
      if (mirror_first >= 0 && mirror[mirror_first] != mirror_sent[mirror_first]) begin
        mirror_wr_valid           = 1'b1;
        mirror_wr.session         = SESSION_W'(mirror_first);
        mirror_wr.rec             = mirror[mirror_first];
        mirror_sent[mirror_first] = mirror[mirror_first];
      end
      mirror_first = -1;
      for (int s = 0; s < SESSIONS && !mirror_wr_valid; s++) begin
        if (mirror[s] != mirror_sent[s]) begin
          mirror_wr_valid   = 1'b1;
          mirror_wr.session = SESSION_W'(s);
          mirror_wr.rec     = mirror[s];
          mirror_sent[s]    = mirror[s];
        end
      end
      lane = 0;
      for (int s = 0; s < SESSIONS && lane < RXM_LANES; s++) begin
        if (rx_mirror[s] != rxm_sent[s]) begin
          rxm_wr_valid[lane]   = 1'b1;
          rxm_wr[lane].session = SESSION_W'(s);
          rxm_wr[lane].rec     = rx_mirror[s];
          rxm_sent[s]          = rx_mirror[s];
          lane++;
        end
      end
    end
  end

  int errors = 0;
  int checks = 0;

  function automatic void fail(string msg);
    $display("ERROR cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  function automatic void expect_eq(string what, longint got, longint exp);
    checks++;
    if (got != exp) fail($sformatf("%s: got 0x%0h expected 0x%0h", what, got, exp));
  endfunction

  // ===========================================================================
  // Reference model: templates
  // ===========================================================================

  typedef struct {
    int       plen;
    bit       comp;
    int       comp_off;
    bit [7:0] mask;
    int       foff[8];
    int       flen[8];
    byte      data[128];
  } tpl_t;

  tpl_t tpls[int];  // key session*4+tpl

  function automatic int oc_fold(longint sum);
    while (sum > 'hFFFF) sum = (sum & 'hFFFF) + (sum >> 16);
    return int'(sum);
  endfunction

  function automatic int sum_bytes(byte b[], int start, int len);
    longint s = 0;
    for (int i = 0; i < len; i++) begin
      if (((i) % 2) == 0) s += longint'(b[start+i] & 8'hFF) << 8;
      else s += longint'(b[start+i] & 8'hFF);
    end
    return oc_fold(s);
  endfunction

  // ===========================================================================
  // Host template access
  // ===========================================================================

  task automatic tpl_access(input bit write, input tmb_tpl_space_e space, input int s, input int t,
                            input int word, input logic [31:0] wdata, output bit err,
                            output logic [31:0] rdata);
    int waited = 0;
    @(negedge clk);
    tpl_req_valid = 1'b1;
    tpl_req.write = write;
    tpl_req.space = space;
    tpl_req.session = SESSION_W'(s);
    tpl_req.tpl = TPL_W'(t);
    tpl_req.word = 5'(word);
    tpl_req.wdata = wdata;
    @(negedge clk);
    tpl_req_valid = 1'b0;
    while (!tpl_rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 64) begin
        fail("template access not answered within 64 cycles");
        break;
      end
    end
    err   = tpl_rsp.error;
    rdata = tpl_rsp.rdata;
  endtask

  task automatic tpl_wr(input tmb_tpl_space_e space, input int s, input int t, input int word,
                        input logic [31:0] wdata, input bit exp_err, input string what);
    bit err;
    logic [31:0] rdata;
    tpl_access(1'b1, space, s, t, word, wdata, err, rdata);
    expect_eq({what, " error"}, err, exp_err);
  endtask

  task automatic tpl_rd(input tmb_tpl_space_e space, input int s, input int t, input int word,
                        output logic [31:0] rdata);
    bit err;
    tpl_access(1'b0, space, s, t, word, 0, err, rdata);
    expect_eq("read error", err, 0);
  endtask

  // Write payload, layout and fields, then publish and check the sum
  task automatic load_template(input int s, input int t, input tpl_t tp);
    logic [31:0] rdata;
    for (int w = 0; w < 32; w++) begin
      logic [31:0] word;
      for (int i = 0; i < 4; i++) word[8*i+:8] = tp.data[4*w+i];
      tpl_wr(TPL_PAYLOAD, s, t, w, word, 0, "payload write");
    end
    tpl_wr(TPL_DESCRIPTOR, s, t, 1, {tp.mask, 1'b0, 7'(tp.comp_off), 7'd0, tp.comp, 8'(tp.plen)}, 0,
           "layout write");
    for (int i = 0; i < 8; i++) begin
      tpl_wr(TPL_DESCRIPTOR, s, t, 2 + i, {21'd0, 3'(tp.flen[i] - 1), 1'b0, 7'(tp.foff[i])}, 0,
             "field write");
    end
    tpl_wr(TPL_DESCRIPTOR, s, t, 0, 1, 0, "publish");
    tpl_rd(TPL_DESCRIPTOR, s, t, 10, rdata);
    expect_eq("published sum", rdata, sum_bytes(tp.data, 0, tp.plen));
    tpl_rd(TPL_DESCRIPTOR, s, t, 0, rdata);
    expect_eq("valid after publish", rdata, 1);
    tpls[s*4+t] = tp;
  endtask

  function automatic tpl_t make_tpl(int plen, bit comp, int comp_off, int seed);
    tpl_t tp;
    tp.plen = plen;
    tp.comp = comp;
    tp.comp_off = comp_off;
    tp.mask = '0;
    for (int i = 0; i < 8; i++) begin
      tp.foff[i] = 0;
      tp.flen[i] = 1;
    end
    for (int i = 0; i < 128; i++)
    tp.data[i] = (i < plen) ? byte'((i * 37 + seed * 11 + 5) & 8'hFF) : 0;
    return tp;
  endfunction

  // ===========================================================================
  // Scheduler stand-in
  // ===========================================================================

  typedef struct {
    int  ctx;
    int  session;
    int  len;
    int  tlen;
    int  s_cycle;
    int  f_cycle;
    int  abort_cycle;
    bit  ended;
    bit  wire_commit;
    bit  wire_decided;
    byte bytes[$];
  } frame_t;

  frame_t frames[$];

  // Bytes the tagger inserts for a session
  function automatic int tag_bytes(int s);
    case (sess_cfg[s].tag_mode)
      TAG_CTAG: return 4;
      TAG_STAG: return 8;
      default:  return 0;
    endcase
  endfunction
  int stream_idx = -1;
  int next_grant = 0;
  int grant_delay = 0;  // extra cycles before a grant
  int delay_cnt = 0;
  bit sched_hold = 1'b0;
  int last_grant_cycle = -1;

  // The scheduler reads pause_prio in the cycle before a grant (interface
  // section 5.3.2), for the PCP the frame carries
  logic [7:0] pause_prev = '0;

  always @(posedge clk) pause_prev <= pause_prio;

  function automatic bit offer_paused();
    return pause_prev[spec_desc.prio.pcp];
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      spec_ready = 1'b0;
    end else if (stream_idx >= 0) begin
      spec_ready = 1'b1;
    end else if (spec_valid && spec_beat.first && !sched_hold && (cyc >= next_grant) &&
                 !offer_paused()) begin
      if (delay_cnt >= grant_delay) begin
        spec_ready = 1'b1;
        delay_cnt  = 0;
      end else begin
        spec_ready = 1'b0;
        delay_cnt++;
      end
    end else begin
      spec_ready = 1'b0;
    end
  end

  // The checksum patch of a beat arrives on spec_patch in the next cycle, as
  // tmb_tag takes it, and is written into the bytes collected for the beat
  int       patch_frame = -1;
  int       patch_at;
  bit [3:0] patch_lanes;

  // Beat collection and abort effects
  always @(posedge clk) begin
    if (!rst_n) patch_frame = -1;
    if (rst_n) begin
      if (patch_frame >= 0) begin
        for (int p = 0; p < 4; p++) begin
          if (patch_lanes[p]) begin
            frames[patch_frame].bytes[patch_at+2*p]   = spec_patch[7:0];
            frames[patch_frame].bytes[patch_at+2*p+1] = spec_patch[15:8];
          end
        end
        patch_frame = -1;
      end
      if (stream_idx >= 0 && !spec_valid) begin
        if (frames[stream_idx].abort_cycle < 0) fail("spec_valid dropped inside a frame");
        stream_idx = -1;
      end
      if (spec_valid && spec_ready) begin
        tmb_txb_t b;
        b = spec_beat;
        if (b.first) begin
          frame_t f;
          if (stream_idx >= 0) fail("first beat inside a frame");
          f.ctx = int'(spec_desc.ctx);
          f.session = int'(spec_desc.session);
          f.len = int'(spec_desc.len);
          f.tlen = f.len + tag_bytes(f.session);
          f.s_cycle = cyc;
          f.f_cycle = cyc + 3 + f.tlen / 8;
          f.abort_cycle = -1;
          f.ended = 0;
          f.wire_commit = 0;
          f.wire_decided = 0;
          frames.push_back(f);
          stream_idx = frames.size() - 1;
          last_grant_cycle = cyc;
          if (int'(b.ctx) != f.ctx) fail("beat ctx differs from descriptor");
        end
        if (stream_idx >= 0) begin
          if (b.patch_en != '0) begin
            patch_frame = stream_idx;
            patch_at    = frames[stream_idx].bytes.size();
            patch_lanes = b.patch_en;
          end
          for (int j = 0; j < 8; j++)
          if (b.keep[j]) frames[stream_idx].bytes.push_back(b.data[8*j+:8]);
          if (b.last) begin
            frames[stream_idx].ended = 1;
            next_grant = frames[stream_idx].s_cycle + (frames[stream_idx].tlen + 24 + 7) / 8;
            if (frames[stream_idx].bytes.size() != frames[stream_idx].len)
              fail("frame length mismatch");
            stream_idx = -1;
          end
        end
      end
      // MAC stand-in: abort and decision sampling
      foreach (frames[i]) begin
        if (!frames[i].wire_decided && frames[i].abort_cycle < 0) begin
          if (spec_abort.select[frames[i].ctx] && (cyc >= frames[i].s_cycle) &&
              (cyc <= frames[i].f_cycle - 1)) begin
            frames[i].abort_cycle  = cyc;
            frames[i].wire_decided = 1;
            if (i == stream_idx) next_grant = cyc + 2;
          end else if (cyc == frames[i].f_cycle - 1) begin
            frames[i].wire_decided = 1;
            frames[i].wire_commit  = spec_commit[frames[i].ctx];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Retransmit buffer and connection state stand-ins
  // ===========================================================================

  tmb_cap_t    caps                   [CONTEXTS] [$];
  int          cap_done_at            [CONTEXTS];
  int          wb_at                  [       $];
  tmb_commit_t wb_q                   [       $];
  tmb_commit_t commits_seen           [       $];
  int          commit_ready_pct = 100;
  int          cap_done_delay = 2;
  bit          wb_takes_credit = 0;

  initial for (int c = 0; c < CONTEXTS; c++) cap_done_at[c] = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cap_valid) begin
        if (cap.first) caps[cap.ctx].delete();
        caps[cap.ctx].push_back(cap);
        if (cap.last) cap_done_at[cap.ctx] = cyc + cap_done_delay;
      end
      if (commit_valid && commit_ready) begin
        commits_seen.push_back(commit);
        wb_q.push_back(commit);
        wb_at.push_back(cyc + 3);
      end
    end
  end

  always @(negedge clk) begin
    cap_done_valid  = 1'b0;
    commit_wb_valid = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (cap_done_at[c] == cyc) begin
        cap_done_valid = 1'b1;
        cap_done.ctx   = CTX_W'(c);
        cap_done_at[c] = -1;
        break;
      end
    end
    if (wb_at.size() > 0 && wb_at[0] == cyc) begin
      commit_wb_valid = 1'b1;
      commit_wb.session = wb_q[0].session;
      commit_wb.len = wb_q[0].len;
      void'(wb_at.pop_front());
      void'(wb_q.pop_front());
    end
    // The mirror takes the commit at the edge before commit_wb is presented
    foreach (wb_at[i]) begin
      if (wb_at[i] == cyc + 1) begin
        mirror[wb_q[i].session].snd_max = mirror[wb_q[i].session].snd_max + 32'(wb_q[i].len);
        mirror_first = int'(wb_q[i].session);
        // Flight grows by the commit in the same mirror write
        if (wb_takes_credit) begin
          mirror[wb_q[i].session].win_credit -= 32'(wb_q[i].len);
          mirror[wb_q[i].session].ring_credit -= RING_W'(wb_q[i].len);
        end
      end
    end
    commit_ready = ($urandom_range(99) < commit_ready_pct);
    ts_now = ts_now + 1;
  end

  // ===========================================================================
  // Status monitor
  // ===========================================================================

  int adm_code[int];
  int adm_cycle[int];
  int start_cycle[int];
  int start_frame[int];
  int end_code[int];
  int end_seq[int];
  int end_cycle[int];

  always @(posedge clk) begin
    if (rst_n && ord_sts_tvalid) begin
      if (ord_sts_tdata.adm_valid) begin
        if ($test$plusargs("trace"))
          $display(
              "cycle %0d adm tag %0d code %0d", cyc, ord_sts_tdata.adm_tag, ord_sts_tdata.adm_code
          );
        adm_code[ord_sts_tdata.adm_tag]  = ord_sts_tdata.adm_code;
        adm_cycle[ord_sts_tdata.adm_tag] = cyc;
      end
      if (ord_sts_tdata.start_valid) begin
        start_cycle[ord_sts_tdata.start_tag] = cyc;
        start_frame[ord_sts_tdata.start_tag] = frames.size() - 1;
        if (last_grant_cycle != cyc - 1) fail("start event not one cycle after the grant");
      end
      if (ord_sts_tdata.end_valid) begin
        if ($test$plusargs("trace"))
          $display(
              "cycle %0d end tag %0d code %0d seq %0h",
              cyc,
              ord_sts_tdata.end_tag,
              ord_sts_tdata.end_code,
              ord_sts_tdata.end_seq
          );
        if (end_code.exists(ord_sts_tdata.end_tag)) fail("second end event for a tag");
        end_code[ord_sts_tdata.end_tag]  = ord_sts_tdata.end_code;
        end_seq[ord_sts_tdata.end_tag]   = ord_sts_tdata.end_seq;
        end_cycle[ord_sts_tdata.end_tag] = cyc;
      end
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  typedef struct {
    int session;
    int tpl;
    bit sent[8];
    longint unsigned value[8];
  } order_t;

  order_t orders[int];

  task automatic at_cycle(input int n);
    if (cyc > n) fail($sformatf("stimulus for cycle %0d scheduled late", n));
    while (cyc < n) @(negedge clk);
  endtask

  task automatic send_req(input int tag, input int s, input int t, input int urg, output int c0);
    order_t o;
    @(negedge clk);
    ord_req_tvalid = 1'b1;
    ord_req_tdata.tag = TAG_W'(tag);
    ord_req_tdata.session = SESSION_W'(s);
    ord_req_tdata.tpl = TPL_W'(t);
    ord_req_tdata.urgency = URG_W'(urg);
    c0 = cyc;
    o.session = s;
    o.tpl = t;
    for (int i = 0; i < 8; i++) begin
      o.sent[i]  = 0;
      o.value[i] = 0;
    end
    orders[tag] = o;
    @(negedge clk);
    ord_req_tvalid = 1'b0;
  endtask

  // Fields and decisions are scheduled by cycle and driven by one process
  tmb_ord_fld_t fld_sched[int];
  tmb_ord_dec_t dec_sched[int];

  always @(negedge clk) begin
    ord_fld_tvalid = fld_sched.exists(cyc);
    if (ord_fld_tvalid) ord_fld_tdata = fld_sched[cyc];
    ord_dec_tvalid = dec_sched.exists(cyc);
    if (ord_dec_tvalid) ord_dec_tdata = dec_sched[cyc];
  end

  function automatic void send_fld(int tag, int idx, longint unsigned value, int at, bit counts);
    if (at <= cyc) fail($sformatf("field for cycle %0d scheduled late", at));
    if (fld_sched.exists(at)) fail("two fields in one cycle");
    fld_sched[at].tag   = TAG_W'(tag);
    fld_sched[at].index = FIELD_W'(idx);
    fld_sched[at].value = value;
    if (counts) begin
      orders[tag].sent[idx]  = 1;
      orders[tag].value[idx] = value;
    end
  endfunction

  function automatic void send_dec(int tag, tmb_dec_op_e op, int tpl, int at);
    if (at <= cyc) fail($sformatf("decision for cycle %0d scheduled late", at));
    if (dec_sched.exists(at)) fail("two decisions in one cycle");
    dec_sched[at].tag = TAG_W'(tag);
    dec_sched[at].op  = op;
    dec_sched[at].tpl = TPL_W'(tpl);
  endfunction

  task automatic wait_end(input int tag, input int limit = 400);
    int n = 0;
    while (!end_code.exists(
        tag
    ) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (!end_code.exists(tag)) fail($sformatf("no end event for tag %0d", tag));
  endtask

  task automatic wait_start(input int tag, output int s_cycle);
    int n = 0;
    while (!start_cycle.exists(
        tag
    ) && n < 1000) begin
      @(negedge clk);
      n++;
    end
    if (!start_cycle.exists(tag)) fail($sformatf("tag %0d never started", tag));
    s_cycle = start_cycle.exists(tag) ? start_cycle[tag] - 1 : 0;
  endtask

  function automatic bit cap_pending();
    foreach (cap_done_at[c]) if (cap_done_at[c] >= 0) return 1;
    return 0;
  endfunction

  task automatic wait_idle();
    int n = 0;
    while ((dut.u_ctx.ctx_live != '0 || commit_valid || wb_at.size() != 0 || cap_pending()) &&
           n < 600) begin
      @(negedge clk);
      n++;
    end
    if (n >= 600) fail("unit did not drain");
    repeat (4) @(negedge clk);
  endtask

  // ===========================================================================
  // Frame checker
  // ===========================================================================

  longint unsigned next_seq[NSESS];

  function automatic int hdr_len_of(int s);
    return mirror[s].ts_ok ? 66 : 54;
  endfunction

  function automatic void check_committed(int tag);
    order_t o;
    tpl_t tp;
    frame_t f;
    byte exp_pld[128];
    int s, h, plen, len, fi;
    longint sum;
    int seq;
    o = orders[tag];
    s = o.session;
    tp = tpls[s*4+o.tpl];
    h = hdr_len_of(s);
    plen = tp.plen;
    len = (h + plen < 60) ? 60 : h + plen;
    if (!start_frame.exists(tag)) begin
      fail("committed tag without a start");
      return;
    end
    fi = start_frame[tag];
    f  = frames[fi];
    expect_eq("wire commit", f.wire_commit, 1);
    expect_eq("frame length", f.bytes.size(), len);
    if (f.bytes.size() != len) return;

    // Ethernet and IP
    for (int i = 0; i < 6; i++)
    expect_eq("dst mac", f.bytes[i] & 8'hFF, sess_cfg[s].peer_mac[47-8*i-:8]);
    for (int i = 0; i < 6; i++)
    expect_eq("src mac", f.bytes[6+i] & 8'hFF, glb_cfg.local_mac[47-8*i-:8]);
    expect_eq("ethertype", {f.bytes[12], f.bytes[13]}, 16'h0800);
    expect_eq("ip total length", {f.bytes[16], f.bytes[17]}, h - 14 + plen);
    sum = 0;
    for (int i = 0; i < 10; i++) sum += {f.bytes[14+2*i], f.bytes[15+2*i]} & 16'hFFFF;
    expect_eq("ip header checksum", oc_fold(sum), 16'hFFFF);

    // TCP header
    seq = int'({f.bytes[38], f.bytes[39], f.bytes[40], f.bytes[41]});
    expect_eq("sequence number", seq, int'(next_seq[s]));
    expect_eq("end_seq", end_seq[tag], seq);
    expect_eq("ack", int'({f.bytes[42], f.bytes[43], f.bytes[44], f.bytes[45]}),
              int'(rx_mirror[s].rcv_nxt));
    expect_eq("src port", {f.bytes[34], f.bytes[35]}, mirror[s].local_port);
    expect_eq("dst port", {f.bytes[36], f.bytes[37]}, sess_cfg[s].peer_port);
    expect_eq("window", {f.bytes[48], f.bytes[49]}, glb_cfg.rcv_window);
    if (h == 66) begin
      expect_eq("ts option", int'({f.bytes[54], f.bytes[55], f.bytes[56], f.bytes[57]}),
                32'h0101080A);
      expect_eq("tsecr", int'({f.bytes[62], f.bytes[63], f.bytes[64], f.bytes[65]}),
                int'(mirror[s].ts_recent));
    end

    // TCP checksum over pseudo-header and segment
    sum = longint'(glb_cfg.local_ip[31:16]) + glb_cfg.local_ip[15:0] + sess_cfg[s].peer_ip[31:16] +
          sess_cfg[s].peer_ip[15:0] + 6 + (h - 34 + plen);
    for (int i = 34; i < h + plen; i += 2) begin
      sum += longint'(f.bytes[i] & 8'hFF) << 8;
      if (i + 1 < h + plen) sum += longint'(f.bytes[i+1] & 8'hFF);
    end
    expect_eq("tcp checksum", oc_fold(sum), 16'hFFFF);

    // Payload with merged fields
    for (int i = 0; i < plen; i++) exp_pld[i] = tp.data[i];
    for (int k = 0; k < 8; k++) begin
      if (tp.mask[k] && o.sent[k]) begin
        for (int b = 0; b < tp.flen[k]; b++) exp_pld[tp.foff[k]+b] = byte'(o.value[k] >> (8 * b));
      end
    end
    for (int i = 0; i < plen; i++) begin
      if (!(tp.comp && (i == tp.comp_off || i == tp.comp_off + 1))) begin
        expect_eq($sformatf("payload byte %0d", i), f.bytes[h+i] & 8'hFF, exp_pld[i] & 8'hFF);
      end
    end
    for (int i = h + plen; i < len; i++) expect_eq("pad", f.bytes[i], 0);

    // Capture matches the frame
    begin
      int got = 0;
      foreach (caps[f.ctx][b]) begin
        for (int j = 0; j < 8; j++) begin
          if (caps[f.ctx][b].keep[j]) begin
            int off;
            off = int'(caps[f.ctx][b].seq) + j - seq;
            expect_eq("capture offset", off, got);
            if (off >= 0 && off < plen)
              expect_eq("capture byte", caps[f.ctx][b].data[8*j+:8], f.bytes[h+off] & 8'hFF);
            got++;
          end
        end
      end
      expect_eq("capture bytes", got, plen);
    end
    next_seq[s] += plen;
  endfunction

  // Checks the outcome of one tag against the expected code
  task automatic expect_end(input int tag, input int code, input string what);
    wait_end(tag);
    if (end_code.exists(tag)) begin
      checks++;
      if (end_code[tag] != code)
        fail($sformatf("%s: tag %0d ended %0d expected %0d", what, tag, end_code[tag], code));
      else if (code == END_COMMITTED) check_committed(tag);
      if (start_frame.exists(
              tag
          ) && (code != END_COMMITTED) && frames[start_frame[tag]].wire_commit) begin
        fail($sformatf("%s: aborted frame committed on the wire", what));
      end
    end
  endtask

  // Decision deadline of a started frame
  function automatic int deadline(int tag);
    int len;
    len = frames[start_frame[tag]].tlen;
    return start_cycle[tag] - 1 + 2 + len / 8;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  int tag_next = 1;

  function automatic int new_tag();
    tag_next = (tag_next % 250) + 1;
    // A refused order has no end event, so its answer is cleared here too
    if (end_code.exists(tag_next) || adm_code.exists(tag_next)) begin
      end_code.delete(tag_next);
      adm_code.delete(tag_next);
      start_cycle.delete(tag_next);
      start_frame.delete(tag_next);
    end
    return tag_next;
  endfunction

  // One order on an idle port, scheduled from the predicted grant cycle
  task automatic order_fast(input int s, input int t, output int tag, output int sc);
    int c0;
    tag = new_tag();
    send_req(tag, s, t, 0, c0);
    sc = c0 + 2;
  endtask

  task automatic test_templates();
    tpl_t tp;
    bit err;
    logic [31:0] rdata;
    // In-time, two fields, one at an odd offset
    tp = make_tpl(40, 0, 0, 1);
    tp.mask = 8'b0000_0011;
    tp.foff[0] = 4;
    tp.flen[0] = 8;
    tp.foff[1] = 21;
    tp.flen[1] = 3;
    load_template(0, 0, tp);
    load_template(1, 0, tp);
    // Compensation
    tp = make_tpl(64, 1, 50, 2);
    tp.mask = 8'b0000_0011;
    tp.foff[0] = 3;
    tp.flen[0] = 5;
    tp.foff[1] = 30;
    tp.flen[1] = 8;
    load_template(0, 1, tp);
    load_template(1, 1, tp);
    // Full length, no fields
    tp = make_tpl(128, 0, 0, 3);
    load_template(0, 2, tp);
    load_template(1, 2, tp);
    // One byte, padded
    tp = make_tpl(1, 0, 0, 4);
    load_template(0, 3, tp);

    // Locked template
    tpl_wr(TPL_PAYLOAD, 0, 0, 3, 32'h1234_5678, 1, "payload write while valid");
    tpl_wr(TPL_DESCRIPTOR, 0, 0, 1, 32'h28, 1, "layout write while valid");
    tpl_wr(TPL_DESCRIPTOR, 0, 0, 10, 32'h0, 1, "sum write");
    tpl_wr(TPL_DESCRIPTOR, 0, 0, 11, 32'h0, 1, "in-use write");
    tpl_wr(TPL_DESCRIPTOR, 0, 0, 13, 32'h0, 1, "reserved word write");
    tpl_wr(TPL_CONTROL, 0, 0, 0, 32'h0, 1, "control space");
    tpl_rd(TPL_PAYLOAD, 0, 0, 1, rdata);
    expect_eq("payload read", rdata, {
              tpls[0].data[7], tpls[0].data[6], tpls[0].data[5], tpls[0].data[4]});
    tpl_rd(TPL_DESCRIPTOR, 0, 0, 3, rdata);
    expect_eq("field read", rdata, {21'd0, 3'd2, 1'b0, 7'd21});

    // Bad layouts stay unpublished
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 1, 32'h0, 0, "layout zero length");
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 0, 1, 1, "publish zero length");
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 1, {8'h00, 1'b0, 7'd31, 7'd0, 1'b1, 8'd40}, 0, "layout odd comp");
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 0, 1, 1, "publish odd compensation offset");
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 1, {8'h01, 1'b0, 7'd10, 7'd0, 1'b1, 8'd40}, 0,
           "layout comp before field");
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 2, {21'd0, 3'd7, 1'b0, 7'd8}, 0, "field over comp");
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 0, 1, 1, "publish field after compensation");
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 1, {8'h01, 1'b0, 7'd0, 7'd0, 1'b0, 8'd10}, 0, "layout short");
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 0, 1, 1, "publish field past payload");
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 1, {8'h03, 1'b0, 7'd0, 7'd0, 1'b0, 8'd40}, 0, "layout overlap");
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 3, {21'd0, 3'd3, 1'b0, 7'd10}, 0, "field overlap");
    tpl_wr(TPL_DESCRIPTOR, 2, 0, 0, 1, 1, "publish overlapping fields");
    tpl_rd(TPL_DESCRIPTOR, 2, 0, 0, rdata);
    expect_eq("bad layout not valid", rdata, 0);
    $display("templates: done");
  endtask

  // Request to beat 0 latency, commit, frame contents
  task automatic test_fast_path();
    int tag, sc;
    order_fast(0, 2, tag, sc);
    send_dec(tag, DEC_COMMIT, 0, sc + 3);
    wait_end(tag);
    expect_eq("admission cycle", adm_cycle[tag], sc);
    expect_eq("admission code", adm_code[tag], ADM_ACCEPTED);
    expect_eq("grant cycle", start_cycle[tag] - 1, sc);
    expect_end(tag, END_COMMITTED, "fast path");
    order_fast(0, 3, tag, sc);
    send_dec(tag, DEC_COMMIT, 0, sc + 1);
    expect_end(tag, END_COMMITTED, "padded frame");
    wait_idle();
    $display("fast path: done");
  endtask

  // In-time fields up to the checksum deadline, one sent twice
  task automatic test_in_time(input int s);
    int tag, sc;
    order_fast(s, 0, tag, sc);
    send_fld(tag, 0, 64'h1111_2222_3333_4444, sc + 1, 1);
    send_fld(tag, 1, 64'hAB_CDEF, sc + 3, 1);
    send_fld(tag, 0, 64'h0102_0304_0506_0708, sc + 5, 1);
    send_dec(tag, DEC_COMMIT, 0, sc + 5);
    expect_end(tag, END_COMMITTED, "in-time fields");
    // Unenabled index is ignored
    order_fast(s, 0, tag, sc);
    send_fld(tag, 5, 64'hFFFF_FFFF_FFFF_FFFF, sc + 2, 0);
    send_fld(tag, 1, 64'h00_0000, sc + 4, 1);
    send_dec(tag, DEC_COMMIT, 0, sc + 8);
    expect_end(tag, END_COMMITTED, "in-time zero field");
    wait_idle();
    $display("in-time session %0d: done", s);
  endtask

  // Compensation fields at their own deadlines
  task automatic test_compensation(input int s);
    int tag, sc, h, d0, d1;
    h  = hdr_len_of(s);
    d0 = (h + 3) / 8 - 1;
    d1 = (h + 30) / 8 - 1;
    order_fast(s, 1, tag, sc);
    send_fld(tag, 0, 64'h00_FE_DC_BA_98, sc + d0, 1);
    send_fld(tag, 1, 64'h8877_6655_4433_2211, sc + d1, 1);
    send_dec(tag, DEC_COMMIT, 0, sc + 2);
    expect_end(tag, END_COMMITTED, "compensation at deadlines");
    order_fast(s, 1, tag, sc);
    send_fld(tag, 1, 64'h0123_4567_89AB_CDEF, sc + 1, 1);
    send_dec(tag, DEC_COMMIT, 0, sc + 4);
    expect_end(tag, END_COMMITTED, "compensation early field");
    order_fast(s, 1, tag, sc);
    send_dec(tag, DEC_COMMIT, 0, sc + 4);
    expect_end(tag, END_COMMITTED, "compensation without fields");
    wait_idle();
    $display("compensation session %0d: done", s);
  endtask

  // A field one cycle after its deadline aborts the frame on the wire in the
  // next cycle
  task automatic test_late_field();
    int tag, sc, d1;
    order_fast(0, 0, tag, sc);
    send_dec(tag, DEC_COMMIT, 0, sc + 1);
    send_fld(tag, 1, 64'h1, sc + 6, 0);
    expect_end(tag, END_LATE_FIELD, "in-time late field");
    expect_eq("late field abort cycle", frames[start_frame[tag]].abort_cycle, sc + 7);
    wait_idle();
    d1 = (54 + 30) / 8;
    order_fast(0, 1, tag, sc);
    send_dec(tag, DEC_COMMIT, 0, sc + 1);
    send_fld(tag, 1, 64'h1, sc + d1, 0);
    expect_end(tag, END_LATE_FIELD, "compensation late field");
    expect_eq("late field abort cycle", frames[start_frame[tag]].abort_cycle, sc + d1 + 1);
    wait_idle();

    // The 94-byte frame has D = sc + 13. A field in D-1 ends it with its
    // abort in D, and a field in D is ignored.
    order_fast(0, 0, tag, sc);
    send_dec(tag, DEC_COMMIT, 0, sc + 1);
    send_fld(tag, 1, 64'h1, sc + 12, 0);
    expect_end(tag, END_LATE_FIELD, "late field in D-1");
    expect_eq("late field in D-1 abort cycle", frames[start_frame[tag]].abort_cycle, sc + 13);
    wait_idle();
    order_fast(0, 0, tag, sc);
    send_dec(tag, DEC_COMMIT, 0, sc + 1);
    send_fld(tag, 1, 64'h1, sc + 13, 0);
    expect_end(tag, END_COMMITTED, "field in D");
    wait_idle();

    // An index that the map does not enable is never late
    for (int m = 0; m < 2; m++) begin
      order_fast(0, m, tag, sc);
      send_dec(tag, DEC_COMMIT, 0, sc + 1);
      send_fld(tag, 6, 64'h1, sc + 5, 0);
      send_fld(tag, 6, 64'h2, sc + 8, 0);
      send_fld(tag, 6, 64'h3, sc + 12, 0);
      expect_end(tag, END_COMMITTED, $sformatf("disabled index, mode %0d", m));
      wait_idle();
    end
    $display("late field: done");
  endtask

  // Every refusal code
  task automatic test_refusals();
    int tag, c0;
    int held[4];
    tag = new_tag();
    mirror[2].state = TCP_CLOSED;
    repeat (3) @(negedge clk);
    send_req(tag, 2, 0, 0, c0);
    repeat (3) @(negedge clk);
    expect_eq("NOT_EST", adm_code[tag], ADM_NOT_EST);
    mirror[2].state = TCP_ESTABLISHED;
    tag = new_tag();
    send_req(tag, 3, 0, 0, c0);
    repeat (3) @(negedge clk);
    expect_eq("TEMPLATE", adm_code[tag], ADM_TEMPLATE);

    mirror[0].win_credit = 39;
    repeat (3) @(negedge clk);
    tag = new_tag();
    send_req(tag, 0, 0, 0, c0);
    repeat (3) @(negedge clk);
    expect_eq("WINDOW", adm_code[tag], ADM_WINDOW);
    mirror[0].win_credit = 40;
    repeat (3) @(negedge clk);
    tag = new_tag();
    send_req(tag, 0, 0, 0, c0);
    repeat (3) @(negedge clk);
    expect_eq("window exactly covers", adm_code[tag], ADM_ACCEPTED);
    send_dec(tag, DEC_ABORT, 0, cyc + 1);
    expect_end(tag, END_ABORT, "abort after exact window");
    mirror[0].win_credit  = 100000;
    mirror[0].ring_credit = 39;
    repeat (3) @(negedge clk);
    tag = new_tag();
    send_req(tag, 0, 0, 0, c0);
    repeat (3) @(negedge clk);
    expect_eq("RING", adm_code[tag], ADM_RING);
    mirror[0].ring_credit = 4096;
    pause_prio[3] = 1'b1;
    repeat (3) @(negedge clk);
    tag = new_tag();
    send_req(tag, 0, 0, 3, c0);
    repeat (3) @(negedge clk);
    expect_eq("PAUSED", adm_code[tag], ADM_PAUSED);
    pause_prio = '0;

    // Hold the port so contexts stay live
    sched_hold = 1'b1;
    for (int i = 0; i < 4; i++) begin
      held[i] = new_tag();
      send_req(held[i], i % 2, 2, 0, c0);
    end
    tag = new_tag();
    send_req(tag, 0, 2, 0, c0);
    send_req(held[1], 1, 2, 0, c0);
    repeat (3) @(negedge clk);
    expect_eq("NO_CONTEXT", adm_code[tag], ADM_NO_CONTEXT);
    expect_eq("TAG_BUSY", adm_code[held[1]], ADM_TAG_BUSY);
    for (int i = 0; i < 4; i++) expect_eq("held accepted", end_code.exists(held[i]), 0);
    // Back-to-back requests on one session must see each other's reservation
    for (int i = 0; i < 4; i++) send_dec(held[i], DEC_ABORT, 0, cyc + 1 + i);
    for (int i = 0; i < 4; i++) expect_end(held[i], END_ABORT, "abort of held order");
    sched_hold = 1'b0;
    wait_idle();
    mirror[0].win_credit = 300;
    repeat (3) @(negedge clk);
    for (int i = 0; i < 3; i++) begin
      held[i] = new_tag();
      send_req(held[i], 0, 2, 0, c0);
    end
    repeat (3) @(negedge clk);
    expect_eq("first of three", adm_code[held[0]], ADM_ACCEPTED);
    expect_eq("second of three", adm_code[held[1]], ADM_ACCEPTED);
    expect_eq("third of three over window", adm_code[held[2]], ADM_WINDOW);
    send_dec(held[0], DEC_ABORT, 0, cyc + 1);
    send_dec(held[1], DEC_ABORT, 0, cyc + 2);
    expect_end(held[0], END_ABORT, "reservation test");
    expect_end(held[1], END_ABORT, "reservation test");
    mirror[0].win_credit = 100000;
    wait_idle();
    $display("refusals: done");
  endtask

  // PAUSED reads pause_prio of the request's own cycle (interface section
  // 3.2). A pause of one cycle just before, in or just after the transfer.
  task automatic test_pause_admission();
    int tag, c0, x;
    for (int offset = -1; offset <= 1; offset++) begin
      tag = new_tag();
      x   = cyc + 4;
      fork
        begin
          at_cycle(x + offset);
          pause_prio[3] = 1'b1;
          @(negedge clk);
          pause_prio[3] = 1'b0;
        end
        begin
          at_cycle(x - 1);
          send_req(tag, 0, 0, 3, c0);
        end
      join
      expect_eq("pause: request cycle", c0, x);
      repeat (3) @(negedge clk);
      if (offset == 0) begin
        expect_eq("pause in the request cycle", adm_code[tag], ADM_PAUSED);
      end else begin
        expect_eq($sformatf("pause at request %0d", offset), adm_code[tag], ADM_ACCEPTED);
        send_dec(tag, DEC_ABORT, 0, cyc + 1);
        expect_end(tag, END_ABORT, "pause outside the request cycle");
      end
      wait_idle();
    end
    $display("pause at admission: done");
  endtask

  // An order admitted in the cycle after its class is paused is offered, not
  // granted and withdrawn (interface section 3.6), so an order of another
  // class requested three cycles after it starts in its own cycle 2, and the
  // paused order starts once the pause has ended.
  task automatic test_pause_offer();
    int p, q, cp, cq, x, sq, sp;
    p = new_tag();
    q = new_tag();
    x = cyc + 4;
    fork
      begin
        at_cycle(x + 1);
        pause_prio[3] = 1'b1;
        at_cycle(x + 41);
        pause_prio[3] = 1'b0;
      end
    join_none
    at_cycle(x - 1);
    send_req(p, 0, 2, 3, cp);
    at_cycle(x + 2);
    send_req(q, 1, 2, 0, cq);
    expect_eq("paused offer: request cycle", cp, x);
    expect_eq("paused offer: admitted", adm_code[p], ADM_ACCEPTED);
    commit_at_deadline(q);
    commit_at_deadline(p);
    wait_start(q, sq);
    expect_eq("order beside a paused offer starts in cycle 2", sq, cq + 2);
    wait_start(p, sp);
    expect_eq("paused order starts after the pause", sp > x + 41, 1);
    expect_end(q, END_COMMITTED, "order beside a paused offer");
    expect_end(p, END_COMMITTED, "paused offer");
    wait_idle();
    $display("paused offer: done");
  endtask

  // Admission takes the mirrored ring credit, which tmb_tcp_state forms from
  // the pin. First a pin below snd_una with the 96 bytes of room that the
  // mirror then carries, then pins at snd_una that must refuse nothing in the
  // cycle they are set or in any cycle after.
  task automatic test_pin_credit();
    int tag, c0;
    int held[3];
    int race[6];
    logic [SEQ_W-1:0] una;
    una = mirror[0].snd_max - 32'd4000;
    mirror[0].snd_una = una;
    mirror[0].ring_credit = 13'd96;
    retx_pin.start = mirror[0].snd_max;
    repeat (4) @(negedge clk);

    // Pin at the old snd_una, mirror from the new one with the pinned room
    mirror[0].snd_una = una + 32'd1000;
    @(negedge clk);
    retx_pin.valid   = 1'b1;
    retx_pin.session = '0;
    retx_pin.start   = una;
    for (int i = 0; i < 6; i++) begin
      race[i] = new_tag();
      req_now(race[i], 0, 2);
      @(negedge clk);
    end
    ord_req_tvalid = 1'b0;
    repeat (3) @(negedge clk);
    for (int i = 0; i < 6; i++) begin
      expect_eq($sformatf("pinned room, request %0d cycles after the pin", i), adm_code[race[i]],
                ADM_RING);
    end

    // Two 40-byte orders fit the 96 bytes, a third does not
    sched_hold = 1'b1;
    for (int i = 0; i < 3; i++) begin
      held[i] = new_tag();
      send_req(held[i], 0, 0, 0, c0);
    end
    repeat (3) @(negedge clk);
    expect_eq("first order under the pin", adm_code[held[0]], ADM_ACCEPTED);
    expect_eq("second order under the pin", adm_code[held[1]], ADM_ACCEPTED);
    expect_eq("third order over the pinned room", adm_code[held[2]], ADM_RING);
    send_dec(held[0], DEC_ABORT, 0, cyc + 1);
    send_dec(held[1], DEC_ABORT, 0, cyc + 2);
    expect_end(held[0], END_ABORT, "pinned order");
    expect_end(held[1], END_ABORT, "pinned order");
    sched_hold = 1'b0;
    wait_idle();

    // Pin released and the credit written again from snd_una
    retx_pin.valid = 1'b0;
    mirror[0].ring_credit = 13'd1096;
    repeat (3) @(negedge clk);
    tag = new_tag();
    send_req(tag, 0, 2, 0, c0);
    repeat (3) @(negedge clk);
    expect_eq("accepted after the pin drops", adm_code[tag], ADM_ACCEPTED);
    send_dec(tag, DEC_ABORT, 0, cyc + 1);
    expect_end(tag, END_ABORT, "order after the pin");
    wait_idle();

    // A pin set or moved to snd_una, with a request 0 to 5 cycles later
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      retx_pin.valid   = 1'b1;
      retx_pin.session = '0;
      retx_pin.start   = mirror[0].snd_una;
      if (i[0]) retx_pin.start = mirror[0].snd_una + 32'd8;
      repeat (i) @(negedge clk);
      tag = new_tag();
      req_now(tag, 0, 2);
      @(negedge clk);
      ord_req_tvalid = 1'b0;
      repeat (3) @(negedge clk);
      expect_eq($sformatf("pin at snd_una, request %0d cycles after it", i), adm_code[tag],
                ADM_ACCEPTED);
      send_dec(tag, DEC_ABORT, 0, cyc + 1);
      expect_end(tag, END_ABORT, "order under a pin at snd_una");
      wait_idle();
      if (!i[0]) retx_pin.valid = 1'b0;
    end

    retx_pin = '0;
    mirror[0].snd_una = mirror[0].snd_max;
    mirror[0].ring_credit = 13'd4096;
    repeat (3) @(negedge clk);
    $display("pin credit: done");
  endtask

  // Session 1 starts at 2^32, so its snd_max lies just above it. A pin just
  // below 2^32 then spans a few hundred bytes as a serial difference, and an
  // order that fits the room above the pin is admitted with a_pin_room quiet.
  task automatic test_pin_wrap();
    int tag, c0;
    logic [SEQ_W-1:0] span;
    expect_eq("snd_max of session 1 above 2^32", mirror[1].snd_max < 32'h0000_0800, 1);
    span                  = mirror[1].snd_max - 32'hFFFF_FF00;
    mirror[1].snd_una     = 32'hFFFF_FF00;
    mirror[1].ring_credit = 13'(4096 - span);
    repeat (4) @(negedge clk);
    retx_pin.valid   = 1'b1;
    retx_pin.session = SESSION_W'(1);
    retx_pin.start   = 32'hFFFF_FF00;
    repeat (3) @(negedge clk);
    tag = new_tag();
    send_req(tag, 1, 2, 0, c0);
    repeat (3) @(negedge clk);
    expect_eq("order above a pin across 2^32", adm_code[tag], ADM_ACCEPTED);
    send_dec(tag, DEC_ABORT, 0, cyc + 1);
    expect_end(tag, END_ABORT, "order above a pin across 2^32");
    wait_idle();

    retx_pin              = '0;
    mirror[1].snd_una     = mirror[1].snd_max;
    mirror[1].ring_credit = 13'd4096;
    repeat (4) @(negedge clk);
    $display("pin across 2^32: done");
  endtask

  // Wire aborts from a decision alone, a late field alone, and both in one
  // cycle on two contexts. The late field goes out one cycle after it
  // arrives in every case.
  task automatic test_wire_abort_sources();
    int a, b, sc, c0, x;
    order_fast(0, 0, a, sc);
    send_dec(a, DEC_ABORT, 0, sc + 8);
    expect_end(a, END_ABORT, "decision abort alone");
    expect_eq("decision abort wire cycle", frames[start_frame[a]].abort_cycle, sc + 8);
    wait_idle();

    order_fast(0, 0, a, sc);
    send_dec(a, DEC_COMMIT, 0, sc + 1);
    send_fld(a, 0, 64'h5, sc + 8, 0);
    expect_end(a, END_LATE_FIELD, "late field alone");
    expect_eq("late field wire cycle", frames[start_frame[a]].abort_cycle, sc + 9);
    wait_idle();

    // The 94-byte frame of a ends its beats at sc+11 and its decisions at
    // sc+13, so b is offered and a is still open at sc+12
    order_fast(0, 0, a, sc);
    b = new_tag();
    send_req(b, 1, 2, 0, c0);
    x = sc + 12;
    send_dec(a, DEC_COMMIT, 0, sc + 2);
    send_fld(a, 0, 64'h6, x, 0);
    send_dec(b, DEC_ABORT, 0, x);
    at_cycle(x);
    begin
      bit a_open, b_offered;
      a_open = 0;
      b_offered = 0;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (dut.u_ctx.tag_q[c] == TAG_W'(a)) a_open = dut.u_ctx.started[c] && dut.u_ctx.open[c];
        if (dut.u_ctx.tag_q[c] == TAG_W'(b)) b_offered = dut.u_ctx.offered[c];
      end
      expect_eq("first order started and open", a_open, 1);
      expect_eq("second order offered", b_offered, 1);
    end
    expect_end(b, END_ABORT, "decision abort with a late field");
    expect_eq("aborted before its grant", start_cycle.exists(b), 0);
    expect_end(a, END_LATE_FIELD, "late field behind a decision abort");
    expect_eq("late field wire cycle behind a decision abort", frames[start_frame[a]].abort_cycle,
              x + 1);
    wait_idle();
    $display("wire abort sources: done");
  endtask

  // Abort in every cycle of the frame
  task automatic test_abort_every_beat();
    int tag, sc, dl;
    for (int k = 0; k <= 26; k++) begin
      order_fast(0, 2, tag, sc);
      dl = sc + 2 + 182 / 8;
      send_dec(tag, DEC_COMMIT, 0, sc + 1);
      if (k == 1) send_dec(tag, DEC_ABORT, 0, sc + 2);
      else send_dec(tag, DEC_ABORT, 0, sc + k);
      if (sc + k <= dl) begin
        expect_end(tag, END_ABORT, $sformatf("abort at beat %0d", k));
        expect_eq($sformatf("abort wire cycle beat %0d", k), frames[start_frame[tag]].abort_cycle,
                  (k == 1) ? sc + 2 : sc + k);
      end else begin
        expect_end(tag, END_COMMITTED, $sformatf("abort after deadline %0d", k));
      end
      wait_idle();
    end
    $display("abort at every beat: done");
  endtask

  // Silence and the decision deadline
  task automatic test_deadline();
    int tag, sc, dl;
    order_fast(0, 2, tag, sc);
    expect_end(tag, END_SILENT, "silence");
    wait_idle();
    order_fast(0, 2, tag, sc);
    dl = sc + 2 + 182 / 8;
    send_dec(tag, DEC_COMMIT, 0, dl);
    expect_end(tag, END_COMMITTED, "commit at deadline");
    wait_idle();
    order_fast(0, 2, tag, sc);
    dl = sc + 2 + 182 / 8;
    send_dec(tag, DEC_COMMIT, 0, dl + 1);
    expect_end(tag, END_SILENT, "commit after deadline");
    wait_idle();
    $display("deadline: done");
  endtask

  // Deadline from the tagged length. A 182-byte frame has D = S + 24 untagged,
  // S + 25 with a C-tag or both tags. The one-byte template pads to 60 bytes
  // and moves from S + 9 to S + 10 with tags.
  task automatic test_tag_deadline();
    tmb_tag_mode_e modes[2] = '{TAG_CTAG, TAG_STAG};
    int tpl_of[2] = '{2, 3};
    int tag, sc, dl, len;
    foreach (modes[m]) begin
      sess_cfg[0].tag_mode = modes[m];
      repeat (2) @(negedge clk);
      foreach (tpl_of[k]) begin
        len = (tpl_of[k] == 2) ? 54 + 128 : 60;
        order_fast(0, tpl_of[k], tag, sc);
        dl = sc + 2 + (len + tag_bytes(0)) / 8;
        send_dec(tag, DEC_COMMIT, 0, dl);
        expect_end(tag, END_COMMITTED, $sformatf("tag mode %0d commit at deadline", modes[m]));
        if (start_frame.exists(tag)) expect_eq("tagged deadline", deadline(tag), dl);
        wait_idle();
        order_fast(0, tpl_of[k], tag, sc);
        dl = sc + 2 + (len + tag_bytes(0)) / 8;
        send_dec(tag, DEC_COMMIT, 0, dl + 1);
        expect_end(tag, END_SILENT, $sformatf("tag mode %0d commit after deadline", modes[m]));
        wait_idle();
      end
    end
    sess_cfg[0].tag_mode = TAG_NONE;
    repeat (2) @(negedge clk);
    $display("tagged deadline: done");
  endtask

  // Commits queue behind a low commit_ready and leave in deadline order
  task automatic test_commit_queue(input int n, input int release_pct);
    int tags[$];
    int c0, cm_before;
    longint unsigned seq_model[NSESS];
    wait_idle();
    for (int s = 0; s < NSESS; s++) next_seq[s] = mirror[s].snd_max;
    foreach (seq_model[s]) seq_model[s] = next_seq[s];
    cm_before = commits_seen.size();
    commit_ready_pct = 0;
    for (int i = 0; i < n; i++) begin
      int tag;
      tag = new_tag();
      tags.push_back(tag);
      commit_at_deadline(tag);
      while (dut.u_ctx.ctx_live == '1) @(negedge clk);
      send_req(tag, i % 2, (i % 3 == 1) ? 0 : 2, 0, c0);
      while (!adm_code.exists(tag) && cyc < c0 + 8) @(negedge clk);
    end
    foreach (tags[i]) begin
      expect_eq($sformatf("queued order %0d admitted", i), adm_code.exists(tags[i]
                ) ? adm_code[tags[i]] : -1, ADM_ACCEPTED);
    end
    foreach (tags[i]) expect_end(tags[i], END_COMMITTED, "queued commit");
    repeat (20) @(negedge clk);
    expect_eq("no commit while ready is low", commits_seen.size(), cm_before);
    expect_eq("commit offered while ready is low", commit_valid, 1);
    commit_ready_pct = release_pct;
    wait_idle();
    commit_ready_pct = 100;
    expect_eq("queued commits delivered", commits_seen.size(), cm_before + n);

    // Frames leave in admission order, so commits follow the tags
    foreach (tags[i]) begin
      int s, plen;
      s = orders[tags[i]].session;
      plen = tpls[s*4+orders[tags[i]].tpl].plen;
      if (cm_before + i < commits_seen.size()) begin
        expect_eq($sformatf("commit %0d session", i), commits_seen[cm_before+i].session, s);
        expect_eq($sformatf("commit %0d epoch", i), commits_seen[cm_before+i].epoch,
                  mirror[s].epoch);
        expect_eq($sformatf("commit %0d sequence", i), int'(commits_seen[cm_before+i].seq),
                  int'(seq_model[s]));
        expect_eq($sformatf("commit %0d length", i), commits_seen[cm_before+i].len, plen);
      end
      seq_model[s] += plen;
    end
    for (int s = 0; s < 2; s++) begin
      expect_eq("reservation after queued commits", dut.u_sess.reserved_q[s], 0);
      expect_eq("no outstanding commit after the queue", dut.u_sess.ocnt_q[s], 0);
    end
    $display("commit queue of %0d: done", n);
  endtask

  // Back-to-back orders on one session, decisions at each deadline
  task automatic test_back_to_back(input int s, input int n);
    int tags[$];
    int c0;
    bit aborted[int];
    for (int i = 0; i < n; i++) begin
      int tag;
      bit ab_now;
      tag = new_tag();
      tags.push_back(tag);
      ab_now = (i % 3 == 2);
      aborted[tag] = ab_now;
      fork
        automatic int t = tag;
        automatic bit ab = ab_now;
        begin
          int sc2, dl2;
          wait_start(t, sc2);
          dl2 = sc2 + 2 + frames[start_frame[t]].len / 8;
          send_dec(t, ab ? DEC_ABORT : DEC_COMMIT, 0, dl2);
        end
      join_none
      while (dut.u_ctx.ctx_live == '1) @(negedge clk);
      send_req(tag, s, (i % 2 == 0) ? 2 : 0, 0, c0);
      @(negedge clk);
    end
    foreach (tags[i])
      expect_end(tags[i], aborted[tags[i]] ? END_ABORT : END_COMMITTED, "back to back");
    wait_idle();
    $display("back to back session %0d: done", s);
  endtask

  // Queued contexts: stale, closed, window, speculation off, change of template
  task automatic test_queued();
    int a, b, c0, sc;
    glb_cfg.stale_cycles = 16'd20;
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 0, 2, 0, c0);
    b = new_tag();
    send_req(b, 1, 2, 0, c0);
    expect_end(b, END_STALE, "stale");
    expect_eq("stale without wire", start_cycle.exists(b), 0);
    // The held offer passes the same bound
    expect_end(a, END_STALE, "stale offer");
    expect_eq("stale offer without wire", start_cycle.exists(a), 0);
    glb_cfg.stale_cycles = 0;
    repeat (2) @(negedge clk);
    a = new_tag();
    send_req(a, 0, 2, 0, c0);

    b = new_tag();
    send_req(b, 1, 2, 0, c0);
    repeat (4) @(negedge clk);
    expect_eq("busy before close", spec_busy[0], 1);
    mirror[1].state = TCP_FIN_WAIT_1;
    expect_end(b, END_CLOSED, "closed");
    mirror[1].state = TCP_ESTABLISHED;

    b = new_tag();
    send_req(b, 1, 2, 0, c0);
    repeat (3) @(negedge clk);
    mirror[1].win_credit = 0;
    repeat (3) @(negedge clk);
    send_dec(a, DEC_COMMIT, 0, cyc + 1);
    sched_hold = 1'b0;
    expect_end(b, END_WINDOW, "window lost");
    expect_end(a, END_COMMITTED, "held order");
    mirror[1].win_credit = 100000;
    wait_idle();

    // Change of template while queued
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 0, 2, 0, c0);
    b = new_tag();
    send_req(b, 0, 2, 0, c0);
    send_dec(b, DEC_CHANGE, 0, cyc + 2);
    orders[b].tpl = 0;
    repeat (5) @(negedge clk);
    send_dec(a, DEC_COMMIT, 0, cyc + 1);
    send_dec(b, DEC_COMMIT, 0, cyc + 2);
    sched_hold = 1'b0;
    expect_end(a, END_COMMITTED, "before change");
    expect_end(b, END_COMMITTED, "changed template");
    wait_idle();
    // Change once the IP total length has left
    order_fast(0, 2, a, sc);
    send_dec(a, DEC_CHANGE, 0, sc + 2);
    expect_end(a, END_TEMPLATE, "change after start");
    wait_idle();

    // Speculation off
    sess_cfg[0].spec_en = 1'b0;
    a = new_tag();
    send_req(a, 0, 0, 0, c0);
    repeat (12) @(negedge clk);
    expect_eq("no start without commit", start_cycle.exists(a), 0);
    send_dec(a, DEC_COMMIT, 0, cyc + 1);
    expect_end(a, END_COMMITTED, "speculation off");
    sess_cfg[0].spec_en = 1'b1;
    wait_idle();
    $display("queued contexts: done");
  endtask

  // Pause of the older waiting order's class at the pick. The start order of
  // the cycle in which the last beat of the frame ahead leaves reads
  // pause_prio of the cycle before (interface section 3.4), and the
  // scheduler reads it in the cycle before its grant, which the inter-frame
  // gap puts four cycles after the pick. A pause that rises in the cycle
  // before the pick holds the older order. One that rises in the pick cycle
  // or in the cycle before the grant lets it be offered but not granted, so
  // the offer is withdrawn (section 3.6). One that rises in the grant cycle
  // lets it start.
  task automatic test_pause_pick();
    int a, b, c, c0, sa, pick;
    int rise[4] = '{-1, 0, 3, 4};
    for (int late = 0; late < 4; late++) begin
      sched_hold = 1'b1;
      a = new_tag();
      send_req(a, 0, 2, 0, c0);
      send_dec(a, DEC_COMMIT, 0, cyc + 1);
      b = new_tag();
      send_req(b, 1, 2, 5, c0);
      send_dec(b, DEC_COMMIT, 0, cyc + 1);
      c = new_tag();
      send_req(c, 0, 0, 0, c0);
      send_dec(c, DEC_COMMIT, 0, cyc + 1);
      repeat (3) @(negedge clk);
      sched_hold = 1'b0;
      wait_start(a, sa);
      // 54-byte header and 128-byte payload: 23 beats
      pick = sa + 22;
      at_cycle(pick + rise[late]);
      pause_prio[5] = 1'b1;
      while (!start_cycle.exists(b) && !start_cycle.exists(c)) @(negedge clk);
      pause_prio[5] = 1'b0;
      expect_end(a, END_COMMITTED, "pause at pick: frame ahead");
      expect_end(b, END_COMMITTED, "pause at pick: older order");
      expect_end(c, END_COMMITTED, "pause at pick: younger order");
      if (late == 0) begin
        expect_eq("pause before the pick cycle", start_cycle[c] < start_cycle[b], 1);
      end else if (late < 3) begin
        expect_eq($sformatf("pause %0d cycles after the pick", rise[late]),
                  start_cycle[c] < start_cycle[b], 1);
      end else begin
        expect_eq("pause in the grant cycle", start_cycle[b] < start_cycle[c], 1);
      end
      wait_idle();
    end
    $display("pause at pick: done");
  endtask

  // Template rewrite while an order holds it
  task automatic test_in_use();
    int a, c0;
    logic [31:0] rdata;
    tpl_t tp;
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 0, 3, 0, c0);
    repeat (3) @(negedge clk);
    tpl_wr(TPL_DESCRIPTOR, 0, 3, 0, 0, 0, "retract");
    tpl_rd(TPL_DESCRIPTOR, 0, 3, 11, rdata);
    expect_eq("in use", rdata, 1);
    tpl_wr(TPL_PAYLOAD, 0, 3, 0, 32'hDEAD_BEEF, 1, "payload write while in use");
    tpl_wr(TPL_DESCRIPTOR, 0, 3, 1, 32'd2, 1, "layout write while in use");
    send_dec(a, DEC_ABORT, 0, cyc + 1);
    expect_end(a, END_ABORT, "in-use order");
    sched_hold = 1'b0;
    wait_idle();
    tpl_rd(TPL_DESCRIPTOR, 0, 3, 11, rdata);
    expect_eq("not in use", rdata, 0);
    tp = tpls[3];
    tp.data[0] = 8'h5A;
    load_template(0, 3, tp);
    $display("in use: done");
  endtask

  // Random orders on two sessions with random grant delays
  task automatic test_random(input int n);
    int c0;
    for (int i = 0; i < n; i++) begin
      int tag, s, t;
      tag = new_tag();
      s = $urandom_range(1);
      t = $urandom_range(2);
      grant_delay = $urandom_range(3);
      commit_ready_pct = 60;
      fork
        automatic int tg = tag;
        automatic int tt = t;
        automatic int ss = s;
        begin
          int sc2, dl2, mode, h, due;
          wait_start(tg, sc2);
          dl2 = sc2 + 2 + frames[start_frame[tg]].len / 8;
          h = hdr_len_of(ss);
          mode = $urandom_range(9);
          if (tt < 2) begin
            due = tpls[ss*4+tt].comp ? (h + 30) / 8 - 1 : 5;
            if (sc2 + due > cyc) send_fld(tg, 1, {$urandom, $urandom}, sc2 + due, 1);
          end
          if (mode < 7) send_dec(tg, DEC_COMMIT, 0, dl2 - $urandom_range(3));
          else if (mode == 7) send_dec(tg, DEC_ABORT, 0, sc2 + 3 + $urandom_range(15));
        end
      join_none
      while (dut.u_ctx.ctx_live == '1) @(negedge clk);
      repeat ($urandom_range(6)) @(negedge clk);
      send_req(tag, s, t, 0, c0);
      repeat (2) @(negedge clk);
      if (adm_code.exists(tag) && adm_code[tag] != ADM_ACCEPTED) fail("random order refused");
    end
    wait_idle();
    grant_delay = 0;
    commit_ready_pct = 100;
    $display("random: done");
  endtask

  // Commit at the decision deadline once the frame starts
  task automatic commit_at_deadline(input int tag);
    fork
      automatic int t = tag;
      begin
        int sc2;
        wait_start(t, sc2);
        send_dec(t, DEC_COMMIT, 0, sc2 + 2 + frames[start_frame[t]].len / 8);
      end
    join_none
  endtask

  // Request driven in the current cycle, answer checked later
  task automatic req_now(input int tag, input int s, input int t);
    order_t o;
    ord_req_tvalid = 1'b1;
    ord_req_tdata.tag = TAG_W'(tag);
    ord_req_tdata.session = SESSION_W'(s);
    ord_req_tdata.tpl = TPL_W'(t);
    ord_req_tdata.urgency = '0;
    o.session = s;
    o.tpl = t;
    for (int i = 0; i < 8; i++) begin
      o.sent[i]  = 0;
      o.value[i] = 0;
    end
    orders[tag] = o;
  endtask

  // Cycle in which the end event of a tag will be on ord_sts
  task automatic wait_end_next(input int tag);
    int n = 0;
    while (!(dut.u_ctx.end_valid && dut.u_ctx.end_out.tag == TAG_W'(tag)) && n < 1000) begin
      @(negedge clk);
      n++;
    end
    if (n >= 1000) fail($sformatf("no end event queued for tag %0d", tag));
  endtask

  // A context and its tag are free in the cycle after the end event, before
  // the commit has its capture. Decision and field in the end cycle are ignored.
  task automatic test_release();
    int t[4];
    int x, y, c0, e, ctx0, cm_before;
    cap_done_delay = 12;
    for (int s = 0; s < 2; s++) next_seq[s] = mirror[s].snd_max;
    for (int i = 0; i < 4; i++) begin
      t[i] = new_tag();
      commit_at_deadline(t[i]);
      send_req(t[i], i % 2, 2, 0, c0);
    end
    repeat (2) @(negedge clk);
    expect_eq("four live contexts", dut.u_ctx.ctx_live, 4'hF);

    // One cycle before the end event: still full
    wait_end_next(t[0]);
    e = cyc + 1;
    x = new_tag();
    req_now(x, 0, 2);
    send_dec(t[0], DEC_ABORT, 0, e);
    send_fld(t[0], 1, 64'h0123_4567_89AB_CDEF, e, 0);

    // Cycle of the end event: the ended tag is taken again
    @(negedge clk);
    expect_eq("end event cycle", cyc, e);
    req_now(t[0], 0, 2);
    @(negedge clk);
    ord_req_tvalid = 1'b0;
    expect_eq("end event seen", end_cycle.exists(t[0]) ? end_cycle[t[0]] : -1, e);
    ctx0 = frames[start_frame[t[0]]].ctx;
    cm_before = commits_seen.size();
    expect_end(t[0], END_COMMITTED, "order ending before reuse");
    expect_eq("commit waits for capture", commit_valid, 0);
    end_code.delete(t[0]);
    start_cycle.delete(t[0]);
    start_frame.delete(t[0]);
    adm_code.delete(t[0]);
    orders[t[0]].session = 0;
    orders[t[0]].tpl = 2;
    for (int i = 0; i < 8; i++) orders[t[0]].sent[i] = 0;
    commit_at_deadline(t[0]);
    repeat (2) @(negedge clk);
    expect_eq("refused one cycle before the end event", adm_code[x], ADM_NO_CONTEXT);
    expect_eq("ended tag taken in its end cycle", adm_code[t[0]], ADM_ACCEPTED);
    expect_eq("context reused", dut.u_ctx.ctx_live[ctx0], 1);
    while (commits_seen.size() == cm_before && cyc < e + 40) @(negedge clk);
    expect_eq("commit after the context was reused", commits_seen.size(), cm_before + 1);
    if (commits_seen.size() > cm_before) begin
      expect_eq("commit session", commits_seen[cm_before].session, 0);
      expect_eq("commit length", commits_seen[cm_before].len, 128);
      expect_eq("commit sequence", int'(commits_seen[cm_before].seq), end_seq[t[0]]);
    end

    // Cycle after the end event
    wait_end_next(t[1]);
    @(negedge clk);
    @(negedge clk);
    y = new_tag();
    commit_at_deadline(y);
    req_now(y, 1, 2);
    @(negedge clk);
    ord_req_tvalid = 1'b0;
    repeat (2) @(negedge clk);
    expect_eq("accepted in the cycle after the end event", adm_code[y], ADM_ACCEPTED);

    expect_end(t[1], END_COMMITTED, "release");
    expect_end(t[2], END_COMMITTED, "release");
    expect_end(t[3], END_COMMITTED, "release");
    expect_end(t[0], END_COMMITTED, "reused tag");
    expect_end(y, END_COMMITTED, "release");
    wait_idle();
    for (int s = 0; s < 2; s++) begin
      expect_eq("reservation returns to zero", dut.u_sess.reserved_q[s], 0);
      expect_eq("no outstanding commit", dut.u_sess.ocnt_q[s], 0);
    end
    cap_done_delay = 2;
    $display("release: done");
  endtask

  // Reset in mid-frame, then a request held from the first cycle after reset,
  // taken in the first cycle after the sweep of the session copies beside the
  // first write-backs
  task automatic test_reset();
    int tag, sc, c0;
    order_fast(0, 2, tag, sc);
    repeat (8) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    expect_eq("req ready in reset", ord_req_tready, 0);
    expect_eq("fld ready in reset", ord_fld_tready, 0);
    expect_eq("dec ready in reset", ord_dec_tready, 0);
    expect_eq("valid in reset", spec_valid, 0);
    frames.delete();
    stream_idx = -1;
    wb_at.delete();
    wb_q.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tag = new_tag();
    ord_req_tvalid = 1'b1;
    ord_req_tdata.tag = TAG_W'(tag);
    ord_req_tdata.session = 0;
    ord_req_tdata.tpl = 2;
    ord_req_tdata.urgency = 0;
    // Held from the first cycle after reset, taken in cycle SESSIONS + 1
    while (!ord_req_tready) @(negedge clk);
    expect_eq("request taken after the sweep", since_reset, SESSIONS);
    @(negedge clk);
    ord_req_tvalid = 1'b0;
    repeat (3) @(negedge clk);
    expect_eq("template invalid after reset", adm_code[tag], ADM_TEMPLATE);
    $display("reset: done");
  endtask

  // ===========================================================================
  // Credit at a commit write-back
  // ===========================================================================

  // Order A (17 bytes) commits, and order B (100 bytes) of the same session
  // is requested from one cycle before A's commit_wb to three cycles after it.
  // The mirror write that advances snd_max also takes A's bytes off the
  // credits, so the credit less reservations is 100 before and after the
  // write-back. B must be accepted at every offset with a credit of 117 and
  // refused with 116.
  task automatic credit_at_wb(input bit ring, input int credit, input int code);
    int a, b, c0, wb, target;
    for (int k = -1; k <= 3; k++) begin
      mirror[0].snd_una = mirror[0].snd_max;
      mirror[0].win_credit = ring ? 100000 : credit;
      mirror[0].ring_credit = ring ? RING_W'(credit) : 4096;
      repeat (4) @(negedge clk);
      a = new_tag();
      commit_at_deadline(a);
      send_req(a, 0, 0, 0, c0);
      while (wb_at.size() == 0 && cyc < c0 + 200) @(negedge clk);
      if (wb_at.size() == 0) begin
        fail("no commit_wb for order A");
        return;
      end
      wb = wb_at[0];
      target = wb + k;
      at_cycle(target - 1);
      b = new_tag();
      send_req(b, 0, 1, 0, c0);
      expect_eq("request cycle relative to commit_wb", c0 - wb, k);
      repeat (3) @(negedge clk);
      checks++;
      if (!adm_code.exists(b) || adm_code[b] != code) begin
        fail($sformatf("%s credit %0d, request %0d cycles after commit_wb: code %0d expected %0d",
                       ring ? "ring" : "window", credit, k, adm_code.exists(b) ? adm_code[b] : -1,
                       code));
      end
      expect_end(a, END_COMMITTED, "order A");
      if (adm_code.exists(b) && adm_code[b] == ADM_ACCEPTED) begin
        send_dec(b, DEC_ABORT, 0, cyc + 1);
        expect_end(b, END_ABORT, "order B");
      end
      wait_idle();
    end
  endtask

  task automatic test_commit_credit();
    wb_takes_credit = 1'b1;
    next_seq[0] = mirror[0].snd_max;
    load_template(0, 0, make_tpl(17, 0, 0, 7));
    load_template(0, 1, make_tpl(100, 0, 0, 8));
    credit_at_wb(0, 117, ADM_ACCEPTED);
    credit_at_wb(0, 116, ADM_WINDOW);
    credit_at_wb(1, 117, ADM_ACCEPTED);
    credit_at_wb(1, 116, ADM_RING);
    mirror[0].snd_una = mirror[0].snd_max;
    mirror[0].win_credit = 100000;
    mirror[0].ring_credit = 4096;
    wb_takes_credit = 1'b0;
    $display("commit credit: done");
  endtask

  // ===========================================================================
  // Order context cases: change of template, withdrawal, waiting change
  // ===========================================================================

  // Frame length on the wire for a template of a session, tags included
  function automatic int wire_len_of(int s, int t);
    int len;
    len = hdr_len_of(s) + tpls[s*4+t].plen;
    if (len < 60) len = 60;
    return len + tag_bytes(s);
  endfunction

  // Waits for a start reported after cycle after_cycle
  task automatic wait_restart(input int tag, input int after_cycle, output int s_cycle);
    int n = 0;
    while (!(start_cycle.exists(tag) && start_cycle[tag] > after_cycle) && !end_code.exists(tag) &&
           n < 400) begin
      @(negedge clk);
      n++;
    end
    s_cycle = (start_cycle.exists(tag) && start_cycle[tag] > after_cycle) ? start_cycle[tag] - 1 : -1;
  endtask

  // The first frame of a withdrawn order must leave no trace: its abort is
  // seen in S or S+1
  function automatic void expect_no_trace(int fi, string what);
    checks++;
    if (fi < 0 || fi >= frames.size()) begin
      fail($sformatf("%s: no frame recorded", what));
    end else if (frames[fi].abort_cycle < frames[fi].s_cycle ||
                 frames[fi].abort_cycle > frames[fi].s_cycle + 1) begin
      fail($sformatf("%s: frame granted in %0d aborted in %0d", what, frames[fi].s_cycle,
                     frames[fi].abort_cycle));
    end
  endfunction

  // A change in cycle c0+k of an order on an idle port, where the request is
  // in c0, S = c0+2 and the IP total length leaves in S+2. The tag is live
  // from c0+2, so a change in c0 or c0+1 is ignored. A change in S or S+1 is
  // taken and the frame is built again from the new template, and a change
  // in S+2 or later ends the order TEMPLATE.
  task automatic change_at(input int s, input int t_old, input int t_new, input int k);
    int tag, c0, sc, fi, s2, dl, t_end;
    string what;
    what = $sformatf("change s%0d %0d->%0d at c0+%0d tags %0d", s, t_old, t_new, k,
                     tag_bytes(s));
    tag = new_tag();
    send_dec(tag, DEC_CHANGE, t_new, cyc + 1 + k);
    c0 = cyc + 1;
    send_req(tag, s, t_old, 0, sc);
    expect_eq({what, ": request cycle"}, sc, c0);
    sc = c0 + 2;
    // A field for the old template before the change is discarded
    if (k >= 3) send_fld(tag, 0, 64'hA5A5_A5A5_A5A5_A5A5, c0 + 2, 0);
    t_end = (k <= 1) ? t_old : t_new;
    if (k <= 1) begin
      send_dec(tag, DEC_COMMIT, 0, c0 + 4);
      expect_end(tag, END_COMMITTED, {what, ": ignored before the answer"});
    end else if (k >= 4) begin
      expect_end(tag, END_TEMPLATE, {what, ": after the IP length beat"});
      if (start_frame.exists(tag)) begin
        expect_eq({what, ": abort cycle"}, frames[start_frame[tag]].abort_cycle, c0 + k);
      end
    end else begin
      orders[tag].tpl = t_new;
      // A field for the new template after the change
      if (tpls[s*4+t_new].mask[1]) send_fld(tag, 1, 64'h0011_2233_4455_6677, c0 + k + 1, 1);
      wait_start(tag, s2);
      fi = start_frame.exists(tag) ? start_frame[tag] : -1;
      expect_eq({what, ": first grant"}, s2, sc);
      wait_restart(tag, sc + 1, s2);
      expect_no_trace(fi, what);
      checks++;
      if (s2 < 0) begin
        fail({what, ": no second start"});
      end else begin
        dl = s2 + 2 + wire_len_of(s, t_new) / 8;
        expect_eq({what, ": new frame length"}, frames[start_frame[tag]].tlen, wire_len_of(s, t_new));
        send_dec(tag, DEC_COMMIT, 0, dl);
      end
      expect_end(tag, END_COMMITTED, what);
    end
    wait_idle();
  endtask

  task automatic test_change_every_cycle();
    tmb_tag_mode_e modes[2] = '{TAG_NONE, TAG_CTAG};
    foreach (modes[m]) begin
      sess_cfg[0].tag_mode = modes[m];
      sess_cfg[1].tag_mode = modes[m];
      repeat (2) @(negedge clk);
      for (int k = 0; k <= 7; k++) begin
        // Padded one-byte frame to the compensation template
        change_at(0, 3, 1, k);
        // Compensation to in-time with timestamps
        change_at(1, 1, 0, k);
        // In-time to the full template
        change_at(0, 0, 2, k);
      end
    end
    sess_cfg[0].tag_mode = TAG_NONE;
    sess_cfg[1].tag_mode = TAG_NONE;
    repeat (2) @(negedge clk);
    for (int s = 0; s < NSESS; s++) begin
      expect_eq("change in every cycle: reservation", dut.u_sess.reserved_q[s], 0);
    end
    $display("change in every cycle: done");
  endtask

  // A change that fails its second admission ends TEMPLATE with no wire
  task automatic test_change_refused();
    int tag, c0, fi, s2;
    // Template not valid (session 1 has no template 3), change at S
    tag = new_tag();
    send_req(tag, 1, 0, 0, c0);
    send_dec(tag, DEC_CHANGE, 3, c0 + 2);
    expect_end(tag, END_TEMPLATE, "change to an invalid template");
    if (start_frame.exists(tag)) expect_no_trace(start_frame[tag], "change to an invalid template");
    wait_idle();

    // Window too small for the new length, change at S+1
    mirror[0].win_credit = 100;
    repeat (4) @(negedge clk);
    tag = new_tag();
    send_req(tag, 0, 0, 0, c0);
    send_dec(tag, DEC_CHANGE, 2, c0 + 3);
    expect_end(tag, END_TEMPLATE, "change beyond the window");
    if (start_frame.exists(tag)) expect_no_trace(start_frame[tag], "change beyond the window");
    mirror[0].win_credit = 100000;
    wait_idle();

    // Ring too small for the new length, change while offered
    sched_hold = 1'b1;
    mirror[0].ring_credit = 100;
    repeat (4) @(negedge clk);
    tag = new_tag();
    send_req(tag, 0, 0, 0, c0);
    send_dec(tag, DEC_CHANGE, 2, c0 + 4);
    expect_end(tag, END_TEMPLATE, "change beyond the ring");
    expect_eq("change beyond the ring: no start", start_cycle.exists(tag), 0);
    mirror[0].ring_credit = 4096;
    repeat (4) @(negedge clk);

    // Class paused while offered
    tag = new_tag();
    send_req(tag, 0, 0, 0, c0);
    at_cycle(c0 + 4);
    pause_prio = 8'h01;
    send_dec(tag, DEC_CHANGE, 1, c0 + 5);
    expect_end(tag, END_TEMPLATE, "change while paused");
    expect_eq("change while paused: no start", start_cycle.exists(tag), 0);
    pause_prio = 8'h00;
    sched_hold = 1'b0;
    wait_idle();

    // The same changes pass once the limits allow them
    tag = new_tag();
    send_req(tag, 0, 0, 0, c0);
    send_dec(tag, DEC_CHANGE, 2, c0 + 2);
    orders[tag].tpl = 2;
    wait_restart(tag, c0 + 3, s2);
    if (s2 >= 0) send_dec(tag, DEC_COMMIT, 0, s2 + 3);
    expect_end(tag, END_COMMITTED, "change in the grant cycle");
    wait_idle();
    for (int s = 0; s < NSESS; s++) begin
      expect_eq("refused change: reservation", dut.u_sess.reserved_q[s], 0);
    end
    $display("refused change: done");
  endtask

  // An order offered but held by the scheduler, ended by STALE, WINDOW or
  // CLOSED, at the offer and in the cycle of the grant
  task automatic test_offered_aborts();
    int tag, c0, n, x;
    n = 30;

    // STALE while held: never granted
    glb_cfg.stale_cycles = 16'(n);
    repeat (2) @(negedge clk);
    sched_hold = 1'b1;
    tag = new_tag();
    send_req(tag, 0, 0, 0, c0);
    expect_end(tag, END_STALE, "stale while offered");
    expect_eq("stale while offered: no start", start_cycle.exists(tag), 0);
    expect_eq("stale while offered: offer withdrawn", spec_valid, 0);
    sched_hold = 1'b0;
    wait_idle();

    // STALE meets the grant in cycle N+2: withdrawn, and in N+1: sent
    for (int g = n + 1; g <= n + 3; g++) begin
      sched_hold = 1'b1;
      tag = new_tag();
      send_req(tag, 0, 0, 0, c0);
      at_cycle(c0 + g);
      sched_hold = 1'b0;
      if (g <= n + 1) begin
        send_dec(tag, DEC_COMMIT, 0, c0 + g + 2);
        expect_end(tag, END_COMMITTED, $sformatf("stale bound, grant at c0+%0d", g));
      end else begin
        expect_end(tag, END_STALE, $sformatf("stale bound, grant at c0+%0d", g));
        if (start_frame.exists(tag)) begin
          expect_eq("stale grant cycle", frames[start_frame[tag]].s_cycle, c0 + g);
          expect_no_trace(start_frame[tag], "stale in the grant cycle");
        end
      end
      wait_idle();
    end
    glb_cfg.stale_cycles = 0;
    repeat (2) @(negedge clk);

    // WINDOW while held. A write-back of cycle x reaches the copy at the end
    // of x, the credit table at the end of x+1, and the second negative
    // cycle is x+3.
    for (int g = -1; g <= 4; g++) begin
      sched_hold = 1'b1;
      tag = new_tag();
      send_req(tag, 0, 0, 0, c0);
      at_cycle(c0 + 6);
      x = cyc;
      mirror[0].win_credit = 0;
      if (g >= 0) begin
        at_cycle(x + g);
        sched_hold = 1'b0;
      end
      if (g >= 0 && g <= 2) begin
        send_dec(tag, DEC_COMMIT, 0, x + g + 2);
        expect_end(tag, END_COMMITTED, $sformatf("window, grant at x+%0d", g));
      end else begin
        expect_end(tag, END_WINDOW, $sformatf("window, grant at x+%0d", g));
        if (g >= 0 && start_frame.exists(tag)) expect_no_trace(start_frame[tag], "window in the grant cycle");
        if (g < 0) expect_eq("window while offered: no start", start_cycle.exists(tag), 0);
      end
      sched_hold = 1'b0;
      mirror[0].win_credit = 100000;
      wait_idle();
    end

    // CLOSED while held, and meeting the grant. The copy shows the new state
    // from x+1.
    for (int g = -1; g <= 2; g++) begin
      sched_hold = 1'b1;
      tag = new_tag();
      send_req(tag, 1, 0, 0, c0);
      at_cycle(c0 + 6);
      x = cyc;
      mirror[1].state = TCP_FIN_WAIT_1;
      if (g >= 0) begin
        at_cycle(x + g);
        sched_hold = 1'b0;
      end
      if (g == 0) begin
        send_dec(tag, DEC_COMMIT, 0, x + 2);
        expect_end(tag, END_COMMITTED, "closed, grant at x");
      end else begin
        expect_end(tag, END_CLOSED, $sformatf("closed, grant at x+%0d", g));
        if (g >= 0 && start_frame.exists(tag)) expect_no_trace(start_frame[tag], "closed in the grant cycle");
        if (g < 0) expect_eq("closed while offered: no start", start_cycle.exists(tag), 0);
      end
      sched_hold = 1'b0;
      mirror[1].state = TCP_ESTABLISHED;
      wait_idle();
    end
    for (int s = 0; s < NSESS; s++) begin
      expect_eq("offered aborts: reservation", dut.u_sess.reserved_q[s], 0);
    end
    $display("offered aborts: done");
  endtask

  // Fields around a change that waits behind a request
  task automatic test_change_wait_field();
    int a, b, c0, t, s2;
    // Field in the cycle of the change is ignored, one after the load is kept
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 0, 1, 0, c0);
    t = c0 + 4;
    send_dec(a, DEC_CHANGE, 0, t);
    send_fld(a, 0, 64'h1111_1111_1111_1111, t, 0);
    send_fld(a, 1, 64'h0022_3344, t + 1, 1);
    orders[a].tpl = 0;
    at_cycle(t + 4);
    sched_hold = 1'b0;
    wait_restart(a, t, s2);
    if (s2 >= 0) send_dec(a, DEC_COMMIT, 0, s2 + 3);
    expect_end(a, END_COMMITTED, "field with the change ignored, field after kept");
    wait_idle();

    // A change that meets a request waits one cycle, and a field in that
    // cycle ends the order
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 0, 1, 0, c0);
    t = c0 + 4;
    at_cycle(t - 1);
    b = new_tag();
    send_dec(a, DEC_CHANGE, 0, t);
    send_fld(a, 1, 64'h0055_6677, t + 1, 1);
    send_req(b, 1, 0, 0, c0);
    expect_eq("request in the cycle of the change", c0, t);
    expect_end(a, END_TEMPLATE, "field while the change waits");
    sched_hold = 1'b0;
    send_dec(b, DEC_COMMIT, 0, cyc + 2);
    expect_end(b, END_COMMITTED, "request that met the change");
    wait_idle();

    // A field whose index no map enables ends it too, and so does a field
    // with a commit in the cycle the change enters
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 0, 1, 0, c0);
    t = c0 + 4;
    at_cycle(t - 1);
    b = new_tag();
    send_dec(a, DEC_CHANGE, 0, t);
    send_fld(a, 5, 64'h0055_6677, t + 1, 0);
    send_req(b, 1, 0, 0, c0);
    expect_end(a, END_TEMPLATE, "unmapped field while the change waits");
    sched_hold = 1'b0;
    send_dec(b, DEC_COMMIT, 0, cyc + 2);
    expect_end(b, END_COMMITTED, "request that met the change, unmapped field");
    wait_idle();
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 0, 1, 0, c0);
    t = c0 + 4;
    at_cycle(t - 1);
    b = new_tag();
    send_dec(a, DEC_CHANGE, 0, t);
    send_fld(a, 0, 64'h0102_0304_0506_0708, t + 1, 0);
    send_dec(a, DEC_COMMIT, 0, t + 1);
    send_req(b, 1, 0, 0, c0);
    expect_end(a, END_TEMPLATE, "field with a commit while the change waits");
    sched_hold = 1'b0;
    send_dec(b, DEC_COMMIT, 0, cyc + 2);
    expect_end(b, END_COMMITTED, "request that met the change, field with commit");
    wait_idle();

    // The same waiting change with its field one cycle later is applied
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 0, 1, 0, c0);
    t = c0 + 4;
    at_cycle(t - 1);
    b = new_tag();
    send_dec(a, DEC_CHANGE, 0, t);
    send_fld(a, 1, 64'h0099_8877, t + 2, 1);
    send_req(b, 1, 0, 0, c0);
    orders[a].tpl = 0;
    at_cycle(t + 4);
    sched_hold = 1'b0;
    send_dec(b, DEC_COMMIT, 0, cyc + 2);
    wait_restart(a, t, s2);
    if (s2 >= 0) send_dec(a, DEC_COMMIT, 0, s2 + 3);
    expect_end(a, END_COMMITTED, "field after the waiting change entered");
    expect_end(b, END_COMMITTED, "request that met the change, second run");
    wait_idle();
    for (int s = 0; s < NSESS; s++) begin
      expect_eq("change and fields: reservation", dut.u_sess.reserved_q[s], 0);
    end
    $display("change and fields: done");
  endtask

  // A tag mode written while an order waits is taken when its frame is
  // loaded, for the deadline and the descriptor alike. A 182-byte frame has
  // D = S + 25 with a C-tag and S + 24 without.
  task automatic test_tag_write_waiting();
    int a, b, c0, s2;
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 0, 2, 0, c0);
    b = new_tag();
    send_req(b, 1, 2, 0, c0);
    repeat (3) @(negedge clk);
    sess_cfg[1].tag_mode = TAG_CTAG;
    repeat (3) @(negedge clk);
    send_dec(a, DEC_COMMIT, 0, cyc + 1);
    sched_hold = 1'b0;
    expect_end(a, END_COMMITTED, "order ahead of the tag write");
    wait_start(b, s2);
    expect_eq("tagged length of the waiting order", frames[start_frame[b]].tlen,
              wire_len_of(1, 2));
    send_dec(b, DEC_COMMIT, 0, s2 + 2 + wire_len_of(1, 2) / 8);
    expect_end(b, END_COMMITTED, "tag write while waiting, commit at the tagged deadline");
    sess_cfg[1].tag_mode = TAG_NONE;
    wait_idle();
    for (int s = 0; s < NSESS; s++) begin
      expect_eq("tag write while waiting: reservation", dut.u_sess.reserved_q[s], 0);
    end
    $display("tag write while waiting: done");
  endtask

  // Tag mode in spec_desc at each context's latest grant
  tmb_tag_mode_e grant_mode[CONTEXTS];

  always @(posedge clk) begin
    if (rst_n && spec_valid && spec_ready && spec_beat.first) grant_mode[spec_desc.ctx] = spec_desc.tag_mode;
  end

  // The order behind a frame that leaves before its last beat is offered in
  // the cycle after the abort reaches the scheduler, and takes the tag mode
  // in force in that cycle. A write presented in cycle w is in force from
  // w+1. Kinds: 0 abort decision in S'+1, 1 abort decision in S'+5, 2 late
  // field in S'+6, whose abort follows one cycle later, 3 change of template
  // in S'+1.
  task automatic test_offer_after_abort();
    int a, b, c0, sa, sb, t, o, w;
    tmb_tag_mode_e exp_mode;
    for (int kind = 0; kind < 4; kind++) begin
      for (int late_write = 0; late_write < 2; late_write++) begin
        a = new_tag();
        sa = cyc + 3;
        case (kind)
          0: t = sa + 1;
          1: t = sa + 5;
          2: t = sa + 6;
          default: t = sa + 1;
        endcase
        case (kind)
          2: send_fld(a, 1, 64'h1, t, 0);
          3: send_dec(a, DEC_CHANGE, 2, t);
          default: send_dec(a, DEC_ABORT, 0, t);
        endcase
        send_req(a, 0, 0, 0, c0);
        expect_eq("order ahead: grant cycle", c0 + 2, sa);
        b = new_tag();
        send_req(b, 1, 0, 0, c0);
        o = (kind == 2) ? t + 2 : t + 1;
        w = late_write ? o : o - 1;
        exp_mode = late_write ? TAG_NONE : TAG_CTAG;
        at_cycle(w);
        sess_cfg[1].tag_mode = TAG_CTAG;
        wait_start(b, sb);
        expect_eq($sformatf("offer after abort kind %0d write %0d: grant", kind, late_write), sb, o + 1);
        if (start_frame.exists(b)) begin
          expect_eq($sformatf("offer after abort kind %0d write %0d: tag mode", kind, late_write),
                    grant_mode[frames[start_frame[b]].ctx], exp_mode);
        end
        send_dec(b, DEC_ABORT, 0, cyc + 2);
        expect_end(b, END_ABORT, "order behind the aborted frame");
        if (kind == 3) send_dec(a, DEC_ABORT, 0, cyc + 2);
        wait_end(a);
        sess_cfg[1].tag_mode = TAG_NONE;
        wait_idle();
      end
    end
    for (int s = 0; s < NSESS; s++) begin
      expect_eq("offer after an abort: reservation", dut.u_sess.reserved_q[s], 0);
    end
    $display("offer after an abort: done");
  endtask

  // An order takes the urgency table entry presented in its load cycle O,
  // which is the cycle after its request on an idle port. A table value
  // presented in O (a write whose last access cycle is O-1) is taken, one
  // presented in O+1 is not.
  tmb_urgency_t grant_prio[CONTEXTS];

  always @(posedge clk) begin
    if (rst_n && spec_valid && spec_ready && spec_beat.first) grant_prio[spec_desc.ctx] = spec_desc.prio;
  end

  task automatic test_urgency_cycle();
    int a, c0, sa, o;
    tmb_urgency_t old_entry;
    tmb_urgency_t new_entry;
    for (int late = 0; late < 2; late++) begin
      wait_idle();
      old_entry = glb_cfg.urgency[3];
      new_entry.pcp = ~old_entry.pcp;
      new_entry.dei = ~old_entry.dei;
      new_entry.dscp = ~old_entry.dscp;
      a = new_tag();
      send_req(a, 0, 0, 3, c0);
      o = c0 + 1;
      at_cycle(o + late);
      glb_cfg.urgency[3] = new_entry;
      wait_start(a, sa);
      expect_eq($sformatf("urgency cycle %0d: grant", late), sa, o + 1);
      if (start_frame.exists(a)) begin
        expect_eq($sformatf("urgency cycle %0d: entry", late), grant_prio[frames[start_frame[a]].ctx],
                  late ? old_entry : new_entry);
      end
      send_dec(a, DEC_ABORT, 0, cyc + 2);
      expect_end(a, END_ABORT, "order of the urgency cycle test");
      glb_cfg.urgency[3] = old_entry;
    end
    $display("urgency cycle: done");
  endtask

  // LOCAL_MAC, LOCAL_IP, RCV_WINDOW and DSCP_EN are taken in the load cycle O
  // as well. Values presented in O are taken, values presented from O+1 are
  // not. The committed frame is checked against the values expected of it.
  // Session 1 is used because the bytes committed here would carry session
  // 0's snd_max across 2^32 ahead of the pin test.
  logic grant_dscp_en[CONTEXTS];

  always @(posedge clk) begin
    if (rst_n && spec_valid && spec_ready && spec_beat.first)
      grant_dscp_en[spec_desc.ctx] = spec_desc.dscp_en;
  end

  task automatic test_local_cycle();
    int a, c0, sa, o;
    tmb_glb_cfg_t old_cfg;
    tmb_glb_cfg_t new_cfg;
    for (int late = 0; late < 2; late++) begin
      wait_idle();
      old_cfg            = glb_cfg;
      new_cfg            = glb_cfg;
      new_cfg.local_mac  = old_cfg.local_mac ^ 48'h00_5A_A5_5A_A5_5A;
      new_cfg.local_ip   = old_cfg.local_ip ^ 32'h00_A5_5A_A5;
      new_cfg.rcv_window = old_cfg.rcv_window ^ 16'h0F0F;
      new_cfg.dscp_en    = ~old_cfg.dscp_en;
      a = new_tag();
      send_req(a, 1, 2, 3, c0);
      o = c0 + 1;
      at_cycle(o + late);
      glb_cfg = new_cfg;
      send_dec(a, DEC_COMMIT, 0, o + 3);
      wait_start(a, sa);
      expect_eq($sformatf("local cycle %0d: grant", late), sa, o + 1);
      if (start_frame.exists(a)) begin
        expect_eq($sformatf("local cycle %0d: dscp_en", late),
                  grant_dscp_en[frames[start_frame[a]].ctx],
                  late ? old_cfg.dscp_en : new_cfg.dscp_en);
      end
      wait_end(a);
      glb_cfg = late ? old_cfg : new_cfg;
      expect_end(a, END_COMMITTED, $sformatf("local cycle %0d", late));
      if (start_frame.exists(a) && frames[start_frame[a]].bytes.size() >= 30) begin
        expect_eq($sformatf("local cycle %0d: source address", late),
                  int'({frames[start_frame[a]].bytes[26], frames[start_frame[a]].bytes[27],
                        frames[start_frame[a]].bytes[28], frames[start_frame[a]].bytes[29]}),
                  int'(glb_cfg.local_ip));
      end
      glb_cfg = old_cfg;
    end
    $display("local cycle: done");
  endtask

  // A condition of section 3.6 keeps its code against a change of template
  task automatic test_condition_and_change();
    int a, c0, x, sc;
    // CLOSED met in the grant cycle, change in S+1: the change is ignored
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 1, 0, 0, c0);
    at_cycle(c0 + 6);
    x = cyc;
    mirror[1].state = TCP_FIN_WAIT_1;
    at_cycle(x + 1);
    sched_hold = 1'b0;
    send_dec(a, DEC_CHANGE, 2, x + 2);
    expect_end(a, END_CLOSED, "closed in the grant cycle, change in S+1");
    if (start_frame.exists(a)) expect_no_trace(start_frame[a], "closed in the grant cycle, change in S+1");
    mirror[1].state = TCP_ESTABLISHED;
    wait_idle();

    // Change in S+1 withdraws, and the session closes as the change is checked
    order_fast(1, 0, a, sc);
    send_dec(a, DEC_CHANGE, 2, sc + 1);
    at_cycle(sc + 1);
    mirror[1].state = TCP_FIN_WAIT_1;
    expect_end(a, END_CLOSED, "closed as the change is checked");
    if (start_frame.exists(a)) expect_no_trace(start_frame[a], "closed as the change is checked");
    mirror[1].state = TCP_ESTABLISHED;
    wait_idle();
    for (int s = 0; s < NSESS; s++) begin
      expect_eq("condition and change: reservation", dut.u_sess.reserved_q[s], 0);
    end
    $display("condition and change: done");
  endtask

  task automatic test_order_context();
    test_change_every_cycle();
    test_change_refused();
    test_offered_aborts();
    test_change_wait_field();
    test_tag_write_waiting();
    test_offer_after_abort();
    test_condition_and_change();
  endtask

  // ===========================================================================
  // Field map, layout rules, late field with commit, template access bound
  // ===========================================================================

  // Layout rules of the published descriptor, from the interface specification
  function automatic bit layout_good(tpl_t tp);
    if (tp.plen < 1 || tp.plen > 128) return 0;
    for (int i = 0; i < 8; i++) begin
      if (tp.mask[i]) begin
        if (tp.foff[i] + tp.flen[i] > tp.plen) return 0;
        if (tp.comp && (tp.foff[i] + tp.flen[i] > tp.comp_off)) return 0;
        for (int k = i + 1; k < 8; k++) begin
          if (tp.mask[k] && (tp.foff[i] < tp.foff[k] + tp.flen[k]) &&
              (tp.foff[k] < tp.foff[i] + tp.flen[i]))
            return 0;
        end
      end
    end
    if (tp.comp && ((tp.comp_off % 2) != 0 || tp.comp_off + 2 > tp.plen)) return 0;
    return 1;
  endfunction

  task automatic write_layout(input int s, input int t, input tpl_t tp);
    tpl_wr(TPL_DESCRIPTOR, s, t, 1, {tp.mask, 1'b0, 7'(tp.comp_off), 7'd0, tp.comp, 8'(tp.plen)}, 0,
           "layout write");
    for (int i = 0; i < 8; i++) begin
      tpl_wr(TPL_DESCRIPTOR, s, t, 2 + i, {21'd0, 3'(tp.flen[i] - 1), 1'b0, 7'(tp.foff[i])}, 0,
             "field write");
    end
  endtask

  function automatic tpl_t with_fields(tpl_t tp, int n, int off[], int len[], int idx[]);
    for (int k = 0; k < n; k++) begin
      tp.mask[idx[k]] = 1'b1;
      tp.foff[idx[k]] = off[k];
      tp.flen[idx[k]] = len[k];
    end
    return tp;
  endfunction

  // Fields 4 to 7 land at their own offsets, and publishing keeps them
  task automatic test_field_map();
    tpl_t tp;
    int tag, sc;
    logic [31:0] rdata;
    tp = make_tpl(51, 0, 0, 21);
    tp = with_fields(tp, 5, '{1, 6, 11, 23, 26}, '{5, 4, 2, 1, 5}, '{0, 1, 2, 3, 4});
    load_template(3, 0, tp);
    tp = make_tpl(128, 1, 58, 22);
    tp = with_fields(tp, 4, '{7, 20, 33, 51}, '{2, 2, 7, 2}, '{2, 3, 4, 5});
    load_template(3, 1, tp);
    tp = make_tpl(100, 0, 0, 23);
    tp = with_fields(tp, 8, '{0, 12, 24, 36, 48, 60, 72, 84}, '{1, 2, 3, 4, 5, 6, 7, 8},
                     '{0, 1, 2, 3, 4, 5, 6, 7});
    load_template(3, 2, tp);
    tp = make_tpl(128, 1, 120, 24);
    tp = with_fields(tp, 8, '{0, 14, 28, 42, 56, 70, 84, 98}, '{8, 7, 6, 5, 4, 3, 2, 1},
                     '{7, 6, 5, 4, 3, 2, 1, 0});
    load_template(3, 3, tp);
    for (int t = 0; t < 4; t++) begin
      for (int i = 0; i < 8; i++) begin
        tpl_rd(TPL_DESCRIPTOR, 3, t, 2 + i, rdata);
        expect_eq($sformatf("field %0d of template %0d after publish", i, t), rdata,
                  {21'd0, 3'(tpls[12+t].flen[i] - 1), 1'b0, 7'(tpls[12+t].foff[i])});
      end
    end

    // Words 0x30 to 0x3C hold no register
    for (int w = 12; w < 16; w++) begin
      bit err;
      tpl_access(1'b0, TPL_DESCRIPTOR, 3, 0, w, 0, err, rdata);
      expect_eq($sformatf("read of unmapped word %0d error", w), err, 1);
      expect_eq("read of unmapped word data", rdata, 0);
    end

    // Field 4 alone, in the admission answer cycle
    order_fast(3, 0, tag, sc);
    send_fld(tag, 4, 64'h1122_3344_5566_7788, sc, 1);
    send_dec(tag, DEC_COMMIT, 0, sc + 8);
    expect_end(tag, END_COMMITTED, "in-time field 4 alone");
    wait_idle();
    order_fast(3, 1, tag, sc);
    send_fld(tag, 4, 64'hBD97_DF93_93F4_9AB2, sc, 1);
    send_dec(tag, DEC_COMMIT, 0, sc + 8);
    expect_end(tag, END_COMMITTED, "compensation field 4 alone");
    wait_idle();
    order_fast(3, 1, tag, sc);
    send_fld(tag, 5, 64'hA1A4_AFA9_CA98_6360, sc, 1);
    send_fld(tag, 4, 64'h0F0E_0D0C_0B0A_0908, sc + 1, 1);
    send_dec(tag, DEC_COMMIT, 0, sc + 8);
    expect_end(tag, END_COMMITTED, "compensation fields 4 and 5");
    wait_idle();

    // Six fields of eight in time, then all eight in compensation mode
    order_fast(3, 2, tag, sc);
    for (int i = 2; i < 8; i++) send_fld(tag, i, 64'h0101_0101_0101_0101 * (i + 3), sc + i - 2, 1);
    send_dec(tag, DEC_COMMIT, 0, sc + 8);
    expect_end(tag, END_COMMITTED, "in-time fields 2 to 7");
    wait_idle();
    order_fast(3, 3, tag, sc);
    for (int i = 0; i < 8; i++) send_fld(tag, 7 - i, 64'h3C5A_9687_F0E1_D2C3 + i, sc + i, 1);
    send_dec(tag, DEC_COMMIT, 0, sc + 9);
    expect_end(tag, END_COMMITTED, "compensation fields 0 to 7");
    wait_idle();
    $display("field map: done");
  endtask

  // Publish answers PSLVERR exactly when a layout rule fails
  task automatic test_layout_rules(input int n);
    tpl_t tp;
    bit err;
    logic [31:0] rdata;
    int good, bad;
    tp = make_tpl(128, 0, 0, 31);
    for (int w = 0; w < 32; w++) begin
      logic [31:0] word;
      for (int i = 0; i < 4; i++) word[8*i+:8] = tp.data[4*w+i];
      tpl_wr(TPL_PAYLOAD, 2, 1, w, word, 0, "layout payload write");
    end
    good = 0;
    bad  = 0;
    for (int r = 0; r < n + 2; r++) begin
      tpl_t lt;
      bit exp_good;
      lt = tp;
      lt.mask = '0;
      for (int i = 0; i < 8; i++) begin
        lt.foff[i] = $urandom_range(127);
        lt.flen[i] = $urandom_range(8, 1);
      end
      if (r == 0) begin
        lt.plen = 94;
        lt.comp = 0;
        lt.comp_off = 0;
        lt = with_fields(lt, 6, '{0, 17, 22, 30, 38, 50}, '{6, 1, 1, 2, 8, 3}, '{0, 1, 3, 5, 6, 7});
      end else if (r == 1) begin
        lt.plen = 103;
        lt.comp = 0;
        lt.comp_off = 0;
        lt = with_fields(lt, 5, '{0, 10, 20, 42, 44}, '{2, 2, 2, 7, 3}, '{0, 1, 2, 5, 6});
      end else begin
        int count, pos;
        lt.plen = ($urandom_range(9) == 0) ? $urandom_range(255) : $urandom_range(128, 40);
        lt.comp = $urandom_range(1);
        lt.comp_off = $urandom_range(127);
        if ($urandom_range(1) == 0) lt.comp_off = lt.comp_off & ~1;
        count = $urandom_range(8, 5);
        while ($countones(lt.mask) < count) lt.mask[$urandom_range(7)] = 1'b1;
        // Half the layouts place their fields in order with gaps of 0 to 3 bytes
        if ($urandom_range(1) == 0) begin
          pos = $urandom_range(3);
          for (int i = 0; i < 8; i++) begin
            if (lt.mask[i]) begin
              lt.foff[i] = pos;
              pos = pos + lt.flen[i] + $urandom_range(3);
            end
          end
          if (lt.comp) lt.comp_off = ((pos + 1) / 2) * 2 + 2 * $urandom_range(1);
          if (lt.plen < pos + 2) lt.plen = (pos + 2 + $urandom_range(6) > 128) ? 128 :
                                            pos + 2 + $urandom_range(6);
        end
        for (int i = 0; i < 8; i++) lt.foff[i] = lt.foff[i] & 8'h7F;
        lt.comp_off = lt.comp_off & 8'h7F;
      end
      exp_good = layout_good(lt);
      write_layout(2, 1, lt);
      tpl_wr(TPL_DESCRIPTOR, 2, 1, 0, 1, !exp_good, $sformatf(
             "publish layout %0d (LEN %0d comp %0d at %0d mask %b)",
             r,
             lt.plen,
             lt.comp,
             lt.comp_off,
             lt.mask
             ));
      tpl_rd(TPL_DESCRIPTOR, 2, 1, 0, rdata);
      expect_eq("valid after publish", rdata, exp_good);
      if (exp_good) begin
        good++;
        tpl_rd(TPL_DESCRIPTOR, 2, 1, 10, rdata);
        expect_eq("layout sum", rdata, sum_bytes(lt.data, 0, lt.plen));
        for (int i = 0; i < 8; i++) begin
          tpl_rd(TPL_DESCRIPTOR, 2, 1, 2 + i, rdata);
          expect_eq("field after publish", rdata, {21'd0, 3'(lt.flen[i] - 1), 1'b0, 7'(lt.foff[i])});
        end
        tpl_wr(TPL_DESCRIPTOR, 2, 1, 0, 0, 0, "retract");
      end else begin
        bad++;
      end
    end
    $display("layout rules: %0d good and %0d bad layouts: done", good, bad);
  endtask

  // A field one cycle late in the cycle of the commit ends LATE_FIELD
  task automatic test_late_field_commit();
    tmb_tag_mode_e modes[2] = '{TAG_NONE, TAG_STAG};
    int tag, sc, late;
    foreach (modes[m]) begin
      sess_cfg[0].tag_mode = modes[m];
      sess_cfg[1].tag_mode = modes[m];
      repeat (3) @(negedge clk);
      for (int s = 0; s < 2; s++) begin
        // In time: every field by S+5
        order_fast(s, 0, tag, sc);
        send_fld(tag, 0, 64'h5, sc + 6, 0);
        send_dec(tag, DEC_COMMIT, 0, sc + 6);
        expect_end(tag, END_LATE_FIELD, $sformatf("in-time late field with commit, session %0d", s));
        if (start_frame.exists(tag))
          expect_eq("late field abort cycle", frames[start_frame[tag]].abort_cycle, sc + 7);
        wait_idle();
        // Compensation: field 0 at payload byte 3
        late = (hdr_len_of(s) + 3) / 8;
        order_fast(s, 1, tag, sc);
        send_fld(tag, 0, 64'h5, sc + late, 0);
        send_dec(tag, DEC_COMMIT, 0, sc + late);
        expect_end(tag, END_LATE_FIELD, $sformatf("compensation late field with commit, session %0d",
                                                  s));
        if (start_frame.exists(tag))
          expect_eq("late field abort cycle", frames[start_frame[tag]].abort_cycle, sc + late + 1);
        wait_idle();
        // Commit first, late field in the next cycle
        order_fast(s, 0, tag, sc);
        send_dec(tag, DEC_COMMIT, 0, sc + 5);
        send_fld(tag, 1, 64'h5, sc + 6, 0);
        expect_end(tag, END_LATE_FIELD, $sformatf("late field after commit, session %0d", s));
        wait_idle();
      end
    end
    sess_cfg[0].tag_mode = TAG_NONE;
    sess_cfg[1].tag_mode = TAG_NONE;
    repeat (3) @(negedge clk);
    $display("late field with commit: done");
  endtask

  // Template accesses of every kind while a request arrives in every cycle.
  // The APB wait states are the cycles from tpl_req to tpl_rsp plus one.
  localparam int APB_WAIT_BOUND = 40;

  bit          flood_on = 1'b0;
  int          flood_tag[$];
  int          flood_c0[$];
  int          flood_reqs = 0;

  always @(negedge clk) begin
    if (flood_on && rst_n) begin
      int tag;
      tag = new_tag();
      ord_req_tvalid = 1'b1;
      ord_req_tdata.tag = TAG_W'(tag);
      ord_req_tdata.session = SESSION_W'(3);
      ord_req_tdata.tpl = TPL_W'($urandom_range(1));
      ord_req_tdata.urgency = '0;
      flood_tag.push_back(tag);
      flood_c0.push_back(cyc);
      flood_reqs++;
    end else if (flood_c0.size() != 0) begin
      ord_req_tvalid = 1'b0;
    end
    while (flood_c0.size() != 0 && flood_c0[0] + 3 <= cyc) begin
      checks++;
      if (!adm_cycle.exists(flood_tag[0]) || adm_cycle[flood_tag[0]] != flood_c0[0] + 2)
        fail($sformatf("request of cycle %0d not answered in cycle 2", flood_c0[0]));
      void'(flood_tag.pop_front());
      void'(flood_c0.pop_front());
    end
  end

  task automatic timed_access(input bit write, input tmb_tpl_space_e space, input int s,
                              input int t, input int word, input logic [31:0] wdata,
                              input bit exp_err, inout int worst, output logic [31:0] rdata);
    int c_req, waits;
    @(negedge clk);
    tpl_req_valid = 1'b1;
    tpl_req.write = write;
    tpl_req.space = space;
    tpl_req.session = SESSION_W'(s);
    tpl_req.tpl = TPL_W'(t);
    tpl_req.word = 5'(word);
    tpl_req.wdata = wdata;
    c_req = cyc;
    @(negedge clk);
    tpl_req_valid = 1'b0;
    while (!tpl_rsp_valid && cyc - c_req <= 4 * APB_WAIT_BOUND) @(negedge clk);
    waits = cyc - c_req + 1;
    if (waits > worst) worst = waits;
    checks++;
    if (waits > APB_WAIT_BOUND)
      fail($sformatf("template access (space %0d word %0d) took %0d wait states", space, word, waits));
    expect_eq($sformatf("timed access error (space %0d word %0d)", space, word), tpl_rsp.error,
              exp_err);
    rdata = tpl_rsp.rdata;
  endtask

  task automatic test_access_bound(input int cycles);
    tpl_t tp;
    int worst, rounds, c_end;
    logic [31:0] rdata;
    tp = make_tpl(128, 0, 0, 41);
    tp.mask = 8'b1000_0001;
    tp.foff[0] = 3;
    tp.flen[0] = 8;
    tp.foff[7] = 100;
    tp.flen[7] = 6;
    load_template(2, 2, tp);
    tpl_wr(TPL_DESCRIPTOR, 2, 2, 0, 0, 0, "retract for the bound run");
    worst  = 0;
    rounds = 0;
    flood_on = 1'b1;
    c_end = cyc + cycles;
    while (cyc < c_end) begin
      int w;
      w = $urandom_range(31);
      timed_access(0, TPL_PAYLOAD, 3, 0, w, 0, 0, worst, rdata);
      expect_eq("payload read under requests", rdata, {
                tpls[12].data[4*w+3], tpls[12].data[4*w+2], tpls[12].data[4*w+1], tpls[12].data[4*w]});
      timed_access(1, TPL_PAYLOAD, 2, 2, w, 32'h0102_0304 * (w + 1), 0, worst, rdata);
      timed_access(0, TPL_PAYLOAD, 2, 2, w, 0, 0, worst, rdata);
      expect_eq("payload write under requests", rdata, 32'h0102_0304 * (w + 1));
      for (int i = 0; i < 4; i++) tp.data[4*w+i] = byte'(rdata >> (8 * i));
      timed_access(0, TPL_DESCRIPTOR, 3, 1, 6, 0, 0, worst, rdata);
      expect_eq("field read under requests", rdata, {21'd0, 3'd6, 1'b0, 7'd33});
      timed_access(1, TPL_DESCRIPTOR, 2, 2, 9, {21'd0, 3'(rounds % 4), 1'b0, 7'd110}, 0, worst,
                   rdata);
      timed_access(1, TPL_DESCRIPTOR, 3, 0, 2, 0, 1, worst, rdata);
      timed_access(1, TPL_DESCRIPTOR, 2, 2, 0, 1, 0, worst, rdata);
      timed_access(0, TPL_DESCRIPTOR, 2, 2, 10, 0, 0, worst, rdata);
      expect_eq("sum under requests", rdata, sum_bytes(tp.data, 0, tp.plen));
      timed_access(0, TPL_DESCRIPTOR, 3, 0, 11, 0, 0, worst, rdata);
      timed_access(1, TPL_DESCRIPTOR, 2, 2, 0, 0, 0, worst, rdata);
      rounds++;
    end
    flood_on = 1'b0;
    wait_idle();
    expect_eq("requests in the bound run", flood_reqs >= cycles, 1);
    $display("access bound: %0d rounds under %0d requests, worst %0d wait states (bound %0d)",
             rounds, flood_reqs, worst, APB_WAIT_BOUND);
    $display("access bound: done");
  endtask

  task automatic test_template_cases();
    test_field_map();
    test_layout_rules(120);
    test_late_field_commit();
    test_access_bound(12000);
  endtask

  // ===========================================================================
  // Bounded wait of a change of template
  // ===========================================================================

  // Runs under every case. A change taken in cycle t is checked by the second
  // admission in t+1, or in t+2 when a request was transferred in t or an
  // earlier change waited. A request transferred in the cycle in which a
  // waiting change enters must be refused with CHANGE, and no other request.
  int chg_taken    [CONTEXTS] [$];
  bit chg_req_at   [int];
  bit chg_refuse_at[int];
  int chg_checked = 0;
  int chg_waited = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (chg_taken[c]) chg_taken[c].delete();
      chg_req_at.delete();
      chg_refuse_at.delete();
    end else begin
      chg_req_at[cyc] = ord_req_tvalid;
      if (chg_req_at.exists(cyc - 8)) chg_req_at.delete(cyc - 8);

      // Second admission of this cycle
      if (dut.u_ctx.a1_chg_q) begin
        int c, t;
        c = int'(dut.u_ctx.a1_ctx_q);
        checks++;
        if (chg_taken[c].size() == 0) begin
          fail($sformatf("cycle %0d: second admission of a change that was not taken", cyc));
        end else begin
          t = chg_taken[c].pop_front();
          if (cyc - t == 2) begin
            chg_waited++;
            chg_refuse_at[cyc-1] = 1'b1;
          end else if (cyc - t != 1) begin
            fail($sformatf("change of cycle %0d checked in cycle %0d", t, cyc));
          end
          if (chg_req_at.exists(t) && chg_req_at[t] && (cyc - t != 2))
            fail($sformatf("change of cycle %0d entered beside a request", t));
          chg_checked++;
        end
      end

      // A change still waiting after two cycles is only allowed for a
      // context that has been aborted meanwhile
      for (int c = 0; c < CONTEXTS; c++) begin
        while (chg_taken[c].size() != 0 && cyc - chg_taken[c][0] >= 2) begin
          if (dut.u_ctx.queued[c] && !dut.u_ctx.aborted_q[c])
            fail($sformatf("change of cycle %0d for context %0d not checked by cycle %0d",
                           chg_taken[c][0], c, cyc));
          void'(chg_taken[c].pop_front());
        end
        if (dut.u_ctx.chg_here[c]) chg_taken[c].push_back(cyc);
      end

      // Answers of cycle 2
      if (ord_sts_tvalid && ord_sts_tdata.adm_valid) begin
        bit exp_refuse;
        exp_refuse = chg_refuse_at.exists(cyc - 2);
        checks++;
        if (exp_refuse != (ord_sts_tdata.adm_code == ADM_CHANGE))
          fail($sformatf("request of cycle %0d answered %0d, CHANGE expected %0d", cyc - 2,
                         ord_sts_tdata.adm_code, exp_refuse));
        if (exp_refuse) chg_refuse_at.delete(cyc - 2);
      end
    end
  end

  // Commit at the deadline of the first frame started after cycle t
  task automatic commit_restart(input int tag, input int t);
    int s2;
    wait_restart(tag, t, s2);
    if (s2 < 0) fail($sformatf("tag %0d not started again after cycle %0d", tag, t));
    else send_dec(tag, DEC_COMMIT, 0, s2 + 2 + frames[start_frame[tag]].tlen / 8);
  endtask

  // Request on the current cycle, or none
  task automatic req_or_idle(input bit valid, input int tag, input int s, input int t);
    if (valid) req_now(tag, s, t);
    else ord_req_tvalid = 1'b0;
  endtask

  // Requests in every cycle for a long run, with changes of template sent to
  // queued orders at random. Every change meets a request, so it waits one
  // cycle and the request of the next cycle is refused with CHANGE. Each
  // changed order must next start with the new template's length.
  task automatic test_change_flood(input int cycles);
    int c_end, changes, waited0, n_wait, refusals;
    int vtag[$];
    int vtpl[$];
    int vcyc[$];
    changes  = 0;
    refusals = 0;
    waited0  = chg_waited;
    flood_on = 1'b1;
    c_end    = cyc + cycles;
    while (cyc < c_end) begin
      int target;
      @(negedge clk);
      target = -1;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (dut.u_ctx.queued[c] && !dut.u_ctx.aborted_q[c] && ($urandom_range(1) == 0)) target = c;
      end
      // A change for the cycle after the last request would meet none
      if (target >= 0 && !dec_sched.exists(cyc + 1) && (cyc + 1 < c_end) &&
          ($urandom_range(2) == 0)) begin
        int tag, tnew;
        tag  = int'(dut.u_ctx.tag_q[target]);
        tnew = 1 - int'(dut.u_ctx.tpl_q[target]);
        if (dut.u_ctx.chg_pend_q[target] || dut.u_ctx.chg_busy_q[target])
          tnew = 1 - int'(dut.u_ctx.chg_tpl_q[target]);
        send_dec(tag, DEC_CHANGE, tnew, cyc + 1);
        for (int i = 0; i < vtag.size(); i++) begin
          if (vtag[i] == tag) begin
            vtag.delete(i);
            vtpl.delete(i);
            vcyc.delete(i);
            break;
          end
        end
        vtag.push_back(tag);
        vtpl.push_back(tnew);
        vcyc.push_back(cyc + 1);
        changes++;
      end
      // The next start of a changed order carries the new template
      for (int i = vtag.size() - 1; i >= 0; i--) begin
        if (start_cycle.exists(vtag[i]) && start_cycle[vtag[i]] > vcyc[i] + 1) begin
          expect_eq($sformatf("flood: length after the change of cycle %0d", vcyc[i]),
                    frames[start_frame[vtag[i]]].len, 54 + tpls[12+vtpl[i]].plen);
          vtag.delete(i);
          vtpl.delete(i);
          vcyc.delete(i);
        end else if (end_code.exists(vtag[i]) || cyc > vcyc[i] + 400) begin
          vtag.delete(i);
          vtpl.delete(i);
          vcyc.delete(i);
        end
      end
    end
    flood_on = 1'b0;
    wait_idle();
    n_wait = chg_waited - waited0;
    expect_eq("flood: changes sent", changes > cycles / 40, 1);
    expect_eq("flood: every change met a request and waited", n_wait, changes);
    for (int s = 0; s < NSESS; s++) begin
      expect_eq("flood: reservation", dut.u_sess.reserved_q[s], 0);
    end
    $display("change under a request in every cycle: %0d changes in %0d cycles",
             changes, cycles);
  endtask

  // A change in cycle t of an order that is offered and held (k = 0), or
  // granted in t (k = 1) or t-1 (k = 2), against every pattern of requests
  // in t-1 to t+2. Bit i of the pattern is a request in t-1+i. Only the
  // request of t+1 behind a request of t is refused, with CHANGE.
  task automatic change_offset(input int k, input int pattern);
    int a, c0, t;
    int b[4];
    string what;
    what = $sformatf("change offset k%0d pattern %0d", k, pattern);
    a = new_tag();
    if (k == 0) sched_hold = 1'b1;
    send_req(a, 0, 0, 0, c0);
    t = (k == 0) ? c0 + 6 : c0 + 1 + k;
    send_dec(a, DEC_CHANGE, 2, t);
    orders[a].tpl = 2;
    at_cycle(t - 1);
    for (int i = 0; i < 4; i++) begin
      b[i] = pattern[i] ? new_tag() : -1;
      req_or_idle(pattern[i], b[i], 1, 0);
      @(negedge clk);
    end
    ord_req_tvalid = 1'b0;
    repeat (2) @(negedge clk);
    for (int i = 0; i < 4; i++) begin
      if (b[i] >= 0) begin
        int exp_code;
        exp_code = (i == 2 && pattern[1]) ? ADM_CHANGE : ADM_ACCEPTED;
        expect_eq({what, $sformatf(": answer of the request %0d cycles after the change", i - 1)},
                  adm_code.exists(b[i]) ? adm_code[b[i]] : -1, exp_code);
        if (exp_code == ADM_ACCEPTED) commit_at_deadline(b[i]);
      end
    end
    sched_hold = 1'b0;
    commit_restart(a, t);
    expect_end(a, END_COMMITTED, what);
    for (int i = 0; i < 4; i++) begin
      if (b[i] >= 0 && adm_code.exists(b[i]) && adm_code[b[i]] == ADM_ACCEPTED)
        expect_end(b[i], END_COMMITTED, what);
    end
    wait_idle();
  endtask

  // A change in cycle t meeting a request in t and t+1 while a template
  // access starts e cycles earlier: a layout read of the new template, a
  // layout write of a template that is not published, or a publish and
  // retract. The change must still be checked in t+2 and its frame built
  // from the new template.
  task automatic change_access(input int kind, input int e);
    int a, c0, t;
    int b[2];
    bit access_done;
    string what;
    what = $sformatf("change meeting access %0d at t-%0d", kind, e);
    access_done = 1'b0;
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 0, 1, 0, c0);
    t = c0 + 12;
    send_dec(a, DEC_CHANGE, 2, t);
    orders[a].tpl = 2;
    fork
      begin
        bit err;
        logic [31:0] rdata;
        at_cycle(t - e - 1);
        case (kind)
          0: begin
            tpl_access(1'b0, TPL_DESCRIPTOR, 0, 2, 1, 0, err, rdata);
            expect_eq({what, ": layout read"}, rdata,
                      {tpls[2].mask, 1'b0, 7'(tpls[2].comp_off), 7'd0, tpls[2].comp, 8'(tpls[2].plen)});
          end
          1: begin
            tpl_access(1'b1, TPL_DESCRIPTOR, 2, 0, 1, {8'h00, 1'b0, 7'd0, 7'd0, 1'b0, 8'(20 + e)},
                       err, rdata);
            expect_eq({what, ": layout write"}, err, 0);
          end
          default: begin
            tpl_access(1'b1, TPL_DESCRIPTOR, 2, 1, 0, 1, err, rdata);
            expect_eq({what, ": publish"}, err, 0);
            tpl_access(1'b1, TPL_DESCRIPTOR, 2, 1, 0, 0, err, rdata);
            expect_eq({what, ": retract"}, err, 0);
          end
        endcase
        access_done = 1'b1;
      end
    join_none
    at_cycle(t);
    for (int i = 0; i < 2; i++) begin
      b[i] = new_tag();
      req_now(b[i], 1, 0);
      @(negedge clk);
    end
    ord_req_tvalid = 1'b0;
    repeat (2) @(negedge clk);
    expect_eq({what, ": request in t"}, adm_code.exists(b[0]) ? adm_code[b[0]] : -1, ADM_ACCEPTED);
    expect_eq({what, ": request in t+1"}, adm_code.exists(b[1]) ? adm_code[b[1]] : -1, ADM_CHANGE);
    commit_at_deadline(b[0]);
    sched_hold = 1'b0;
    commit_restart(a, t);
    expect_end(a, END_COMMITTED, what);
    expect_end(b[0], END_COMMITTED, what);
    while (!access_done) @(negedge clk);
    wait_idle();
  endtask

  task automatic test_change_offsets();
    int checked0;
    checked0 = chg_checked;
    for (int k = 0; k < 3; k++) begin
      for (int p = 0; p < 16; p++) change_offset(k, p);
    end
    // Layout of a template published and retracted against the change
    tpl_wr(TPL_DESCRIPTOR, 2, 1, 1, {8'h00, 1'b0, 7'd0, 7'd0, 1'b0, 8'd24}, 0, "layout for publish");
    for (int kind = 0; kind < 3; kind++) begin
      for (int e = 0; e <= 8; e++) change_access(kind, e);
    end
    for (int s = 0; s < NSESS; s++) begin
      expect_eq("change offsets: reservation", dut.u_sess.reserved_q[s], 0);
    end
    $display("change offsets: %0d second admissions checked", chg_checked - checked0);
  endtask

  // ===========================================================================
  // Waiting change of an order that has ended
  // ===========================================================================

  // A second change of order A waits behind a request while A ends, because
  // its first change fails its checks or a field ends it. The waiting change
  // does not enter, and the request of the cycle in which it would have
  // entered is judged by the ordinary checks (interface section 3.5).
  task automatic test_change_end_waiting();
    int a, r0, r1, r2, c0, t;

    // First change to a template that session 1 does not have, in t alone
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 1, 0, 0, c0);
    t = c0 + 4;
    send_dec(a, DEC_CHANGE, 3, t);
    send_dec(a, DEC_CHANGE, 0, t + 1);
    r1 = new_tag();
    r2 = new_tag();
    at_cycle(t + 1);
    req_now(r1, 1, 0);
    @(negedge clk);
    req_now(r2, 1, 0);
    @(negedge clk);
    ord_req_tvalid = 1'b0;
    expect_end(a, END_TEMPLATE, "first change refused, second change waiting");
    repeat (3) @(negedge clk);
    expect_eq("request beside the second change", adm_code[r1], ADM_ACCEPTED);
    expect_eq("request after the refused change", adm_code[r2], ADM_ACCEPTED);
    sched_hold = 1'b0;
    send_dec(r1, DEC_COMMIT, 0, cyc + 2);
    send_dec(r2, DEC_COMMIT, 0, cyc + 3);
    expect_end(r1, END_COMMITTED, "request beside the second change");
    expect_end(r2, END_COMMITTED, "request after the refused change");
    wait_idle();

    // First change waits behind a request and enters in t+1, where a field
    // ends the order and its second change waits behind another request
    sched_hold = 1'b1;
    a = new_tag();
    send_req(a, 0, 1, 0, c0);
    t = c0 + 4;
    send_dec(a, DEC_CHANGE, 0, t);
    send_dec(a, DEC_CHANGE, 2, t + 1);
    send_fld(a, 1, 64'h0055_6677, t + 1, 0);
    r0 = new_tag();
    r1 = new_tag();
    r2 = new_tag();
    at_cycle(t);
    req_now(r0, 1, 0);
    @(negedge clk);
    req_now(r1, 1, 0);
    @(negedge clk);
    req_now(r2, 1, 0);
    @(negedge clk);
    ord_req_tvalid = 1'b0;
    expect_end(a, END_TEMPLATE, "field beside the entering change, second change waiting");
    repeat (3) @(negedge clk);
    expect_eq("request beside the first change", adm_code[r0], ADM_ACCEPTED);
    expect_eq("request as the first change enters", adm_code[r1], ADM_CHANGE);
    expect_eq("request after the field ended the order", adm_code[r2], ADM_ACCEPTED);
    sched_hold = 1'b0;
    send_dec(r0, DEC_COMMIT, 0, cyc + 2);
    send_dec(r2, DEC_COMMIT, 0, cyc + 3);
    expect_end(r0, END_COMMITTED, "request beside the first change");
    expect_end(r2, END_COMMITTED, "request after the field ended the order");
    wait_idle();
    for (int s = 0; s < NSESS; s++) begin
      expect_eq("ended waiting change: reservation", dut.u_sess.reserved_q[s], 0);
    end
    $display("waiting change of an ended order: done");
  endtask

  // ===========================================================================
  // Release of an aborted order's reservation
  // ===========================================================================

  // Order A (40 bytes) on session 0 is aborted, and order B (128 bytes) fits
  // only once A's bytes are free. A request for B transferred d cycles after
  // A's end event is on ord_sts must be refused for d < 0 and accepted for
  // d >= 0. A is aborted while queued (held) or on the wire, against the
  // window and against the ring.
  task automatic abort_release(input bit ring, input bit on_wire, input int d, inout int lag);
    int a, b, c0, t_abort, t_end, code;
    string what;
    what = $sformatf("abort release %s %s d=%0d", ring ? "ring" : "window",
                     on_wire ? "on the wire" : "queued", d);
    a = new_tag();
    if (!on_wire) sched_hold = 1'b1;
    send_req(a, 0, 0, 0, c0);
    t_abort = c0 + 5;
    send_dec(a, DEC_ABORT, 0, t_abort);
    if (lag >= 0) begin
      at_cycle(t_abort + lag + d);
      b = new_tag();
      req_now(b, 0, 2);
      @(negedge clk);
      ord_req_tvalid = 1'b0;
    end
    wait_end(a);
    t_end = end_cycle.exists(a) ? end_cycle[a] : -1;
    expect_eq({what, ": aborted"}, end_code.exists(a) ? end_code[a] : -1, END_ABORT);
    if (lag < 0) begin
      // First run measures the end event relative to the abort
      lag = t_end - t_abort;
    end else begin
      expect_eq({what, ": end event cycle"}, t_end - t_abort, lag);
      repeat (3) @(negedge clk);
      code = adm_code.exists(b) ? adm_code[b] : -1;
      if (d < 0) begin
        expect_eq({what, ": refused"}, code, ring ? ADM_RING : ADM_WINDOW);
      end else begin
        expect_eq({what, ": accepted"}, code, ADM_ACCEPTED);
        send_dec(b, DEC_ABORT, 0, cyc + 1);
        expect_end(b, END_ABORT, what);
      end
    end
    sched_hold = 1'b0;
    wait_idle();
  endtask

  task automatic test_abort_release();
    int lag;
    for (int ring = 0; ring < 2; ring++) begin
      if (ring) mirror[0].ring_credit = 167;
      else mirror[0].win_credit = 167;
      repeat (4) @(negedge clk);
      for (int w = 0; w < 2; w++) begin
        lag = -1;
        abort_release(ring, w, 0, lag);
        for (int d = -2; d <= 2; d++) abort_release(ring, w, d, lag);
      end
      mirror[0].win_credit  = 100000;
      mirror[0].ring_credit = 4096;
      repeat (4) @(negedge clk);
    end
    for (int s = 0; s < NSESS; s++) begin
      expect_eq("abort release: reservation", dut.u_sess.reserved_q[s], 0);
    end
    $display("abort release: done");
  endtask

  // ===========================================================================
  // Header bytes
  // ===========================================================================

  // Fixed header bytes, data offset and the timestamp option of committed
  // frames with and without timestamps, in both checksum modes. TSval must be
  // ts_now + ts_offset of a cycle between the request and the end event.
  task automatic test_header_bytes();
    tpl_t tp[3];
    int tag, sc, s, h, ts_lo, ts_hi;
    frame_t f;
    logic [31:0] tsval;
    tp[0] = make_tpl(1, 0, 0, 9);
    tp[1] = make_tpl(40, 1, 20, 10);
    tp[1].mask = 8'b0000_0001;
    tp[1].foff[0] = 4;
    tp[1].flen[0] = 8;
    tp[2] = make_tpl(128, 0, 0, 11);
    for (int i = 0; i < 2; i++) begin
      for (int t = 0; t < 3; t++) load_template(i + 1, t, tp[t]);
    end
    for (int i = 0; i < 2; i++) begin
      s = i + 1;
      h = hdr_len_of(s);
      for (int t = 0; t < 3; t++) begin
        ts_lo = int'(ts_now);
        order_fast(s, t, tag, sc);
        if (t == 1) send_fld(tag, 0, 64'h0F1E_2D3C_4B5A_6978, sc + 1, 1);
        send_dec(tag, DEC_COMMIT, 0, sc + 2);
        expect_end(tag, END_COMMITTED, "header bytes");
        ts_hi = int'(ts_now);
        if (!start_frame.exists(tag)) continue;
        f = frames[start_frame[tag]];
        if (f.bytes.size() < h) continue;
        expect_eq("version and IHL", f.bytes[14] & 8'hFF, 8'h45);
        expect_eq("TOS", f.bytes[15] & 8'hFF, 8'h00);
        expect_eq("identification", {f.bytes[18], f.bytes[19]}, 16'h0000);
        expect_eq("flags and offset", {f.bytes[20], f.bytes[21]}, 16'h4000);
        expect_eq("TTL", f.bytes[22] & 8'hFF, 8'd64);
        expect_eq("protocol", f.bytes[23] & 8'hFF, 8'd6);
        expect_eq("source address",
                  int'({f.bytes[26], f.bytes[27], f.bytes[28], f.bytes[29]}),
                  int'(glb_cfg.local_ip));
        expect_eq("destination address",
                  int'({f.bytes[30], f.bytes[31], f.bytes[32], f.bytes[33]}),
                  int'(sess_cfg[s].peer_ip));
        expect_eq("data offset", f.bytes[46] & 8'hFF, (h == 66) ? 8'h80 : 8'h50);
        expect_eq("TCP flags", f.bytes[47] & 8'hFF, 8'h18);
        expect_eq("urgent pointer", {f.bytes[52], f.bytes[53]}, 16'h0000);
        if (h == 66) begin
          expect_eq("NOP NOP", {f.bytes[54], f.bytes[55]}, 16'h0101);
          expect_eq("TS kind and length", {f.bytes[56], f.bytes[57]}, 16'h080A);
          tsval = {f.bytes[58], f.bytes[59], f.bytes[60], f.bytes[61]};
          checks++;
          if ((int'(tsval - mirror[s].ts_offset) - ts_lo) < 0 ||
              (int'(tsval - mirror[s].ts_offset) - ts_lo) > (ts_hi - ts_lo)) begin
            fail($sformatf("TSval 0x%0h outside ts_now + 0x%0h over 0x%0h to 0x%0h", tsval,
                           mirror[s].ts_offset, ts_lo, ts_hi));
          end
        end
      end
    end
    wait_idle();
    $display("header bytes: done");
  endtask

  initial begin
    glb_cfg.local_mac  = 48'h02_00_00_00_00_01;
    glb_cfg.local_ip   = 32'h0A00_0001;
    glb_cfg.rcv_window = 16'hFFF0;
    for (int u = 0; u < 8; u++) glb_cfg.urgency[u].pcp = 3'(u);
    for (int s = 0; s < NSESS; s++) begin
      sess_cfg[s].peer_mac = 48'h02_AA_00_00_00_10 + 48'(s);
      sess_cfg[s].peer_ip = 32'h0A00_0100 + 32'(s);
      sess_cfg[s].peer_port = 16'(5000 + s);
      sess_cfg[s].spec_en = 1'b1;
      mirror[s].state = TCP_ESTABLISHED;
      mirror[s].epoch = 16'd1;
      mirror[s].local_port = 16'(40000 + s);
      mirror[s].snd_max = 32'hFFFF_F000 + 32'(s * 32'h1000);
      mirror[s].snd_una = mirror[s].snd_max;
      mirror[s].win_credit = 100000;
      mirror[s].ring_credit = 4096;
      mirror[s].ts_ok = (s == 1);
      mirror[s].ts_recent = 32'h1122_3344;
      mirror[s].ts_offset = 32'h0100_0000 * 32'(s);
      rx_mirror[s].rcv_nxt = 32'h5000_0000 + 32'(s);
      next_seq[s] = mirror[s].snd_max;
    end
    repeat (2) @(negedge clk);
    expect_eq("ready low in reset", ord_req_tready, 0);
    rst_n = 1'b1;
    wait_sweep();
    repeat (2) @(negedge clk);

    test_templates();
    test_fast_path();
    test_in_time(0);
    test_in_time(1);
    test_compensation(0);
    test_compensation(1);
    test_late_field();
    test_wire_abort_sources();
    test_refusals();
    test_pause_admission();
    test_pause_offer();
    test_urgency_cycle();
    test_local_cycle();
    test_pin_credit();
    test_pin_wrap();
    test_abort_every_beat();
    test_deadline();
    test_tag_deadline();
    test_back_to_back(0, 8);
    test_back_to_back(1, 6);
    test_queued();
    test_pause_pick();
    test_order_context();
    test_in_use();
    test_random(60);
    test_commit_queue(6, 100);
    test_commit_queue(7, 40);
    test_release();
    test_template_cases();
    test_change_flood(4000);
    test_change_offsets();
    test_change_end_waiting();
    test_abort_release();
    test_reset();
    test_commit_credit();
    test_header_bytes();

    repeat (10) @(negedge clk);
    if (errors == 0) $display("PASS tb_spec_tx: %0d checks", checks);
    else $fatal(1, "FAIL tb_spec_tx: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #400000;
    $fatal(1, "FAIL tb_spec_tx: timeout");
  end

endmodule
