-- Slice message model

const
  NUM_LINES : 2;
  NUM_WAYS : 2;
  NUM_MSHRS : 2;
  NUM_WBB : 2;
  NUM_SRCS : 2;
  OPS_PER_SRC : 2;
  NUM_OPS : NUM_SRCS * OPS_PER_SRC;
  DA_DEPTH : 2;
  NUM_CB : 2;
  VAL_MOD : 8;

type
  line_t : 0 .. NUM_LINES - 1;
  way_t : 0 .. NUM_WAYS - 1;
  mshr_t : 0 .. NUM_MSHRS - 1;
  wbb_t : 0 .. NUM_WBB - 1;
  cb_t : 0 .. NUM_CB - 1;
  src_t : 0 .. NUM_SRCS - 1;
  op_t : 0 .. NUM_OPS - 1;
  seq_t : 0 .. OPS_PER_SRC;
  count_t : 0 .. NUM_OPS;
  val_t : 0 .. VAL_MOD - 1;
  da_count_t : 0 .. DA_DEPTH;
  rank_t : 0 .. NUM_WBB - 1;

  kind_t : enum { K_READ, K_UPDATE, K_CLEAN, K_INVAL, K_CLEAN_INVAL };
  tag_state_t : enum { T_INVALID, T_CLEAN, T_DIRTY };
  op_state_t : enum { OP_QUEUED, OP_PARKED, OP_DATA, OP_DONE };
  mshr_state_t : enum { M_VICTIM, M_SEND, M_SENT, M_REPLAY };
  wbb_state_t : enum { W_FREE, W_WAIT_DATA, W_HOLD, W_SENT };
  block_t : enum { B_NONE, B_MSHR, B_WBB };
  action_t : enum { A_NONE, A_READ, A_UPDATE, A_MAINT, A_ACK, A_ERROR };

  op_rec : record
    state : op_state_t;
    kind : kind_t;
    line : line_t;
    next : op_t;
  end;

  tag_rec : record
    state : tag_state_t;
    line : line_t;
  end;

  mshr_rec : record
    valid : boolean;
    state : mshr_state_t;
    line : line_t;
    way : way_t;
    failed : boolean;
    head : op_t;
    tail : op_t;
    count : count_t;
    expect : array [0 .. NUM_OPS - 1] of op_t;
  end;

  wbb_rec : record
    state : wbb_state_t;
    line : line_t;
    data : val_t;
    rank : rank_t;
  end;

  dop_rec : record
    to_wbb : boolean;
    wbb : wbb_t;
    victim_done : boolean;
    mshr : mshr_t;
    action : action_t;
    op : op_t;
    way : way_t;
    line : line_t;
    wr_line : boolean;
    cb_hit : boolean;
    cb_idx : cb_t;
  end;

  cb_rec : record
    valid : boolean;
    way : way_t;
    dirty : boolean;
    data_way : way_t;
    data : val_t;
  end;

  rd_msg_rec : record
    valid : boolean;
    line : line_t;
  end;

  r_msg_rec : record
    valid : boolean;
    failed : boolean;
    data : val_t;
  end;

  w_msg_rec : record
    valid : boolean;
    line : line_t;
    data : val_t;
  end;

var
  ops : array [op_t] of op_rec;
  created : array [src_t] of seq_t;
  head : array [src_t] of seq_t;
  blocked : array [src_t] of block_t;
  last_done : array [src_t] of array [line_t] of seq_t;

  tags : array [way_t] of tag_rec;
  data : array [way_t] of val_t;
  mshrs : array [mshr_t] of mshr_rec;
  wbb : array [wbb_t] of wbb_rec;
  cb : array [cb_t] of cb_rec;
  cb_lru : cb_t;

  da_queue : array [0 .. DA_DEPTH - 1] of dop_rec;
  da_count : da_count_t;

  mem : array [line_t] of val_t;
  golden : array [line_t] of val_t;
  ar_chan : array [mshr_t] of rd_msg_rec;
  r_chan : array [mshr_t] of r_msg_rec;
  w_chan : array [wbb_t] of w_msg_rec;
  b_chan : array [wbb_t] of boolean;

