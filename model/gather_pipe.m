-- SIZES
-- One cache line. Columns 0 and 1 share it with line tag 0 and column 2 maps
-- onto it with line tag 1. Column 3 would lie past the witness end, so the
-- read for column 2 is a 32-byte read.
const
  NumTags:    2;
  NumEntries: 3;
  NumColumns: 3;
  WitnessLen: 3;
  NumRows:    2;
  HitDepth:   1;                    -- one entry, so a full hit queue stalls
  Garbage:    0;

type
  tag_t:    0..NumTags-1;
  tag_or_t: 0..NumTags;               -- NumTags means none
  entry_t:  0..NumEntries-1;
  next_t:   0..NumEntries;
  row_t:    0..NumRows-1;
  kill_t:   0..NumRows;
  col_t:    0..NumColumns-1;
  half_t:   0..1;
  value_t:  0..NumColumns;            -- element of column c is c+1
  refs_t:   0..NumEntries;
  ltag_t:   0..1;
  source_e: enum { SourceHit, SourceReady, SourceMerge };
  line_e:   enum { LineInvalid, LinePending, LineValid };
  kind_e:   enum { KindPrimary, KindWaiter, KindRead };

  pair_t: array [half_t] of value_t;

  tag_rec: record
    busy:       boolean;
    owner:      entry_t;
    kind:       kind_e;
    in_flight:  boolean;
    wide:       boolean;
    data_valid: boolean;
    failed:     boolean;
    data:       pair_t;               -- witness RAM word of the tag
    refs:       refs_t;
    own_done:   boolean;
  end;

  merge_rec: record
    waiter:  tag_t;
    primary: tag_t;
  end;

  hit_rec: record
    entry: entry_t;
    value: value_t;
  end;

  state_rec: record
    -- input stage
    next_entry: next_t;
    s0_valid:   boolean;
    s0_entry:   entry_t;

    -- lookup stage with its snapshot
    s1_valid:    boolean;
    s1_entry:    entry_t;
    s1_counted:  boolean;
    snap_state:  line_e;
    snap_ltag:   ltag_t;
    snap_prim:   tag_t;
    snap_data:   pair_t;
    byp_valid:   boolean;
    byp_ltag:    ltag_t;
    byp_prim:    tag_t;

    -- line state: valid and pending in flops, tag and primary in RAM
    line_state:  line_e;
    line_ltag:   ltag_t;
    line_prim:   tag_t;
    line_data:   pair_t;

    tags:        array [tag_t] of tag_rec;

    -- dispatcher queues
    ready_count: 0..NumTags;
    ready:       array [0..NumTags-1] of tag_t;
    merge_count: 0..NumTags;
    merge:       array [0..NumTags-1] of merge_rec;
    hit_count:   0..HitDepth;
    hit:         array [0..HitDepth-1] of hit_rec;

    -- dispatch register
    d1_valid:    boolean;
    d1_source:   source_e;
    d1_entry:    entry_t;
    d1_tag:      tag_t;
    d1_data_tag: tag_t;
    d1_value:    value_t;
    d1_failed:   boolean;

    kill_row:    kill_t;
    delivered:   array [entry_t] of 0..2;
    dropped:     array [entry_t] of boolean;
  end;

var
  st:      state_rec;
  columns: array [entry_t] of col_t;
  rows:    array [entry_t] of row_t;

-- HELPERS
function element(c: col_t): value_t;
begin
  return c + 1;
end;

function ltag_of(c: col_t): ltag_t;
begin
  return c / 2;
end;

function wide_read(c: col_t): boolean;
begin
  return !(c % 2 = 0 & c + 1 >= WitnessLen);
end;

function lowest_free(s: state_rec): tag_or_t;
begin
  for t: tag_t do
    if !s.tags[t].busy then
      return t;
    endif;
  endfor;
  return NumTags;
end;

procedure clear_state(var s: state_rec);
begin
  clear s;
  s.line_state := LineInvalid;
  s.kill_row   := NumRows;
end;

