-- SWITCHES
-- Each FIX constant set to false removes one rule of the claim protocol and
-- must give a counterexample.
const
  FIX_FENCE_BEFORE_CLAIM      : true;   -- a claim starts after every older access of its context
  FIX_ONE_ENGINE              : true;   -- one claim at a time in the block
  FIX_COPY_BEFORE_ENTRY       : true;   -- updates start after the B of every copy write
  FIX_UPDATE_ORDER            : true;   -- count of g, entry, count of f, each after the last B
  FIX_INVALIDATE_BEFORE_DONE  : true;   -- the sequence is invalidated before completion
  FIX_INVALIDATE_CANCELS_WALK : true;   -- a walk in flight installs nothing after an invalidate
  FIX_GATHER_AFTER_CLAIM      : true;   -- younger gathers and loads issue after the commit
  FIX_HEAD_AT_FIRST_UPDATE    : true;   -- FREE_HEAD advances with the B of the count write of g
  AXI_ERRORS                  : true;   -- one response of the run may be an error

-- SIZES
const
  NCTX     : 2;
  NSEQ     : 2;   -- both map block b to f
  NFRAME   : 2;
  NLINE    : 2;   -- lines of a frame
  NUPD     : 3;   -- update writes
  RING     : 2;   -- FREE_SIZE
  PROG_LEN : 5;
  NENGINE  : 2;   -- engine c serves context c when FIX_ONE_ENGINE is false
  NSCEN    : 2;
  F_SHARED : 0;   -- f
  F_SPARE  : 1;   -- g, in ring word 0

type
  ctx_t   : 0..NCTX-1;
  seq_t   : 0..NSEQ-1;
  frame_t : 0..NFRAME-1;
  line_t  : 0..NLINE-1;
  upd_t   : 0..NUPD-1;
  ring_t  : 0..RING-1;
  count_t : 0..NSEQ;
  pc_t    : 0..PROG_LEN-1;
  eng_t   : 0..NENGINE-1;
  scen_t  : 1..NSCEN;

  data_t  : enum { D_PREFIX, D_STORE0, D_STORE1, D_JUNK };
  op_t    : enum { OP_GATHER, OP_CLAIM, OP_STORE, OP_NONE };
  state_t : enum { I_WAIT, I_PARKED, I_ISSUED, I_DONE, I_COMMITTED, I_SQUASHED };

  insn_t : record
    state : state_t;
    frame : frame_t;    -- translation of a gather, target of a store
    rbusy : boolean;    -- data read outstanding
    late  : boolean;    -- checker: looked up after the other context's store was written
  end;

  ctx_state_t : record
    insn   : array [pc_t] of insn_t;
    trap   : boolean;   -- claim completed with a trap
    line   : boolean;   -- store line waiting for its B
    lframe : frame_t;
    claim  : enum { C_IDLE, C_RUNNING, C_ENDED };   -- checker
  end;

  phase_t : enum { E_IDLE, E_ENTRY, E_COUNT, E_RING, E_COPY, E_UPDATE, E_INV, E_DRAIN, E_DRAIN_INV };
  copy_t  : enum { CP_READ, CP_WRITE, CP_DONE };
  upd_st  : enum { U_TODO, U_SENT, U_DONE };

  engine_t : record
    phase : phase_t;
    ctx   : ctx_t;
    pc    : pc_t;
    f     : frame_t;
    g     : frame_t;
    count : count_t;
    slot  : ring_t;    -- FREE_HEAD when the ring read was issued
    rd    : boolean;   -- entry, count or ring read outstanding
    copy  : array [line_t] of copy_t;
    cdata : array [line_t] of data_t;
    upd   : array [upd_t] of upd_st;
  end;

  walk_st : enum { W_IDLE, W_READ, W_INSTALL };

  walk_t : record
    state     : walk_st;
    cancelled : boolean;
    frame     : frame_t;
  end;

  xlate_t : record
    valid : boolean;
    frame : frame_t;
  end;

