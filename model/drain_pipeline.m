-- =============================================================================
-- drain_pipeline.m : trigger table and drain pipeline, crossing by crossing
-- =============================================================================
-- Left out: the periphery reset (slot_messages.m has it), ECR, event and bunch
-- counts, header flags, busy, hit and drop counts in the markers and column
-- masks. Each column holds one region of one entry, and its FIFO holds two
-- words, so the drain stalls while it is full. The builder raises the hit cap at
-- most once per event and the table sees it in the next crossing. The timeout is
-- two crossings and each slot keeps its own timer, since completions come one per
-- crossing and so time out in completion order.

const
  SLOTS:     2;
  COLS:      2;
  ENTRIES:   1;
  WINDOW:    2;
  TIMEOUT:   2;
  EOC_DEPTH: 2;
  TRIGGERS:  3;
  CLEARS:    1;
  MRESETS:   1;
  READS:     2;

type
  Tag:       0..SLOTS-1;
  Col:       0..COLS-1;
  Ent:       0..ENTRIES-1;
  Eid:       1..TRIGGERS;
  Pos:       0..SLOTS;
  SlotState: enum {FREE, PENDING, TAGGED, REQUESTED, READING, DROPPING};
  Op:        enum {OP_NONE, OP_DRAIN, OP_DROP_ONE, OP_DROP_ALL_BUT, OP_DROP_ALL};

  -- command of a crossing: none, trigger with frame tag, read request, clear
  Cmd:       0..2*SLOTS+1;

  Slot: record
    st:     SlotState;
    queued: boolean;
    e:      Eid;
    timer:  0..TIMEOUT;
    freep:  boolean;
  end;

  Stage: record
    v: boolean;
    t: Tag;
    e: Eid;
  end;

  Entry: record
    tagged: boolean;
    t:      Tag;
    e:      Eid;
  end;

  Word: record
    marker: boolean;
    t:      Tag;
    e:      Eid;
  end;

  Eoc: record
    n: 0..EOC_DEPTH;
    w: array[0..EOC_DEPTH-1] of Word;
  end;

  -- control word fields of the trigger table, e is the model's event identity
  Cw: record
    tb_v:  boolean;
    tb_t:  Tag;
    tb_e:  Eid;
    op:    Op;
    op_t:  Tag;
    op_e:  Eid;
  end;

var
  -- trigger table
  slot:      array[Tag] of Slot;
  auto:      boolean;
  tagcnt:    Tag;
  tb_open:   boolean;
  tb_t:      Tag;
  tb_e:      Eid;
  tb_off:    0..WINDOW-1;
  tb_last:   0..WINDOW-1;
  comp_a:    Stage;
  comp_b:    Stage;
  drop_a:    Stage;
  drop_b:    Stage;
  queue:     array[0..SLOTS-1] of Tag;
  qlen:      Pos;
  qstart:    Pos;
  qdrain:    Pos;
  dr_active: boolean;
  dr_tag:    Tag;
  dr_seen:   array[Col] of boolean;
  cap_pend:  boolean;
  cap_t:     Tag;
  cap_e:     Eid;
  dropq:     array[0..SLOTS-1] of Tag;
  dropn:     Pos;
  cw:        Cw;

  -- builder
  building:  boolean;
  closing:   boolean;
  capped:    boolean;
  bcol:      Col;
  btag:      Tag;
  beid:      Eid;

  -- matrix
  mrst:      boolean;
  mrst_len:  0..2;
  ent:       array[Col] of array[Ent] of Entry;
  col_act:   array[Col] of boolean;
  col_tag:   array[Col] of Tag;
  col_done:  array[Col] of boolean;
  eoc:       array[Col] of Eoc;

  -- request order and environment budget
  ghost:     array[0..SLOTS-1] of Eid;
  glen:      Pos;
  ntrig:     0..TRIGGERS;
  nclr:      0..CLEARS;
  nmrst:     0..MRESETS;

  -- inputs of the next crossing
  in_set:    boolean;
  in_cmd:    Cmd;
  in_inj:    boolean;
  in_w:      1..WINDOW;
  in_mr:     boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
procedure FreeSlot(t: Tag);
begin
  slot[t].st := FREE;
  undefine slot[t].queued;
  undefine slot[t].e;
  undefine slot[t].timer;
  slot[t].freep := false;