-- CYCLE
-- Every rule is one clock edge. The ruleset parameters are the environment
-- in that cycle: an entry offered, a return (tag and response), a credit,
-- the dispatcher arbitration and a kill of row 1 and above from elsewhere.
ruleset offer: boolean; ret: tag_or_t; ret_ok: boolean; credit: boolean;
        pick: source_e; kill: boolean do
  rule "cycle"
    (ret = NumTags | st.tags[ret].in_flight) &
    (ret != NumTags | ret_ok) &
    (!kill | st.kill_row = NumRows)
  ==>
  var n:          state_rec;
      e:          entry_t;
      c:          col_t;
      eff_state:  line_e;
      eff_ltag:   ltag_t;
      eff_prim:   tag_t;
      free_tag:   tag_or_t;
      s1_done:    boolean;
      s1_alloc:   boolean;
      count_now:  boolean;
      count_tag:  tag_t;
      t:          tag_t;
      p:          tag_t;
      can_hit:    boolean;
      can_ready:  boolean;
      can_merge:  boolean;
      chosen:     source_e;
      any_source: boolean;
      v:          value_t;
  begin
    n := st;
    s1_done   := false;
    s1_alloc  := false;
    count_now := false;
    count_tag := 0;
    free_tag  := lowest_free(st);

    -- RETURN
    -- The return writes the tag's witness word, its flags, the line flops
    -- and the line data RAM at the clock edge.
    if ret != NumTags then
      t := ret;
      if !st.tags[t].busy | st.tags[t].kind = KindWaiter then
        error "return for a tag that expects none";
      endif;
      n.tags[t].in_flight := false;
      c := columns[st.tags[t].owner];
      if ret_ok then
        n.tags[t].data_valid := true;
        if st.tags[t].wide then
          n.tags[t].data[0] := element(c - c % 2);
          n.tags[t].data[1] := element(c - c % 2 + 1);
        else
          n.tags[t].data[c % 2]       := element(c);
          n.tags[t].data[1 - (c % 2)] := Garbage;
        endif;
      else
        n.tags[t].failed := true;
      endif;
      if st.tags[t].kind = KindPrimary then
        if st.line_state != LinePending | st.line_prim != t then
          error "return for a line that is not pending on its tag";
        endif;
        if ret_ok then
          n.line_state := LineValid;
          n.line_data  := n.tags[t].data;
        else
          n.line_state := LineInvalid;
        endif;
      endif;
      if st.ready_count = NumTags then
        error "ready queue overflow";
      endif;
      n.ready[st.ready_count] := t;
      n.ready_count := st.ready_count + 1;
    endif;

    -- LOOKUP DECISION
    if st.s1_valid then
      e := st.s1_entry;
      c := columns[e];
      if st.byp_valid then
        eff_state := LinePending;
        eff_ltag  := st.byp_ltag;
        eff_prim  := st.byp_prim;
      else
        eff_state := st.snap_state;
        eff_ltag  := st.snap_ltag;
        eff_prim  := st.snap_prim;
      endif;

      if !st.s1_counted & rows[e] >= st.kill_row then
        n.dropped[e] := true;
        s1_done := true;
      elsif eff_state = LineValid & eff_ltag = ltag_of(c) then
        if st.hit_count < HitDepth then
          n.hit[st.hit_count].entry := e;
          n.hit[st.hit_count].value := st.snap_data[c % 2];
          n.hit_count := st.hit_count + 1;
          s1_done := true;
        endif;
      elsif eff_state = LinePending & eff_ltag = ltag_of(c) then
        p := eff_prim;
        -- The link is counted in the first cycle the state is seen, so the
        -- primary cannot be freed while this lookup waits for a tag.
        if !st.s1_counted then
          if !st.tags[p].busy | st.tags[p].kind != KindPrimary then
            error "link counted on a tag that is not a primary";
          endif;
          count_now := true;
          count_tag := p;
          n.tags[p].refs := n.tags[p].refs + 1;
          n.s1_counted := true;
        endif;
        if free_tag != NumTags then
          t := free_tag;
          clear n.tags[t];
          n.tags[t].busy  := true;
          n.tags[t].owner := e;
          n.tags[t].kind  := KindWaiter;
          n.merge[st.merge_count].waiter  := t;
          n.merge[st.merge_count].primary := p;
          n.merge_count := st.merge_count + 1;
          s1_done := true;
        endif;
      elsif free_tag != NumTags then
        t := free_tag;
        if n.tags[t].in_flight then
          error "ARID reused while in flight";
        endif;
        clear n.tags[t];
        n.tags[t].busy      := true;
        n.tags[t].owner     := e;
        n.tags[t].in_flight := true;
        s1_done := true;
        if eff_state = LinePending then
          n.tags[t].kind := KindRead;
          n.tags[t].wide := false;
        else
          n.tags[t].kind := KindPrimary;
          n.tags[t].wide := wide_read(c);
          if ret != NumTags & st.tags[ret].kind = KindPrimary then
            error "lookup and return write the line flops in one cycle";
          endif;
          n.line_state := LinePending;
          n.line_ltag  := ltag_of(c);
          n.line_prim  := t;
          s1_alloc := true;
        endif;
      endif;
    endif;

    -- DISPATCH REGISTER
    if st.d1_valid then
      e := st.d1_entry;
      if st.d1_source != SourceHit then
        t := st.d1_tag;
        if !st.tags[t].busy | st.tags[t].owner != e | st.tags[t].own_done then
          error "dispatch of a tag that its entry does not hold";
        endif;
        n.tags[t].own_done := true;
        if st.d1_source = SourceMerge then
          p := st.d1_data_tag;
          if !st.tags[p].busy | st.tags[p].refs = 0 then
            error "waiter dispatched against a free primary";
          endif;
          n.tags[p].refs := n.tags[p].refs - 1;
        endif;
      endif;
      if st.d1_failed then
        if rows[e] < n.kill_row then
          n.kill_row := rows[e];
        endif;
        n.dropped[e] := true;
      elsif rows[e] >= st.kill_row then
        n.dropped[e] := true;
      else
        if st.d1_value != element(columns[e]) then
          error "entry dispatched with another column's element";
        endif;
        if st.delivered[e] != 0 then
          error "entry dispatched twice";
        endif;
        n.delivered[e] := st.delivered[e] + 1;
      endif;
    endif;

    -- DISPATCH ARBITRATION
    -- Any eligible source may win, which covers every arbiter.
    can_hit   := st.hit_count > 0;
    can_ready := st.ready_count > 0;
    can_merge := st.merge_count > 0 &
                 (st.tags[st.merge[0].primary].data_valid |
                  st.tags[st.merge[0].primary].failed);
    any_source := can_hit | can_ready | can_merge;
    chosen := pick;
    if chosen = SourceHit & !can_hit then
      any_source := false;
    elsif chosen = SourceReady & !can_ready then
      any_source := false;
    elsif chosen = SourceMerge & !can_merge then
      any_source := false;
    endif;
    n.d1_valid := false;
    if credit & any_source then
      n.d1_valid  := true;
      n.d1_source := chosen;
      if chosen = SourceHit then
        n.d1_entry  := st.hit[0].entry;
        n.d1_value  := st.hit[0].value;
        n.d1_failed := false;
        n.d1_tag    := 0;
        n.d1_data_tag := 0;
        n.hit_count := n.hit_count - 1;
      elsif chosen = SourceReady then
        t := st.ready[0];
        n.d1_tag      := t;
        n.d1_data_tag := t;
        n.d1_entry    := st.tags[t].owner;
        n.d1_value    := st.tags[t].data[columns[st.tags[t].owner] % 2];
        n.d1_failed   := st.tags[t].failed;
        for i: 1..NumTags-1 do
          n.ready[i-1] := n.ready[i];
        endfor;
        n.ready_count := n.ready_count - 1;
      else
        t := st.merge[0].waiter;
        p := st.merge[0].primary;
        n.d1_tag      := t;
        n.d1_data_tag := p;
        n.d1_entry    := st.tags[t].owner;
        n.d1_value    := st.tags[p].data[columns[st.tags[t].owner] % 2];
        n.d1_failed   := st.tags[p].failed;
        for i: 1..NumTags-1 do
          n.merge[i-1] := n.merge[i];
        endfor;
        n.merge_count := n.merge_count - 1;
      endif;
    endif;

    -- FREE
    -- A tag is freed from registered state one cycle after its last user
    -- left, and never while the lookup counts a link to it.
    for i: tag_t do
      if st.tags[i].busy & st.tags[i].own_done & st.tags[i].refs = 0 &
         !(count_now & count_tag = i) then
        if st.tags[i].in_flight then
          error "tag freed with its read outstanding";
        endif;
        n.tags[i].busy := false;
      endif;
    endfor;

    -- PIPELINE ADVANCE
    -- The line RAMs are read when an entry moves into the lookup stage and
    -- return the contents before this edge, like the flops sampled with them.
    if !st.s1_valid | s1_done then
      n.s1_valid := st.s0_valid;
      if st.s0_valid then
        n.s1_entry   := st.s0_entry;
        n.s1_counted := false;
        n.snap_state := st.line_state;
        n.snap_ltag  := st.line_ltag;
        n.snap_prim  := st.line_prim;
        n.snap_data  := st.line_data;
        n.byp_valid  := s1_alloc;
        n.byp_ltag   := n.line_ltag;
        n.byp_prim   := n.line_prim;
      endif;
      n.s0_valid := false;
      if offer & st.next_entry < NumEntries then
        n.s0_valid   := true;
        n.s0_entry   := st.next_entry;
        n.next_entry := st.next_entry + 1;
      endif;
    endif;

    if kill & n.kill_row > 1 then
      n.kill_row := 1;
    endif;

    st := n;
  end;
