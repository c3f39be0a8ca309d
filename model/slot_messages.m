-- =============================================================================
-- slot_messages.m : trigger table slot protocol as messages
-- =============================================================================
-- Left out: crossing timing and the one operation per crossing (drain_pipeline.m
-- has them), the tag check arithmetic, event and bunch counts, header flags, busy,
-- hit counts, injection collisions and untagged hits. Any Tagged unqueued slot may
-- time out, so the completion order of the timeout is not modelled. Each column
-- holds one region, and a column's done reaches the table with its end marker.
-- The control word pipeline is shorter than the shortest matrix reset, so the
-- words in flight when it starts are discarded while the table's own window and
-- drop timers run on.

const
  SLOTS:     2;
  COLS:      2;
  ENTRIES:   2;
  WINDOW:    2;
  CHAN:      3;
  EOC_DEPTH: 2;
  TRIGGERS:  3;
  CLEARS:    1;
  MRESETS:   1;
  PRESETS:   1;

type
  Tag:       0..SLOTS-1;
  Col:       0..COLS-1;
  Ent:       0..ENTRIES-1;
  Eid:       1..TRIGGERS;
  Pos:       0..SLOTS;
  SlotState: enum {FREE, PENDING, TAGGED, REQUESTED, READING, DROPPING};

  -- WEND and DROP_TIMER only run the table's timers
  Kind:      enum {TB, WEND, DRAIN, DROP_ONE, DROP_TIMER, DROP_ALL_BUT, DROP_ALL};

  -- last marks the last tag-bus word of a window and a timeout drop
  Msg: record
    k:    Kind;
    t:    Tag;
    e:    Eid;
    last: boolean;
  end;

  Slot: record
    st:     SlotState;
    queued: boolean;
    e:      Eid;
    mreset: boolean;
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

var
  -- trigger table
  slot:       array[Tag] of Slot;
  auto:       boolean;
  win_open:   boolean;
  win_tag:    Tag;
  win_e:      Eid;
  win_left:   0..WINDOW-1;
  queue:      array[0..SLOTS-1] of Tag;
  qlen:       Pos;
  qstart:     Pos;
  qdrain:     Pos;
  dr_active:  boolean;
  dr_tag:     Tag;
  dr_done:    array[Col] of boolean;
  cap_pend:   boolean;
  cap_tag:    Tag;
  cap_e:      Eid;
  dropq:      array[0..SLOTS-1] of Tag;
  dropn:      Pos;

  -- builder
  building:   boolean;
  closing:    boolean;
  capped:     boolean;
  bcol:       Col;
  btag:       Tag;
  beid:       Eid;

  -- control pipeline and matrix
  mrst:       boolean;
  chan:       array[0..CHAN-1] of Msg;
  clen:       0..CHAN;
  ent:        array[Col] of array[Ent] of Entry;
  col_active: array[Col] of boolean;
  col_tag:    array[Col] of Tag;
  eoc:        array[Col] of Eoc;

  -- request order and environment budget
  ghost:      array[0..SLOTS-1] of Eid;
  glen:       Pos;
  ntrig:      0..TRIGGERS;
  nclr:       0..CLEARS;
  nmrst:      0..MRESETS;
  nprst:      0..PRESETS;
  idle:       boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
procedure Send(k: Kind; t: Tag; e: Eid; last: boolean);
begin
  undefine chan[clen];
  chan[clen].k := k;
  chan[clen].t := t;
  chan[clen].e := e;
  chan[clen].last := last;
  clen := clen + 1;
end;

procedure SendT(k: Kind; t: Tag);
begin
  undefine chan[clen];
  chan[clen].k := k;
  chan[clen].t := t;
  clen := clen + 1;
end;

procedure Send0(k: Kind);
begin
  undefine chan[clen];
  chan[clen].k := k;
  clen := clen + 1;
end;

procedure RemoveChan(n: 0..CHAN-1);
begin
  for i := 0 to CHAN - 2 do
    if i >= n then
      chan[i] := chan[i + 1];
    end;
  end;
  undefine chan[CHAN - 1];
  clen := clen - 1;