end;

procedure FreeEntry(c: Col; i: Ent);
begin
  ent[c][i].tagged := false;
  undefine ent[c][i].t;
  undefine ent[c][i].e;
end;

procedure ClearStage(var s: Stage);
begin
  s.v := false;
  undefine s.t;
  undefine s.e;
end;

procedure SetStage(var s: Stage; t: Tag; e: Eid);
begin
  s.v := true;
  s.t := t;
  s.e := e;
end;

procedure Enqueue(t: Tag);
begin
  queue[qlen] := t;
  qlen := qlen + 1;
  ghost[glen] := slot[t].e;
  glen := glen + 1;
end;

procedure ShutWindow();
begin
  tb_open := false;
  undefine tb_t;
  undefine tb_e;
  undefine tb_off;
  undefine tb_last;
end;

procedure NoDrain();
begin
  dr_active := false;
  undefine dr_tag;
  undefine dr_seen;
end;

procedure NoCap();
begin
  cap_pend := false;
  undefine cap_t;
  undefine cap_e;
end;

procedure Push(c: Col; marker: boolean; t: Tag; e: Eid);
begin
  if eoc[c].n = EOC_DEPTH then
    error "column FIFO overflow in the model";
  end;
  undefine eoc[c].w[eoc[c].n];
  eoc[c].w[eoc[c].n].marker := marker;
  if marker then
    eoc[c].w[eoc[c].n].t := t;
  else
    eoc[c].w[eoc[c].n].e := e;
  end;
  eoc[c].n := eoc[c].n + 1;
end;

function HitsOf(e: Eid): boolean;
begin
  return (exists c: Col do exists i: Ent do
            ent[c][i].tagged & ent[c][i].e = e end end)
       | (exists c: Col do exists j: 0..EOC_DEPTH-1 do
            j < eoc[c].n & !eoc[c].w[j].marker & eoc[c].w[j].e = e end end);
end;

function Quiet(): boolean;
begin
  return !tb_open & !comp_a.v & !comp_b.v & !drop_a.v & !drop_b.v
         & qlen = 0 & !dr_active & !cap_pend & dropn = 0 & !building & !mrst
         & cw.op = OP_NONE & !cw.tb_v
         & (forall t: Tag do slot[t].st = FREE end)
         & (forall c: Col do !col_act[c] & !col_done[c] & eoc[c].n = 0 end);
end;

-- -----------------------------------------------------------------------------
-- Matrix: evaluates the control word of the previous crossing
-- -----------------------------------------------------------------------------
procedure MatrixCrossing(hits: 0..3; var marker_now: array[Col] of boolean;
                         var staged: array[Col] of Eoc);
var placed: boolean;
    granted: array[Col] of boolean;
