-- SIZES
const
  NumTags:    2;
  NumEntries: 3;
  NumColumns: 6;   -- column 5 lies past the witness end
  WitnessLen: 5;
  NumLines:   2;
  Garbage:    0;

type
  tag_t:   0..NumTags-1;
  entry_t: 0..NumEntries-1;
  row_t:   0..NumEntries;          -- NumEntries means no kill
  col_t:   0..NumColumns-1;
  line_t:  0..NumLines-1;
  half_t:  0..1;
  value_t: 0..NumColumns;          -- element of column c is c+1, 0 is garbage
  refs_t:  0..NumEntries;

  entry_state_e: enum { EntryWait, EntryHit, EntryTag, EntryDone, EntryDrop };
  tag_kind_e:    enum { KindPrimary, KindWaiter, KindRead };
  read_state_e:  enum { ReadNone, ReadOut, ReadDone };
  line_state_e:  enum { LineInvalid, LinePending, LineValid };

  entry_rec: record
    column:    col_t;
    state:     entry_state_e;
    tag:       tag_t;
    hit_value: value_t;
    delivered: 0..2;
  end;

  tag_rec: record
    busy:     boolean;
    owner:    entry_t;
    kind:     tag_kind_e;
    link:     tag_t;
    refs:     refs_t;
    read:     read_state_e;
    wide:     boolean;
    failed:   boolean;
    data:     array [half_t] of value_t;
    own_done: boolean;
  end;

  line_rec: record
    state:   line_state_e;
    tag:     0..1;
    primary: tag_t;
    data:    array [half_t] of value_t;
  end;

var
  entries:   array [entry_t] of entry_rec;
  tags:      array [tag_t] of tag_rec;
  lines:     array [line_t] of line_rec;
  in_flight: array [tag_t] of boolean;   -- R channel, one message per ID
  kill_row:  row_t;

-- HELPERS
function element(c: col_t): value_t;
begin
  return c + 1;
end;

function line_of(c: col_t): line_t;
begin
  return (c / 2) % NumLines;
end;

function line_tag_of(c: col_t): 0..1;
begin
  return c / (2 * NumLines);
end;

function killed(e: entry_t): boolean;
begin
  return e >= kill_row;
end;

procedure report(e: entry_t);
begin
  if e < kill_row then
    kill_row := e;
  endif;
end;

function free_tag_exists(): boolean;
begin
  return exists t: tag_t do !tags[t].busy endexists;
end;

function lowest_free_tag(): tag_t;
begin
  for t: tag_t do
    if !tags[t].busy then
      return t;
    endif;
  endfor;
  error "no free tag";
end;

procedure take_tag(t: tag_t; e: entry_t; k: tag_kind_e);
begin
  if tags[t].busy then
    error "tag taken twice";
  endif;
  tags[t].busy     := true;
  tags[t].owner    := e;
  tags[t].kind     := k;
  tags[t].link     := t;
  tags[t].refs     := 0;
  tags[t].read     := ReadNone;
  tags[t].wide     := false;
  tags[t].failed   := false;
  tags[t].data[0]  := Garbage;
  tags[t].data[1]  := Garbage;
  tags[t].own_done := false;
  entries[e].state := EntryTag;
  entries[e].tag   := t;
end;

procedure issue(t: tag_t; wide: boolean);
begin
  if in_flight[t] then
    error "ARID reused while in flight";
  endif;
  in_flight[t]   := true;
  tags[t].read   := ReadOut;
  tags[t].wide   := wide;
end;

procedure deliver(e: entry_t; v: value_t);
begin
  if entries[e].state = EntryDone then
    error "entry dispatched twice";
  endif;
  if v != element(entries[e].column) then
    error "entry dispatched with another column's element";
  endif;
  entries[e].state     := EntryDone;
  entries[e].delivered := entries[e].delivered + 1;
end;

function waiters_of(p: tag_t): refs_t;
var n: refs_t;
begin
  n := 0;
  for w: tag_t do
    if tags[w].busy & tags[w].kind = KindWaiter & !tags[w].own_done &
       tags[w].link = p then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- LOOKUP