end;

procedure FreeSlot(t: Tag);
begin
  slot[t].st := FREE;
  undefine slot[t].queued;
  undefine slot[t].e;
  undefine slot[t].mreset;
end;

procedure FreeEntry(c: Col; i: Ent);
begin
  ent[c][i].tagged := false;
  undefine ent[c][i].t;
  undefine ent[c][i].e;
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
  win_open := false;
  undefine win_tag;
  undefine win_e;
  undefine win_left;
end;

procedure ResetMatrix();
begin
  for c: Col do
    for i: Ent do
      FreeEntry(c, i);
    end;
    col_active[c] := false;
    undefine col_tag[c];
    eoc[c].n := 0;
    undefine eoc[c].w;
  end;
end;

procedure ResetTable();
begin
  for t: Tag do
    FreeSlot(t);
  end;
  ShutWindow();
  undefine queue;
  qlen := 0;
  qstart := 0;
  qdrain := 0;
  dr_active := false;
  undefine dr_tag;
  undefine dr_done;
  cap_pend := false;
  undefine cap_tag;
  undefine cap_e;
  undefine dropq;
  dropn := 0;
  building := false;
  closing := false;
  undefine capped;
  undefine bcol;
  undefine btag;
  undefine beid;
  clen := 0;
  undefine chan;
  undefine ghost;
  glen := 0;
end;

function Quiet(): boolean;
begin
  return clen = 0 & !win_open & !dr_active & !building & qlen = 0 & dropn = 0
         & !cap_pend & !mrst
         & (forall t: Tag do slot[t].st = FREE end)
         & (forall c: Col do !col_active[c] & eoc[c].n = 0 end);
end;

function HitsOf(e: Eid): boolean;
begin
  return (exists c: Col do exists i: Ent do
            ent[c][i].tagged & ent[c][i].e = e end end)
       | (exists c: Col do exists j: 0..EOC_DEPTH-1 do
            j < eoc[c].n & !eoc[c].w[j].marker & eoc[c].w[j].e = e end end);
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
ruleset mode: boolean do
  startstate "start"
  begin
    ResetTable();
    auto := mode;
    mrst := false;
    ResetMatrix();
    ntrig := 0;
    nclr := 0;
    nmrst := 0;
    nprst := 0;
    idle := false;
  end;
end;

-- -----------------------------------------------------------------------------
-- Environment
-- -----------------------------------------------------------------------------
rule "environment stops"
  ntrig < TRIGGERS | nclr < CLEARS | nmrst < MRESETS | nprst < PRESETS
==>
begin
  ntrig := TRIGGERS;
  nclr := CLEARS;
  nmrst := MRESETS;
  nprst := PRESETS;
end;

-- A frame tag other than the tag counter is adopted, so any tag can come next.
ruleset ft: Tag; w: 1..WINDOW do
  rule "trigger"
    ntrig < TRIGGERS & clen + 2 <= CHAN
  ==>
  var e: Eid;
  begin
    ntrig := ntrig + 1;
    e := ntrig;

    -- a newer trigger, accepted or lost, ends the open window
    if win_open then
      Send(WEND, win_tag, win_e, true);
      ShutWindow();
    end;

    if slot[ft].st = FREE then
      slot[ft].st := PENDING;
      slot[ft].e := e;
      slot[ft].mreset := mrst;
      slot[ft].queued := auto;
      if auto then
        Enqueue(ft);
      end;
      Send(TB, ft, e, w = 1);
      if w > 1 then
        win_open := true;
        win_tag := ft;
        win_e := e;
        win_left := w - 1;
      end;
    end;
  end;
end;

ruleset t: Tag do
  rule "read request"
    (slot[t].st = PENDING | slot[t].st = TAGGED) & !slot[t].queued
  ==>
  begin
    slot[t].queued := true;
    if slot[t].st = TAGGED then
      slot[t].st := REQUESTED;
    end;
    Enqueue(t);
  end;
end;