var
  scen      : scen_t;
  ctx       : array [ctx_t] of ctx_state_t;
  engine    : array [eng_t] of engine_t;
  cache     : array [seq_t] of xlate_t;   -- translator entry of block b
  walk      : array [seq_t] of walk_t;
  inv_req   : array [seq_t] of boolean;   -- engine invalidate not yet taken
  entry_mem : array [seq_t] of frame_t;
  count_mem : array [frame_t] of count_t;
  data_mem  : array [frame_t] of array [line_t] of data_t;
  head      : ring_t;
  tail      : ring_t;
  stored    : array [seq_t] of boolean;   -- checker: the sequence's store is written
  error_left       : boolean;   -- one AXI error response per run
  counts_undefined : boolean;   -- an update write got an error response

-- PROGRAMS
-- Scenario 1: context c runs sequence c. Each gathers block b, claims it,
-- gathers, stores one token into the frame read back from the entry, and
-- gathers again.
-- Scenario 2: both contexts name sequence 0. Context 0 runs the program of
-- scenario 1 and context 1 only gathers.
function seq_of(c: ctx_t): seq_t;
begin
  if scen = 2 then return 0; endif;
  return c;
end;

function prog_op(c: ctx_t; p: pc_t): op_t;
begin
  if scen = 2 & c = 1 then
    if p < 3 then return OP_GATHER; endif;
    return OP_NONE;
  endif;
  switch p
  case 1: return OP_CLAIM;
  case 3: return OP_STORE;
  else return OP_GATHER;
  endswitch;
end;

function store_data(s: seq_t): data_t;
begin
  if s = 0 then return D_STORE0; endif;
  return D_STORE1;
end;

function older_store(c: ctx_t; p: pc_t): boolean;
begin
  return exists k: pc_t do k < p & prog_op(c, k) = OP_STORE end;
end;

-- Ring word 0 holds g. Word 1 is never filled, so the ring holds one frame.
function ring_word(k: ring_t): frame_t;
begin
  assert k = 0 "read of an unfilled ring word";
  return F_SPARE;
end;

-- HELPERS
function engine_of(c: ctx_t): eng_t;
begin
  if FIX_ONE_ENGINE then return 0; endif;
  return c;
end;

function busy(e: eng_t): boolean;
begin
  return engine[e].phase != E_IDLE;
end;

function discarded(e: eng_t): boolean;
begin
  return engine[e].phase = E_DRAIN | engine[e].phase = E_DRAIN_INV;
end;

function outstanding(e: eng_t): boolean;
begin
  return engine[e].rd |
         (exists l: line_t do engine[e].copy[l] = CP_READ | engine[e].copy[l] = CP_WRITE end) |
         (exists u: upd_t do engine[e].upd[u] = U_SENT end);
end;

function in_update(e: eng_t): boolean;
begin
  return engine[e].phase = E_UPDATE |
         (engine[e].phase = E_DRAIN & exists u: upd_t do engine[e].upd[u] = U_SENT end);
end;

function mappings(fr: frame_t): count_t;
var n: count_t;
begin
  n := 0;
  for s: seq_t do
    if entry_mem[s] = fr then n := n + 1; endif;
  end;
  return n;
end;

-- A frame in the ring between FREE_HEAD and FREE_TAIL that no engine holds.
function is_free(fr: frame_t): boolean;
var k: ring_t; found: boolean;
begin
  found := false;
  k := head;
  while k != tail do
    if ring_word(k) = fr then found := true; endif;
    k := (k + 1) % RING;
  end;
  return found &
         !exists e: eng_t do busy(e) & !isundefined(engine[e].g) & engine[e].g = fr end;
end;

function committed_before(c: ctx_t; p: pc_t): boolean;
begin
  return forall k: pc_t do k < p -> ctx[c].insn[k].state = I_COMMITTED end;