begin
  for c: Col do
    marker_now[c] := false;
    staged[c].n := 0;
    undefine staged[c].w;
    granted[c] := false;
  end;

  -- drain state from the word
  if cw.op = OP_DRAIN then
    for c: Col do
      if col_act[c] then
        error "drain while the column drains";
      end;
      col_act[c] := true;
      col_tag[c] := cw.op_t;
    end;
  end;

  -- one grant per column, or the end marker, held back by a full FIFO
  for c: Col do
    if col_act[c] & eoc[c].n < EOC_DEPTH then
      placed := false;
      for i: Ent do
        if !placed & ent[c][i].tagged & ent[c][i].t = col_tag[c] then
          placed := true;
          granted[c] := true;
          staged[c].w[staged[c].n].marker := false;
          staged[c].w[staged[c].n].e := ent[c][i].e;
          staged[c].n := staged[c].n + 1;
          FreeEntry(c, i);
        end;
      end;
      if !placed then
        staged[c].w[staged[c].n].marker := true;
        staged[c].w[staged[c].n].t := col_tag[c];
        staged[c].n := staged[c].n + 1;
        marker_now[c] := true;
        col_act[c] := false;
        undefine col_tag[c];
      end;
    end;
  end;

  -- tagging of the expiring hits
  if cw.tb_v then
    if exists c: Col do exists i: Ent do
         ent[c][i].tagged & ent[c][i].t = cw.tb_t & ent[c][i].e != cw.tb_e end end then
      error "tag-bus word meets an entry of an older event";
    end;
    if exists c: Col do col_act[c] & col_tag[c] = cw.tb_t end
       | (slot[cw.tb_t].st = READING & slot[cw.tb_t].e = cw.tb_e) then
      error "tag-bus word after the drain of its tag started";
    end;
    for c: Col do
      if (c = 0 & (hits = 1 | hits = 3)) | (c = 1 & (hits = 2 | hits = 3)) then
        placed := false;
        for i: Ent do
          if !placed & !ent[c][i].tagged then
            ent[c][i].tagged := true;
            ent[c][i].t := cw.tb_t;
            ent[c][i].e := cw.tb_e;
            placed := true;
          end;
        end;
      end;
    end;
  end;

  -- drops free tagged entries, also those tagged in this crossing
  for c: Col do
    for i: Ent do
      if ent[c][i].tagged then
        switch cw.op
        case OP_DROP_ONE:
          if ent[c][i].t = cw.op_t then
            if ent[c][i].e != cw.op_e then
              error "drop frees an entry of another event";
            end;
            FreeEntry(c, i);
          end;
        case OP_DROP_ALL_BUT:
          if ent[c][i].t != cw.op_t then
            if slot[ent[c][i].t].st = READING & slot[ent[c][i].t].e = ent[c][i].e then
              error "clear drops a hit of a started drain";
            end;
            FreeEntry(c, i);
          end;
        case OP_DROP_ALL:
          if slot[ent[c][i].t].st = READING & slot[ent[c][i].t].e = ent[c][i].e then
            error "clear drops a hit of a started drain";
          end;
          FreeEntry(c, i);
        else
        end;
      end;
    end;
  end;
end;

procedure MatrixReset();
begin
  for c: Col do
    for i: Ent do
      FreeEntry(c, i);
    end;
    col_act[c] := false;
    undefine col_tag[c];
    col_done[c] := false;
    eoc[c].n := 0;
    undefine eoc[c].w;
  end;
end;

-- -----------------------------------------------------------------------------
-- Trigger table: one crossing, in phase order
-- -----------------------------------------------------------------------------
procedure TableCrossing(cmd: Cmd; inj: boolean; w: 1..WINDOW);
var trig: boolean;
    ft: Tag;
    tag_ok: boolean;
    acc: boolean;
    at: Tag;
    ae: Eid;
    req: boolean;
    rt: Tag;
    req_ok: boolean;
    clr: boolean;
    to_fire: boolean;
    to_t: Tag;
    op_done: boolean;
    t: Tag;
    keep: array[0..SLOTS-1] of Eid;
    kn: Pos;