rule "clear"
  nclr < CLEARS & clen + 1 <= CHAN
==>
var keep: array[0..SLOTS-1] of Eid;
    kn: Pos;
begin
  nclr := nclr + 1;
  ShutWindow();

  -- window timers of the freed slots are killed, their words still arrive
  for i := CHAN - 1 to 0 by -1 do
    if i < clen then
      if chan[i].k = WEND then
        RemoveChan(i);
      elsif chan[i].k = TB then
        chan[i].last := false;
      end;
    end;
  end;

  for t: Tag do
    if slot[t].st = PENDING | slot[t].st = TAGGED | slot[t].st = REQUESTED then
      FreeSlot(t);
    end;
  end;

  -- the queue keeps the events whose drain has started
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
      if exists t: Tag do slot[t].st != FREE & slot[t].e = ghost[i] end then
        keep[kn] := ghost[i];
        kn := kn + 1;
      end;
    end;
  end;
  ghost := keep;
  glen := kn;

  if dr_active then
    SendT(DROP_ALL_BUT, dr_tag);
  else
    Send0(DROP_ALL);
  end;
end;

rule "matrix reset starts"
  nmrst < MRESETS & !mrst
==>
begin
  nmrst := nmrst + 1;
  mrst := true;
  ResetMatrix();

  -- control words in flight die, the table's timers run on
  for i := CHAN - 1 to 0 by -1 do
    if i < clen then
      if chan[i].k = TB & chan[i].last then
        chan[i].k := WEND;
      elsif chan[i].k = DROP_ONE & chan[i].last then
        chan[i].k := DROP_TIMER;
      elsif chan[i].k != WEND & chan[i].k != DROP_TIMER then
        RemoveChan(i);
      end;
    end;
  end;

  -- the event being built closes, every other started drain is repeated
  dr_active := false;
  undefine dr_tag;
  undefine dr_done;
  cap_pend := false;
  undefine cap_tag;
  undefine cap_e;
  if building then
    closing := true;
    qdrain := 1;
  else
    qdrain := 0;
  end;
  for t: Tag do
    if slot[t].st != FREE then
      slot[t].mreset := true;
    end;
  end;
end;

rule "matrix reset ends"
  mrst
==>
begin
  mrst := false;
end;

rule "periphery reset"
  nprst < PRESETS
==>
begin
  nprst := nprst + 1;
  ResetTable();
  ResetMatrix();
end;

-- -----------------------------------------------------------------------------
-- Trigger table
-- -----------------------------------------------------------------------------
rule "next tag-bus word"
  win_open & clen + 1 <= CHAN
==>
begin
  Send(TB, win_tag, win_e, win_left = 1);
  if win_left = 1 then
    ShutWindow();
  else
    win_left := win_left - 1;
  end;
end;

-- A queued slot may drain once its last tag-bus word is sent, since the drain
-- follows it through the same pipeline.
rule "drain start"
  !mrst & !dr_active & qdrain < qlen & clen + 1 <= CHAN
  & (qdrain < qstart | slot[queue[qdrain]].st = REQUESTED
     | (slot[queue[qdrain]].st = PENDING & !(win_open & win_tag = queue[qdrain])))
==>
var t: Tag;
begin
  t := queue[qdrain];
  if qdrain = qstart then
    slot[t].st := READING;
    qstart := qstart + 1;
  end;
  qdrain := qdrain + 1;
  dr_active := true;
  dr_tag := t;
  for c: Col do
    dr_done[c] := false;
  end;
  SendT(DRAIN, t);
end;

ruleset t: Tag do
  rule "timeout"
    slot[t].st = TAGGED & !slot[t].queued
  ==>
  begin
    slot[t].st := DROPPING;
    dropq[dropn] := t;
    dropn := dropn + 1;
  end;
end;

rule "timeout drop issued"
  dropn > 0 & clen + 1 <= CHAN
