-- SWITCHES
-- Each FIX constant set to false removes one rule of the specification and
-- must give a counterexample.
const
  FIX_COMMITTED_COMBINE   : true;   -- only committed bytes enter combining lines
  FIX_FLUSH_SQUASHED_ONLY : true;   -- a flush leaves bursts of committed gathers alone
  FIX_PENDING_COUNT       : true;   -- a register is freed only with no burst targeting it
  FIX_GATHER_BEFORE_STORE : true;   -- a line waits for older overlapping gather bursts
  FIX_COMMITTED_BIT       : true;   -- a flush picks bursts by committed bit, not by ROB entry
  FIX_CLOSE_ON_WAIT       : true;   -- a burst closes the lines it waits for
  FIX_WAIT_CLEAR_ON_ACK   : true;   -- a wait bit drops when its line is acknowledged
  FIX_OLDER_ONLY          : true;   -- a line waits only for bursts older than its stores
  FIX_TAG_AFTER_BEATS     : true;   -- a discarded tag is freed only after its beats
  WAIT_BEFORE_QUEUE       : false;  -- bursts wait for lines before they are queued

-- SIZES
const
  NCTX     : 2;
  NTAG     : 2;
  NLINE    : 2;
  NROB     : 3;
  NPREG    : 4;
  NQ       : 3;
  NHALF    : 2;   -- element groups of a register, halves of the line
  PROG_LEN : 5;
  NSCEN    : 4;

type
  ctx_t   : 0..NCTX-1;
  tag_t   : 0..NTAG-1;
  line_t  : 0..NLINE-1;
  rob_t   : 0..NROB-1;
  preg_t  : 0..NPREG-1;
  qidx_t  : 0..NQ-1;
  qcnt_t  : 0..NQ;
  half_t  : 0..NHALF-1;
  beats_t : 1..NHALF;
  pc_t    : 0..PROG_LEN;   -- PROG_LEN: program finished
  ver_t   : 0..PROG_LEN;          -- 0 is the initial memory, otherwise a store id
  scen_t  : 1..NSCEN;
  cnt_t   : 0..2;

  op_t : enum { OP_END, OP_GF, OP_GS, OP_ST, OP_FENCE, OP_ALU, OP_TRAP };

  wait_t : array [line_t] of boolean;

  rob_entry_t : record
    valid  : boolean;
    ctx    : ctx_t;
    pc     : pc_t;
    op     : op_t;
    done   : boolean;
    issued : boolean;
    pdst   : preg_t;
    pold   : preg_t;
    wait   : wait_t;   -- bursts waiting before the queue
  end;

  burst_t : record
    ctx       : ctx_t;
    rob       : rob_t;
    pc        : pc_t;
    committed : boolean;
    preg      : preg_t;
    half0     : half_t;
    nbeats    : beats_t;
    wait      : wait_t;
  end;

  fab_beat_t : enum { F_NONE, F_PENDING };
  tag_beat_t : enum { S_WAIT, S_DONE };

  fabric_t : record
    active : boolean;
    half0  : half_t;
    nbeats : beats_t;
    st     : array [half_t] of fab_beat_t;
  end;

  tag_entry_t : record
    busy      : boolean;
    ctx       : ctx_t;
    rob       : rob_t;
    pc        : pc_t;
    committed : boolean;
    discard   : boolean;
    preg      : preg_t;
    half0     : half_t;
    nbeats    : beats_t;
    st        : array [half_t] of tag_beat_t;
  end;

  line_state_t : enum { LN_FREE, LN_OPEN, LN_CLOSED, LN_SENT, LN_APPLIED };

  line_entry_t : record
    state : line_state_t;
    ctx   : ctx_t;
    has   : array [half_t] of boolean;   -- committed bytes
    unc   : array [half_t] of boolean;   -- uncommitted bytes
    val   : array [half_t] of ver_t;
    young : pc_t;                        -- youngest store in the line
  end;

  preg_entry_t : record
    free      : boolean;
    owned     : boolean;   -- written by an instruction since reset
    octx      : ctx_t;
    opc       : pc_t;
    to_free   : boolean;
    queued    : cnt_t;
    inflight  : cnt_t;
    wr        : array [half_t] of cnt_t;
  end;