end;

-- Older claims and stores of the context have committed.
function read_may_issue(c: ctx_t; p: pc_t): boolean;
begin
  return forall k: pc_t do
    (k < p & (prog_op(c, k) = OP_STORE | (FIX_GATHER_AFTER_CLAIM & prog_op(c, k) = OP_CLAIM))) ->
      ctx[c].insn[k].state = I_COMMITTED
  end;
end;

procedure idle_engine(e: eng_t);
begin
  undefine engine[e];
  engine[e].phase := E_IDLE;
  engine[e].rd := false;
  for l: line_t do engine[e].copy[l] := CP_DONE; end;
  for u: upd_t do engine[e].upd[u] := U_TODO; end;
end;

procedure invalidate(s: seq_t);
begin
  undefine cache[s];
  cache[s].valid := false;
  if FIX_INVALIDATE_CANCELS_WALK & walk[s].state != W_IDLE then
    walk[s].cancelled := true;
  endif;
end;

procedure complete(e: eng_t; trap: boolean);
var c: ctx_t;
begin
  c := engine[e].ctx;
  assert ctx[c].claim = C_RUNNING "completion of a claim that is not running";
  assert ctx[c].insn[engine[e].pc].state = I_ISSUED "completion of a claim that was not started";
  ctx[c].claim := C_ENDED;
  ctx[c].insn[engine[e].pc].state := I_DONE;
  ctx[c].trap := trap;
  idle_engine(e);
end;

procedure advance_head();
begin
  head := (head + 1) % RING;
end;

-- A discarded claim that issued an update write still invalidates its
-- sequence, because the entry may already name g.
procedure settle(e: eng_t);
var c: ctx_t; updated: boolean;
begin
  if engine[e].phase = E_DRAIN & !outstanding(e) then
    c := engine[e].ctx;
    updated := exists u: upd_t do engine[e].upd[u] != U_TODO end;
    idle_engine(e);
    if updated then
      inv_req[seq_of(c)] := true;
      engine[e].phase := E_DRAIN_INV;
      engine[e].ctx := c;
    endif;
  endif;
end;

procedure discard(e: eng_t);
begin
  assert ctx[engine[e].ctx].claim = C_RUNNING "discard of a claim that is not running";
  ctx[engine[e].ctx].claim := C_ENDED;
  engine[e].phase := E_DRAIN;
  settle(e);
end;

-- Precise trap at commit, or an imprecise bus error when the response arrives.
procedure flush(c: ctx_t);
begin
  for p: pc_t do
    if ctx[c].insn[p].state != I_COMMITTED & ctx[c].insn[p].state != I_SQUASHED then
      ctx[c].insn[p].state := I_SQUASHED;
      undefine ctx[c].insn[p].late;
      if !ctx[c].insn[p].rbusy then undefine ctx[c].insn[p].frame; endif;
    endif;
  end;
  ctx[c].trap := false;
  for e: eng_t do
    if busy(e) & !discarded(e) & engine[e].ctx = c then
      discard(e);
    endif;
  end;
end;

procedure start_update(e: eng_t);
begin
  engine[e].phase := E_UPDATE;
  for u: upd_t do
    if !FIX_UPDATE_ORDER | u = 0 then engine[e].upd[u] := U_SENT; endif;
  end;
end;

-- After the last B: invalidate, completion.
procedure try_finish(e: eng_t);
var s: seq_t;
begin
  s := seq_of(engine[e].ctx);
  if engine[e].phase = E_UPDATE &
     (forall u: upd_t do engine[e].upd[u] = U_DONE end) &
     (forall l: line_t do engine[e].copy[l] = CP_DONE end) then
    if !FIX_HEAD_AT_FIRST_UPDATE then advance_head(); endif;
    inv_req[s] := true;
    if FIX_INVALIDATE_BEFORE_DONE then
      engine[e].phase := E_INV;
    else
      complete(e, false);
    endif;
  endif;
