-- SWITCHES
-- Each FIX constant set to false removes one same-cycle rule and must give a counterexample.
const
  FIX_GRANT_CMT_BYPASS : true;   -- a burst granted in its commit cycle gets the committed bit
  FIX_FLUSH_SEES_CMT   : true;   -- a commit and a flush of one context in one cycle: commit first
  FIX_QUEUED_ZERO      : true;   -- a flush zeroes the queued count of squashed registers

-- SIZES
const
  NCTX  : 2;
  NTAG  : 2;
  NBEAT : 2;   -- beats of a burst
  NROB  : 3;
  NPREG : 5;
  NSQ   : 2;   -- scheduler queue
  NGID  : 5;   -- checker identities of gathers
  NRUN  : 3;   -- gathers dispatched in one run

type
  ctx_t   : 0..NCTX-1;
  ctx_opt : 0..NCTX;      -- NCTX: none
  tag_t   : 0..NTAG-1;
  tag_opt : 0..NTAG;      -- NTAG: none
  beat_t  : 0..NBEAT-1;
  rob_t   : 0..NROB-1;
  robn_t  : 0..NROB;
  preg_t  : 0..NPREG-1;
  sq_t    : 0..NSQ-1;
  sqn_t   : 0..NSQ;
  gid_t   : 0..NGID-1;
  cnt_t   : 0..1;
  out_t   : 0..NBEAT;
  run_t   : 0..NRUN;

  gstate_t : enum { G_FREE, G_LIVE, G_COMMITTED, G_SQUASHED };

  burst_t : record
    ctx       : ctx_t;
    rob       : rob_t;
    committed : boolean;
    preg      : preg_t;
    gid       : gid_t;   -- checker only
  end;

  tag_entry_t : record
    busy      : boolean;
    ctx       : ctx_t;
    rob       : rob_t;
    committed : boolean;
    discard   : boolean;
    preg      : preg_t;
    gid       : gid_t;
    arrived   : array [beat_t] of boolean;
    done      : array [beat_t] of boolean;   -- read out of the slot or dropped
  end;

  stage_t : record
    valid : boolean;
    preg  : preg_t;
    gid   : gid_t;
    last  : boolean;
  end;

  preg_entry_t : record
    free     : boolean;
    to_free  : boolean;
    queued   : cnt_t;
    inflight : cnt_t;
    outstand : out_t;    -- beats not yet in the slot, for the scoreboard pulse
    ready    : boolean;
    owned    : boolean;
    owner    : gid_t;
  end;

  rob_entry_t : record
    pdst : preg_t;
    pold : preg_t;
    gid  : gid_t;
  end;

  ghost_t : record
    state   : gstate_t;
    written : out_t;
  end;

var
  order    : array [ctx_t] of array [rob_t] of rob_t;   -- ROB entries of a context, oldest first
  count    : array [ctx_t] of robn_t;
  robe     : array [rob_t] of rob_entry_t;
  rob_used : array [rob_t] of boolean;
  map      : array [ctx_t] of preg_t;
  cmap     : array [ctx_t] of preg_t;
  preg     : array [preg_t] of preg_entry_t;
  sq       : array [sq_t] of burst_t;
  sqn      : sqn_t;
  tag      : array [tag_t] of tag_entry_t;
  fab_left : array [tag_t] of out_t;   -- beats the memory still owes
  stage2   : stage_t;
  ghost    : array [gid_t] of ghost_t;
  budget   : run_t;

-- HELPERS
function lowest_free_tag(): tag_opt;
begin
  for t: tag_t do if !tag[t].busy then return t; endif; end;
  return NTAG;
end;

function lowest_free_rob(): robn_t;
begin
  for e: rob_t do if !rob_used[e] then return e; endif; end;
  return NROB;
end;

function lowest_free_preg(): preg_t;
begin
  for p: preg_t do if preg[p].free then return p; endif; end;
  error "no free register";
end;

function any_free_preg(): boolean;
begin
  return exists p: preg_t do preg[p].free end;
end;

function free_gid(): gid_t;
begin
  for g: gid_t do if ghost[g].state = G_FREE then return g; endif; end;
  error "no free checker identity";
end;

function any_free_gid(): boolean;
begin
  return exists g: gid_t do ghost[g].state = G_FREE end;
end;

-- Checker view: a beat of register p that has not been written or dropped.
function truly_pending(p: preg_t): boolean;
begin
  return (exists i: sq_t do i < sqn & sq[i].preg = p end) |
         (exists t: tag_t do tag[t].busy & !tag[t].discard & tag[t].preg = p end) |
         (stage2.valid & stage2.preg = p);
