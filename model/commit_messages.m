-- two-phase commit messages: one coordinator (node 0) and NP participants

const
  NP: 2;
  NB: 2;
  NET: 2;
  MAXSEQ: 7;
  MAXINC: 2;
  -- fault budgets, set per run by run.sh
  MAX_COORD_RESETS: 1;
  MAX_PART_RESETS: 0;
  MAX_DUPS: 0;
  MAX_LOSSES: 1;
  MAX_FAILS: 0;
  -- a participant held in reset for a while, and whether the coordinator stops waiting for acknowledgements
  MAX_DOWNS: 0;
  ACK_WAIT: false;
  -- false: the acknowledgement wait ends only for cards that are held down, as with a long wait
  ACK_WAIT_LIVE: true;
  -- how often the acknowledgement wait may end before every acknowledgement
  MAX_ACK_TIMEOUTS: 3;
  -- true: a participant goes down only while the coordinator waits for acknowledgements and returns only once
  -- the coordinator has given up on it or finished, and the coordinator resets only while a card lags
  LAG_FOCUS: false;
  -- the recovery timeout fires, for any card that has not reported, live or not
  RECOVERY_TIMEOUT: false;
  -- true: the earlier rule, under which recovery that times out decides without the missing reports
  OLD_RECOVERY: false;
  -- false: the earlier rule, under which coordinator frames carry no finished record and a card
  -- that leaves the lag is sent nothing more
  FINISHED_RECORD: true;
  -- false: only the coordinator's data frames are lost or duplicated
  LOSE_ANY: true;
  DUP_ANY: true;
  -- participants that may fail a build or be reset
  FAIL_CARD: 1;
  RESET_CARD: 2;
  -- cases from the second review, true for the protocol as specified
  SPLIT_STATUS: true;
  PEER_INC_CHECK: true;
  -- false: a lagging card is sent new frames like any other, which replace its decision on the link
  LAG_HOLD: true;
  -- false: a COMMIT refused because the card was rebuilding its batch after a reset is forgotten
  REFUSED_COMMIT: true;
  -- true: software breaks its rule and writes a reset card again a batch that the coordinator started before
  -- the card's reset ended, instead of reloading the card under a later number
  REWRITE_AFTER_RESET: false;
  -- false: the earlier rule, under which a COMMIT of a batch earlier than the card's last decided batch is
  -- refused like any COMMIT for a batch the card does not hold
  STALE_COMMIT: true;
  -- false: an ABORT of a batch earlier than the card's last decided batch is held like any ABORT for a batch
  -- the card does not show, and becomes its last decision
  STALE_ABORT: true;

type
  pid: 1..NP;
  node: 0..NP;
  seq_t: 0..MAXSEQ;
  inc_t: 0..MAXINC;
  batch_t: 0..NB + 1;
  time_t: 0..MAXINC;

  kind_t: enum { PREPARE, VOTE, COMMIT, ABORT, STATUS_REQ, STATUS, ACK };
  vote_t: enum { V_NONE, V_YES, V_NACK };
  dec_t: enum { D_NONE, D_COMMIT, D_ABORT, D_LOST };
  build_t: enum { BUILDING, PREPARED, FAILED, DONE };
  phase_t: enum { IDLE, RECOVER, PREP, DECIDE, FINISHED };

  msg_t: record
    kind: kind_t;
    src: node;
    dst: node;
    seq: seq_t;
    inc: inc_t;
    pinc: inc_t;
    batch: batch_t;
    vote: vote_t;
    lbatch: batch_t;
    ldec: dec_t;
    tm: time_t;
  end;

  -- one direction of state towards one peer, plus the receive side from it
  link_t: record
    peer_inc: inc_t;
    tx_seq: seq_t;
    rx_seq: seq_t;
    pending: boolean;
    msg: msg_t;
    seen: array [inc_t] of seq_t;
  end;

  coord_t: record
    inc: inc_t;
    resets: 0..MAX_COORD_RESETS;
    phase: phase_t;
    batch: batch_t;
    next: batch_t;
    yes: array [pid] of boolean;
    nack: array [pid] of boolean;
    dec: dec_t;
    tm: time_t;
    got: array [pid] of boolean;
    rec_commit: batch_t;
    rec_commit_tm: time_t;
    rec_abort: batch_t;
    rec_vote: batch_t;
    lag: array [pid] of boolean;
    sent: array [pid] of boolean;
    fin: batch_t;
    fin_dec: dec_t;
    fin_tm: time_t;
    lk: array [pid] of link_t;
  end;

  part_t: record
    inc: inc_t;
    bnum: batch_t;
    bst: build_t;
    ask: batch_t;
    vote: vote_t;
    lbatch: batch_t;
    ldec: dec_t;
    ltm: time_t;
    defer: boolean;
    down: boolean;
    yes: batch_t;
    fin: batch_t;
    fin_dec: dec_t;
    fin_tm: time_t;
    cb: batch_t;
    ctm: time_t;
    lk: link_t;
  end;