end;

procedure apply_update(e: eng_t; u: upd_t);
begin
  switch u
  case 0: count_mem[engine[e].g] := 1;
  case 1: entry_mem[seq_of(engine[e].ctx)] := engine[e].g;
  case 2: count_mem[engine[e].f] := engine[e].count - 1;
  endswitch;
end;

function all_done(): boolean;
begin
  return (forall c: ctx_t do
            (forall p: pc_t do
               (ctx[c].insn[p].state = I_COMMITTED | ctx[c].insn[p].state = I_SQUASHED) &
               !ctx[c].insn[p].rbusy
             end) & !ctx[c].line
          end) &
         (forall e: eng_t do !busy(e) end) &
         (forall s: seq_t do walk[s].state = W_IDLE & !inv_req[s] end);
end;

-- START
ruleset sc: scen_t do
startstate "reset"
begin
  scen := sc;
  for c: ctx_t do
    for p: pc_t do
      if prog_op(c, p) = OP_NONE then
        ctx[c].insn[p].state := I_COMMITTED;
      else
        ctx[c].insn[p].state := I_WAIT;
      endif;
      undefine ctx[c].insn[p].frame;
      undefine ctx[c].insn[p].late;
      ctx[c].insn[p].rbusy := false;
    end;
    ctx[c].trap := false;
    ctx[c].line := false;
    undefine ctx[c].lframe;
    ctx[c].claim := C_IDLE;
  end;
  for s: seq_t do
    undefine cache[s];
    cache[s].valid := false;
    undefine walk[s];
    walk[s].state := W_IDLE;
    inv_req[s] := false;
    entry_mem[s] := F_SHARED;
    stored[s] := false;
  end;
  for e: eng_t do idle_engine(e); end;
  count_mem[F_SHARED] := NSEQ;
  count_mem[F_SPARE] := 0;
  for l: line_t do
    data_mem[F_SHARED][l] := D_PREFIX;
    data_mem[F_SPARE][l] := D_JUNK;
  end;
  head := 0;
  tail := 1;
  error_left := AXI_ERRORS;
  counts_undefined := false;
end;
end;

-- GATHERS
ruleset c: ctx_t; p: pc_t do
rule "gather lookup"
  prog_op(c, p) = OP_GATHER & ctx[c].insn[p].state = I_WAIT & read_may_issue(c, p)
==>
var s: seq_t;
begin
  s := seq_of(c);
  if cache[s].valid then
    ctx[c].insn[p].state := I_ISSUED;
    ctx[c].insn[p].frame := cache[s].frame;
    ctx[c].insn[p].rbusy := true;
    if scen = 2 & c = 1 then ctx[c].insn[p].late := stored[s]; endif;
  else
    ctx[c].insn[p].state := I_PARKED;
    if walk[s].state = W_IDLE then
      walk[s].state := W_READ;
      walk[s].cancelled := false;
    endif;
  endif;
end;
end;

-- The memory reads the frame when it sends R. A burst of a context waits
-- for the store line of its context, as the scatter unit orders it.
ruleset c: ctx_t; p: pc_t; ok: boolean do
rule "gather R"
  ctx[c].insn[p].rbusy & !ctx[c].line &
  (ok | (error_left & ctx[c].insn[p].state = I_ISSUED))