-- Source 0 may use both ways, source 1 only way 1
function in_mask(s : src_t; w : way_t) : boolean;
begin
  return s = 0 | w = 1;
end;

function src_of(o : op_t) : src_t;
begin
  return o / OPS_PER_SRC;
end;

function seq_of(o : op_t) : seq_t;
begin
  return o % OPS_PER_SRC;
end;

function is_maint(k : kind_t) : boolean;
begin
  return k = K_CLEAN | k = K_INVAL | k = K_CLEAN_INVAL;
end;

function buffered(w : way_t) : boolean;
begin
  return exists e : cb_t do cb[e].valid & cb[e].way = w endexists;
end;

function cb_of(w : way_t) : cb_t;
begin
  for e : cb_t do
    if cb[e].valid & cb[e].way = w then
      return e;
    endif;
  endfor;
  error "way not buffered";
end;

-- Take the lowest free entry, else the least recently used
function cb_take_id() : cb_t;
begin
  for e : cb_t do
    if !cb[e].valid then
      return e;
    endif;
  endfor;
  return cb_lru;
end;

procedure cb_touch(e : cb_t);
begin
  cb_lru := (e + 1) % NUM_CB;
end;

procedure cb_free(e : cb_t);
begin
  cb[e].valid := false;
  undefine cb[e].way;
end;

-- Line as memory will hold it once the write-back entries drain
function mem_view(l : line_t) : val_t;
var v : val_t;
    r : rank_t;
    found : boolean;
begin
  v := mem[l];
  found := false;
  for e : wbb_t do
    if (wbb[e].state = W_HOLD | wbb[e].state = W_SENT) & wbb[e].line = l
       & (!found | wbb[e].rank > r) then
      v := wbb[e].data;
      r := wbb[e].rank;
      found := true;
    endif;
  endfor;
  return v;
end;

function hit_way_valid(l : line_t) : boolean;
begin
  return exists w : way_t do tags[w].state != T_INVALID & tags[w].line = l endexists;
end;

function hit_way(l : line_t) : way_t;
begin
  for w : way_t do
    if tags[w].state != T_INVALID & tags[w].line = l then
      return w;
    endif;
  endfor;
  error "no hit way";
end;

function pending_valid(l : line_t) : boolean;
begin
  return exists m : mshr_t do mshrs[m].valid & mshrs[m].line = l endexists;
end;

function pending_mshr(l : line_t) : mshr_t;
begin
  for m : mshr_t do
    if mshrs[m].valid & mshrs[m].line = l then
      return m;
    endif;
  endfor;
  error "no pending mshr";
end;

function way_pending(w : way_t) : boolean;
begin
  return exists m : mshr_t do mshrs[m].valid & mshrs[m].way = w endexists;
end;

function allowed(s : src_t; w : way_t) : boolean;
begin
  return in_mask(s, w) & !way_pending(w);
end;

function any_allowed(s : src_t) : boolean;
begin
  return exists w : way_t do allowed(s, w) endexists;
end;

-- Victim: an allowed way, invalid ones first; otherwise any allowed way
-- stands in for the PLRU walk
function victim_ok(s : src_t; v : way_t) : boolean;
begin
  if !allowed(s, v) then
    return false;
  endif;
  if exists w : way_t do allowed(s, w) & tags[w].state = T_INVALID endexists then
    return tags[v].state = T_INVALID;
  endif;
  return true;
end;

function mshr_free_valid() : boolean;
begin
  return exists m : mshr_t do !mshrs[m].valid endexists;
end;

function mshr_free() : mshr_t;
begin
  for m : mshr_t do
    if !mshrs[m].valid then
      return m;
    endif;
  endfor;
  error "no free mshr";
end;

function wbb_free_valid() : boolean;
begin
  return exists e : wbb_t do wbb[e].state = W_FREE endexists;
end;

function wbb_busy_count() : count_t;
var n : count_t;
begin
  n := 0;
  for e : wbb_t do
    if wbb[e].state != W_FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function wbb_free() : wbb_t;