var
  co: coord_t;
  pa: array [pid] of part_t;
  net: array [1..NET] of msg_t;
  net_used: 0..NET;
  part_resets: 0..MAX_PART_RESETS;
  downs: 0..MAX_DOWNS;
  dups: 0..MAX_DUPS;
  losses: 0..MAX_LOSSES;
  fails: 0..MAX_FAILS;
  ack_timeouts: 0..MAX_ACK_TIMEOUTS;
  -- ghosts for the checks
  g_coord_dec: array [batch_t] of dec_t;
  g_act_tm: array [batch_t] of time_t;
  -- cards that activated a batch and still hold it, not reset since
  g_holds: array [batch_t] of array [pid] of boolean;
  g_part_abort: array [batch_t] of boolean;
  g_got: array [pid] of array [batch_t] of boolean;
  g_reset: array [pid] of boolean;
  g_out_of_sync: array [pid] of boolean;
  -- the latest batch the coordinator has started, across its resets, kept only where participants are reset
  g_started: batch_t;

-- channel

function msg_key(m: msg_t): 0..2000000000;
var k: 0..2000000000;
begin
  k := 0;
  switch m.kind
    case PREPARE: k := 1;
    case VOTE: k := 2;
    case COMMIT: k := 3;
    case ABORT: k := 4;
    case STATUS_REQ: k := 5;
    case STATUS: k := 6;
    case ACK: k := 7;
  end;
  k := k * 4 + m.src;
  k := k * 4 + m.dst;
  k := k * 8 + m.seq;
  k := k * 4 + m.inc;
  k := k * 4 + m.pinc;
  k := k * 4 + m.batch;
  k := k * 4 + m.lbatch;
  k := k * 3 + m.tm;
  switch m.vote
    case V_NONE: k := k * 3;
    case V_YES: k := k * 3 + 1;
    case V_NACK: k := k * 3 + 2;
  end;
  switch m.ldec
    case D_NONE: k := k * 4;
    case D_COMMIT: k := k * 4 + 1;
    case D_ABORT: k := k * 4 + 2;
    case D_LOST: k := k * 4 + 3;
  end;
  return k;
end;

-- keep the channel sorted and packed, so reordered contents give one state
procedure net_add(m: msg_t);
var i: 1..NET + 1;
begin
  if net_used < NET then
    net_used := net_used + 1;
    i := net_used;
    while i > 1 & msg_key(net[i - 1]) < msg_key(m) do
      net[i] := net[i - 1];
      i := i - 1;
    end;
    net[i] := m;
  end;
end;

procedure net_remove(j: 1..NET);
begin
  for i: 1..NET - 1 do
    if i >= j & i < net_used then
      net[i] := net[i + 1];
    end;
  end;
  undefine net[net_used];
  net_used := net_used - 1;
end;

function in_flight(src: node; dst: node; s: seq_t): boolean;
begin
  for i: 1..NET do
    if i <= net_used then
      -- the frame itself, or its acknowledgement on the way back
      if net[i].kind != ACK & net[i].src = src & net[i].dst = dst & net[i].seq = s then
        return true;
      end;
      if net[i].kind = ACK & net[i].src = dst & net[i].dst = src & net[i].seq = s then
        return true;
      end;
    end;
  end;
  return false;
end;

function blank(kind: kind_t; src: node; dst: node): msg_t;
var m: msg_t;
begin
  m.kind := kind;
  m.src := src;
  m.dst := dst;
  m.seq := 0;
  m.inc := 0;
  m.pinc := 0;
  m.batch := 0;
  m.vote := V_NONE;
  m.lbatch := 0;
  m.ldec := D_NONE;
  m.tm := 0;
  return m;
end;

function later(a: batch_t; b: batch_t): batch_t;
begin
  if a > b then return a; else return b; end;
end;

-- link layer, shared by both roles

procedure link_reset(var lk: link_t);
begin
  lk.peer_inc := 0;
  lk.tx_seq := 0;
  lk.rx_seq := 0;
  lk.pending := false;
  undefine lk.msg;
  for i: inc_t do
    lk.seen[i] := 0;
  end;
end;