begin
  -- phase 0: frees of the previous crossing
  for s: Tag do
    if slot[s].freep then
      if slot[s].st != READING then
        error "event done for a slot that is not Reading";
      end;
      FreeSlot(s);
    end;
  end;

  -- phase 2: done collection
  for c: Col do
    if col_done[c] & !mrst then
      if !dr_active then
        error "done without a drain";
      end;
      if dr_seen[c] then
        error "second done for one drain";
      end;
      dr_seen[c] := true;
    end;
  end;
  if dr_active then
    if forall c: Col do dr_seen[c] end then
      if cap_pend then
        if cap_t = dr_tag then
          NoCap();
        end;
      end;
      NoDrain();
    end;
  end;

  -- phase 2: commands, the injection trigger loses against a command trigger
  trig := cmd >= 1 & cmd <= SLOTS;
  req := cmd > SLOTS & cmd <= 2 * SLOTS;
  clr := cmd = 2 * SLOTS + 1;
  acc := false;
  undefine at;
  undefine ae;
  if trig then
    ft := cmd - 1;
    at := ft;
  elsif inj then
    trig := true;
    at := tagcnt;
  end;
  if req then
    rt := cmd - SLOTS - 1;
  else
    undefine rt;
  end;

  -- phase 3: lookups against the table as it stands
  req_ok := false;
  if req then
    req_ok := (slot[rt].st = PENDING | slot[rt].st = TAGGED) & !slot[rt].queued;
  end;
  to_fire := false;
  undefine to_t;
  for s: Tag do
    if slot[s].st = TAGGED & !slot[s].queued & slot[s].timer = TIMEOUT then
      if !(req_ok & rt = s) then
        to_fire := true;
        to_t := s;
      end;
    end;
  end;

  -- phase 4: slot updates
  for s: Tag do
    if slot[s].st = TAGGED & !slot[s].queued & slot[s].timer < TIMEOUT then
      slot[s].timer := slot[s].timer + 1;
    end;
  end;

  -- the completion due now leaves the last stage before a take-over refills it
  if comp_b.v then
    if slot[comp_b.t].e != comp_b.e
       | (slot[comp_b.t].st != PENDING & slot[comp_b.t].st != READING) then
      error "window completes for a slot that is not Pending";
    end;
    -- a slot whose drain was written in the last crossing is Reading already
    if slot[comp_b.t].st = PENDING then
      if slot[comp_b.t].queued then
        slot[comp_b.t].st := REQUESTED;
      else
        slot[comp_b.t].st := TAGGED;
        slot[comp_b.t].timer := 0;
      end;
    end;
  end;
  comp_b := comp_a;
  ClearStage(comp_a);

  if trig then
    ntrig := ntrig + 1;
    ae := ntrig;
    tagcnt := (at + 1) % SLOTS;
    if tb_open then
      -- the older window ends, its last word was written in the last crossing
      SetStage(comp_b, tb_t, tb_e);
      ShutWindow();
    end;
    if slot[at].st = FREE then
      acc := true;
      slot[at].st := PENDING;
      slot[at].e := ae;
      slot[at].queued := auto;
      slot[at].freep := false;
      undefine slot[at].timer;
      if auto then
        Enqueue(at);
      end;
      tb_open := true;
      tb_t := at;
      tb_e := ae;
      tb_off := 0;
      tb_last := w - 1;
    end;
  end;

  if req_ok then
    slot[rt].queued := true;
    if slot[rt].st = TAGGED then
      slot[rt].st := REQUESTED;
      undefine slot[rt].timer;
    end;
    Enqueue(rt);
  end;

  if to_fire then
    slot[to_t].st := DROPPING;
    undefine slot[to_t].timer;
    dropq[dropn] := to_t;
    dropn := dropn + 1;
  end;

  if drop_b.v then
    if slot[drop_b.t].st != DROPPING | slot[drop_b.t].e != drop_b.e then
      error "drop completes for a slot that is not Dropping";
    end;
    if HitsOf(drop_b.e) then
      error "slot freed with entries left in the matrix";
    end;
    FreeSlot(drop_b.t);
  end;
  drop_b := drop_a;
  ClearStage(drop_a);

  if clr then
    nclr := nclr + 1;
    ShutWindow();
    ClearStage(comp_a);
    ClearStage(comp_b);
    for s: Tag do
      if slot[s].st = PENDING | slot[s].st = TAGGED | slot[s].st = REQUESTED then
        FreeSlot(s);
      end;
    end;
    for i := 0 to SLOTS - 1 do
      if i >= qstart then
        undefine queue[i];
      end;
    end;
    qlen := qstart;
    undefine keep;
    kn := 0;
    for i := 0 to SLOTS - 1 do
      if i < glen then
        if exists s: Tag do slot[s].st != FREE & slot[s].e = ghost[i] end then
          keep[kn] := ghost[i];
          kn := kn + 1;
        end;
      end;
    end;
    ghost := keep;
    glen := kn;
  end;

  -- matrix reset: close the event being built and repeat every started drain
  if mrst then
    NoDrain();
    NoCap();
    if building then
      closing := true;
      qdrain := 1;
    else
      qdrain := 0;
    end;
  end;

  -- phase 7: one tag operation, drops before the drain
  cw.op := OP_NONE;
  undefine cw.op_t;
  undefine cw.op_e;
  op_done := false;
  if clr then
    if dr_active then
      cw.op := OP_DROP_ALL_BUT;
      cw.op_t := dr_tag;
    else
      cw.op := OP_DROP_ALL;
    end;
    op_done := true;
  end;
  if !op_done & cap_pend then
    cw.op := OP_DROP_ONE;
    cw.op_t := cap_t;
    cw.op_e := cap_e;
    NoCap();
    op_done := true;
  end;
  if !op_done & dropn > 0 then
    t := dropq[0];
    cw.op := OP_DROP_ONE;
    cw.op_t := t;
    cw.op_e := slot[t].e;
    SetStage(drop_a, t, slot[t].e);
    for i := 0 to SLOTS - 2 do
      if i + 1 < dropn then
        dropq[i] := dropq[i + 1];
      end;
    end;
    undefine dropq[dropn - 1];
    dropn := dropn - 1;
    op_done := true;
  end;

  -- a queued slot whose last tag-bus word the regions evaluate now may drain
  if !op_done & !dr_active & !mrst & qdrain < qlen then
    t := queue[qdrain];
    if qdrain < qstart | slot[t].st = REQUESTED
       | (slot[t].st = PENDING & comp_b.v & comp_b.t = t & comp_b.e = slot[t].e) then
      if qdrain = qstart then
        slot[t].st := READING;
        qstart := qstart + 1;
      end;
      qdrain := qdrain + 1;
      dr_active := true;
      dr_tag := t;
      for c: Col do
        dr_seen[c] := false;
      end;
      cw.op := OP_DRAIN;
      cw.op_t := t;
    end;
  end;

  -- phase 7: tag-bus word
  cw.tb_v := false;
  undefine cw.tb_t;
  undefine cw.tb_e;
  if tb_open then
    cw.tb_v := true;
    cw.tb_t := tb_t;
    cw.tb_e := tb_e;
    if tb_off = tb_last then
      SetStage(comp_a, tb_t, tb_e);
      ShutWindow();
    else
      tb_off := tb_off + 1;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Builder: reads words visible from the start of the crossing