var
  scen      : scen_t;
  pc        : array [ctx_t] of pc_t;
  trapped   : array [ctx_t] of boolean;
  rob       : array [rob_t] of rob_entry_t;
  map       : array [ctx_t] of preg_t;
  cmap      : array [ctx_t] of preg_t;
  preg      : array [preg_t] of preg_entry_t;
  q         : array [qidx_t] of burst_t;
  qn        : qcnt_t;
  blocked   : boolean;
  tag       : array [tag_t] of tag_entry_t;
  fabric    : array [tag_t] of fabric_t;
  line      : array [line_t] of line_entry_t;
  mem       : array [half_t] of ver_t;
  gcommit   : array [ctx_t] of array [pc_t] of boolean;
  gdel      : array [ctx_t] of array [pc_t] of cnt_t;

-- PROGRAMS
-- Scenario 1: store, younger gather of the line, younger contiguous store.
-- Scenario 2: gather, younger store to the same bytes, fence, a second store, split gather.
-- Scenario 3: committed gather, trap, squashed gather in a reused ROB entry.
-- Scenario 4: committed gather, younger write of its register, register reuse by the other context.
function prog_op(s: scen_t; c: ctx_t; p: pc_t): op_t;
begin
  if p = PROG_LEN then return OP_END; endif;
  switch s
  case 1:
    if c = 0 then
      if p = 0 then return OP_ST; elsif p = 1 then return OP_GF; elsif p = 2 then return OP_ST; endif;
    else
      if p = 0 then return OP_GF; elsif p = 1 then return OP_TRAP; endif;
    endif;
  case 2:
    if c = 0 then
      if p = 0 then return OP_GF; elsif p = 1 then return OP_ST; elsif p = 2 then return OP_FENCE;
      elsif p = 3 then return OP_ST; elsif p = 4 then return OP_GS; endif;
    else
      if p = 0 then return OP_GS; endif;
    endif;
  case 3:
    if c = 0 then
      if p = 0 then return OP_GF; elsif p = 1 then return OP_TRAP; elsif p = 2 then return OP_GF; endif;
    else
      if p = 0 then return OP_GF; endif;
    endif;
  case 4:
    if c = 0 then
      if p = 0 then return OP_GF; elsif p = 1 then return OP_ALU; endif;
    else
      if p = 0 then return OP_ALU; elsif p = 1 then return OP_ALU; endif;
    endif;
  endswitch;
  return OP_END;
end;

-- Half written by a store of context 0, and its id.
function st_half(s: scen_t; p: pc_t): half_t;
begin
  if s = 1 & p = 2 then return 1; endif;
  return 0;
end;

function st_ver(s: scen_t; p: pc_t): ver_t;
begin
  return p + 1;
end;

-- Value a gather of context 0 at p must see in half h: its youngest older store.
function expect(s: scen_t; p: pc_t; h: half_t): ver_t;
var v: ver_t;
begin
  v := 0;
  for k: pc_t do
    if k < p & prog_op(s, 0, k) = OP_ST then
      if st_half(s, k) = h then v := st_ver(s, k); endif;
    endif;
  end;
  return v;
end;

-- HELPERS
-- Every pool hands out its lowest free entry, as a priority encoder does.
function free_rob_id(): rob_t;
begin
  for k: rob_t do if !rob[k].valid then return k; endif; end;
  error "no free reorder-buffer entry";
end;

function free_preg_id(): preg_t;
begin
  for k: preg_t do if preg[k].free then return k; endif; end;
  error "no free register";
end;

function free_tag_id(): tag_t;
begin
  for k: tag_t do if !tag[k].busy then return k; endif; end;
  error "no free tag";
end;

function has_dst(o: op_t): boolean;
begin
  return o = OP_GF | o = OP_GS | o = OP_ALU;
end;

function is_gather(o: op_t): boolean;
begin
  return o = OP_GF | o = OP_GS;
end;

function oldest_is(c: ctx_t; e: rob_t): boolean;
begin
  return rob[e].valid & rob[e].ctx = c &
         forall k: rob_t do (rob[k].valid & rob[k].ctx = c) -> rob[k].pc >= rob[e].pc end;
end;

function older_store_pending(c: ctx_t; p: pc_t): boolean;
begin
  return exists k: rob_t do
    rob[k].valid & rob[k].ctx = c & rob[k].pc < p & (rob[k].op = OP_ST | rob[k].op = OP_FENCE)
  end;