-- queue a new message, superseding any unacknowledged one
procedure link_send(var lk: link_t; m: msg_t);
begin
  assert lk.tx_seq < MAXSEQ "model bound: sequence numbers";
  lk.tx_seq := lk.tx_seq + 1;
  lk.pending := true;
  lk.msg := m;
  lk.msg.seq := lk.tx_seq;
end;

procedure link_transmit(var lk: link_t; my_inc: inc_t);
var m: msg_t;
begin
  m := lk.msg;
  m.inc := my_inc;
  m.pinc := lk.peer_inc;
  net_add(m);
end;

procedure send_ack(src: node; dst: node; my_inc: inc_t; peer_inc: inc_t; s: seq_t);
var m: msg_t;
    again: boolean;
begin
  m := blank(ACK, src, dst);
  m.seq := s;
  m.inc := my_inc;
  m.pinc := peer_inc;
  -- an identical acknowledgement in flight already stands for this one
  again := false;
  for i: 1..NET do
    if i <= net_used then
      if net[i] = m then again := true; end;
    end;
  end;
  if !again then
    net_add(m);
  end;
end;

-- returns true when the frame is delivered to the role above
function link_receive(var lk: link_t; m: msg_t; me: node; my_inc: inc_t): boolean;
begin
  if m.inc < lk.peer_inc then
    return false;
  end;
  if m.inc > lk.peer_inc then
    -- frames of older incarnations are dropped above, so their history is not kept
    for i: inc_t do
      if i <= lk.peer_inc then lk.seen[i] := 0; end;
    end;
    lk.peer_inc := m.inc;
    lk.rx_seq := 0;
    if !PEER_INC_CHECK then
      -- earlier plan: take the new sender's numbering as it comes
      if m.kind != ACK & m.seq > 0 then
        lk.rx_seq := m.seq - 1;
      end;
    end;
    -- a participant drops its report, which may be older than its state, and the new coordinator asks again
    if lk.pending & me = 0 then
      lk.tx_seq := 0;
      link_send(lk, lk.msg);
    else
      lk.tx_seq := 0;
      lk.pending := false;
      undefine lk.msg;
    end;
  end;
  if PEER_INC_CHECK & m.pinc != my_inc then
    if m.kind != ACK then
      send_ack(me, m.src, my_inc, lk.peer_inc, 0);
    end;
    return false;
  end;
  if m.kind = ACK then
    if lk.pending & m.seq = lk.tx_seq then
      lk.pending := false;
      undefine lk.msg;
    end;
    return false;
  end;
  send_ack(me, m.src, my_inc, lk.peer_inc, m.seq);
  if m.seq > lk.rx_seq then
    lk.rx_seq := m.seq;
    -- deliveries from one sender incarnation must rise, so none repeats
    assert m.seq > lk.seen[m.inc] "message delivered twice";
    lk.seen[m.inc] := m.seq;
    return true;
  end;
  return false;
end;

-- participant

function part_open(p: pid): batch_t;
begin
  if pa[p].bst = PREPARED | pa[p].bst = FAILED then
    return pa[p].bnum;
  end;
  return 0;
end;

function part_report(p: pid; kind: kind_t): msg_t;
var m: msg_t;
begin
  m := blank(kind, p, 0);
  if kind = VOTE then
    m.batch := pa[p].ask;
    m.vote := pa[p].vote;
  else
    m.batch := part_open(p);
    if pa[p].ask != 0 & pa[p].ask = m.batch then
      m.vote := pa[p].vote;
    end;
  end;
  -- the earlier plan reported the last decision only with no batch open
  if SPLIT_STATUS | part_open(p) = 0 then
    m.lbatch := pa[p].lbatch;
    m.ldec := pa[p].ldec;
    m.tm := pa[p].ltm;
  end;
  return m;
end;

-- the YES vote, refused COMMIT and finished record of a batch the builder has passed are never read again, so
-- they are cleared to keep such states apart only where they differ
procedure part_forget_passed(p: pid);
begin
  if pa[p].yes < pa[p].bnum then
    pa[p].yes := 0;
  end;
  if pa[p].cb < pa[p].bnum then
    pa[p].cb := 0;
    pa[p].ctm := 0;
  end;
  if pa[p].fin < pa[p].bnum then
    pa[p].fin := 0;
    pa[p].fin_dec := D_NONE;
    pa[p].fin_tm := 0;
  end;
end;

procedure builder_next(p: pid);
begin
  if pa[p].bnum < NB then
    pa[p].bnum := pa[p].bnum + 1;
    pa[p].bst := BUILDING;
  else
    pa[p].bnum := NB + 1;
    pa[p].bst := DONE;
  end;
  pa[p].ask := 0;
  pa[p].vote := V_NONE;
  part_forget_passed(p);
end;