end;

function gid_referenced(g: gid_t): boolean;
begin
  return (exists i: sq_t do i < sqn & sq[i].gid = g end) |
         (exists t: tag_t do tag[t].busy & tag[t].gid = g end) |
         (stage2.valid & stage2.gid = g) |
         (exists c: ctx_t do exists k: rob_t do k < count[c] & robe[order[c][k]].gid = g end end);
end;

procedure drop_beat(g: gid_t);
begin
  assert ghost[g].state != G_COMMITTED "beat of a committed gather dropped";
end;

function quiet(): boolean;
begin
  return sqn = 0 & !stage2.valid &
         (forall t: tag_t do !tag[t].busy & fab_left[t] = 0 end) &
         (forall p: preg_t do !preg[p].to_free end);
end;

-- START
startstate "reset"
begin
  for c: ctx_t do
    count[c] := 0;
    for k: rob_t do undefine order[c][k]; end;
    map[c] := c;
    cmap[c] := c;
  end;
  for e: rob_t do
    rob_used[e] := false;
    undefine robe[e];
  end;
  for p: preg_t do
    preg[p].free := (p >= NCTX);
    preg[p].to_free := false;
    preg[p].queued := 0;
    preg[p].inflight := 0;
    preg[p].outstand := 0;
    preg[p].ready := true;
    preg[p].owned := false;
    undefine preg[p].owner;
  end;
  for i: sq_t do undefine sq[i]; end;
  sqn := 0;
  for t: tag_t do
    undefine tag[t];
    tag[t].busy := false;
    fab_left[t] := 0;
  end;
  undefine stage2;
  stage2.valid := false;
  budget := NRUN;
  for g: gid_t do
    ghost[g].state := G_FREE;
    ghost[g].written := 0;
  end;
end;

-- ONE CLOCK CYCLE
-- d: context that dispatches a gather, cm: context that commits its oldest gather,
-- fl: context flushed, gr: the scheduler grants its head burst, rb: tag of the R beat.
ruleset d: ctx_opt; cm: ctx_opt; fl: ctx_opt; gr: boolean; rb: tag_opt do
rule "cycle"
  (d = NCTX | (d != fl & budget > 0 & lowest_free_rob() != NROB & any_free_preg() & any_free_gid() & sqn < NSQ)) &
  (cm = NCTX | count[cm] > 0) &
  (!gr | (sqn > 0 & lowest_free_tag() != NTAG)) &
  (rb = NTAG | fab_left[rb] > 0)
==>
var
  cmt_rob   : rob_t;
  cmt_gid   : gid_t;
  squashed  : array [rob_t] of boolean;
  sq_gone   : array [sq_t] of boolean;
  granted   : boolean;
  gtag      : tag_t;
  head      : burst_t;
  slot_tag  : tag_opt;
  slot_beat : beat_t;
  next_st2  : stage_t;
  freeing   : array [preg_t] of boolean;
  b         : beat_t;
  k         : sqn_t;
  e_new     : rob_t;
  p_new     : preg_t;
  g_new     : gid_t;
  p         : preg_t;
  newq      : array [sq_t] of burst_t;
  j         : sqn_t;