begin
  for e : wbb_t do
    if wbb[e].state = W_FREE then
      return e;
    endif;
  endfor;
  error "no free wbb";
end;

function wbb_holds(l : line_t) : boolean;
begin
  return exists e : wbb_t do wbb[e].state != W_FREE & wbb[e].line = l endexists;
end;

function all_done() : boolean;
begin
  return (forall s : src_t do created[s] = OPS_PER_SRC endforall)
       & (forall o : op_t do ops[o].state = OP_DONE endforall)
       & (forall m : mshr_t do !mshrs[m].valid endforall)
       & (forall e : wbb_t do wbb[e].state = W_FREE endforall)
       & da_count = 0;
end;

procedure push_dop(d : dop_rec);
begin
  assert da_count < DA_DEPTH "data array queue overflow";
  da_queue[da_count] := d;
  da_count := da_count + 1;
end;

procedure clear_dop(var d : dop_rec);
begin
  undefine d;
  d.to_wbb := false;
  d.victim_done := false;
  d.wr_line := false;
  d.cb_hit := false;
  d.action := A_NONE;
end;

procedure retire(s : src_t);
begin
  head[s] := head[s] + 1;
end;

procedure cancel(s : src_t; why : block_t);
begin
  blocked[s] := why;
end;

procedure wake(why : block_t);
begin
  for s : src_t do
    if blocked[s] = why then
      blocked[s] := B_NONE;
    endif;
  endfor;
end;

procedure park(o : op_t; m : mshr_t);
begin
  alias ms : mshrs[m] do
    if ms.count = 0 then
      ms.head := o;
    else
      ops[ms.tail].next := o;
    endif;
    ms.tail := o;
    ms.expect[ms.count] := o;
    ms.count := ms.count + 1;
  endalias;
  ops[o].state := OP_PARKED;
end;

procedure alloc_wbb(l : line_t; var e : wbb_t);
begin
  e := wbb_free();
  wbb[e].state := W_WAIT_DATA;
  wbb[e].line := l;
  wbb[e].rank := wbb_busy_count() - 1;
end;

procedure send_to_data(o : op_t; a : action_t; w : way_t);
var d : dop_rec;
begin
  clear_dop(d);
  d.action := a;
  d.op := o;
  d.way := w;
  d.line := ops[o].line;
  ops[o].state := OP_DATA;
  push_dop(d);
end;

-- Hit of a READ or UPDATE on way w: a buffered line is served from its
-- entry, and an update on a line that is not buffered takes an entry
procedure hit_op(o : op_t; w : way_t);
var d : dop_rec;
    k : kind_t;
    e : cb_t;
begin
  k := ops[o].kind;
  clear_dop(d);
  d.op := o;
  d.way := w;
  d.line := ops[o].line;
  switch k
  case K_READ:
    d.action := A_READ;
  case K_UPDATE:
    d.action := A_UPDATE;
  endswitch;
  if k != K_READ then
    tags[w].state := T_DIRTY;
  endif;
  if buffered(w) then
    e := cb_of(w);
    d.cb_hit := true;
    d.cb_idx := e;
    if k = K_UPDATE then
      d.wr_line := true;
    endif;
    cb_touch(e);
  elsif k = K_UPDATE then
    e := cb_take_id();
    cb[e].valid := true;
    cb[e].way := w;
    d.cb_idx := e;
    cb_touch(e);
  endif;
  ops[o].state := OP_DATA;
  push_dop(d);
end;

-- Maintenance on a resident line; the caller has checked for a write-back entry
procedure maint_op(o : op_t; w : way_t);
var d : dop_rec;
    k : kind_t;
    e : wbb_t;