==>
var t: Tag;
begin
  t := dropq[0];
  Send(DROP_ONE, t, slot[t].e, true);
  for i := 0 to SLOTS - 2 do
    if i + 1 < dropn then
      dropq[i] := dropq[i + 1];
    end;
  end;
  undefine dropq[dropn - 1];
  dropn := dropn - 1;
end;

rule "cap drop issued"
  cap_pend & clen + 1 <= CHAN
==>
begin
  Send(DROP_ONE, cap_tag, cap_e, false);
  cap_pend := false;
  undefine cap_tag;
  undefine cap_e;
end;

procedure DoneSeen(c: Col);
begin
  if !dr_active then
    error "done without a drain";
  end;
  if dr_done[c] then
    error "second done for one drain";
  end;
  dr_done[c] := true;
  if forall k: Col do dr_done[k] end then
    -- a cap drop not yet issued is no longer needed
    if cap_pend then
      if cap_tag = dr_tag then
        cap_pend := false;
        undefine cap_tag;
        undefine cap_e;
      end;
    end;
    dr_active := false;
    undefine dr_tag;
    undefine dr_done;
  end;
end;

-- -----------------------------------------------------------------------------
-- Control word evaluated by the matrix
-- -----------------------------------------------------------------------------
procedure ClearEntry(c: Col; i: Ent);
begin
  if slot[ent[c][i].t].st = READING & slot[ent[c][i].t].e = ent[c][i].e then
    error "clear drops a hit of a started drain";
  end;
  FreeEntry(c, i);
end;

procedure WindowDone(t: Tag; e: Eid);
begin
  if slot[t].st != PENDING & slot[t].st != READING then
    error "window end for a slot that is not Pending";
  end;
  if slot[t].e != e then
    error "window end for another event";
  end;
  if slot[t].st = PENDING then
    if slot[t].queued then
      slot[t].st := REQUESTED;
    else
      slot[t].st := TAGGED;
    end;
  end;
end;

ruleset hc: 0..COLS do
  rule "matrix evaluates word"
    clen > 0
  ==>
  var m: Msg;
      placed: boolean;
  begin
    m := chan[0];
    RemoveChan(0);
    switch m.k
    case TB:
      if !mrst then
        if exists c: Col do exists i: Ent do
             ent[c][i].tagged & ent[c][i].t = m.t & ent[c][i].e != m.e end end then
          error "tag-bus word meets an entry of an older event";
        end;
        if exists c: Col do col_active[c] & col_tag[c] = m.t end then
          error "tag-bus word after the drain of its tag started";
        end;
        if hc < COLS then
          placed := false;
          for i: Ent do
            if !placed & !ent[hc][i].tagged then
              ent[hc][i].tagged := true;
              ent[hc][i].t := m.t;
              ent[hc][i].e := m.e;
              placed := true;
            end;
          end;
        end;
      end;
      if m.last then
        WindowDone(m.t, m.e);
      end;
    case WEND:
      WindowDone(m.t, m.e);
    case DRAIN:
      if !mrst then
        for c: Col do
          if col_active[c] then
            error "drain while the column drains";
          end;
          col_active[c] := true;
          col_tag[c] := m.t;
        end;
      end;
    case DROP_ONE, DROP_TIMER:
      if !mrst & m.k = DROP_ONE then
        for c: Col do
          for i: Ent do
            if ent[c][i].tagged & ent[c][i].t = m.t then
              if ent[c][i].e != m.e then
                error "drop frees an entry of another event";
              end;
              FreeEntry(c, i);
            end;
          end;
        end;
      end;
      if m.last then
        if slot[m.t].st != DROPPING then
          error "drop completes for a slot that is not Dropping";
        end;
        if slot[m.t].e != m.e then
          error "drop completes for another event";
        end;
        FreeSlot(m.t);
      end;
    case DROP_ALL_BUT:
      if !mrst then
        for c: Col do
          for i: Ent do
            if ent[c][i].tagged & ent[c][i].t != m.t then
              ClearEntry(c, i);
            end;
          end;
        end;
      end;
    case DROP_ALL:
      if !mrst then
        for c: Col do
          for i: Ent do
            if ent[c][i].tagged then
              ClearEntry(c, i);
            end;
          end;
        end;
      end;
    end;
  end;
