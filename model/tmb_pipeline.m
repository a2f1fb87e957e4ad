-- =============================================================================
-- tmb_pipeline.m : admission and TCB read-modify-write, cycle by cycle
-- =============================================================================
--
-- The rule "clock" moves every register by one cycle, and the other rules are
-- inputs taken in the next cycle. One order is one sequence unit. A frame is
-- cut to three cycles, so the next frame of a session binds its sequence
-- number one cycle after the deadline of the frame ahead, the closest the
-- design allows.

const
  SESSIONS : 1;
  CONTEXTS : 2;
  SEQ      : 8;
  RING     : 2;
  WINDOW   : 2;
  ORDERS   : 3;    -- orders admitted per session
  COMMITQ  : 4;    -- commit channel entries in tmb_spec_tx
  START    : 6;    -- first sequence number, so the run wraps
  BIND     : 1;    -- grant to beat 4
  DEADLINE : 2;    -- grant to the decision deadline and last beat

  -- Design rules under test. Clearing one reproduces the fault it prevents.
  SPEC_NEXT_SEQ : true;   -- bind from tmb_spec_tx next sequence, not snd_max
  RELEASE_AT_WB : true;   -- reservation released by commit_wb, not the outcome
  ADM_INFLIGHT  : true;   -- admission adds last cycle's reservation
  WAIT_FOR_WB   : true;   -- no TCB read in the cycle of its session's write
  CLIP_PIN      : true;   -- pin start clipped to mirror snd_una
  REQ_CREDIT    : true;   -- W counts ring space from a requested retransmission
  PIN_REFRESH   : true;   -- a pin change queues a mirror refresh

type
  session_t : scalarset(SESSIONS);
  context_t : 0 .. CONTEXTS - 1;
  seq_t     : 0 .. SEQ - 1;
  phase_t   : 1 .. DEADLINE;
  rank_t    : 0 .. CONTEXTS - 1;
  credit_t  : 0 .. RING + WINDOW;
  reserve_t : 0 .. CONTEXTS + SESSIONS * WINDOW;
  issued_t  : 0 .. ORDERS;
  queue_t   : 0 .. COMMITQ;

  ctx_state_t  : enum { CTX_FREE, CTX_QUEUED, CTX_ON_WIRE };
  event_t      : enum { EV_ACK, EV_COMMIT, EV_TIMER, EV_REFRESH };
  retx_state_t : enum { RETX_IDLE, RETX_REQUESTED, RETX_PINNED };

  context_rec : record
    state     : ctx_state_t;
    session   : session_t;
    rank      : rank_t;       -- live contexts older than this one
    phase     : phase_t;
    seq       : seq_t;
    committed : boolean;
    aborted   : boolean;
  end;

  commit_rec : record
    session : session_t;
    seq     : seq_t;
  end;

  -- M and W registers of the TCB pipeline
  stage_rec : record
    valid   : boolean;
    kind    : event_t;
    session : session_t;
    arg     : seq_t;          -- ACK value or committed sequence number
    una     : seq_t;
    max     : seq_t;
  end;

  slot_rec : record
    seq       : seq_t;
    committed : boolean;
  end;

  session_rec : record
    -- tmb_spec_tx
    reserved   : reserve_t;
    win_avail  : credit_t;    -- credit flops, window less reservations
    ring_avail : credit_t;
    next_seq   : seq_t;
    adm_last   : boolean;     -- admitted in the previous cycle
    issued     : issued_t;
    -- tmb_tcp_state TCB RAM
    una        : seq_t;
    max        : seq_t;
    -- mirror flops
    m_una      : seq_t;
    m_max      : seq_t;
    m_win      : credit_t;
    m_ring     : credit_t;
    -- tmb_retx_buf ring
    ring       : array [0 .. RING - 1] of slot_rec;
    -- ghost
    commit_end : seq_t;       -- end of committed sequence space
  end;