-- An entry reaches the gather in any order, because coefficient misses
-- reorder them, so a lower row can link to a higher row's primary.
ruleset e: entry_t do
  rule "lookup"
    entries[e].state = EntryWait &
    (killed(e) | entries[e].column >= WitnessLen | free_tag_exists() |
     (lines[line_of(entries[e].column)].state = LineValid &
      lines[line_of(entries[e].column)].tag = line_tag_of(entries[e].column)))
  ==>
  var c: col_t;
      l: line_t;
      t: tag_t;
      p: tag_t;
  begin
    c := entries[e].column;
    l := line_of(c);
    if killed(e) then
      entries[e].state := EntryDrop;
    elsif c >= WitnessLen then
      report(e);
      entries[e].state := EntryDrop;
    elsif lines[l].state = LineValid & lines[l].tag = line_tag_of(c) then
      entries[e].state     := EntryHit;
      entries[e].hit_value := lines[l].data[c % 2];
    elsif lines[l].state = LinePending & lines[l].tag = line_tag_of(c) then
      p := lines[l].primary;
      if !tags[p].busy | tags[p].kind != KindPrimary then
        error "link to a tag that is not a primary";
      endif;
      t := lowest_free_tag();
      take_tag(t, e, KindWaiter);
      tags[t].link := p;
      tags[p].refs := tags[p].refs + 1;
    elsif lines[l].state = LinePending then
      t := lowest_free_tag();
      take_tag(t, e, KindRead);
      issue(t, false);
    else
      t := lowest_free_tag();
      take_tag(t, e, KindPrimary);
      issue(t, !(c % 2 = 0 & c + 1 >= WitnessLen));
      lines[l].state   := LinePending;
      lines[l].tag     := line_tag_of(c);
      lines[l].primary := t;
    endif;
  end;
end;

-- RETURNS
-- Any order, each OKAY or an error. A return always writes its data and
-- updates the line, even for a killed row.
ruleset t: tag_t; ok: boolean do
  rule "return"
    in_flight[t]
  ==>
  var c: col_t;
      l: line_t;
  begin
    in_flight[t] := false;
    if !tags[t].busy | tags[t].read != ReadOut | tags[t].kind = KindWaiter then
      error "return for a tag that expects none";
    endif;
    c := entries[tags[t].owner].column;
    tags[t].read := ReadDone;
    if !ok then
      tags[t].failed := true;
    elsif tags[t].wide then
      tags[t].data[0] := element(c - c % 2);
      tags[t].data[1] := element(c - c % 2 + 1);
    else
      tags[t].data[c % 2] := element(c);
    endif;
    if tags[t].kind = KindPrimary then
      l := line_of(c);
      if lines[l].state != LinePending | lines[l].primary != t then
        error "return for a line that is not pending on its tag";
      endif;
      if ok then
        lines[l].state   := LineValid;
        lines[l].data[0] := tags[t].data[0];
        lines[l].data[1] := tags[t].data[1];
      else
        lines[l].state := LineInvalid;
      endif;
    endif;
  end;
end;

-- DISPATCH
ruleset e: entry_t do
  rule "dispatch hit"
    entries[e].state = EntryHit
  ==>
  begin
    if killed(e) then
      entries[e].state := EntryDrop;
    else
      deliver(e, entries[e].hit_value);
    endif;
  end;
end;

-- A tag is ready when its own read returned, or for a waiter when its
-- primary's read returned. The waiter reads the primary's data.
ruleset t: tag_t do
  rule "dispatch tag"
    tags[t].busy & !tags[t].own_done &
    ((tags[t].kind != KindWaiter & tags[t].read = ReadDone) |
     (tags[t].kind = KindWaiter & tags[tags[t].link].busy &
      tags[tags[t].link].read = ReadDone))
  ==>
  var e: entry_t;
      d: tag_t;
  begin
    e := tags[t].owner;
    d := tags[t].link;
    if tags[t].kind = KindWaiter & tags[d].kind != KindPrimary then
      error "waiter linked to a tag that is not a primary";
    endif;
    if entries[e].state != EntryTag | entries[e].tag != t then
      error "tag dispatched for an entry it does not hold";
    endif;
    if tags[d].failed then
      report(e);
      entries[e].state := EntryDrop;
    elsif killed(e) then
      entries[e].state := EntryDrop;
    else
      deliver(e, tags[d].data[entries[e].column % 2]);
    endif;
    tags[t].own_done := true;
    if tags[t].kind = KindWaiter then
      if tags[d].refs = 0 then
        error "waiter count below zero";
      endif;
      tags[d].refs := tags[d].refs - 1;
    endif;
  end;