==>
var fr: frame_t; s: seq_t; own: data_t;
begin
  assert ctx[c].insn[p].state = I_ISSUED | ctx[c].insn[p].state = I_SQUASHED "gather R in an unexpected state";
  fr := ctx[c].insn[p].frame;
  s := seq_of(c);
  ctx[c].insn[p].rbusy := false;
  undefine ctx[c].insn[p].frame;

  if ctx[c].insn[p].state = I_ISSUED & ok then
    assert !is_free(fr) "gather reads a free frame";
    for l: line_t do
      if l != 0 then
        assert data_mem[fr][l] = D_PREFIX "gather sees changed bytes";
      endif;
    end;
    if scen = 2 & c = 1 then
      -- stores of the other context are ordered only once written
      if ctx[c].insn[p].late then
        assert data_mem[fr][0] = store_data(s) "gather misses a written store of its sequence";
      else
        assert data_mem[fr][0] = D_PREFIX | data_mem[fr][0] = store_data(s)
          "gather sees a store of another sequence";
      endif;
    elsif older_store(c, p) then
      assert data_mem[fr][0] = store_data(s) "gather misses its own store";
    else
      assert data_mem[fr][0] = D_PREFIX "gather sees a younger or foreign store";
    endif;
    undefine ctx[c].insn[p].late;
    ctx[c].insn[p].state := I_DONE;
  elsif ctx[c].insn[p].state = I_ISSUED then
    error_left := false;
    flush(c);
  endif;
end;
end;

-- TRANSLATOR
ruleset s: seq_t do
rule "walk R"
  walk[s].state = W_READ
==>
begin
  walk[s].state := W_INSTALL;
  walk[s].frame := entry_mem[s];
end;

rule "walk install and done"
  walk[s].state = W_INSTALL
==>
begin
  if !walk[s].cancelled then
    cache[s].valid := true;
    cache[s].frame := walk[s].frame;
  endif;
  undefine walk[s];
  walk[s].state := W_IDLE;
  for c: ctx_t do
    if seq_of(c) = s then
      for p: pc_t do
        if ctx[c].insn[p].state = I_PARKED then ctx[c].insn[p].state := I_WAIT; endif;
      end;
    endif;
  end;
end;

rule "XLATE_INV"
  cache[s].valid | (walk[s].state != W_IDLE & !walk[s].cancelled)
==>
begin
  invalidate(s);
end;

rule "engine invalidate taken"
  inv_req[s]
==>
begin
  invalidate(s);
  inv_req[s] := false;
  for e: eng_t do
    if engine[e].phase = E_INV & seq_of(engine[e].ctx) = s then
      complete(e, false);
    elsif engine[e].phase = E_DRAIN_INV & seq_of(engine[e].ctx) = s then
      idle_engine(e);
    endif;
  end;
end;
end;

-- STORES
-- Software reads the entry back and stores into the frame it names. The read
-- is a load of the context, so it follows the issue rule of reads.
ruleset c: ctx_t; p: pc_t do
rule "entry read back"
  prog_op(c, p) = OP_STORE & ctx[c].insn[p].state = I_WAIT & read_may_issue(c, p)
==>
begin
  ctx[c].insn[p].frame := entry_mem[seq_of(c)];
  ctx[c].insn[p].state := I_DONE;
end;
end;

ruleset c: ctx_t do
rule "store B"
  ctx[c].line
==>
var fr: frame_t;
begin
  fr := ctx[c].lframe;
  assert count_mem[fr] <= 1 "store into a shared frame";
  assert !is_free(fr) "store into a free frame";
  data_mem[fr][0] := store_data(seq_of(c));
  stored[seq_of(c)] := true;
  ctx[c].line := false;
  undefine ctx[c].lframe;
end;
end;

-- COMMIT
ruleset c: ctx_t; p: pc_t do
rule "commit"
  committed_before(c, p) & ctx[c].insn[p].state = I_DONE
==>
begin
  if prog_op(c, p) = OP_CLAIM & ctx[c].trap then
    flush(c);
  else
    ctx[c].insn[p].state := I_COMMITTED;
    if prog_op(c, p) = OP_STORE then
      assert !ctx[c].line "store line busy at commit";
      ctx[c].line := true;
      ctx[c].lframe := ctx[c].insn[p].frame;
    endif;
    undefine ctx[c].insn[p].frame;
  endif;
end;
end;