var
  ctx       : array [context_t] of context_rec;
  sess      : array [session_t] of session_rec;

  -- order request port, taken in the next cycle
  req_valid : boolean;
  req_sess  : session_t;

  -- commit channel
  cq        : array [0 .. COMMITQ - 1] of commit_rec;
  cq_count  : queue_t;

  -- event inputs of tmb_tcp_state
  seg_valid : boolean;
  seg_sess  : session_t;
  seg_ack   : seq_t;
  tmr_valid : boolean;
  tmr_sess  : session_t;
  refresh   : array [session_t] of boolean;

  stage_m   : stage_rec;
  stage_w   : stage_rec;
  wb_valid  : boolean;
  wb_sess   : session_t;

  -- tmb_retx_buf request and pin
  retx      : retx_state_t;
  retx_sess : session_t;
  retx_seq  : seq_t;          -- request start, then pin start
  retx_end  : seq_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function dist(low : seq_t; high : seq_t) : seq_t;
begin
  return (high + SEQ - low) % SEQ;
end;

function inc(value : seq_t) : seq_t;
begin
  return (value + 1) % SEQ;
end;

-- value in [low, high)
function within(value : seq_t; low : seq_t; high : seq_t) : boolean;
begin
  return dist(low, value) < dist(low, high);
end;

function sat(value : 0 .. RING + WINDOW + CONTEXTS + SESSIONS * WINDOW;
             less : 0 .. RING + WINDOW + CONTEXTS + SESSIONS * WINDOW) : credit_t;
begin
  if less >= value then
    return 0;
  end;
  return value - less;
end;

function pinned(s : session_t) : boolean;
begin
  return retx = RETX_PINNED & retx_sess = s;
end;

-- Ring space counts from the pin when the pin lies below una.
function base_of(pin : boolean; start : seq_t; una : seq_t; max : seq_t) : seq_t;
begin
  if pin then
    if dist(start, max) > dist(una, max) then
      return start;
    end;
  end;
  return una;
end;

function ring_base(s : session_t; una : seq_t; max : seq_t) : seq_t;
begin
  if pinned(s) then
    return base_of(true, retx_seq, una, max);
  end;
  return una;
end;

function live(s : session_t) : 0 .. CONTEXTS;
var n : 0 .. CONTEXTS;
begin
  n := 0;
  for c : context_t do
    if ctx[c].state != CTX_FREE & ctx[c].session = s then
      n := n + 1;
    end;
  end;
  return n;
end;

function live_all() : 0 .. CONTEXTS;
var n : 0 .. CONTEXTS;
begin
  n := 0;
  for c : context_t do
    if ctx[c].state != CTX_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Commits of a session not yet written back to the mirror
function unwritten(s : session_t) : reserve_t;
var n : reserve_t;
begin
  n := 0;
  for i : 0 .. COMMITQ - 1 do
    if i < cq_count then
      if cq[i].session = s then
        n := n + 1;
      end;
    end;
  end;
  if stage_m.valid then
    if stage_m.kind = EV_COMMIT & stage_m.session = s then
      n := n + 1;
    end;
  end;
  if stage_w.valid then
    if stage_w.kind = EV_COMMIT & stage_w.session = s then
      n := n + 1;
    end;
  end;
  if wb_valid then
    if wb_sess = s then
      n := n + 1;
    end;
  end;
  return n;
end;

function win_next(s : session_t) : credit_t;
begin
  return sat(sess[s].m_win, sess[s].reserved);
end;

function ring_next(s : session_t) : credit_t;
var room : credit_t;
begin
  room := sess[s].m_ring;
  return sat(room, sess[s].reserved);
end;

function settled() : boolean;
begin
  for s : session_t do
    if sess[s].adm_last | sess[s].win_avail != win_next(s)
       | sess[s].ring_avail != ring_next(s) then
      return false;
    end;
  end;
  return true;
end;

function idle() : boolean;
begin
  return !req_valid & live_all() = 0 & cq_count = 0 & !seg_valid & !tmr_valid
       & (forall s : session_t do !refresh[s] end)
       & !stage_m.valid & !stage_w.valid & !wb_valid & retx = RETX_IDLE
       & settled();
end;

function in_pipe(s : session_t) : boolean;
begin
  if stage_m.valid then
    if stage_m.session = s then
      return true;
    end;
  end;
  if WAIT_FOR_WB & stage_w.valid then
    if stage_w.session = s then
      return true;
    end;
  end;
  return false;
end;