-- -----------------------------------------------------------------------------
procedure BuilderCrossing(reads: 0..READS; cap: boolean);
var w: Word;
    left: 0..READS;
begin
  if !building & !mrst & qlen > 0 then
    if slot[queue[0]].st = READING then
      if glen = 0 then
        error "event emitted that was never requested";
      end;
      if ghost[0] != slot[queue[0]].e then
        error "event emitted out of request order";
      end;
      building := true;
      closing := false;
      capped := false;
      bcol := 0;
      btag := queue[0];
      beid := slot[btag].e;
    end;
  end;

  left := reads;
  while building & !closing & left > 0 & eoc[bcol].n > 0 do
    left := left - 1;
    w := eoc[bcol].w[0];
    for j := 0 to EOC_DEPTH - 2 do
      eoc[bcol].w[j] := eoc[bcol].w[j + 1];
    end;
    undefine eoc[bcol].w[EOC_DEPTH - 1];
    eoc[bcol].n := eoc[bcol].n - 1;
    if w.marker then
      if w.t != btag then
        error "end marker of another tag";
      end;
      if bcol = COLS - 1 then
        closing := true;
      else
        bcol := bcol + 1;
      end;
    else
      if w.e != beid then
        error "hit of another event";
      end;
    end;
  end;

  if building & !closing & cap & !capped then
    capped := true;
    if dr_active then
      if dr_tag = btag then
        cap_pend := true;
        cap_t := btag;
        cap_e := beid;
      end;
    end;
  end;

  -- trailer: the slot is freed in the next crossing
  if building & closing then
    if !mrst & HitsOf(beid) & bcol = COLS - 1 & !capped then
      error "event done with hits left behind";
    end;
    slot[btag].freep := true;
    for i := 0 to SLOTS - 2 do
      if i + 1 < qlen then
        queue[i] := queue[i + 1];
        ghost[i] := ghost[i + 1];
      end;
    end;
    undefine queue[qlen - 1];
    undefine ghost[qlen - 1];
    qlen := qlen - 1;
    glen := glen - 1;
    qstart := qstart - 1;
    qdrain := qdrain - 1;
    building := false;
    closing := false;
    undefine capped;
    undefine bcol;
    undefine btag;
    undefine beid;
  end;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