procedure part_activate(p: pid; b: batch_t; t: time_t);
begin
  assert g_coord_dec[b] = D_COMMIT "card activates a batch the coordinator aborted";
  assert !g_part_abort[b] "card activates a batch another card aborted";
  assert g_act_tm[b] = 0 | g_act_tm[b] = t "cards activate one batch at different times";
  g_act_tm[b] := t;
  g_holds[b][p] := true;
  builder_next(p);
end;

procedure part_abort(p: pid; b: batch_t);
begin
  -- once the coordinator has been reset, a COMMIT known only to cards that were reset since is lost with them
  assert (co.resets > 0 | g_act_tm[b] = 0) & !exists q: pid do g_holds[b][q] end "card aborts a batch another card activated";
  g_part_abort[b] := true;
  builder_next(p);
end;

-- the coordinator's last finished batch, carried by PREPARE and STATUS_REQ
procedure part_learn(p: pid; m: msg_t);
begin
  if FINISHED_RECORD & m.ldec != D_NONE then
    pa[p].fin := m.lbatch;
    pa[p].fin_dec := m.ldec;
    pa[p].fin_tm := m.tm;
    part_forget_passed(p);
  end;
end;

-- the card holds a batch that a refused COMMIT or the finished record settles
function part_can_settle(p: pid): boolean;
begin
  return (pa[p].bst = PREPARED | pa[p].bst = FAILED)
         & ((FINISHED_RECORD & pa[p].fin_dec != D_NONE & pa[p].bnum <= pa[p].fin) | (pa[p].cb != 0 & pa[p].cb = pa[p].bnum));
end;

-- a decision for a batch earlier than the card's last decided one, which the builder does not show
function part_stale(p: pid; b: batch_t): boolean;
begin
  return pa[p].ldec != D_NONE & b < pa[p].lbatch & part_open(p) != b;
end;

procedure part_deliver(p: pid; m: msg_t);
begin
  switch m.kind
    case PREPARE:
      pa[p].ask := m.batch;
      pa[p].vote := V_NONE;
      part_learn(p, m);
    case STATUS_REQ:
      part_learn(p, m);
      link_send(pa[p].lk, part_report(p, STATUS));
    case COMMIT:
      if MAX_PART_RESETS + MAX_DOWNS > 0 then g_got[p][m.batch] := true; end;
      if pa[p].ldec = D_COMMIT & pa[p].lbatch = m.batch then
        -- duplicate after activation, nothing changes
      elsif pa[p].ldec = D_ABORT & pa[p].lbatch = m.batch then
        error "COMMIT after ABORT of the same batch";
      elsif pa[p].ldec = D_LOST & pa[p].lbatch = m.batch then
        -- the batch was discarded out of sync, so the COMMIT is refused and changes nothing
        assert co.resets > 0 "COMMIT of a batch discarded without a coordinator reset";
      elsif pa[p].bst = PREPARED & pa[p].bnum = m.batch then
        pa[p].lbatch := m.batch;
        pa[p].ldec := D_COMMIT;
        pa[p].ltm := m.tm;
        pa[p].defer := false;
        part_activate(p, m.batch, m.tm);
      elsif STALE_COMMIT & part_stale(p, m.batch) then
        -- the card is past the batch, so the COMMIT is a duplicate and changes nothing
        assert co.resets > 0 "stale COMMIT without a coordinator reset";
        assert pa[p].bnum > m.batch "stale COMMIT for a batch the card can still build";
      else
        -- protocol error, only possible after this card lost its batch in a reset; the COMMIT is kept, because the
        -- card can rebuild the batch and must not abort it later for want of a YES it gave before the reset
        assert g_reset[p] "COMMIT for a batch this card does not hold";
        if REFUSED_COMMIT & pa[p].lbatch != m.batch then
          pa[p].cb := m.batch;
          pa[p].ctm := m.tm;
        end;
      end;
    case ABORT:
      if MAX_PART_RESETS + MAX_DOWNS > 0 then g_got[p][m.batch] := true; end;
      if pa[p].ldec = D_COMMIT & pa[p].lbatch = m.batch then
        error "ABORT of a committed batch";
      elsif pa[p].ldec = D_ABORT & pa[p].lbatch = m.batch then
        -- duplicate
      elsif part_open(p) = m.batch then
        pa[p].lbatch := m.batch;
        pa[p].ldec := D_ABORT;
        pa[p].ltm := 0;
        pa[p].defer := false;
        part_abort(p, m.batch);
      elsif STALE_ABORT & part_stale(p, m.batch) then
        assert co.resets > 0 "stale ABORT without a coordinator reset";
        assert pa[p].bnum > m.batch "stale ABORT for a batch the card can still build";
      elsif pa[p].bst = BUILDING | (FINISHED_RECORD & (pa[p].bst = DONE | (part_open(p) != 0 & part_open(p) < m.batch))) then
        -- number not known yet, no batch left, or an earlier batch still held: abort it when the builder reports it
        pa[p].lbatch := m.batch;
        pa[p].ldec := D_ABORT;
        pa[p].ltm := 0;
        pa[p].defer := true;
        if FINISHED_RECORD & pa[p].fin <= m.batch then
          pa[p].fin := m.batch;
          pa[p].fin_dec := D_ABORT;
          pa[p].fin_tm := 0;
          part_forget_passed(p);
        end;
      else
        assert g_reset[p] "ABORT for another batch";
      end;
    else
      error "participant got a coordinator's frame";
  end;