procedure clear_context(c : context_t);
begin
  for other : context_t do
    if ctx[other].state != CTX_FREE & ctx[other].rank > ctx[c].rank then
      ctx[other].rank := ctx[other].rank - 1;
    end;
  end;
  ctx[c].state := CTX_FREE;
  undefine ctx[c].session;
  undefine ctx[c].rank;
  undefine ctx[c].phase;
  undefine ctx[c].seq;
  ctx[c].committed := false;
  ctx[c].aborted := false;
end;

procedure clear_stage(var st : stage_rec);
begin
  undefine st;
  st.valid := false;
end;

procedure release(s : session_t);
begin
  assert sess[s].reserved > 0 "reservation released below zero";
  sess[s].reserved := sess[s].reserved - 1;
end;

-- Capture writes the ring as the frame passes, whatever its outcome.
procedure capture(s : session_t; seq : seq_t; good : boolean);
var old : slot_rec;
begin
  old := sess[s].ring[seq % RING];
  if old.committed then
    assert !within(old.seq, sess[s].una, sess[s].commit_end)
      "capture over an unacknowledged byte";
  end;
  if pinned(s) then
    assert !within(old.seq, retx_seq, retx_end) "capture over a pinned byte";
  end;
  sess[s].ring[seq % RING].seq := seq;
  sess[s].ring[seq % RING].committed := good;
end;

-- =============================================================================
-- Inputs, each taken in the next cycle
-- =============================================================================

ruleset s : session_t do
  rule "order request"
    !req_valid & sess[s].issued < ORDERS
  ==>
  begin
    req_valid := true;
    req_sess := s;
  end;

  -- A cumulative ACK of committed data, possibly ahead of the commit's
  -- write-back, reordered or stale by the time it is processed
  ruleset k : 1 .. WINDOW do
    rule "ACK segment"
      !seg_valid & dist(sess[s].una, sess[s].commit_end) >= k
    ==>
    begin
      seg_valid := true;
      seg_sess := s;
      seg_ack := (sess[s].una + k) % SEQ;
    end;
  end;

  rule "retransmit timer expiry"
    !tmr_valid & retx = RETX_IDLE & sess[s].una != sess[s].max
  ==>
  begin
    tmr_valid := true;
    tmr_sess := s;
  end;
end;

-- A decision on the wire only counts at the deadline, so it is offered in the
-- deadline cycle alone. An abort wins over a commit.
ruleset c : context_t do
  rule "commit"
    ctx[c].state = CTX_ON_WIRE & ctx[c].phase = DEADLINE
    & !ctx[c].committed & !ctx[c].aborted
  ==>
  begin
    ctx[c].committed := true;
  end;

  rule "abort"
    (ctx[c].state = CTX_QUEUED
     | (ctx[c].state = CTX_ON_WIRE & ctx[c].phase = DEADLINE))
    & !ctx[c].aborted
  ==>
  begin
    ctx[c].aborted := true;
  end;
end;

-- =============================================================================
-- Clock
-- =============================================================================