-- CLAIM ENGINE
ruleset c: ctx_t; p: pc_t do
rule "claim start"
  prog_op(c, p) = OP_CLAIM & ctx[c].insn[p].state = I_WAIT & !busy(engine_of(c)) &
  (!FIX_FENCE_BEFORE_CLAIM |
   (committed_before(c, p) & !ctx[c].line & forall k: pc_t do !ctx[c].insn[k].rbusy end))
==>
var e: eng_t;
begin
  e := engine_of(c);
  assert ctx[c].claim = C_IDLE "claim started twice";
  ctx[c].claim := C_RUNNING;
  ctx[c].insn[p].state := I_ISSUED;
  engine[e].phase := E_ENTRY;
  engine[e].ctx := c;
  engine[e].pc := p;
  engine[e].rd := true;
end;
end;

-- Entry, count and ring reads, one at a time.
ruleset e: eng_t; ok: boolean do
rule "claim R"
  engine[e].rd & (ok | (error_left & engine[e].phase != E_DRAIN))
==>
var c: ctx_t;
begin
  assert engine[e].phase = E_ENTRY | engine[e].phase = E_COUNT |
         engine[e].phase = E_RING | engine[e].phase = E_DRAIN "claim R in an unexpected state";
  c := engine[e].ctx;
  engine[e].rd := false;
  if !ok then error_left := false; endif;

  switch engine[e].phase
  case E_DRAIN:
    settle(e);

  case E_ENTRY:
    if ok then
      engine[e].f := entry_mem[seq_of(c)];
      engine[e].phase := E_COUNT;
      engine[e].rd := true;
    else
      complete(e, true);   -- block-table fault
    endif;

  case E_COUNT:
    if ok then
      engine[e].count := count_mem[engine[e].f];
      if engine[e].count <= 1 then
        complete(e, false);
      elsif head = tail then
        complete(e, true);   -- no free frame
      else
        engine[e].phase := E_RING;
        engine[e].slot := head;
        engine[e].rd := true;
      endif;
    else
      flush(c);
    endif;

  case E_RING:
    if ok then
      engine[e].g := ring_word(engine[e].slot);
      engine[e].phase := E_COPY;
      for l: line_t do engine[e].copy[l] := CP_READ; end;
    else
      flush(c);
    endif;
    undefine engine[e].slot;
  endswitch;
end;
end;

-- R beats of different read IDs come in any order.
ruleset e: eng_t; l: line_t; ok: boolean do
rule "copy R"
  engine[e].copy[l] = CP_READ & (ok | (error_left & engine[e].phase != E_DRAIN))
==>
begin
  assert engine[e].phase = E_COPY | engine[e].phase = E_UPDATE |
         engine[e].phase = E_DRAIN "copy R in an unexpected state";
  if engine[e].phase = E_DRAIN then
    engine[e].copy[l] := CP_DONE;
    settle(e);
  elsif ok then
    engine[e].cdata[l] := data_mem[engine[e].f][l];
    engine[e].copy[l] := CP_WRITE;
  else
    error_left := false;
    engine[e].copy[l] := CP_DONE;
    flush(engine[e].ctx);
  endif;
end;
end;

-- The memory applies a write when it returns the B. After an error response
-- the copied line is undefined, and an update may or may not be written.
ruleset e: eng_t; l: line_t; ok: boolean do
rule "copy B"
  engine[e].copy[l] = CP_WRITE & (ok | error_left)
==>
begin
  assert engine[e].phase = E_COPY | engine[e].phase = E_UPDATE |
         engine[e].phase = E_DRAIN "copy B in an unexpected state";
  if ok then
    data_mem[engine[e].g][l] := engine[e].cdata[l];
  else
    error_left := false;
    data_mem[engine[e].g][l] := D_JUNK;
  endif;
  engine[e].copy[l] := CP_DONE;
  undefine engine[e].cdata[l];
  if engine[e].phase = E_DRAIN then
    settle(e);
  elsif !ok then
    flush(engine[e].ctx);
  else
    try_finish(e);
  endif;