begin
  k := ops[o].kind;
  clear_dop(d);
  d.action := A_MAINT;
  d.op := o;
  d.way := w;
  d.line := ops[o].line;
  if buffered(w) then
    d.cb_hit := true;
    d.cb_idx := cb_of(w);
  endif;
  if tags[w].state = T_DIRTY & k != K_INVAL then
    alloc_wbb(ops[o].line, e);
    d.to_wbb := true;
    d.wbb := e;
    d.wr_line := d.cb_hit & k = K_CLEAN;
    tags[w].state := T_CLEAN;
  endif;
  if k != K_CLEAN then
    tags[w].state := T_INVALID;
    undefine tags[w].line;
    if d.cb_hit then
      cb_free(d.cb_idx);
    endif;
  endif;
  ops[o].state := OP_DATA;
  push_dop(d);
end;

procedure complete(o : op_t);
var s : src_t;
    l : line_t;
begin
  s := src_of(o);
  l := ops[o].line;
  assert ops[o].state = OP_DATA "op completed twice or never issued";
  assert last_done[s][l] <= seq_of(o) "ops of one source on one line completed out of order";
  last_done[s][l] := seq_of(o) + 1;
  ops[o].state := OP_DONE;
  undefine ops[o].next;
end;

-- Every script of ops is a start state
ruleset k0 : kind_t; l0 : line_t; k1 : kind_t; l1 : line_t;
        k2 : kind_t; l2 : line_t; k3 : kind_t; l3 : line_t do
startstate "reset"
begin
  undefine ops;
  for o : op_t do
    ops[o].state := OP_QUEUED;
  endfor;
  ops[0].kind := k0;
  ops[0].line := l0;
  ops[1].kind := k1;
  ops[1].line := l1;
  ops[2].kind := k2;
  ops[2].line := l2;
  ops[3].kind := k3;
  ops[3].line := l3;
  for s : src_t do
    created[s] := OPS_PER_SRC;
    head[s] := 0;
    blocked[s] := B_NONE;
    for l : line_t do
      last_done[s][l] := 0;
    endfor;
  endfor;
  undefine tags;
  undefine data;
  for w : way_t do
    tags[w].state := T_INVALID;
  endfor;
  undefine mshrs;
  for m : mshr_t do
    mshrs[m].valid := false;
    ar_chan[m].valid := false;
    undefine ar_chan[m].line;
    r_chan[m].valid := false;
    undefine r_chan[m].failed;
    undefine r_chan[m].data;
  endfor;
  undefine wbb;
  for e : wbb_t do
    wbb[e].state := W_FREE;
    w_chan[e].valid := false;
    undefine w_chan[e].line;
    undefine w_chan[e].data;
    b_chan[e] := false;
  endfor;
  undefine cb;
  for e : cb_t do
    cb[e].valid := false;
    cb[e].dirty := false;
  endfor;
  cb_lru := 0;
  undefine da_queue;
  da_count := 0;
  for l : line_t do
    -- Distinct start values, so a read of the wrong line shows
    mem[l] := l;
    golden[l] := l;
  endfor;
end;
endruleset;