end;

-- coordinator

-- a lagging card keeps its decision on the link and gets nothing else
procedure coord_broadcast(kind: kind_t);
var m: msg_t;
begin
  for p: pid do
    if !LAG_HOLD | !co.lag[p] then
      m := blank(kind, 0, p);
      if kind != STATUS_REQ then
        m.batch := co.batch;
      end;
      if kind = COMMIT then
        m.tm := co.tm;
      end;
      if FINISHED_RECORD & (kind = PREPARE | kind = STATUS_REQ) then
        m.lbatch := co.fin;
        m.ldec := co.fin_dec;
        m.tm := co.fin_tm;
      end;
      link_send(co.lk[p], m);
    end;
  end;
end;

procedure coord_decide(d: dec_t);
begin
  -- a decision that reached no card can be replaced after a coordinator reset
  if d = D_COMMIT then
    assert !exists p: pid do pa[p].ldec = D_ABORT & pa[p].lbatch = co.batch end "COMMIT of a batch a card aborted";
  else
    assert (co.resets > 0 | g_act_tm[co.batch] = 0) & !exists p: pid do g_holds[co.batch][p] end
           & !exists p: pid do pa[p].ldec = D_COMMIT & pa[p].lbatch = co.batch end "ABORT of a batch a card committed";
  end;
  g_coord_dec[co.batch] := d;
  co.dec := d;
  co.phase := DECIDE;
  for p: pid do
    co.sent[p] := !co.lag[p];
  end;
  undefine co.yes;
  undefine co.nack;
  if d = D_COMMIT then
    coord_broadcast(COMMIT);
  else
    co.tm := 0;
    coord_broadcast(ABORT);
  end;
end;

procedure coord_idle();
begin
  co.phase := IDLE;
  undefine co.batch;
  undefine co.dec;
  undefine co.tm;
  undefine co.yes;
  undefine co.nack;
  undefine co.got;
  undefine co.rec_commit;
  undefine co.rec_commit_tm;
  undefine co.rec_abort;
  undefine co.rec_vote;
  undefine co.sent;
  if co.next > NB then
    co.phase := FINISHED;
  end;
end;

procedure coord_finish();
begin
  co.fin := co.batch;
  co.fin_dec := co.dec;
  co.fin_tm := co.tm;
  co.next := co.batch + 1;
  coord_idle();
end;

procedure coord_recover_done();
var b: batch_t;
begin
  b := later(co.rec_commit, later(co.rec_abort, co.rec_vote));
  if b = 0 then
    co.next := 1;
    coord_idle();
  else
    co.next := b + 1;
    co.batch := b;
    if co.rec_commit = b then
      co.tm := co.rec_commit_tm;
      coord_decide(D_COMMIT);
    else
      coord_decide(D_ABORT);
    end;
  end;
  undefine co.got;
  undefine co.rec_commit;
  undefine co.rec_commit_tm;
  undefine co.rec_abort;
  undefine co.rec_vote;
end;

procedure coord_deliver(p: pid; m: msg_t);
var all: boolean;
begin
  if m.kind != VOTE & m.kind != STATUS then
    error "coordinator got a participant's frame";
  end;
  if m.kind = VOTE & co.phase = PREP & m.batch = co.batch then
    co.yes[p] := m.vote = V_YES;
    co.nack[p] := m.vote = V_NACK;
  end;
  -- a VOTE carries the whole status too, and it replaces an unacknowledged STATUS on the link
  if co.phase = RECOVER & !co.got[p] then
    co.got[p] := true;
    if m.ldec = D_COMMIT & m.lbatch >= co.rec_commit then
      co.rec_commit := m.lbatch;
      co.rec_commit_tm := m.tm;
    end;
    if m.ldec = D_ABORT then
      co.rec_abort := later(co.rec_abort, m.lbatch);
    end;
    if m.vote != V_NONE then
      co.rec_vote := later(co.rec_vote, m.batch);
    end;
    all := true;
    for q: pid do
      if !co.got[q] then all := false; end;
    end;
    if all then
      coord_recover_done();
    end;
  end;