end;

-- DRAIN
rule "drain"
  st.next_entry = NumEntries & !st.s0_valid & !st.s1_valid & !st.d1_valid &
  st.ready_count = 0 & st.merge_count = 0 & st.hit_count = 0 &
  (forall t: tag_t do !st.tags[t].busy endforall)
==>
begin
  for e: entry_t do
    if rows[e] < st.kill_row & st.delivered[e] != 1 then
      error "entry below the kill row was not dispatched";
    endif;
    if st.delivered[e] = 1 & st.dropped[e] then
      error "entry both dispatched and dropped";
    endif;
  endfor;
  clear_state(st);
end;

-- START
ruleset c0: col_t; c1: col_t; c2: col_t; r0: row_t; r1: row_t; r2: row_t do
  startstate "entries"
  begin
    columns[0] := c0;
    columns[1] := c1;
    columns[2] := c2;
    rows[0] := r0;
    rows[1] := r1;
    rows[2] := r2;
    clear_state(st);
  end;
end;

-- OWNERSHIP AND DATA
invariant "waiter count matches the waiters in flight"
  forall p: tag_t do
    st.tags[p].busy ->
      st.tags[p].refs =
        (st.merge_count > 0 & st.merge[0].primary = p ? 1 : 0) +
        (st.merge_count > 1 & st.merge[1].primary = p ? 1 : 0) +
        (st.d1_valid & st.d1_source = SourceMerge & st.d1_data_tag = p ? 1 : 0) +
        (st.s1_valid & st.s1_counted & (st.byp_valid ? st.byp_prim : st.snap_prim) = p ? 1 : 0)
  endforall;

invariant "a queued waiter links to a busy primary"
  forall i: 0..NumTags-1 do
    i < st.merge_count ->
      (st.tags[st.merge[i].primary].busy &
       st.tags[st.merge[i].primary].kind = KindPrimary &
       st.tags[st.merge[i].waiter].busy &
       st.tags[st.merge[i].waiter].kind = KindWaiter)
  endforall;

invariant "a pending line names a busy primary with its read in flight"
  st.line_state = LinePending ->
    (st.tags[st.line_prim].busy & st.tags[st.line_prim].kind = KindPrimary &
     st.tags[st.line_prim].in_flight &
     ltag_of(columns[st.tags[st.line_prim].owner]) = st.line_ltag);

invariant "a valid line holds the memory image"
  st.line_state = LineValid ->
    forall h: half_t do
      (st.line_ltag * 2 + h < WitnessLen) ->
        st.line_data[h] = element(st.line_ltag * 2 + h)
    endforall;