end;

function overlaps(h0: half_t; nb: beats_t; l: line_t): boolean;
begin
  return exists h: half_t do
    h >= h0 & h < h0 + nb & (line[l].has[h] | line[l].unc[h])
  end;
end;

function line_busy(l: line_t): boolean;
begin
  return line[l].state != LN_FREE;
end;

function waiting(w: wait_t): boolean;
begin
  return exists l: line_t do w[l] & line_busy(l) end;
end;

function tag_reading(t: tag_t): boolean;
begin
  return tag[t].busy & !tag[t].discard &
         exists h: half_t do h < tag[t].nbeats & tag[t].st[h] = S_WAIT end;
end;

-- Gather-before-store rule for line l.
function line_may_write(l: line_t): boolean;
var c: ctx_t; y: pc_t;
begin
  if !FIX_GATHER_BEFORE_STORE then return true; endif;
  c := line[l].ctx;
  y := line[l].young;
  if FIX_OLDER_ONLY then
    return (forall i: qidx_t do
              i < qn -> !(q[i].ctx = c & q[i].pc < y & overlaps(q[i].half0, q[i].nbeats, l))
            end) &
           (forall t: tag_t do
              tag_reading(t) -> !(tag[t].ctx = c & tag[t].pc < y & overlaps(tag[t].half0, tag[t].nbeats, l))
            end);
  else
    -- context busy level, as a single reads-busy bit would give
    return (forall i: qidx_t do i < qn -> q[i].ctx != c end) &
           (forall t: tag_t do tag_reading(t) -> tag[t].ctx != c end);
  endif;
end;

procedure free_preg(p: preg_t);
begin
  if FIX_PENDING_COUNT & (preg[p].queued > 0 | preg[p].inflight > 0) then
    preg[p].to_free := true;
  else
    preg[p].free := true;
    preg[p].to_free := false;
    preg[p].owned := false;
    undefine preg[p].octx;
    undefine preg[p].opc;
    for h: half_t do preg[p].wr[h] := 0; end;
  endif;
end;

procedure free_rob(e: rob_t);
begin
  undefine rob[e];
  rob[e].valid := false;
end;

procedure free_tag(t: tag_t);
begin
  assert preg[tag[t].preg].inflight > 0 "in-flight count underflow";
  preg[tag[t].preg].inflight := preg[tag[t].preg].inflight - 1;
  undefine tag[t];
  tag[t].busy := false;
end;

procedure drop_burst(i: qidx_t);
begin
  assert preg[q[i].preg].queued > 0 "queued count underflow";
  preg[q[i].preg].queued := preg[q[i].preg].queued - 1;
  for k: qidx_t do
    if k >= i & k + 1 < qn then q[k] := q[k + 1]; endif;
  end;
  undefine q[qn - 1];
  qn := qn - 1;
end;

procedure push_burst(e: rob_t; h0: half_t; nb: beats_t);
var w: wait_t;
begin
  for l: line_t do
    w[l] := !WAIT_BEFORE_QUEUE & line_busy(l) & line[l].ctx = rob[e].ctx & overlaps(h0, nb, l);
    if w[l] & FIX_CLOSE_ON_WAIT & line[l].state = LN_OPEN then
      line[l].state := LN_CLOSED;
    endif;
  end;
  q[qn].ctx := rob[e].ctx;
  q[qn].rob := e;
  q[qn].pc := rob[e].pc;
  q[qn].committed := false;
  q[qn].preg := rob[e].pdst;
  q[qn].half0 := h0;
  q[qn].nbeats := nb;
  q[qn].wait := w;
  qn := qn + 1;
  preg[rob[e].pdst].queued := preg[rob[e].pdst].queued + 1;
end;

procedure queue_gather(e: rob_t);
begin
  if rob[e].op = OP_GF then
    push_burst(e, 0, 2);
  else
    push_burst(e, 0, 1);
    push_burst(e, 1, 1);
  endif;
  rob[e].done := true;
end;

function bursts_of(o: op_t): qcnt_t;
begin
  if o = OP_GF then return 1; endif;
  return 2;
end;

procedure flush(c: ctx_t);
var squashed: array [rob_t] of boolean;
    i: qcnt_t;