end;

procedure coord_reset();
begin
  co.inc := co.inc + 1;
  co.resets := co.resets + 1;
  for p: pid do
    link_reset(co.lk[p]);
    co.lag[p] := false;
  end;
  co.next := 0;
  co.fin := 0;
  co.fin_dec := D_NONE;
  co.fin_tm := 0;
  coord_idle();
  -- software starts the next commit at once, which first runs recovery
  co.phase := RECOVER;
  for p: pid do
    co.got[p] := false;
  end;
  co.rec_commit := 0;
  co.rec_commit_tm := 0;
  co.rec_abort := 0;
  co.rec_vote := 0;
  coord_broadcast(STATUS_REQ);
end;

startstate
begin
  co.inc := 1;
  co.resets := 0;
  co.next := 1;
  co.fin := 0;
  co.fin_dec := D_NONE;
  co.fin_tm := 0;
  for p: pid do
    link_reset(co.lk[p]);
    co.lag[p] := false;
  end;
  coord_idle();
  for p: pid do
    pa[p].inc := 1;
    pa[p].bnum := 1;
    pa[p].bst := BUILDING;
    pa[p].ask := 0;
    pa[p].vote := V_NONE;
    pa[p].lbatch := 0;
    pa[p].ldec := D_NONE;
    pa[p].ltm := 0;
    pa[p].defer := false;
    pa[p].down := false;
    pa[p].yes := 0;
    pa[p].fin := 0;
    pa[p].fin_dec := D_NONE;
    pa[p].fin_tm := 0;
    pa[p].cb := 0;
    pa[p].ctm := 0;
    link_reset(pa[p].lk);
    g_reset[p] := false;
    g_out_of_sync[p] := false;
    for b: batch_t do
      g_got[p][b] := false;
    end;
  end;
  undefine net;
  net_used := 0;
  g_started := 0;
  part_resets := 0;
  downs := 0;
  dups := 0;
  losses := 0;
  fails := 0;
  ack_timeouts := 0;
  for b: batch_t do
    g_coord_dec[b] := D_NONE;
    g_act_tm[b] := 0;
    for p: pid do
      g_holds[b][p] := false;
    end;
    g_part_abort[b] := false;
  end;
end;

-- a card with nothing in flight and nothing outstanding, which a request only can wake
function silent(p: pid): boolean;
begin
  for i: 1..NET do
    if i <= net_used then
      if net[i].src = p | net[i].dst = p then
        return false;
      end;
    end;
  end;
  return !co.lk[p].pending & !pa[p].lk.pending;
end;

-- coordinator rules

rule "start"
  co.phase = IDLE & co.next <= NB
==>
begin
  co.batch := co.next;
  if MAX_PART_RESETS + MAX_DOWNS > 0 & co.next > g_started then
    g_started := co.next;
  end;
  co.phase := PREP;
  for p: pid do
    co.yes[p] := false;
    co.nack[p] := co.lag[p];
  end;
  coord_broadcast(PREPARE);
end;

rule "all votes in"
  co.phase = PREP & forall p: pid do co.yes[p] | co.nack[p] end
==>
begin
  if forall p: pid do co.yes[p] end then
    co.tm := co.inc;
    coord_decide(D_COMMIT);
  else
    coord_decide(D_ABORT);
  end;
end;

rule "vote timeout"
  co.phase = PREP & !forall p: pid do co.yes[p] | co.nack[p] end
==>
begin
  coord_decide(D_ABORT);
end;

rule "decision acknowledged by every card"
  co.phase = DECIDE & forall p: pid do !co.lk[p].pending | co.lag[p] end
==>
begin
  -- only a participant reset can separate acknowledgement from delivery
  if MAX_PART_RESETS + MAX_DOWNS > 0 then
    for p: pid do
      assert !co.sent[p] | g_got[p][co.batch] "decision acknowledged but never delivered";
    end;
  end;
  coord_finish();
end;

rule "decision acknowledgement timeout"
  ACK_WAIT & co.phase = DECIDE & exists p: pid do co.lk[p].pending & !co.lag[p] end
  & forall p: pid do !co.lk[p].pending | co.lag[p] | ACK_WAIT_LIVE | pa[p].down end
  & ack_timeouts < MAX_ACK_TIMEOUTS
==>
begin
  ack_timeouts := ack_timeouts + 1;
  for p: pid do
    if co.lk[p].pending then
      co.lag[p] := true;
    end;
  end;
  coord_finish();