begin
  -- pool entries are taken from the state at the start of the cycle
  if d != NCTX then
    e_new := lowest_free_rob();
    p_new := lowest_free_preg();
    g_new := free_gid();
  endif;

  -- the scheduler's head burst as it stood at the start of the cycle
  if sqn > 0 then head := sq[0]; endif;

  -- registers that leave the free list at the end of this cycle
  for r: preg_t do
    freeing[r] := preg[r].to_free & preg[r].queued = 0 & preg[r].inflight = 0;
  end;

  -- commit of the oldest gather of cm
  if cm != NCTX then
    cmt_rob := order[cm][0];
    cmt_gid := robe[cmt_rob].gid;
    ghost[cmt_gid].state := G_COMMITTED;
  endif;

  -- entries squashed by the flush
  for r: rob_t do squashed[r] := false; end;
  if fl != NCTX then
    for i: rob_t do
      if i < count[fl] then
        if !(FIX_FLUSH_SEES_CMT & cm = fl & i = 0) then
          squashed[order[fl][i]] := true;
        endif;
        if !(cm = fl & i = 0) then
          ghost[robe[order[fl][i]].gid].state := G_SQUASHED;
        endif;
      endif;
    end;
  endif;

  -- scheduler queue: commit marks, flush removal
  for i: sq_t do
    sq_gone[i] := false;
    if i < sqn then
      if cm != NCTX then
        if sq[i].ctx = cm & sq[i].rob = cmt_rob then sq[i].committed := true; endif;
      endif;
      if fl != NCTX then
        if sq[i].ctx = fl &
           ((FIX_FLUSH_SEES_CMT & !sq[i].committed) | (!FIX_FLUSH_SEES_CMT & squashed[sq[i].rob])) then
          sq_gone[i] := true;
          drop_beat(sq[i].gid);
          drop_beat(sq[i].gid);
          if FIX_QUEUED_ZERO then preg[sq[i].preg].queued := 0; endif;
          preg[sq[i].preg].outstand := 0;
        endif;
      endif;
    endif;
  end;

  -- grant of the head burst, unless this cycle's flush removes it
  granted := gr & !sq_gone[0];
  if granted then
    gtag := lowest_free_tag();
    assert fab_left[gtag] = 0 "ARID reused while beats are outstanding";
  endif;

  -- tags: commit marks and discard
  for t: tag_t do
    if tag[t].busy then
      if cm != NCTX then
        if tag[t].ctx = cm & tag[t].rob = cmt_rob then tag[t].committed := true; endif;
      endif;
      if fl != NCTX then
        if tag[t].ctx = fl & !tag[t].discard &
           ((FIX_FLUSH_SEES_CMT & !tag[t].committed) | (!FIX_FLUSH_SEES_CMT & squashed[tag[t].rob])) then
          tag[t].discard := true;
          for i: beat_t do
            if !tag[t].done[i] then
              drop_beat(tag[t].gid);
            endif;
          end;
        endif;
      endif;
    endif;
  end;

  -- R beat into its slot
  if rb != NTAG then
    b := NBEAT - fab_left[rb];
    fab_left[rb] := fab_left[rb] - 1;
    assert tag[rb].busy "R beat for a free tag";
    assert !tag[rb].arrived[b] "R beat for a filled slot";
    tag[rb].arrived[b] := true;
    if tag[rb].discard then
      tag[rb].done[b] := true;
    else
      p := tag[rb].preg;
      preg[p].outstand := preg[p].outstand - 1;
      if preg[p].outstand = 0 & preg[p].queued = 0 then
        preg[p].ready := true;
      endif;
    endif;
  endif;

  -- drain stage 2: register-file write of last cycle's slot read
  if stage2.valid then
    p := stage2.preg;
    assert !preg[p].free & preg[p].owned & preg[p].owner = stage2.gid "drain into a register of another gather";
    assert ghost[stage2.gid].state != G_SQUASHED | preg[p].inflight > 0 "squashed gather written after release";
    ghost[stage2.gid].written := ghost[stage2.gid].written + 1;
    if stage2.last then
      preg[p].inflight := preg[p].inflight - 1;
    endif;
  endif;

  -- drain stage 1: read one arrived beat out of its slot, lowest tag first
  slot_tag := NTAG;
  for t: tag_t do
    for i: beat_t do
      if slot_tag = NTAG & tag[t].busy & tag[t].arrived[i] & !tag[t].done[i] & !(rb = t & b = i) then
        slot_tag := t;
        slot_beat := i;
      endif;
    end;
  end;
  undefine next_st2;
  next_st2.valid := false;
  if slot_tag != NTAG then
    tag[slot_tag].done[slot_beat] := true;
    if !tag[slot_tag].discard then
      next_st2.valid := true;
      next_st2.preg := tag[slot_tag].preg;
      next_st2.gid := tag[slot_tag].gid;
      next_st2.last := forall i: beat_t do tag[slot_tag].done[i] end;
    endif;
  endif;

  -- tags whose beats are all read out or dropped are freed
  for t: tag_t do
    if tag[t].busy & (forall i: beat_t do tag[t].done[i] end) then
      if tag[t].discard then
        preg[tag[t].preg].inflight := preg[tag[t].preg].inflight - 1;
      endif;
      undefine tag[t];
      tag[t].busy := false;
    endif;
  end;

  -- new tag from the grant
  if granted then
    tag[gtag].busy := true;
    tag[gtag].ctx := head.ctx;
    tag[gtag].rob := head.rob;
    tag[gtag].committed := head.committed;
    if FIX_GRANT_CMT_BYPASS & cm != NCTX then
      if head.ctx = cm & head.rob = cmt_rob then tag[gtag].committed := true; endif;
    endif;
    tag[gtag].discard := false;
    tag[gtag].preg := head.preg;
    tag[gtag].gid := head.gid;
    for i: beat_t do
      tag[gtag].arrived[i] := false;
      tag[gtag].done[i] := false;
    end;
    fab_left[gtag] := NBEAT;
    preg[head.preg].queued := preg[head.preg].queued - 1;
    preg[head.preg].inflight := preg[head.preg].inflight + 1;
  endif;

  -- scheduler queue compaction and the new burst
  j := 0;
  for i: sq_t do undefine newq[i]; end;
  for i: sq_t do
    if i < sqn & !sq_gone[i] & !(granted & i = 0) then
      newq[j] := sq[i];
      j := j + 1;
    endif;
  end;

  stage2 := next_st2;

  -- reorder buffer and rename: commit, flush, dispatch
  if cm != NCTX then
    cmap[cm] := robe[cmt_rob].pdst;
    preg[robe[cmt_rob].pold].to_free := true;
    rob_used[cmt_rob] := false;
    for i: rob_t do
      if i + 1 < count[cm] then order[cm][i] := order[cm][i + 1]; endif;
    end;
    undefine order[cm][count[cm] - 1];
    count[cm] := count[cm] - 1;
    undefine robe[cmt_rob];
  endif;
  if fl != NCTX then
    for r: rob_t do
      if squashed[r] & rob_used[r] then
        preg[robe[r].pdst].to_free := true;
        rob_used[r] := false;
        undefine robe[r];
      endif;
    end;
    for i: rob_t do undefine order[fl][i]; end;
    count[fl] := 0;
    map[fl] := cmap[fl];
  endif;

  -- registers released this cycle
  for r: preg_t do
    if freeing[r] then
      assert !truly_pending(r) "register freed with a beat still to write";
      preg[r].free := true;
      preg[r].to_free := false;
      preg[r].owned := false;
      undefine preg[r].owner;
    endif;
  end;

  if d != NCTX then
    assert preg[p_new].queued = 0 & preg[p_new].inflight = 0 "allocated register still counted";
    budget := budget - 1;
    rob_used[e_new] := true;
    robe[e_new].pdst := p_new;
    robe[e_new].pold := map[d];
    robe[e_new].gid := g_new;
    order[d][count[d]] := e_new;
    count[d] := count[d] + 1;
    map[d] := p_new;
    preg[p_new].free := false;
    preg[p_new].owned := true;
    preg[p_new].owner := g_new;
    preg[p_new].queued := 1;
    preg[p_new].outstand := NBEAT;
    preg[p_new].ready := false;
    ghost[g_new].state := G_LIVE;
    ghost[g_new].written := 0;
    newq[j].ctx := d;
    newq[j].rob := e_new;
    newq[j].committed := false;
    newq[j].preg := p_new;
    newq[j].gid := g_new;
    j := j + 1;
  endif;
  sq := newq;
  sqn := j;

  -- checker identities with nothing left
  for x: gid_t do
    if ghost[x].state = G_COMMITTED | ghost[x].state = G_SQUASHED then
      if !gid_referenced(x) then
        if ghost[x].state = G_COMMITTED then
          assert ghost[x].written = NBEAT "committed gather not written exactly once per beat";
        endif;
        ghost[x].state := G_FREE;
        ghost[x].written := 0;
      endif;
    endif;
  end;