begin
  for e: rob_t do
    squashed[e] := rob[e].valid & rob[e].ctx = c;
  end;

  -- queued bursts
  i := 0;
  while i < qn do
    if q[i].ctx = c &
       ((FIX_FLUSH_SQUASHED_ONLY & FIX_COMMITTED_BIT & !q[i].committed) |
        (FIX_FLUSH_SQUASHED_ONLY & !FIX_COMMITTED_BIT & squashed[q[i].rob]) |
        !FIX_FLUSH_SQUASHED_ONLY) then
      drop_burst(i);
    else
      i := i + 1;
    endif;
  end;

  -- tags in flight
  for t: tag_t do
    if tag[t].busy & tag[t].ctx = c &
       ((FIX_FLUSH_SQUASHED_ONLY & FIX_COMMITTED_BIT & !tag[t].committed) |
        (FIX_FLUSH_SQUASHED_ONLY & !FIX_COMMITTED_BIT & squashed[tag[t].rob]) |
        !FIX_FLUSH_SQUASHED_ONLY) then
      tag[t].discard := true;
      if !FIX_TAG_AFTER_BEATS then free_tag(t); endif;
    endif;
  end;

  -- uncommitted store bytes
  for l: line_t do
    if line[l].state != LN_FREE & line[l].ctx = c then
      for h: half_t do line[l].unc[h] := false; end;
      if !exists h: half_t do line[l].has[h] end then
        undefine line[l];
        line[l].state := LN_FREE;
      endif;
    endif;
  end;

  -- reorder buffer and registers
  for e: rob_t do
    if squashed[e] then
      if has_dst(rob[e].op) then free_preg(rob[e].pdst); endif;
      free_rob(e);
    endif;
  end;
  map[c] := cmap[c];
  trapped[c] := true;
  pc[c] := PROG_LEN;
end;

-- Store bytes into line l, committed or not.
procedure combine(l: line_t; c: ctx_t; p: pc_t; committed: boolean);
var h: half_t;
begin
  h := st_half(scen, p);
  if line[l].state = LN_FREE then
    line[l].state := LN_OPEN;
    line[l].ctx := c;
    for k: half_t do
      line[l].has[k] := false;
      line[l].unc[k] := false;
      undefine line[l].val[k];
    end;
  endif;
  line[l].val[h] := st_ver(scen, p);
  if committed then
    line[l].has[h] := true;
    line[l].unc[h] := false;
  else
    line[l].unc[h] := true;
  endif;
  line[l].young := p;
  if forall k: half_t do line[l].has[k] | line[l].unc[k] end then
    line[l].state := LN_CLOSED;
  endif;
end;

function open_line(c: ctx_t; l: line_t): boolean;
begin
  return line[l].state = LN_OPEN & line[l].ctx = c;
end;

-- A store may use line l: the open line of its context, or a free line if it has none.
function store_line_ok(c: ctx_t; l: line_t): boolean;
begin
  return open_line(c, l) |
         (line[l].state = LN_FREE & !exists k: line_t do open_line(c, k) end);
end;

function all_done(): boolean;
begin
  return (forall c: ctx_t do pc[c] = PROG_LEN end) &
         (forall e: rob_t do !rob[e].valid end) &
         qn = 0 &
         (forall t: tag_t do !tag[t].busy & !fabric[t].active end) &
         (forall l: line_t do line[l].state = LN_FREE end);
end;

-- START
ruleset s: scen_t do
startstate "reset"
begin
  scen := s;
  for c: ctx_t do
    pc[c] := 0;
    trapped[c] := false;
    map[c] := c;
    cmap[c] := c;
    for p: pc_t do
      gcommit[c][p] := false;
      gdel[c][p] := 0;
    end;
  end;
  for e: rob_t do free_rob(e); end;
  for p: preg_t do
    preg[p].free := (p >= NCTX);
    preg[p].owned := false;
    undefine preg[p].octx;
    undefine preg[p].opc;
    preg[p].to_free := false;
    preg[p].queued := 0;
    preg[p].inflight := 0;
    for h: half_t do preg[p].wr[h] := 0; end;
  end;
  for i: qidx_t do undefine q[i]; end;
  qn := 0;
  blocked := true;
  for t: tag_t do
    undefine tag[t];
    tag[t].busy := false;
    undefine fabric[t];
    fabric[t].active := false;
  end;
  for l: line_t do
    undefine line[l];
    line[l].state := LN_FREE;
  end;
  for h: half_t do mem[h] := 0; end;