end;

-- the earlier rule decides without the missing reports, whatever keeps them
rule "recovery timeout decides"
  RECOVERY_TIMEOUT & OLD_RECOVERY & co.phase = RECOVER & exists p: pid do !co.got[p] end
==>
begin
  coord_recover_done();
end;

-- the rule as specified asks the silent cards again and keeps waiting; a request matters only to a card
-- with nothing in flight, so only such a card is asked
ruleset p: pid do
  rule "recovery timeout asks again"
    RECOVERY_TIMEOUT & !OLD_RECOVERY & co.phase = RECOVER & !co.got[p] & silent(p)
  ==>
  var m: msg_t;
  begin
    m := blank(STATUS_REQ, 0, p);
    link_send(co.lk[p], m);
  end;
end;

rule "coordinator reset"
  co.resets < MAX_COORD_RESETS & (!LAG_FOCUS | exists p: pid do co.lag[p] end)
==>
begin
  coord_reset();
end;

ruleset p: pid do
  rule "coordinator transmits"
    co.lk[p].pending & net_used < NET & !in_flight(0, p, co.lk[p].tx_seq)
  ==>
  begin
    link_transmit(co.lk[p], co.inc);
  end;
end;

-- software reloads a reset card under a batch number that the coordinator has not started yet
procedure part_skip_started(p: pid);
begin
  if !REWRITE_AFTER_RESET & pa[p].bst != DONE & pa[p].bnum <= g_started then
    if g_started < NB then
      pa[p].bnum := g_started + 1;
      pa[p].bst := BUILDING;
    else
      pa[p].bnum := NB + 1;
      pa[p].bst := DONE;
    end;
  end;
  part_forget_passed(p);
end;

-- a participant leaves reset with a new incarnation, no batch open and nothing on its link
procedure part_lose_state(p: pid);
begin
  g_reset[p] := true;
  for b: batch_t do
    g_holds[b][p] := false;
  end;
  pa[p].inc := pa[p].inc + 1;
  if pa[p].bst != DONE then
    pa[p].bst := BUILDING;
  end;
  pa[p].ask := 0;
  pa[p].vote := V_NONE;
  pa[p].lbatch := 0;
  pa[p].ldec := D_NONE;
  pa[p].ltm := 0;
  pa[p].defer := false;
  pa[p].yes := 0;
  pa[p].fin := 0;
  pa[p].fin_dec := D_NONE;
  pa[p].fin_tm := 0;
  pa[p].cb := 0;
  pa[p].ctm := 0;
  link_reset(pa[p].lk);
  part_skip_started(p);
end;

-- participant rules

