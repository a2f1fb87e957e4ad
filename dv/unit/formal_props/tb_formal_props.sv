// =============================================================================
// tb_formal_props.sv : random stimulus for the formal property modules
// =============================================================================

module tb_formal_props;
  import tmb_pkg::*;
  import tmb_rx_parse_pkg::*;

  localparam int CYCLES = 200_000;
  localparam int RESET_ODDS = 5_000;
  localparam int SCHED_BEATS = 16;
  localparam int SCHED_SOURCES = 6;

  logic clk;
  logic rst_n;

  // Both reset inputs fall at time 1 and the first clock edge comes at time
  // 3. An asynchronous reset acts on its edge in simulation, and a reset
  // input that is low from time 0 has no edge when its random initial value
  // is 0.
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = !clk;
  end

  // ===========================================================================
  // Property modules
  // ===========================================================================

  logic                           fifo3_push;
  logic                           fifo3_pop;
  logic                           fifo4_push;
  logic                           fifo4_pop;
  logic                           fifo_track;
  logic            [         5:0] fifo_value;
  logic            [         1:0] fifo_tag;
  logic                           skid_valid;
  logic                           skid_ready;
  logic                           skid_track;
  logic            [         5:0] skid_value;
  logic            [         1:0] skid_tag;
  logic                           sync_rst_n;
  tmb_bucket_t                    bucket_cfg;
  logic                           charge_valid;
  logic            [        10:0] charge_len;
  logic            [        31:0] crc_in;
  logic            [        63:0] crc_data;
  logic            [         3:0] crc_count;
  tmb_glb_cfg_t                   glb_cfg;
  logic                           cmd_valid;
  tmb_timer_cmd_t                 cmd;
  logic                           exp_ready;
  tmb_glb_cfg_t                   sched_cfg;
  logic            [         7:0] pause_prio;
  logic            [         5:0] src_valid;
  tmb_txd_t        [         5:0] src_desc;
  tmb_txb_t        [         5:0] src_beat;
  logic                           spec_abort_valid;
  tmb_spec_abort_t                spec_abort;
  logic [CTX_W-1:0] spec_abort_ctx;

  // The model names one context, the port takes one bit per context
  assign spec_abort.select = spec_abort_valid ? CONTEXTS'(1'b1) << spec_abort_ctx : '0;
  logic                           mac_start_ok;
  logic            [CONTEXTS-1:0] mac_decide;
  logic            [CONTEXTS-1:0] spec_commit;
  logic                           tcmd_valid;
  tmb_timer_cmd_t                 tcmd;
  logic                           texp_ready;
  logic                           pl_valid;
  logic            [        63:0] pl_data;
  logic                           pl_first;
  logic                           pl_last;
  logic                           done_valid;
  logic                           done_keep;
  logic                           desc_push;
  logic                           ing_rd_en;
  logic            [         7:0] ing_rd_addr;
  logic                           ing_free_valid;
  logic            [         8:0] ing_free_words;

  tmb_fifo_props #(
      .DEPTH(3)
  ) u_fifo3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo3_push),
      .din_value(fifo_value),
      .din_tag  (fifo_tag),
      .pop      (fifo3_pop),
      .track    (fifo_track)
  );

  tmb_fifo_props #(
      .DEPTH(4)
  ) u_fifo4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo4_push),
      .din_value(fifo_value),
      .din_tag  (fifo_tag),
      .pop      (fifo4_pop),
      .track    (fifo_track)
  );

  tmb_skid_props u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(skid_valid),
      .s_value(skid_value),
      .s_tag  (skid_tag),
      .m_ready(skid_ready),
      .track  (skid_track)
  );

  tmb_rst_sync_props #(
      .STAGES(2)
  ) u_sync2 (
      .clk     (clk),
      .rst_n_in(sync_rst_n)
  );

  tmb_rst_sync_props #(
      .STAGES(3)
  ) u_sync3 (
      .clk     (clk),
      .rst_n_in(sync_rst_n)
  );

  tmb_tx_bucket_props u_bucket (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (bucket_cfg),
      .charge_valid(charge_valid),
      .charge_len  (charge_len)
  );

  tmb_crc32_step_props u_crc (
      .clk   (clk),
      .crc_in(crc_in),
      .data  (crc_data),
      .count (crc_count)
  );

  tmb_timer_tick_props u_tick (
      .clk      (clk),
      .rst_n    (rst_n),
      .glb_cfg  (glb_cfg),
      .cmd_valid(cmd_valid),
      .cmd      (cmd),
      .exp_ready(exp_ready)
  );

  tmb_tx_sched_props #(
      .FRAME_BEATS(SCHED_BEATS)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .glb_cfg         (sched_cfg),
      .pause_prio      (pause_prio),
      .src_valid       (src_valid),
      .src_desc        (src_desc),
      .src_beat        (src_beat),
      .spec_abort      (spec_abort),
      .mac_start_ok    (mac_start_ok),
      .mac_decide      (mac_decide),
      .spec_commit     (spec_commit)
  );

  tmb_timer_props u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick_cycles  (16'd0),
      .cmd_valid    (tcmd_valid),
      .cmd          (tcmd),
      .exp_ready    (texp_ready),
      .track_session(SESSION_W'(1)),
      .track_kind   (TMR_DELACK)
  );

  tmb_rx_ingress_props u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .pl_valid      (pl_valid),
      .pl_data       (pl_data),
      .pl_first      (pl_first),
      .pl_last       (pl_last),
      .done_valid    (done_valid),
      .done_keep     (done_keep),
      .desc_push     (desc_push),
      .ing_rd_en     (ing_rd_en),
      .ing_rd_addr   (ing_rd_addr),
      .ing_free_valid(ing_free_valid),
      .ing_free_words(ing_free_words),
      .track_addr    (8'd3)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Inputs change on the falling edge from the state after the rising edge,
  // so every assumption of the property modules holds at the next sample.
  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  int unsigned fifo_push_odds;
  int unsigned fifo_pop_odds;

  task automatic drive_fifo(input logic [2:0] fill, input int depth, output logic push,
                            output logic pop);
    pop  = (fill != '0) && chance(fifo_pop_odds);
    push = ((fill != 3'(depth)) || pop) && chance(fifo_push_odds);
  endtask

  task automatic new_bucket_cfg();
    case ($urandom_range(
        3
    ))
      0: bucket_cfg.rate = '0;
      1: bucket_cfg.rate = 32'h0000_8000;
      2: bucket_cfg.rate = 32'(($urandom_range(255) + 1) << 12);
      default: bucket_cfg.rate = 32'($urandom_range(32'h0004_0000));
    endcase
    bucket_cfg.burst = chance(20) ? 16'($urandom_range(64)) : 16'($urandom_range(16'hFFFF));
  endtask

  // Scheduler sources offer frames of 60 to 128 bytes, hold an offer until it
  // is taken and never leave a gap inside a frame. The order source drops its
  // frame when an abort names its context.
  int unsigned             src_left     [SCHED_SOURCES];
  logic                    src_inside   [SCHED_SOURCES];
  logic                    src_taken_q  [SCHED_SOURCES];
  logic                    abort_seen_q;
  logic        [CTX_W-1:0] abort_ctx_q;

  always @(posedge clk) begin
    for (int src = 0; src < SCHED_SOURCES; src++) begin
      src_taken_q[src] <= src_valid[src] && u_sched.src_ready[src];
    end
    abort_seen_q <= spec_abort_valid;
    abort_ctx_q  <= spec_abort_ctx;
  end

  task automatic new_frame(input int src);
    int unsigned bytes;
    bytes                  = $urandom_range(128, 60);
    src_left[src]          = (bytes + 7) / 8;
    src_inside[src]        = 1'b0;
    src_desc[src]          = '0;
    src_desc[src].len      = FLEN_W'(bytes);
    src_desc[src].prio     = tmb_urgency_t'($urandom);
    src_desc[src].dscp_en  = 1'($urandom);
    src_desc[src].tag_mode = tmb_tag_mode_e'($urandom_range(2));
    src_desc[src].no_pause = (src == 0);
    src_desc[src].spec     = (src == 1);
    src_desc[src].ctx      = CTX_W'($urandom);
    src_desc[src].session  = SESSION_W'($urandom);
    src_beat[src]          = '0;
    src_beat[src].first    = 1'b1;
    src_beat[src].spec     = (src == 1);
    src_beat[src].ctx      = src_desc[src].ctx;
    src_valid[src]         = 1'b0;
  endtask

  task automatic next_beat(input int src);
    src_beat[src].data     = {$urandom, $urandom};
    src_beat[src].keep     = (src_left[src] == 1) ? 8'h0F : 8'hFF;
    src_beat[src].last     = (src_left[src] == 1);
    src_beat[src].patch_en = chance(20) ? 4'($urandom) : 4'h0;
  endtask

  task automatic drive_source(input int src);
    if (src == 1 && abort_seen_q && (abort_ctx_q == src_desc[src].ctx) &&
        (src_inside[src] || src_valid[src])) begin
      new_frame(src);
    end else if (src_taken_q[src]) begin
      src_beat[src].first = 1'b0;
      src_inside[src]     = 1'b1;
      src_left[src]--;
      if (src_left[src] == 0) begin
        new_frame(src);
      end else begin
        next_beat(src);
      end
    end
    if (!src_valid[src] && (src_inside[src] || chance(src == 0 ? 2 : 20))) begin
      src_valid[src] = 1'b1;
      next_beat(src);
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int src = 0; src < SCHED_SOURCES; src++) new_frame(src);
    end else begin
      for (int src = 0; src < SCHED_SOURCES; src++) drive_source(src);
    end
    spec_abort_valid = chance(3);
    spec_abort_ctx   = chance(50) ? src_desc[1].ctx : CTX_W'($urandom);
    mac_start_ok     = chance(80);
    mac_decide       = chance(10) ? CONTEXTS'(1) << $urandom_range(0, CONTEXTS - 1) : '0;
    spec_commit      = CONTEXTS'($urandom);
    if (chance(2)) pause_prio = chance(70) ? 8'h00 : 8'($urandom);
  end

  // Timer commands mostly to four sessions, with bursts of one command in
  // every cycle to one session
  int unsigned                 burst_left;
  logic        [SESSION_W-1:0] burst_session;

  always @(negedge clk) begin
    logic [SESSION_W-1:0] session;
    session = chance(90) ? SESSION_W'($urandom_range(3)) : SESSION_W'($urandom);
    tcmd_valid = chance(8);
    if (!rst_n) begin
      burst_left = 0;
    end else if (burst_left != 0) begin
      burst_left--;
      session    = burst_session;
      tcmd_valid = 1'b1;
    end else if ($urandom_range(1999) == 0) begin
      burst_left    = $urandom_range(300, 20);
      burst_session = SESSION_W'($urandom_range(3));
    end
    tcmd.session = session;
    tcmd.kind = tmb_timer_kind_e'($urandom_range(TIMER_KINDS - 1));
    tcmd.arm = chance(80);
    tcmd.delay = chance(10) ? TICK_W'($urandom_range(200) + 1) : TICK_W'($urandom_range(3) + 1);
    texp_ready = chance(85);
  end

  // Ingress payloads of 1 to 121 beats, a verdict after each once the write
  // queue is empty, committed-word reads and in-order frees. A free never
  // shares a cycle with a read, because Verilator can sample the read rule
  // after the free has moved the pointer.
  int unsigned pl_left;
  int unsigned pl_wait;
  logic        verdict_owed;

  always @(negedge clk) begin
    logic [ING_PTR_W-1:0] committed;
    committed = u_ingress.committed;
    pl_valid = 1'b0;
    pl_first = 1'b0;
    pl_last = 1'b0;
    pl_data = {$urandom, $urandom};
    done_valid = 1'b0;
    done_keep = 1'b0;
    desc_push = 1'b0;
    if (!rst_n) begin
      pl_left = 0;
      pl_wait = 8;
      verdict_owed = 1'b0;
    end else if (pl_left != 0) begin
      if (chance(90)) begin
        pl_valid = 1'b1;
        pl_last  = (pl_left == 1);
        pl_left--;
      end
    end else if (verdict_owed) begin
      if (u_ingress.u_dut.wq_empty && chance(50)) begin
        done_valid = 1'b1;
        done_keep = chance(70);
        desc_push = done_keep && (u_ingress.u_dut.desc_cnt_q < DESC_CNT_W'(DESC_LIMIT));
        verdict_owed = 1'b0;
      end
    end else if (pl_wait != 0) begin
      pl_wait--;
    end else if (chance(30)) begin
      pl_valid = 1'b1;
      pl_first = 1'b1;
      pl_left  = $urandom_range(120);
      pl_last  = (pl_left == 0);
    end
    if (pl_valid && pl_last) begin
      verdict_owed = 1'b1;
      pl_wait = 7;
    end
    ing_rd_en = !u_ingress.rd_q && committed != '0 && chance(40);
    ing_rd_addr = u_ingress.free_ptr[7:0] + 8'($urandom_range(int'(committed) - 1));
    ing_free_valid = !desc_push && !ing_rd_en && u_ingress.u_dut.desc_cnt_q != '0 &&
        committed != '0 && chance(20);
    ing_free_words = 9'($urandom_range(int'(committed)));
  end

  always @(negedge clk) begin
    logic [2:0] fill3;
    logic [2:0] fill4;

    fill3 = 3'(u_fifo3.fill_q);
    fill4 = 3'(u_fifo4.fill_q);
    if (chance(1)) begin
      fifo_push_odds = $urandom_range(100);
      fifo_pop_odds  = $urandom_range(100);
    end
    drive_fifo(fill3, 3, fifo3_push, fifo3_pop);
    drive_fifo(fill4, 4, fifo4_push, fifo4_pop);
    fifo_track = chance(30);
    fifo_value = 6'($urandom);
    fifo_tag   = 2'($urandom);

    skid_valid = chance(70);
    skid_ready = chance(60);
    skid_track = chance(30);
    skid_value = 6'($urandom);
    skid_tag   = 2'($urandom);

    if (chance(2)) sync_rst_n = !sync_rst_n;

    if (chance(1) && ($urandom_range(9) == 0)) new_bucket_cfg();
    charge_valid = u_bucket.ok_q && chance(50);
    charge_len   = 11'($urandom_range(1522));

    crc_in    = $urandom;
    crc_data  = {$urandom, $urandom};
    crc_count = 4'($urandom_range(8));

    if (chance(1) && ($urandom_range(99) == 0)) begin
      glb_cfg.tick_cycles = chance(50) ? 16'($urandom_range(200)) : 16'($urandom_range(600));
    end
    cmd_valid   = chance(5);
    cmd.session = SESSION_W'($urandom);
    cmd.kind    = tmb_timer_kind_e'($urandom_range(TIMER_KINDS - 1));
    cmd.arm     = chance(70);
    cmd.delay   = TICK_W'($urandom_range(8) + 1);
    exp_ready   = chance(80);
  end

  // ===========================================================================
  // Activity counts
  // ===========================================================================

  int   fifo3_checked;
  int   fifo4_checked;
  int   skid_checked;
  int   sync_releases;
  int   bucket_grants;
  int   bucket_refusals;
  int   tick_advances;
  int   resets;
  int   sched_frames;
  int   sched_waits;
  int   sched_aborts;
  int   timer_fired;
  int   timer_late;
  int   ingress_released;
  logic sync_out_q;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fifo3.tracked_pop) fifo3_checked++;
      if (u_fifo4.tracked_pop) fifo4_checked++;
      if (u_skid.tracked_out) skid_checked++;
      if (charge_valid) bucket_grants++;
      if (!u_bucket.ok && u_bucket.cfg_settled) bucket_refusals++;
      if (u_sched.any_taken && u_sched.taken_beat.last) sched_frames++;
      if (u_sched.spec_waiting && u_sched.wait_q > 4) sched_waits++;
      if (u_sched.owner_aborted) sched_aborts++;
      if (u_timer.track_exp && u_timer.stale_q == '0) timer_fired++;
      if (u_timer.track_exp && u_timer.stale_q != '0) timer_late++;
      if (u_ingress.owned_q && !u_ingress.track_owned) ingress_released++;
      if (u_tick.settled_q && u_tick.advanced && u_tick.since_q != '0) tick_advances++;
    end
    if (u_sync3.rst_n_out && !sync_out_q) sync_releases++;
    sync_out_q <= u_sync3.rst_n_out;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    glb_cfg   = '0;
    sched_cfg = '0;
    for (int urgency = 0; urgency < 8; urgency++) sched_cfg.urgency[urgency].pcp = 3'(urgency);
    sched_cfg.retx_bucket = '{rate: 32'h0008_0000, burst: 16'd4000};
    sched_cfg.ctrl_bucket = '{rate: 32'h0002_0000, burst: 16'd2000};
    sched_cfg.host_bucket = '{rate: 32'h0001_0000, burst: 16'd3000};
    pause_prio            = '0;
    spec_abort_valid      = 1'b0;
    spec_abort_ctx            = '0;
    mac_start_ok          = 1'b0;
    mac_decide            = '0;
    spec_commit           = '0;
    crc_in                = '0;
    crc_data              = '0;
    crc_count             = '0;
    src_valid             = '0;
    glb_cfg.tick_cycles   = 16'd0;
    bucket_cfg            = '0;
    rst_n                 = 1'b1;
    sync_rst_n            = 1'b1;
    fifo_push_odds        = 50;
    fifo_pop_odds         = 50;
    new_bucket_cfg();
    #1;
    rst_n      = 1'b0;
    sync_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      // Reset in mid-traffic, released on a falling edge
      if ($urandom_range(RESET_ODDS - 1) == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        resets++;
        repeat ($urandom_range(3)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display("fifo3 %0d fifo4 %0d skid %0d sync %0d grants %0d refusals %0d ticks %0d resets %0d",
             fifo3_checked, fifo4_checked, skid_checked, sync_releases, bucket_grants,
             bucket_refusals, tick_advances, resets);
    $display("sched frames %0d long waits %0d aborts %0d", sched_frames, sched_waits, sched_aborts);
    $display("timer fired %0d late %0d ingress released %0d", timer_fired, timer_late,
             ingress_released);
    if (fifo3_checked < 1000 || fifo4_checked < 1000 || skid_checked < 1000 ||
        sync_releases < 100 || bucket_grants < 1000 || bucket_refusals < 100 ||
        tick_advances < 100 || resets < 5 || sched_frames < 1000 || sched_waits < 100 ||
        sched_aborts < 100 || timer_fired < 100 || ingress_released < 100) begin
      $display("FAIL: property modules not exercised");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