end;
end;

-- DISPATCH
ruleset c: ctx_t do
rule "dispatch with destination"
  pc[c] < PROG_LEN & has_dst(prog_op(scen, c, pc[c])) &
  (exists k: rob_t do !rob[k].valid end) & (exists k: preg_t do preg[k].free end)
==>
var e: rob_t; p: preg_t;
begin
  e := free_rob_id();
  p := free_preg_id();
  rob[e].valid := true;
  rob[e].ctx := c;
  rob[e].pc := pc[c];
  rob[e].op := prog_op(scen, c, pc[c]);
  rob[e].done := (rob[e].op = OP_ALU);
  rob[e].issued := false;
  rob[e].pdst := p;
  rob[e].pold := map[c];
  for l: line_t do rob[e].wait[l] := false; end;
  map[c] := p;
  preg[p].free := false;
  preg[p].owned := true;
  preg[p].octx := c;
  preg[p].opc := pc[c];
  for h: half_t do preg[p].wr[h] := 0; end;
  pc[c] := pc[c] + 1;
end;

rule "dispatch"
  pc[c] < PROG_LEN & prog_op(scen, c, pc[c]) != OP_END & !has_dst(prog_op(scen, c, pc[c])) &
  (exists k: rob_t do !rob[k].valid end)
==>
var e: rob_t;
begin
  e := free_rob_id();
  rob[e].valid := true;
  rob[e].ctx := c;
  rob[e].pc := pc[c];
  rob[e].op := prog_op(scen, c, pc[c]);
  rob[e].done := (rob[e].op = OP_TRAP);
  rob[e].issued := false;
  for l: line_t do rob[e].wait[l] := false; end;
  pc[c] := pc[c] + 1;
end;

rule "program end"
  pc[c] < PROG_LEN & prog_op(scen, c, pc[c]) = OP_END
==>
begin
  pc[c] := PROG_LEN;
end;
end;

-- ISSUE
ruleset e: rob_t do
rule "gather issue"
  rob[e].valid & is_gather(rob[e].op) & !rob[e].issued &
  !older_store_pending(rob[e].ctx, rob[e].pc) &
  (WAIT_BEFORE_QUEUE | qn + bursts_of(rob[e].op) <= NQ)
==>
begin
  rob[e].issued := true;
  if WAIT_BEFORE_QUEUE then
    for l: line_t do
      rob[e].wait[l] := line_busy(l) & line[l].ctx = rob[e].ctx & overlaps(0, 2, l);
      if rob[e].wait[l] & FIX_CLOSE_ON_WAIT & line[l].state = LN_OPEN then
        line[l].state := LN_CLOSED;
      endif;
    end;
  else
    queue_gather(e);
  endif;
end;

rule "gather queue after wait"
  WAIT_BEFORE_QUEUE & rob[e].valid & is_gather(rob[e].op) & rob[e].issued & !rob[e].done &
  !waiting(rob[e].wait) & qn + bursts_of(rob[e].op) <= NQ
==>
begin
  queue_gather(e);
end;

rule "store issue"
  rob[e].valid & rob[e].op = OP_ST & !rob[e].done &
  !exists k: rob_t do
    rob[k].valid & rob[k].ctx = rob[e].ctx & rob[k].pc < rob[e].pc &
    (rob[k].op = OP_ST | rob[k].op = OP_FENCE) & !rob[k].done
  end &
  (FIX_COMMITTED_COMBINE | exists l: line_t do store_line_ok(rob[e].ctx, l) end)
==>
var chosen: boolean;
begin
  if !FIX_COMMITTED_COMBINE then
    chosen := false;
    for l: line_t do
      if !chosen & store_line_ok(rob[e].ctx, l) then
        combine(l, rob[e].ctx, rob[e].pc, false);
        chosen := true;
      endif;
    end;
  endif;
  rob[e].done := true;
end;
end;

-- FENCE
ruleset c: ctx_t; e: rob_t; l: line_t do
rule "fence closes a partial line"
  oldest_is(c, e) & rob[e].op = OP_FENCE & open_line(c, l)
==>
begin
  line[l].state := LN_CLOSED;