end;
end;

-- PROPERTIES
invariant "pending bit covers every beat still to write"
  forall p: preg_t do truly_pending(p) -> (preg[p].queued > 0 | preg[p].inflight > 0) end;

invariant "a free register has no burst"
  forall p: preg_t do preg[p].free -> !truly_pending(p) end;

invariant "scoreboard pulse only when every beat is in its slot"
  forall p: preg_t do
    (preg[p].ready & !preg[p].free) ->
      !((exists i: sq_t do i < sqn & sq[i].preg = p end) |
        (exists t: tag_t do tag[t].busy & !tag[t].discard & tag[t].preg = p &
                            exists i: beat_t do !tag[t].arrived[i] end end))
  end;

invariant "a tag has one owner"
  forall t: tag_t do
    forall u: tag_t do
      (t != u & tag[t].busy & tag[u].busy) -> tag[t].gid != tag[u].gid
    end
  end;

invariant "committed bit matches the gather"
  (forall i: sq_t do i < sqn -> (sq[i].committed = (ghost[sq[i].gid].state = G_COMMITTED)) end) &
  (forall t: tag_t do (tag[t].busy & !tag[t].discard) -> (tag[t].committed = (ghost[tag[t].gid].state = G_COMMITTED)) end);

liveness "the pipeline can always drain"
  quiet();