ruleset p: pid do
  rule "builder finishes"
    pa[p].bst = BUILDING & !pa[p].down
  ==>
  begin
    pa[p].bst := PREPARED;
    if pa[p].defer & pa[p].lbatch = pa[p].bnum then
      pa[p].defer := false;
      part_abort(p, pa[p].bnum);
    end;
  end;

  rule "builder fails"
    pa[p].bst = BUILDING & fails < MAX_FAILS & p = FAIL_CARD & !pa[p].down
  ==>
  begin
    fails := fails + 1;
    pa[p].bst := FAILED;
    if pa[p].defer & pa[p].lbatch = pa[p].bnum then
      pa[p].defer := false;
      part_abort(p, pa[p].bnum);
    end;
  end;

  rule "participant votes"
    pa[p].ask != 0 & pa[p].vote = V_NONE & (pa[p].bst = PREPARED | pa[p].bst = FAILED | pa[p].bst = DONE) & !pa[p].down
    & !part_can_settle(p)
  ==>
  begin
    if pa[p].bst = PREPARED & pa[p].bnum = pa[p].ask then
      pa[p].vote := V_YES;
      pa[p].yes := pa[p].bnum;
    else
      pa[p].vote := V_NACK;
    end;
    link_send(pa[p].lk, part_report(p, VOTE));
  end;

  rule "participant settles a batch from the finished record"
    part_can_settle(p) & !pa[p].down
  ==>
  var h: batch_t;
  begin
    h := pa[p].bnum;
    pa[p].defer := false;
    if pa[p].cb = h & pa[p].bst = PREPARED then
      pa[p].lbatch := h;
      pa[p].ldec := D_COMMIT;
      pa[p].ltm := pa[p].ctm;
      part_activate(p, h, pa[p].ctm);
    elsif pa[p].cb = h then
      -- committed elsewhere while this card's rebuilt batch failed
      assert g_reset[p] "refused COMMIT without a reset";
      g_out_of_sync[p] := true;
      pa[p].lbatch := h;
      pa[p].ldec := D_LOST;
      pa[p].ltm := 0;
      builder_next(p);
    elsif h = pa[p].fin & pa[p].fin_dec = D_COMMIT & pa[p].bst = PREPARED then
      pa[p].lbatch := h;
      pa[p].ldec := D_COMMIT;
      pa[p].ltm := pa[p].fin_tm;
      part_activate(p, h, pa[p].fin_tm);
    elsif (h = pa[p].fin & pa[p].fin_dec = D_ABORT) | (h < pa[p].fin & pa[p].yes != h) then
      pa[p].lbatch := h;
      pa[p].ldec := D_ABORT;
      pa[p].ltm := 0;
      part_abort(p, h);
    else
      -- the outcome is lost: the shadow is discarded and software reloads the card
      assert co.resets > 0 "card out of sync without a coordinator reset";
      g_out_of_sync[p] := true;
      pa[p].lbatch := h;
      pa[p].ldec := D_LOST;
      pa[p].ltm := 0;
      builder_next(p);
    end;
  end;

  rule "participant transmits"
    pa[p].lk.pending & net_used < NET & !in_flight(p, 0, pa[p].lk.tx_seq) & !pa[p].down
  ==>
  begin
    link_transmit(pa[p].lk, pa[p].inc);
  end;

  rule "participant reset"
    part_resets < MAX_PART_RESETS & p = RESET_CARD
  ==>
  begin
    part_resets := part_resets + 1;
    part_lose_state(p);
  end;

  -- held in reset: frames to the card are lost until it returns with its new incarnation
  rule "participant goes down"
    downs < MAX_DOWNS & p = RESET_CARD & !pa[p].down & (!LAG_FOCUS | co.phase = DECIDE)
  ==>
  begin
    downs := downs + 1;
    pa[p].down := true;
    part_lose_state(p);
  end;

  rule "participant returns"
    pa[p].down & (!LAG_FOCUS | co.lag[p] | co.phase = FINISHED)
  ==>
  begin
    pa[p].down := false;
    part_skip_started(p);
  end;
end;

-- channel rules

ruleset i: 1..NET do
  rule "deliver"
    i <= net_used
  ==>
  var m: msg_t;
      ok: boolean;
      owed: batch_t;
      catch_up: msg_t;
  begin
    m := net[i];
    net_remove(i);
    if m.dst = 0 then
      owed := 0;
      if co.lag[m.src] then
        owed := co.lk[m.src].msg.batch;
      end;
      ok := link_receive(co.lk[m.src], m, 0, co.inc);
      if ok then
        coord_deliver(m.src, m);
      end;
      -- the lagging card's acknowledgement ends its lag, and it is sent the decision in progress or the
      -- finished record
      if co.lag[m.src] & !co.lk[m.src].pending then
        if MAX_PART_RESETS + MAX_DOWNS > 0 then
          assert g_got[m.src][owed] "late decision acknowledged but never delivered";
        end;
        co.lag[m.src] := false;
        if FINISHED_RECORD then
          if co.phase = DECIDE then
            catch_up := blank(co.dec = D_COMMIT ? COMMIT : ABORT, 0, m.src);
            catch_up.batch := co.batch;
            catch_up.tm := co.tm;
            co.sent[m.src] := true;
          else
            catch_up := blank(STATUS_REQ, 0, m.src);
            catch_up.lbatch := co.fin;
            catch_up.ldec := co.fin_dec;
            catch_up.tm := co.fin_tm;
          end;
          link_send(co.lk[m.src], catch_up);
        end;
      end;
    elsif !pa[m.dst].down then
      ok := link_receive(pa[m.dst].lk, m, m.dst, pa[m.dst].inc);
      if ok then
        part_deliver(m.dst, m);
      end;
    end;
  end;

  rule "lose"
    i <= net_used & losses < MAX_LOSSES & (LOSE_ANY | (net[i].src = 0 & net[i].kind != ACK))
  ==>
  begin
    losses := losses + 1;
    net_remove(i);
  end;

  rule "duplicate"
    i <= net_used & net_used < NET & dups < MAX_DUPS & (DUP_ANY | (net[i].src = 0 & net[i].kind != ACK))
  ==>
  begin
    dups := dups + 1;
    net_add(net[i]);
  end;
end;

-- the only state without a way on; run.sh checks that no other state is stuck
rule "every batch ended"
  co.phase = FINISHED & net_used = 0 & !exists p: pid do pa[p].lk.pending | co.lk[p].pending end
  & forall p: pid do pa[p].bst = DONE | g_reset[p] end
==>
begin
end;