end;
end;

ruleset e: eng_t do
rule "updates start"
  engine[e].phase = E_COPY &
  forall l: line_t do
    engine[e].copy[l] = CP_DONE | (!FIX_COPY_BEFORE_ENTRY & engine[e].copy[l] = CP_WRITE)
  end
==>
begin
  start_update(e);
end;
end;

ruleset e: eng_t; u: upd_t; ok: boolean; applied: boolean do
rule "update B"
  engine[e].upd[u] = U_SENT & (ok | error_left) & (!ok | applied)
==>
begin
  assert engine[e].phase = E_UPDATE | engine[e].phase = E_DRAIN "update B in an unexpected state";
  if applied then apply_update(e, u); endif;
  engine[e].upd[u] := U_DONE;
  if !ok then
    error_left := false;
    counts_undefined := true;
  endif;

  -- g leaves the ring whatever the response, also while draining.
  if FIX_HEAD_AT_FIRST_UPDATE & u = 0 then advance_head(); endif;

  if engine[e].phase = E_DRAIN then
    settle(e);
  elsif !ok then
    flush(engine[e].ctx);
  else
    if FIX_UPDATE_ORDER & u < NUPD - 1 then engine[e].upd[u + 1] := U_SENT; endif;
    try_finish(e);
  endif;
end;
end;

-- END OF RUN
rule "finished"
  all_done()
==>
begin
  for c: ctx_t do
    assert ctx[c].claim != C_RUNNING "claim neither completed nor discarded";
  end;
end;

-- PROPERTIES
invariant "a sequence sees only its own stores"
  forall s: seq_t do
    data_mem[entry_mem[s]][0] = (stored[s] ? store_data(s) : D_PREFIX) &
    forall l: line_t do l != 0 -> data_mem[entry_mem[s]][l] = D_PREFIX end
  end;

invariant "no frame has more mappings than its count"
  forall fr: frame_t do count_mem[fr] >= mappings(fr) end;

invariant "counts equal mappings between claims"
  (counts_undefined | exists e: eng_t do in_update(e) end) |
  forall fr: frame_t do count_mem[fr] = mappings(fr) end;

invariant "a free frame has no mapping and count 0"
  forall fr: frame_t do is_free(fr) -> (mappings(fr) = 0 & count_mem[fr] = 0) end;

invariant "a busy engine serves a running claim"
  forall e: eng_t do
    (busy(e) & !discarded(e)) ->
      (ctx[engine[e].ctx].claim = C_RUNNING & ctx[engine[e].ctx].insn[engine[e].pc].state = I_ISSUED)
  end;

liveness "every run can finish"
  all_done();

-- COVER POINTS
cover "second claim finds count 1"
  count_mem[F_SHARED] = 1 & exists c: ctx_t do ctx[c].claim = C_RUNNING end;

cover "no free frame"
  head = tail & count_mem[F_SHARED] = 2 & exists c: ctx_t do ctx[c].trap end;

cover "engine drains after a discard"
  engine[0].phase = E_DRAIN & outstanding(0);

cover "a discarded claim invalidates its sequence"
  engine[0].phase = E_DRAIN_INV;

cover "a discarded claim keeps g out of the ring"
  head = tail & count_mem[F_SPARE] = 1 & mappings(F_SPARE) = 0 & !busy(0);

cover "both sequences stored"
  stored[0] & stored[1];

cover "store into f after the other claim"
  stored[0] & stored[1] & entry_mem[0] = F_SHARED;

cover "walk of f cancelled"
  walk[0].state = W_INSTALL & walk[0].cancelled & walk[0].frame = F_SHARED;

cover "gather of the other context after the store"
  scen = 2 & ctx[1].insn[2].state = I_DONE & stored[0];