-- go lets tmb_retx_buf take its next step this cycle (bank and SPEC waits).
ruleset go : boolean do
  rule "clock"
    !idle() & (go -> retx != RETX_IDLE)
  ==>
  var
    win_n      : array [session_t] of credit_t;
    ring_n     : array [session_t] of credit_t;
    wb_now     : boolean;
    wb_now_s   : session_t;
    retx_idle  : boolean;
    pin_now    : boolean;
    pin_sess   : session_t;
    pin_start  : seq_t;
    rtx_now    : boolean;
    rtx_sess   : session_t;
    rtx_seq    : seq_t;
    base       : seq_t;
    wire_free  : boolean;
    was_free   : array [context_t] of boolean;
    pick       : boolean;
    pick_ctx   : context_t;
    issue      : boolean;
    issue_kind : event_t;
    issue_s    : session_t;
    issue_arg  : seq_t;
    read_una   : seq_t;
    read_max   : seq_t;
    alloc      : boolean;
    alloc_ctx  : context_t;
    need       : 0 .. 2;
    s          : session_t;
    una        : seq_t;
    max        : seq_t;
    start      : seq_t;
    admitted   : array [session_t] of boolean;
  begin
    -- Credit flops, from this cycle's mirror, reservations and pin
    for t : session_t do
      win_n[t] := win_next(t);
      ring_n[t] := ring_next(t);
      admitted[t] := false;
    end;
    wb_now := wb_valid;
    if wb_valid then
      wb_now_s := wb_sess;
    end;
    retx_idle := retx = RETX_IDLE;
    pin_now := retx = RETX_PINNED;
    if pin_now then
      pin_sess := retx_sess;
      pin_start := retx_seq;
    end;
    rtx_now := retx = RETX_REQUESTED;
    if rtx_now then
      rtx_sess := retx_sess;
      rtx_seq := retx_seq;
    end;

    -- -------------------------------------------------------------------------
    -- TCB pipeline: pick and read
    -- -------------------------------------------------------------------------
    issue := false;
    if seg_valid then
      if !in_pipe(seg_sess) then
        issue := true;
        issue_kind := EV_ACK;
        issue_s := seg_sess;
        issue_arg := seg_ack;
        seg_valid := false;
        undefine seg_sess;
        undefine seg_ack;
      end;
    end;
    if !issue & cq_count > 0 then
      if !in_pipe(cq[0].session) then
        issue := true;
        issue_kind := EV_COMMIT;
        issue_s := cq[0].session;
        issue_arg := cq[0].seq;
        for i : 0 .. COMMITQ - 2 do
          cq[i] := cq[i + 1];
        end;
        undefine cq[COMMITQ - 1];
        cq_count := cq_count - 1;
      end;
    end;
    if !issue & tmr_valid then
      if !in_pipe(tmr_sess) then
        issue := true;
        issue_kind := EV_TIMER;
        issue_s := tmr_sess;
        issue_arg := 0;
        tmr_valid := false;
        undefine tmr_sess;
      end;
    end;
    if !issue then
      for t : session_t do
        if !issue & refresh[t] & !in_pipe(t) then
          issue := true;
          issue_kind := EV_REFRESH;
          issue_s := t;
          issue_arg := 0;
          refresh[t] := false;
        end;
      end;
    end;
    -- Read-first RAM: a write in this cycle is not seen.
    if issue then
      read_una := sess[issue_s].una;
      read_max := sess[issue_s].max;
    end;

    -- -------------------------------------------------------------------------
    -- tmb_spec_tx: contexts on the wire
    -- -------------------------------------------------------------------------
    wire_free := true;
    for c : context_t do
      was_free[c] := ctx[c].state = CTX_FREE;
      if ctx[c].state = CTX_ON_WIRE & ctx[c].phase != DEADLINE then
        wire_free := false;
      end;
    end;

    for c : context_t do
      if ctx[c].state = CTX_ON_WIRE then
        s := ctx[c].session;
        if ctx[c].phase = BIND then
          for other : context_t do
            if other != c & ctx[other].state = CTX_ON_WIRE then
              assert ctx[other].session != s "sequence bound before the previous deadline";
            end;
          end;
          if SPEC_NEXT_SEQ then
            ctx[c].seq := sess[s].next_seq;
          else
            ctx[c].seq := sess[s].m_max;
          end;
        end;
        if ctx[c].phase = DEADLINE then
          capture(s, ctx[c].seq, ctx[c].committed & !ctx[c].aborted);
          if ctx[c].committed & !ctx[c].aborted then
            assert cq_count < COMMITQ "commit channel overflow";
            cq[cq_count].session := s;
            cq[cq_count].seq := ctx[c].seq;
            cq_count := cq_count + 1;
            sess[s].next_seq := inc(ctx[c].seq);
            sess[s].commit_end := inc(sess[s].commit_end);
            if !RELEASE_AT_WB then
              release(s);
            end;
          else
            release(s);
          end;
          clear_context(c);
        else
          ctx[c].phase := ctx[c].phase + 1;
        end;
      end;
    end;

    -- -------------------------------------------------------------------------
    -- tmb_spec_tx: queued contexts, grant in request order
    -- -------------------------------------------------------------------------
    for c : context_t do
      if ctx[c].state = CTX_QUEUED & ctx[c].aborted then
        release(ctx[c].session);
        clear_context(c);
      end;
    end;
    pick := false;
    for c : context_t do
      if ctx[c].state = CTX_QUEUED & !was_free[c] then
        if !pick then
          pick := true;
          pick_ctx := c;
        elsif ctx[c].rank < ctx[pick_ctx].rank then
          pick_ctx := c;
        end;
      end;
    end;
    if pick & wire_free then
      ctx[pick_ctx].state := CTX_ON_WIRE;
      ctx[pick_ctx].phase := 1;
    end;

    -- -------------------------------------------------------------------------
    -- tmb_spec_tx: admission on the credit flops
    -- -------------------------------------------------------------------------
    if req_valid then
      s := req_sess;
      alloc := false;
      for c : context_t do
        if was_free[c] & ctx[c].state = CTX_FREE & !alloc then
          alloc := true;
          alloc_ctx := c;
        end;
      end;
      need := 1;
      if ADM_INFLIGHT & sess[s].adm_last then
        need := 2;
      end;
      if alloc & sess[s].win_avail >= need & sess[s].ring_avail >= need then
        ctx[alloc_ctx].state := CTX_QUEUED;
        ctx[alloc_ctx].session := s;
        ctx[alloc_ctx].rank := live_all() - 1;
        ctx[alloc_ctx].committed := false;
        ctx[alloc_ctx].aborted := false;
        sess[s].reserved := sess[s].reserved + 1;
        sess[s].issued := sess[s].issued + 1;
        admitted[s] := true;
        -- Truth from the TCB, the ghost and every live context
        assert dist(sess[s].una, sess[s].commit_end) + live(s) <= WINDOW
          "admitted beyond the window";
        assert dist(ring_base(s, sess[s].una, sess[s].commit_end), sess[s].commit_end)
               + live(s) <= RING
          "admitted beyond the ring space";
      end;
      req_valid := false;
      undefine req_sess;
    end;

    -- Reservation released in the cycle the mirror holds the commit
    if wb_now then
      if RELEASE_AT_WB then
        release(wb_now_s);
      end;
    end;

    -- -------------------------------------------------------------------------
    -- tmb_retx_buf: first pass sets the pin, second pass ends the frame
    -- -------------------------------------------------------------------------
    if go & retx = RETX_REQUESTED then
      start := retx_seq;
      if CLIP_PIN then
        assert dist(retx_seq, sess[retx_sess].m_una) < SEQ / 2 "mirror behind the request";
        if dist(retx_seq, sess[retx_sess].m_una) > dist(retx_seq, start) then
          start := sess[retx_sess].m_una;
        end;
      end;
      if dist(retx_seq, start) >= dist(retx_seq, retx_end) then
        retx := RETX_IDLE;
        undefine retx_sess;
        undefine retx_seq;
        undefine retx_end;
      else
        retx := RETX_PINNED;
        retx_seq := start;
        if PIN_REFRESH then
          refresh[retx_sess] := true;
        end;
      end;
    elsif go & retx = RETX_PINNED then
      for k : 0 .. RING - 1 do
        if k < dist(retx_seq, retx_end) then
          assert sess[retx_sess].ring[(retx_seq + k) % SEQ % RING].seq = (retx_seq + k) % SEQ
                 & sess[retx_sess].ring[(retx_seq + k) % SEQ % RING].committed
            "retransmit reads bytes never committed";
        end;
      end;
      if PIN_REFRESH then
        refresh[retx_sess] := true;
      end;
      retx := RETX_IDLE;
      undefine retx_sess;
      undefine retx_seq;
      undefine retx_end;
    end;

    -- -------------------------------------------------------------------------
    -- TCB pipeline: write, modify, then the new read
    -- -------------------------------------------------------------------------
    wb_valid := false;
    undefine wb_sess;
    if stage_w.valid then
      s := stage_w.session;
      una := stage_w.una;
      max := stage_w.max;
      sess[s].una := una;
      sess[s].max := max;
      sess[s].m_una := una;
      sess[s].m_max := max;
      sess[s].m_win := WINDOW - dist(una, max);
      if pin_now then
        base := base_of(pin_sess = s, pin_start, una, max);
      else
        base := una;
      end;
      -- A request whose first pass clips in this cycle pins from the old una
      if REQ_CREDIT & rtx_now then
        if rtx_sess = s & dist(rtx_seq, max) > dist(base, max) then
          base := rtx_seq;
          refresh[s] := true;
        end;
      end;
      sess[s].m_ring := RING - dist(base, max);
      if stage_w.kind = EV_COMMIT then
        wb_valid := true;
        wb_sess := s;
      end;
      if stage_w.kind = EV_TIMER & una != max & retx_idle then
        retx := RETX_REQUESTED;
        retx_sess := s;
        retx_seq := una;
        retx_end := max;
      end;
    end;

    clear_stage(stage_w);
    if stage_m.valid then
      stage_w := stage_m;
      switch stage_m.kind
      case EV_ACK:
        if stage_m.arg != stage_m.una
           & dist(stage_m.una, stage_m.arg) <= dist(stage_m.una, stage_m.max) then
          stage_w.una := stage_m.arg;
        end;
      case EV_COMMIT:
        assert stage_m.arg = stage_m.max "committed sequence not contiguous";
        stage_w.max := inc(stage_m.max);
        assert dist(stage_w.una, stage_w.max) <= WINDOW "flight beyond the window";
      else
      end;
      undefine stage_w.arg;
    end;

    clear_stage(stage_m);
    if issue then
      stage_m.valid := true;
      stage_m.kind := issue_kind;
      stage_m.session := issue_s;
      stage_m.arg := issue_arg;
      stage_m.una := read_una;
      stage_m.max := read_max;
      if issue_kind = EV_TIMER | issue_kind = EV_REFRESH then
        undefine stage_m.arg;
      end;
    end;

    -- Credit flops load one cycle behind their sources.
    for t : session_t do
      sess[t].win_avail := win_n[t];
      sess[t].ring_avail := ring_n[t];
      sess[t].adm_last := admitted[t];
    end;
  end;