end;
end;

ruleset c: ctx_t; e: rob_t do
rule "fence completes"
  oldest_is(c, e) & rob[e].op = OP_FENCE & !rob[e].done &
  (forall l: line_t do !(line_busy(l) & line[l].ctx = c) end) &
  (forall i: qidx_t do i < qn -> q[i].ctx != c end) &
  (forall t: tag_t do tag_reading(t) -> tag[t].ctx != c end)
==>
begin
  rob[e].done := true;
end;

-- COMMIT AND FLUSH
rule "commit"
  oldest_is(c, e) & rob[e].done & rob[e].op != OP_TRAP & rob[e].op != OP_ST
==>
begin
  if is_gather(rob[e].op) then
    gcommit[c][rob[e].pc] := true;
    if FIX_COMMITTED_BIT then
      for i: qidx_t do
        if i < qn then
          if q[i].ctx = c & q[i].rob = e then q[i].committed := true; endif;
        endif;
      end;
      for t: tag_t do
        if tag[t].busy then
          if tag[t].ctx = c & tag[t].rob = e then tag[t].committed := true; endif;
        endif;
      end;
    endif;
  endif;
  if has_dst(rob[e].op) then
    cmap[c] := rob[e].pdst;
    free_preg(rob[e].pold);
  endif;
  free_rob(e);
end;

rule "trap"
  oldest_is(c, e) & rob[e].op = OP_TRAP
==>
begin
  flush(c);
end;
end;

ruleset c: ctx_t; e: rob_t; l: line_t do
rule "store commit"
  oldest_is(c, e) & rob[e].done & rob[e].op = OP_ST &
  (!FIX_COMMITTED_COMBINE | store_line_ok(c, l))
==>
begin
  if FIX_COMMITTED_COMBINE then
    combine(l, c, rob[e].pc, true);
  else
    for k: line_t do
      if line[k].state != LN_FREE & line[k].ctx = c then
        if line[k].unc[st_half(scen, rob[e].pc)] & line[k].val[st_half(scen, rob[e].pc)] = st_ver(scen, rob[e].pc) then
          line[k].unc[st_half(scen, rob[e].pc)] := false;
          line[k].has[st_half(scen, rob[e].pc)] := true;
        endif;
      endif;
    end;
  endif;
  free_rob(e);
end;
end;

-- REGISTER RELEASE
ruleset p: preg_t do
rule "deferred register free"
  preg[p].to_free & preg[p].queued = 0 & preg[p].inflight = 0
==>
begin
  preg[p].to_free := false;
  free_preg(p);
end;
end;

-- SCHEDULER AND AR
rule "class credits return"
  blocked
==>
begin
  blocked := false;
end;

rule "grant"
  qn > 0 & !blocked & (exists k: tag_t do !tag[k].busy end) & !waiting(q[0].wait)
==>
var t: tag_t;
begin
  t := free_tag_id();
  assert !fabric[t].active "ARID reused while beats are outstanding";
  tag[t].busy := true;
  tag[t].ctx := q[0].ctx;
  tag[t].rob := q[0].rob;
  tag[t].pc := q[0].pc;
  tag[t].committed := q[0].committed;
  tag[t].discard := false;
  tag[t].preg := q[0].preg;
  tag[t].half0 := q[0].half0;
  tag[t].nbeats := q[0].nbeats;
  fabric[t].active := true;
  fabric[t].half0 := q[0].half0;
  fabric[t].nbeats := q[0].nbeats;
  for h: half_t do
    if h < q[0].nbeats then
      tag[t].st[h] := S_WAIT;
      fabric[t].st[h] := F_PENDING;
    else
      tag[t].st[h] := S_DONE;
      fabric[t].st[h] := F_NONE;
    endif;
  end;
  preg[q[0].preg].queued := preg[q[0].preg].queued - 1;
  preg[q[0].preg].inflight := preg[q[0].preg].inflight + 1;
  for k: qidx_t do
    if k + 1 < qn then q[k] := q[k + 1]; endif;
  end;
  undefine q[qn - 1];
  qn := qn - 1;
end;

-- MEMORY AND R CHANNEL
-- The memory reads a beat when it sends it. R timing is free, so this covers
-- both a read made early and one made late.
ruleset t: tag_t; b: half_t do
rule "R beat"
  fabric[t].active & fabric[t].st[b] = F_PENDING & (b = 0 | fabric[t].st[0] = F_NONE)