end;

ruleset c: Col do
  rule "column drain step"
    col_active[c] & eoc[c].n < EOC_DEPTH
  ==>
  var found: boolean;
  begin
    found := false;
    for i: Ent do
      if !found & ent[c][i].tagged & ent[c][i].t = col_tag[c] then
        found := true;
        undefine eoc[c].w[eoc[c].n];
        eoc[c].w[eoc[c].n].marker := false;
        eoc[c].w[eoc[c].n].e := ent[c][i].e;
        eoc[c].n := eoc[c].n + 1;
        FreeEntry(c, i);
      end;
    end;
    if !found then
      undefine eoc[c].w[eoc[c].n];
      eoc[c].w[eoc[c].n].marker := true;
      eoc[c].w[eoc[c].n].t := col_tag[c];
      eoc[c].n := eoc[c].n + 1;
      col_active[c] := false;
      undefine col_tag[c];
      DoneSeen(c);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Event builder
-- -----------------------------------------------------------------------------
procedure Finish();
begin
  if slot[btag].st != READING | slot[btag].e != beid then
    error "event done for a slot that is not Reading";
  end;
  if !closing & HitsOf(beid) then
    error "event done with hits left behind";
  end;
  FreeSlot(btag);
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

rule "builder starts event"
  !building & !mrst & qlen > 0 & slot[queue[0]].st = READING
==>
begin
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

rule "builder reads word"
  building & !closing & eoc[bcol].n > 0
==>
var w: Word;
begin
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
      Finish();
    else
      bcol := bcol + 1;
    end;
  else
    if w.e != beid then
      error "hit of another event";
    end;
  end;
end;

-- The window of a slot that drains early completes in the next crossing, and
-- a closed event frees its slot a crossing after the close at the earliest.
function WindowInFlight(t: Tag; e: Eid): boolean;
begin
  return exists j: 0..CHAN-1 do j < clen
           & ((chan[j].k = TB & chan[j].last) | chan[j].k = WEND)
           & chan[j].t = t & chan[j].e = e end;
end;

rule "builder closes event"
  building & closing & !WindowInFlight(btag, beid)
==>
begin
  Finish();
end;

rule "hit cap reached"
  building & !closing & !capped
==>
begin
  capped := true;
  if dr_active then
    if dr_tag = btag then
      cap_pend := true;
      cap_tag := btag;
      cap_e := beid;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
-- With the environment stopped, a state without an enabled rule is a hang.
-- The quiet state toggles a bit so that the check also runs in the mode that
-- treats a rule without effect as a hang.
rule "quiet"
  ntrig = TRIGGERS & nclr = CLEARS & nmrst = MRESETS & nprst = PRESETS & Quiet()
==>
begin
  idle := !idle;
end;

invariant "queue follows request order"
  qlen = glen
  & (forall i: 0..SLOTS-1 do i < qlen -> slot[queue[i]].st != FREE
       & slot[queue[i]].e = ghost[i] end)
  & qdrain <= qstart & qstart <= qlen;

invariant "no entry holds the tag of a Free slot"
  forall c: Col do forall i: Ent do
    ent[c][i].tagged ->
      (slot[ent[c][i].t].st != FREE & slot[ent[c][i].t].e = ent[c][i].e)
      | (exists j: 0..CHAN-1 do j < clen
           & (chan[j].k = DROP_ALL
              | (chan[j].k = DROP_ALL_BUT & chan[j].t != ent[c][i].t)
              | (chan[j].k = DROP_ONE & chan[j].t = ent[c][i].t)) end)
  end end;

invariant "queued slots are Pending, Requested or Reading"
  forall t: Tag do
    slot[t].st != FREE ->
      (slot[t].queued -> (slot[t].st = PENDING | slot[t].st = REQUESTED
                          | slot[t].st = READING))
      & (slot[t].st = REQUESTED | slot[t].st = READING -> slot[t].queued)
  end;