end;

rule "quiescent"
  idle()
  & (forall s : session_t do
       sess[s].issued = ORDERS & sess[s].una = sess[s].commit_end
     end)
==>
begin
end;

-- =============================================================================
-- Start and invariants
-- =============================================================================

startstate
begin
  for c : context_t do
    undefine ctx[c];
    ctx[c].state := CTX_FREE;
    ctx[c].committed := false;
    ctx[c].aborted := false;
  end;
  for s : session_t do
    sess[s].reserved := 0;
    sess[s].win_avail := WINDOW;
    sess[s].ring_avail := RING;
    sess[s].next_seq := START;
    sess[s].adm_last := false;
    sess[s].issued := 0;
    sess[s].una := START;
    sess[s].max := START;
    sess[s].m_una := START;
    sess[s].m_max := START;
    sess[s].m_win := WINDOW;
    sess[s].m_ring := RING;
    for r : 0 .. RING - 1 do
      sess[s].ring[r].seq := (START + SEQ - RING + r) % SEQ;
      sess[s].ring[r].committed := false;
    end;
    sess[s].commit_end := START;
  end;
  req_valid := false;
  undefine req_sess;
  undefine cq;
  cq_count := 0;
  seg_valid := false;
  undefine seg_sess;
  undefine seg_ack;
  tmr_valid := false;
  undefine tmr_sess;
  for s : session_t do
    refresh[s] := false;
  end;
  clear_stage(stage_m);
  clear_stage(stage_w);
  wb_valid := false;
  undefine wb_sess;
  retx := RETX_IDLE;
  undefine retx_sess;
  undefine retx_seq;
  undefine retx_end;
end;

invariant "reservations cover live and unwritten orders, once each"
  forall s : session_t do
    sess[s].reserved <= live(s) + unwritten(s)
    & (RELEASE_AT_WB -> sess[s].reserved = live(s) + unwritten(s))
  end;

invariant "every committed unit acknowledged or held in the ring"
  forall s : session_t do
    forall k : 0 .. RING - 1 do
      k < dist(sess[s].una, sess[s].commit_end)
      -> (sess[s].ring[(sess[s].una + k) % SEQ % RING].seq = (sess[s].una + k) % SEQ
          & sess[s].ring[(sess[s].una + k) % SEQ % RING].committed)
    end
  end;

invariant "TCB never ahead of committed space"
  forall s : session_t do
    dist(sess[s].una, sess[s].max) <= dist(sess[s].una, sess[s].commit_end)
  end;

invariant "credits restored when idle"
  idle() ->
    forall s : session_t do
      sess[s].una = sess[s].max
      -> (sess[s].win_avail = WINDOW & sess[s].ring_avail = RING)
    end;