-- T2 decision for the oldest op of a source
ruleset s : src_t; v : way_t do
  rule "T2 source op"
    head[s] < created[s] & blocked[s] = B_NONE & da_count < DA_DEPTH
  ==>
  var o : op_t;
      k : kind_t;
      l : line_t;
      w : way_t;
      m : mshr_t;
      e : wbb_t;
      d : dop_rec;
      needs_victim : boolean;
      c : cb_t;
  begin
    o := s * OPS_PER_SRC + head[s];
    k := ops[o].kind;
    l := ops[o].line;
    needs_victim := !pending_valid(l) & !hit_way_valid(l) & !is_maint(k)
                    & any_allowed(s) & mshr_free_valid();
    -- Let only one victim choice run the other outcomes
    if (needs_victim & !victim_ok(s, v)) | (!needs_victim & v != 0) then
      return;
    endif;

    if pending_valid(l) then
      m := pending_mshr(l);
      if is_maint(k) then
        cancel(s, B_MSHR);
      else
        park(o, m);
        retire(s);
      endif;

    elsif hit_way_valid(l) then
      w := hit_way(l);
      if !is_maint(k) then
        hit_op(o, w);
        retire(s);
      elsif tags[w].state = T_DIRTY & k != K_INVAL & !wbb_free_valid() then
        cancel(s, B_WBB);
      else
        maint_op(o, w);
        retire(s);
      endif;

    elsif is_maint(k) then
      send_to_data(o, A_ACK, 0);
      retire(s);

    elsif !any_allowed(s) then
      cancel(s, B_MSHR);

    elsif !mshr_free_valid() then
      cancel(s, B_MSHR);

    elsif tags[v].state = T_DIRTY & !wbb_free_valid() then
      cancel(s, B_WBB);

    else
      clear_dop(d);
      -- A buffered victim leaves the buffer; a dirty one is read from its entry
      if tags[v].state != T_INVALID & buffered(v) then
        c := cb_of(v);
        if tags[v].state = T_DIRTY then
          d.cb_hit := true;
          d.cb_idx := c;
        endif;
        cb_free(c);
      endif;
      if tags[v].state = T_DIRTY then
        alloc_wbb(tags[v].line, e);
        d.to_wbb := true;
        d.wbb := e;
      endif;
      assert in_mask(s, v) "victim outside the partition mask";
      d.way := v;
      d.line := l;
      d.op := o;
      tags[v].line := l;
      m := mshr_free();
      mshrs[m].valid := true;
      mshrs[m].state := M_VICTIM;
      mshrs[m].line := l;
      mshrs[m].way := v;
      mshrs[m].failed := false;
      mshrs[m].count := 0;
      park(o, m);
      tags[v].state := (k = K_READ) ? T_CLEAN : T_DIRTY;
      d.victim_done := true;
      d.mshr := m;
      push_dop(d);
      retire(s);
    endif;
  end;
endruleset;

-- T2 decision for the next replay of an MSHR
ruleset m : mshr_t do
  rule "T2 replay"
    mshrs[m].valid & mshrs[m].state = M_REPLAY & mshrs[m].count > 0 & da_count < DA_DEPTH
  ==>
  var o : op_t;
      w : way_t;
  begin
    alias ms : mshrs[m] do
      o := ms.head;
      assert ms.expect[0] = o "replay out of arrival order";
      for j : 0 .. NUM_OPS - 2 do
        if j + 1 < ms.count then
          ms.expect[j] := ms.expect[j + 1];
        endif;
      endfor;
      undefine ms.expect[ms.count - 1];
      w := ms.way;
      assert tags[w].state != T_INVALID & tags[w].line = ops[o].line "replay finds its line gone";
      if ms.failed then
        send_to_data(o, A_ERROR, w);
        if ms.count = 1 then
          tags[w].state := T_INVALID;
          undefine tags[w].line;
        endif;
      elsif is_maint(ops[o].kind) then
        -- Only reached if maintenance were parked; a replay cannot cancel
        assert tags[w].state != T_DIRTY | ops[o].kind = K_INVAL | wbb_free_valid()
          "maintenance replay lacks a write-back entry";
        maint_op(o, w);
      else
        hit_op(o, w);
      endif;
      ms.count := ms.count - 1;
      if ms.count = 0 then
        undefine ms;
        ms.valid := false;
        wake(B_MSHR);
      else
        ms.head := ops[o].next;
      endif;
    endalias;
  end;
endruleset;

-- Data array takes the oldest op
rule "data array"
  da_count > 0
==>
var d : dop_rec;
    o : op_t;
    k : kind_t;
    base : val_t;
    result : val_t;
    is_copy : boolean;
    is_evict : boolean;
    is_drop : boolean;
    is_update : boolean;
    is_take : boolean;