==>
var p: preg_t; h: half_t; v: ver_t;
begin
  v := mem[fabric[t].half0 + b];
  fabric[t].st[b] := F_NONE;
  if forall k: half_t do fabric[t].st[k] = F_NONE end then
    undefine fabric[t];
    fabric[t].active := false;
  endif;

  assert tag[t].busy "R beat for a free tag";
  assert tag[t].st[b] = S_WAIT "R beat for a slot already filled";

  if !tag[t].discard then
    p := tag[t].preg;
    h := tag[t].half0 + b;
    assert !preg[p].free "drain into a free register";
    assert preg[p].owned & preg[p].octx = tag[t].ctx & preg[p].opc = tag[t].pc "drain into a register of another instruction";
    assert preg[p].wr[h] = 0 "element group written twice";
    preg[p].wr[h] := 1;
    if tag[t].ctx = 0 then
      assert v = expect(scen, tag[t].pc, h) "gather returned the wrong store";
    endif;
    assert gdel[tag[t].ctx][tag[t].pc] < 2 "beat delivered twice";
    gdel[tag[t].ctx][tag[t].pc] := gdel[tag[t].ctx][tag[t].pc] + 1;
  endif;
  tag[t].st[b] := S_DONE;
  if forall k: half_t do tag[t].st[k] = S_DONE end then
    free_tag(t);
  endif;
end;
end;

-- WRITE CHANNEL
ruleset l: line_t do
rule "line idle timeout"
  line[l].state = LN_OPEN
==>
begin
  line[l].state := LN_CLOSED;
end;

rule "AW and W"
  line[l].state = LN_CLOSED &
  !exists h: half_t do line[l].unc[h] end &
  !exists k: line_t do line[k].state = LN_SENT | line[k].state = LN_APPLIED end &
  line_may_write(l)
==>
begin
  line[l].state := LN_SENT;
end;

rule "memory applies the write"
  line[l].state = LN_SENT
==>
begin
  for h: half_t do
    if line[l].has[h] then mem[h] := line[l].val[h]; endif;
  end;
  line[l].state := LN_APPLIED;
end;

rule "B"
  line[l].state = LN_APPLIED
==>
begin
  if FIX_WAIT_CLEAR_ON_ACK then
    for i: qidx_t do
      if i < qn then q[i].wait[l] := false; endif;
    end;
    for e: rob_t do
      if rob[e].valid then rob[e].wait[l] := false; endif;
    end;
  endif;
  undefine line[l];
  line[l].state := LN_FREE;
end;
end;

-- END OF RUN
rule "finished"
  all_done()
==>
begin
  for c: ctx_t do
    for p: pc_t do
      if gcommit[c][p] then
        assert gdel[c][p] = 2 "committed gather lost data";
      endif;
    end;
  end;
  for h: half_t do
    assert mem[h] = expect(scen, PROG_LEN, h) "memory does not hold the youngest store";
  end;
  for p: preg_t do
    assert preg[p].queued = 0 & preg[p].inflight = 0 "register still pending";
  end;
end;

-- PROPERTIES
invariant "a free register has no burst"
  forall p: preg_t do preg[p].free -> (preg[p].queued = 0 & preg[p].inflight = 0) end;

invariant "a register has one owner"
  forall p: preg_t do
    forall k: preg_t do
      (p != k & !preg[p].free & !preg[k].free & preg[p].owned & preg[k].owned) ->
        !(preg[p].octx = preg[k].octx & preg[p].opc = preg[k].opc)
    end
  end;

invariant "a tag has one owner"
  forall t: tag_t do
    forall u: tag_t do
      (t != u & tag[t].busy & tag[u].busy) ->
        !(tag[t].ctx = tag[u].ctx & tag[t].pc = tag[u].pc & tag[t].half0 = tag[u].half0)
    end
  end;

invariant "one write of a line address outstanding"
  forall l: line_t do
    forall k: line_t do
      (l != k) -> !((line[l].state = LN_SENT | line[l].state = LN_APPLIED) &
                    (line[k].state = LN_SENT | line[k].state = LN_APPLIED))
    end
  end;

liveness "every run can finish"
  all_done();