end;

-- FREE
ruleset t: tag_t do
  rule "free"
    tags[t].busy & tags[t].own_done & tags[t].refs = 0
  ==>
  begin
    if tags[t].read = ReadOut | in_flight[t] then
      error "tag freed with its read outstanding";
    endif;
    for l: line_t do
      if lines[l].state = LinePending & lines[l].primary = t then
        error "tag freed while its line is pending";
      endif;
    endfor;
    tags[t].busy := false;
  end;
end;

-- KILL FROM OTHER UNITS
ruleset r: entry_t do
  rule "external kill"
    r < kill_row
  ==>
  begin
    kill_row := r;
  end;
end;

-- DRAIN
-- When everything is finished the job is checked and started again from the
-- same entries, so a hang is the only state without a successor.
rule "drain"
  (forall e: entry_t do
     entries[e].state = EntryDone | entries[e].state = EntryDrop endforall) &
  (forall t: tag_t do !tags[t].busy & !in_flight[t] endforall)
==>
begin
  for e: entry_t do
    if e < kill_row & entries[e].state != EntryDone then
      error "entry below the kill row was not dispatched";
    endif;
    if entries[e].delivered > 1 then
      error "entry dispatched more than once";
    endif;
    entries[e].state     := EntryWait;
    entries[e].tag       := 0;
    entries[e].hit_value := Garbage;
    entries[e].delivered := 0;
  endfor;
  for l: line_t do
    lines[l].state   := LineInvalid;
    lines[l].tag     := 0;
    lines[l].primary := 0;
    lines[l].data[0] := Garbage;
    lines[l].data[1] := Garbage;
  endfor;
  for t: tag_t do
    clear tags[t];
  endfor;
  kill_row := NumEntries;
end;

-- START
ruleset c0: col_t; c1: col_t; c2: col_t do
  startstate "entries"
  begin
    entries[0].column := c0;
    entries[1].column := c1;
    entries[2].column := c2;
    for e: entry_t do
      entries[e].state     := EntryWait;
      entries[e].tag       := 0;
      entries[e].hit_value := Garbage;
      entries[e].delivered := 0;
    endfor;
    for l: line_t do
      lines[l].state   := LineInvalid;
      lines[l].tag     := 0;
      lines[l].primary := 0;
      lines[l].data[0] := Garbage;
      lines[l].data[1] := Garbage;
    endfor;
    for t: tag_t do
      clear tags[t];
      in_flight[t] := false;
    endfor;
    kill_row := NumEntries;
  end;
end;

-- OWNERSHIP
invariant "a busy tag is held by exactly its entry"
  forall t: tag_t do
    tags[t].busy & !tags[t].own_done ->
      (entries[tags[t].owner].state = EntryTag & entries[tags[t].owner].tag = t)
  endforall;

invariant "no waiter links to a free tag"
  forall t: tag_t do
    (tags[t].busy & tags[t].kind = KindWaiter & !tags[t].own_done) ->
      (tags[tags[t].link].busy & tags[tags[t].link].kind = KindPrimary)
  endforall;

invariant "waiter count matches the linked waiters"
  forall p: tag_t do
    tags[p].busy ->
      tags[p].refs = waiters_of(p)
  endforall;

invariant "a pending line names a busy primary of its own column"
  forall l: line_t do
    lines[l].state = LinePending ->
      (tags[lines[l].primary].busy & tags[lines[l].primary].kind = KindPrimary &
       tags[lines[l].primary].read = ReadOut &
       line_of(entries[tags[lines[l].primary].owner].column) = l)
  endforall;

invariant "a valid line holds the memory image"
  forall l: line_t do
    lines[l].state = LineValid ->
      forall h: half_t do
        (lines[l].tag * 2 * NumLines + l * 2 + h < WitnessLen) ->
          lines[l].data[h] = element(lines[l].tag * 2 * NumLines + l * 2 + h)
      endforall
  endforall;