begin
  d := da_queue[0];
  for j : 0 .. DA_DEPTH - 2 do
    da_queue[j] := da_queue[j + 1];
  endfor;
  undefine da_queue[DA_DEPTH - 1];
  da_count := da_count - 1;

  -- Line from the entry or the array, when the op reads it
  if d.cb_hit then
    base := cb[d.cb_idx].data;
  elsif d.to_wbb | d.action = A_READ | d.action = A_UPDATE then
    base := data[d.way];
  endif;
  o := d.op;
  k := ops[o].kind;
  is_copy := d.cb_hit & d.action = A_MAINT & (k = K_CLEAN | k = K_CLEAN_INVAL);
  is_evict := d.cb_hit & d.to_wbb & !is_copy;
  is_drop := is_evict | (d.cb_hit & d.action = A_MAINT & (k = K_INVAL | k = K_CLEAN_INVAL));
  is_update := d.cb_hit & d.wr_line & !is_evict & !is_copy;
  is_take := d.action = A_UPDATE & !d.cb_hit;

  if d.to_wbb then
    assert wbb[d.wbb].state = W_WAIT_DATA "line for a write-back entry not waiting";
    wbb[d.wbb].data := base;
    wbb[d.wbb].state := W_HOLD;
  endif;
  if d.victim_done then
    if !mshrs[d.mshr].valid | mshrs[d.mshr].state != M_VICTIM then
      error "victim done for an MSHR that does not expect it";
    endif;
    mshrs[d.mshr].state := M_SEND;
  endif;

  switch d.action
  case A_READ:
    assert base = golden[d.line] "read does not return the latest write";
    complete(o);
  case A_UPDATE:
    assert base = golden[d.line] "update applied to stale data";
    golden[d.line] := (golden[d.line] + 1) % VAL_MOD;
    result := golden[d.line];
    complete(o);
  case A_MAINT:
    -- INVALIDATE discards dirty data, so the line's value is what memory will hold
    if k = K_INVAL then
      golden[d.line] := mem_view(d.line);
    else
      assert mem_view(d.line) = golden[d.line] "clean leaves memory behind the latest write";
    endif;
    if d.wr_line then
      result := base;
    endif;
    complete(o);
  case A_ACK, A_ERROR:
    complete(o);
  case A_NONE:
  endswitch;

  -- One array write: the op's own line, or the line that a take displaces
  if d.wr_line & !is_update then
    data[d.way] := result;
  endif;
  if is_take & cb[d.cb_idx].dirty then
    data[cb[d.cb_idx].data_way] := cb[d.cb_idx].data;
  endif;
  if is_update | is_take then
    cb[d.cb_idx].data := result;
    cb[d.cb_idx].dirty := true;
  endif;
  if is_take then
    cb[d.cb_idx].data_way := d.way;
  endif;
  if is_copy then
    cb[d.cb_idx].dirty := false;
  endif;
  if is_drop then
    cb[d.cb_idx].dirty := false;
    undefine cb[d.cb_idx].data;
    undefine cb[d.cb_idx].data_way;
  endif;
end;

-- MSHR sends its read once no write-back entry holds the line
ruleset m : mshr_t do
  rule "MSHR read request"
    mshrs[m].valid & mshrs[m].state = M_SEND & !wbb_holds(mshrs[m].line)
  ==>
  begin
    ar_chan[m].valid := true;
    ar_chan[m].line := mshrs[m].line;
    mshrs[m].state := M_SENT;
  end;
endruleset;

-- Memory answers reads in any order, with or without an error
ruleset m : mshr_t; fail : boolean do
  rule "memory read"
    ar_chan[m].valid
  ==>
  begin
    r_chan[m].valid := true;
    r_chan[m].failed := fail;
    if !fail then
      r_chan[m].data := mem[ar_chan[m].line];
    endif;
    ar_chan[m].valid := false;
    undefine ar_chan[m].line;
  end;
endruleset;

ruleset m : mshr_t do
  rule "fill arrives"
    r_chan[m].valid
  ==>
  begin
    if !mshrs[m].valid | mshrs[m].state != M_SENT then
      error "fill for an MSHR that does not expect it";
    endif;
    if r_chan[m].failed then
      mshrs[m].failed := true;
    else
      data[mshrs[m].way] := r_chan[m].data;
    endif;
    mshrs[m].state := M_REPLAY;
    r_chan[m].valid := false;
    undefine r_chan[m].failed;
    undefine r_chan[m].data;
  end;
endruleset;