ruleset mode: boolean do
  startstate "start"
  begin
    for t: Tag do
      FreeSlot(t);
    end;
    auto := mode;
    tagcnt := 0;
    ShutWindow();
    ClearStage(comp_a);
    ClearStage(comp_b);
    ClearStage(drop_a);
    ClearStage(drop_b);
    undefine queue;
    qlen := 0;
    qstart := 0;
    qdrain := 0;
    NoDrain();
    NoCap();
    undefine dropq;
    dropn := 0;
    cw.tb_v := false;
    undefine cw.tb_t;
    undefine cw.tb_e;
    cw.op := OP_NONE;
    undefine cw.op_t;
    undefine cw.op_e;
    building := false;
    closing := false;
    undefine capped;
    undefine bcol;
    undefine btag;
    undefine beid;
    mrst := false;
    mrst_len := 0;
    MatrixReset();
    undefine ghost;
    glen := 0;
    ntrig := 0;
    nclr := 0;
    nmrst := 0;
    in_set := false;
    undefine in_cmd;
    undefine in_inj;
    undefine in_w;
    undefine in_mr;
  end;
end;

-- -----------------------------------------------------------------------------
-- One crossing
-- -----------------------------------------------------------------------------
rule "environment stops"
  !in_set & (ntrig < TRIGGERS | nclr < CLEARS | (nmrst < MRESETS & !mrst))
==>
begin
  ntrig := TRIGGERS;
  nclr := CLEARS;
  if !mrst then
    nmrst := MRESETS;
  end;
end;

-- The inputs of a crossing are chosen first, to keep the rule count down.
ruleset cmd: Cmd; inj: boolean; w: 1..WINDOW; mr: boolean do
  rule "crossing inputs"
    !in_set
    & (cmd >= 1 & cmd <= SLOTS -> ntrig < TRIGGERS)
    & (inj -> ntrig < TRIGGERS & !(cmd >= 1 & cmd <= SLOTS))
    & (cmd = 2 * SLOTS + 1 -> nclr < CLEARS)
    & (w > 1 -> ((cmd >= 1 & cmd <= SLOTS) | inj))
    & (mr -> (mrst | nmrst < MRESETS))
    & (!mr -> (!mrst | mrst_len = 2))
  ==>
  begin
    in_set := true;
    in_cmd := cmd;
    in_inj := inj;
    in_w := w;
    in_mr := mr;
  end;
end;

ruleset hits: 0..3; reads: 0..READS; cap: boolean do
  rule "crossing"
    in_set
    & (hits > 0 -> cw.tb_v)
    & (reads > 0 -> building)
    & (cap -> building & !capped)
  ==>
  var marker_now: array[Col] of boolean;
      staged: array[Col] of Eoc;
  begin
    -- matrix reset level of this crossing, two crossings at least
    if in_mr & !mrst then
      nmrst := nmrst + 1;
      mrst_len := 1;
    elsif in_mr & mrst_len < 2 then
      mrst_len := mrst_len + 1;
    elsif !in_mr then
      mrst_len := 0;
    end;
    mrst := in_mr;

    -- matrix of this crossing, its writes are seen from the next crossing
    if mrst then
      MatrixReset();
      undefine marker_now;
      undefine staged;
    else
      MatrixCrossing(hits, marker_now, staged);
    end;

    TableCrossing(in_cmd, in_inj, in_w);
    BuilderCrossing(reads, cap);

    for c: Col do
      if mrst then
        col_done[c] := false;
      else
        col_done[c] := marker_now[c];
        for j := 0 to EOC_DEPTH - 1 do
          if j < staged[c].n then
            Push(c, staged[c].w[j].marker, staged[c].w[j].t, staged[c].w[j].e);
          end;
        end;
      end;
    end;

    in_set := false;
    undefine in_cmd;
    undefine in_inj;
    undefine in_w;
    undefine in_mr;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "queue follows request order"
  qlen = glen
  & (forall i: 0..SLOTS-1 do i < qlen -> slot[queue[i]].st != FREE
       & slot[queue[i]].e = ghost[i] end)
  & qdrain <= qstart & qstart <= qlen;

invariant "no entry holds the tag of a Free slot"
  forall c: Col do forall i: Ent do
    ent[c][i].tagged ->
      (slot[ent[c][i].t].st != FREE & slot[ent[c][i].t].e = ent[c][i].e)
      | cw.op = OP_DROP_ALL
      | (cw.op = OP_DROP_ALL_BUT & cw.op_t != ent[c][i].t)
      | (cw.op = OP_DROP_ONE & cw.op_t = ent[c][i].t)
  end end;

invariant "a drain only for a Reading slot"
  dr_active -> slot[dr_tag].st = READING;

liveness "readout drains"
  Quiet();