-- Write-back entry sends once no older entry holds its line
ruleset e : wbb_t do
  rule "write-back request"
    wbb[e].state = W_HOLD
    & !(exists f : wbb_t do f != e & wbb[f].state != W_FREE & wbb[f].line = wbb[e].line
                           & wbb[f].rank < wbb[e].rank endexists)
  ==>
  begin
    w_chan[e].valid := true;
    w_chan[e].line := wbb[e].line;
    w_chan[e].data := wbb[e].data;
    wbb[e].state := W_SENT;
  end;
endruleset;

ruleset e : wbb_t do
  rule "memory write"
    w_chan[e].valid
  ==>
  begin
    mem[w_chan[e].line] := w_chan[e].data;
    w_chan[e].valid := false;
    undefine w_chan[e].line;
    undefine w_chan[e].data;
    b_chan[e] := true;
  end;
endruleset;

ruleset e : wbb_t do
  rule "write response arrives"
    b_chan[e]
  ==>
  var r : rank_t;
  begin
    if wbb[e].state != W_SENT then
      error "write response for an entry that does not expect it";
    endif;
    r := wbb[e].rank;
    undefine wbb[e];
    wbb[e].state := W_FREE;
    for f : wbb_t do
      if wbb[f].state != W_FREE & wbb[f].rank > r then
        wbb[f].rank := wbb[f].rank - 1;
      endif;
    endfor;
    b_chan[e] := false;
    wake(B_WBB);
  end;
endruleset;

rule "quiescent"
  all_done()
==>
begin
end;

invariant "no line in two ways"
  forall a : way_t do forall b : way_t do
    (a != b & tags[a].state != T_INVALID & tags[b].state != T_INVALID) -> tags[a].line != tags[b].line
  endforall endforall;

invariant "no two MSHRs for one line"
  forall a : mshr_t do forall b : mshr_t do
    (a != b & mshrs[a].valid & mshrs[b].valid) -> mshrs[a].line != mshrs[b].line
  endforall endforall;

invariant "pending line installed in its way"
  forall m : mshr_t do
    mshrs[m].valid -> (tags[mshrs[m].way].state != T_INVALID & tags[mshrs[m].way].line = mshrs[m].line)
  endforall;

invariant "MSHR list never empty before its last replay"
  forall m : mshr_t do mshrs[m].valid -> mshrs[m].count > 0 endforall;

invariant "parked ops are exactly the listed ones"
  (forall m : mshr_t do
     mshrs[m].valid ->
       forall j : 0 .. NUM_OPS - 1 do j < mshrs[m].count -> ops[mshrs[m].expect[j]].state = OP_PARKED endforall
   endforall)
  & (forall o : op_t do
       ops[o].state = OP_PARKED ->
         exists m : mshr_t do mshrs[m].valid &
           exists j : 0 .. NUM_OPS - 1 do j < mshrs[m].count & mshrs[m].expect[j] = o endexists
         endexists
     endforall);

invariant "buffered line resident"
  forall e : cb_t do
    cb[e].valid -> tags[cb[e].way].state != T_INVALID
  endforall;

invariant "at most one buffer entry a line"
  forall a : cb_t do forall b : cb_t do
    (a != b & cb[a].valid & cb[b].valid) -> cb[a].way != cb[b].way
  endforall endforall;

invariant "memory and cache agree when idle"
  all_done() ->
    (forall e : cb_t do cb[e].valid -> cb[e].data_way = cb[e].way endforall)
    & forall l : line_t do
      (exists w : way_t do tags[w].state != T_INVALID & tags[w].line = l endexists)
        ? (forall w : way_t do (tags[w].state != T_INVALID & tags[w].line = l) ->
             ((exists e : cb_t do cb[e].valid & cb[e].way = w endexists)
                ? (forall e : cb_t do (cb[e].valid & cb[e].way = w) ->
                     (cb[e].data = golden[l] & (!cb[e].dirty -> data[w] = golden[l]))
                   endforall)
                : data[w] = golden[l])
             & (tags[w].state = T_CLEAN -> mem[l] = golden[l])
           endforall)
        : mem[l] = golden[l]
    endforall;

liveness "every op completes"
  all_done();
