-- Slice tag pipeline model, one rule firing per clock

const
  NUM_LINES : 2;
  NUM_WAYS : 2;
  NUM_MSHRS : 2;
  NUM_SRCS : 2;
  OPS_SRC0 : 1;
  OPS_SRC1 : 2;
  OPS_MAX : 2;
  NUM_OPS : OPS_SRC0 + OPS_SRC1;
  NUM_CB : 1;
  VAL_MOD : 4;

type
  line_t : 0 .. NUM_LINES - 1;
  way_t : 0 .. NUM_WAYS - 1;
  half_t : 0 .. 1;
  mshr_t : 0 .. NUM_MSHRS - 1;
  cb_t : 0 .. NUM_CB - 1;
  src_t : 0 .. NUM_SRCS - 1;
  op_t : 0 .. NUM_OPS - 1;
  seq_t : 0 .. OPS_MAX;
  count_t : 0 .. NUM_OPS;
  val_t : 0 .. VAL_MOD - 1;
  line_val_t : array [half_t] of val_t;

  kind_t : enum { K_READ, K_FULL, K_UPDATE, K_CLEAN, K_INVAL, K_CLEAN_INVAL };
  tag_state_t : enum { T_INVALID, T_CLEAN, T_DIRTY };
  op_state_t : enum { OP_QUEUED, OP_PARKED, OP_DATA, OP_DONE };
  mshr_state_t : enum { M_VICTIM, M_SEND, M_SENT, M_BEAT1, M_FILLED, M_REPLAY };
  wbb_state_t : enum { W_FREE, W_WAIT_DATA, W_HOLD, W_SENT };
  block_t : enum { B_NONE, B_MSHR, B_WBB };
  action_t : enum { A_NONE, A_READ, A_FULL, A_UPDATE, A_MAINT, A_ACK, A_ERROR };

  tag_rec : record
    state : tag_state_t;
    line : line_t;
  end;
  tag_set_t : array [way_t] of tag_rec;

  op_rec : record
    state : op_state_t;
    kind : kind_t;
    line : line_t;
    next : op_t;
  end;

  stage_rec : record
    valid : boolean;
    op : op_t;
    replay : boolean;
    mshr : mshr_t;
    failed : boolean;
    tags : tag_set_t;
    plru : way_t;
    line_match : array [mshr_t] of boolean;
    set_match : array [mshr_t] of boolean;
    cb_match : array [cb_t] of boolean;
  end;

  dop_rec : record
    valid : boolean;
    to_wbb : boolean;
    victim_done : boolean;
    mshr : mshr_t;
    action : action_t;
    op : op_t;
    way : way_t;
    wr_line : boolean;
    cb_hit : boolean;
    cb_idx : cb_t;
  end;

  cb_rec : record
    valid : boolean;
    way : way_t;
    dirty : boolean;
    data_way : way_t;
    data : line_val_t;
  end;

  mshr_rec : record
    valid : boolean;
    state : mshr_state_t;
    line : line_t;
    way : way_t;
    failed : boolean;
    head : op_t;
    tail : op_t;
    unsent : count_t;
    count : count_t;
    expect : array [0 .. NUM_OPS - 1] of op_t;
  end;

  replay_rec : record
    valid : boolean;
    op : op_t;
    mshr : mshr_t;
    failed : boolean;
  end;

  beat_rec : record
    valid : boolean;
    mshr : mshr_t;
    half : half_t;
    failed : boolean;
    data : val_t;
  end;

  rd_rec : record
    valid : boolean;
    line : line_t;
    half : half_t;
  end;

  wbb_rec : record
    state : wbb_state_t;
    line : line_t;
    data : line_val_t;
  end;

var
  ops : array [op_t] of op_rec;
  head : array [src_t] of seq_t;
  issue : array [src_t] of seq_t;
  arrived : array [src_t] of seq_t;
  blocked : array [src_t] of block_t;
  rr_last : src_t;
  last_done : array [src_t] of array [line_t] of seq_t;

  t1 : stage_rec;
  t2 : stage_rec;
  dop : dop_rec;
  d1 : dop_rec;

  tags : tag_set_t;
  plru : way_t;
  data : array [way_t] of line_val_t;
  mshrs : array [mshr_t] of mshr_rec;
  replay_q : replay_rec;
  fill_q : beat_rec;
  wbb : wbb_rec;
  cb : array [cb_t] of cb_rec;
  cb_lru : cb_t;

  mem : array [line_t] of line_val_t;
  golden : array [line_t] of line_val_t;
  rd_out : array [mshr_t] of rd_rec;
  r_in : beat_rec;
  wr_out : boolean;
  b_in : boolean;

-- Source 0 may use both ways, source 1 only way 1
function in_mask(s : src_t; w : way_t) : boolean;
begin
  return s = 0 | w = 1;
end;

function src_of(o : op_t) : src_t;
begin
  return (o < OPS_SRC0) ? 0 : 1;
end;

function seq_of(o : op_t) : seq_t;
begin
  return (o < OPS_SRC0) ? o : o - OPS_SRC0;
end;

function ops_of(s : src_t) : seq_t;
begin
  return (s = 0) ? OPS_SRC0 : OPS_SRC1;
end;

function op_at(s : src_t; q : seq_t) : op_t;
begin
  return (s = 0) ? q : OPS_SRC0 + q;
end;

function all_done() : boolean;
begin
  return (forall s : src_t do arrived[s] = ops_of(s) endforall)
       & (forall o : op_t do ops[o].state = OP_DONE endforall)
       & (forall m : mshr_t do !mshrs[m].valid endforall)
       & wbb.state = W_FREE & !t1.valid & !t2.valid & !dop.valid & !d1.valid;
end;

procedure clear_stage(var st : stage_rec);
begin
  undefine st;
  st.valid := false;
end;

procedure clear_dop(var d : dop_rec);
begin
  undefine d;
  d.valid := false;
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

-- The touched entry becomes the most recent one
procedure cb_touch(e : cb_t);
begin
  cb_lru := (e + 1) % NUM_CB;
end;

function same_line(a : line_val_t; b : line_val_t) : boolean;
begin
  return a[0] = b[0] & a[1] = b[1];
end;

-- Line as memory will hold it once the write-back entry drains
function mem_view(l : line_t) : line_val_t;
begin
  if (wbb.state = W_HOLD | wbb.state = W_SENT) & wbb.line = l then
    return wbb.data;
  endif;
  return mem[l];
end;

-- Every script of ops is a start state
ruleset k0 : kind_t; l0 : line_t; k1 : kind_t; l1 : line_t;
        k2 : kind_t; l2 : line_t do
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
  for s : src_t do
    head[s] := 0;
    issue[s] := 0;
    arrived[s] := 0;
    blocked[s] := B_NONE;
    for l : line_t do
      last_done[s][l] := 0;
    endfor;
  endfor;
  rr_last := NUM_SRCS - 1;
  clear_stage(t1);
  clear_stage(t2);
  clear_dop(dop);
  clear_dop(d1);
  undefine tags;
  for w : way_t do
    tags[w].state := T_INVALID;
  endfor;
  plru := 0;
  undefine data;
  undefine mshrs;
  for m : mshr_t do
    mshrs[m].valid := false;
    undefine rd_out[m];
    rd_out[m].valid := false;
  endfor;
  undefine replay_q;
  replay_q.valid := false;
  undefine fill_q;
  fill_q.valid := false;
  undefine wbb;
  wbb.state := W_FREE;
  undefine cb;
  for e : cb_t do
    cb[e].valid := false;
    cb[e].dirty := false;
  endfor;
  cb_lru := 0;
  for l : line_t do
    for h : half_t do
      -- Distinct start values, so a read of the wrong line shows
      mem[l][h] := (2 * l + h) % VAL_MOD;
      golden[l][h] := (2 * l + h) % VAL_MOD;
    endfor;
  endfor;
  undefine r_in;
  r_in.valid := false;
  wr_out := false;
  b_in := false;
end;
endruleset;

-- A source's next op reaches its input queue
ruleset s : src_t do
  rule "op arrives"
    arrived[s] < ops_of(s)
  ==>
  begin
    arrived[s] := arrived[s] + 1;
  end;
endruleset;

-- Memory returns one read beat, beats of different reads in any order
ruleset m : mshr_t; fail : boolean do
  rule "memory read beat"
    rd_out[m].valid & !r_in.valid
  ==>
  begin
    r_in.valid := true;
    r_in.mshr := m;
    r_in.half := rd_out[m].half;
    r_in.failed := fail;
    if fail then
      undefine r_in.data;
    else
      r_in.data := mem[rd_out[m].line][rd_out[m].half];
    endif;
    if rd_out[m].half = 1 then
      undefine rd_out[m];
      rd_out[m].valid := false;
    else
      rd_out[m].half := 1;
    endif;
  end;
endruleset;

rule "memory write"
  wr_out & !b_in
==>
begin
  mem[wbb.line] := wbb.data;
  wr_out := false;
  b_in := true;
end;

-- One clock of the slice
ruleset da_hold : boolean do
  rule "clock"
    !all_done()
  ==>
  var
    fill_way : way_t;
    fill_now : boolean;
    d1_go : boolean;
    da_ready : boolean;
    stall : boolean;
    mshr_freed : boolean;
    wbb_freed : boolean;
    -- T2 outcome
    t2_fire : boolean;
    tag_we : boolean;
    new_tags : tag_set_t;
    plru_we : boolean;
    new_plru : way_t;
    alloc : boolean;
    alloc_id : mshr_t;
    alloc_line : line_t;
    cancel : boolean;
    cancel_src : src_t;
    cancel_why : block_t;
    new_dop : dop_rec;
    o : op_t;
    s : src_t;
    k : kind_t;
    l : line_t;
    w : way_t;
    v : way_t;
    m : mshr_t;
    hit : boolean;
    pend : boolean;
    pend_id : mshr_t;
    allowed : array [way_t] of boolean;
    any_allowed : boolean;
    any_inv : boolean;
    free_ok : boolean;
    free_id : mshr_t;
    park_now : boolean;
    park_id : mshr_t;
    park_op : op_t;
    retire_replay : boolean;
    next_t1 : stage_rec;
    take : boolean;
    pick : src_t;
    found : boolean;
    c : src_t;
    tags_read : tag_set_t;
    plru_read : way_t;
    mshrs_seen : array [mshr_t] of mshr_rec;
    cb_seen : array [cb_t] of boolean;
    buffered : array [way_t] of boolean;
    cb_idx_of : array [way_t] of cb_t;
    take_id : cb_t;
    cb_take : boolean;
    cb_free : boolean;
    cb_free_id : cb_t;
    cb_touch_now : boolean;
    cb_touch_id : cb_t;
    base : line_val_t;
    result : line_val_t;
    mk : kind_t;
    is_copy : boolean;
    is_evict : boolean;
    is_drop : boolean;
    is_update : boolean;
    is_take : boolean;
    maint : boolean;
  begin
    -- RAM contents seen by this cycle's T0 read, and MSHRs seen by the T1 lookup
    tags_read := tags;
    plru_read := plru;
    mshrs_seen := mshrs;
    for e : cb_t do
      cb_seen[e] := cb[e].valid;
    endfor;
    mshr_freed := false;
    wbb_freed := false;

    -- Data stage: fill write first, then the op unless the fill holds its way
    fill_now := fill_q.valid;
    if fill_now then
      fill_way := mshrs[fill_q.mshr].way;
      if !fill_q.failed then
        data[fill_way][fill_q.half] := fill_q.data;
      endif;
      if fill_q.half = 1 then
        assert mshrs[fill_q.mshr].state = M_FILLED "second fill beat in wrong state";
        mshrs[fill_q.mshr].state := M_REPLAY;
      endif;
      undefine fill_q;
      fill_q.valid := false;
    endif;

    d1_go := d1.valid & !da_hold & !(fill_now & fill_way = d1.way);
    if d1_go then
      -- Line from the entry or the array, read before this cycle's writes
      if d1.cb_hit then
        base := cb[d1.cb_idx].data;
      else
        base := data[d1.way];
      endif;
      mk := ops[d1.op].kind;
      is_copy := d1.cb_hit & d1.action = A_MAINT & (mk = K_CLEAN | mk = K_CLEAN_INVAL);
      is_evict := d1.cb_hit & d1.to_wbb & !is_copy;
      is_drop := is_evict | (d1.cb_hit & d1.action = A_MAINT & (mk = K_INVAL | mk = K_CLEAN_INVAL));
      is_update := d1.cb_hit & d1.wr_line & !is_evict & !is_copy;
      is_take := d1.action = A_UPDATE & !d1.cb_hit;
      if d1.to_wbb then
        assert wbb.state = W_WAIT_DATA "victim line for an entry that is not waiting";
        wbb.data := base;
        wbb.state := W_HOLD;
      endif;
      if d1.victim_done then
        if !mshrs[d1.mshr].valid | mshrs[d1.mshr].state != M_VICTIM then
          error "victim done for an MSHR that does not expect it";
        endif;
        mshrs[d1.mshr].state := M_SEND;
      endif;
      result := base;
      switch d1.action
      case A_READ:
        assert same_line(base, golden[ops[d1.op].line]) "read does not return the latest write";
        complete(d1.op);
      case A_UPDATE:
        l := ops[d1.op].line;
        assert same_line(base, golden[l]) "update applied to stale data";
        golden[l][0] := (golden[l][0] + 1) % VAL_MOD;
        result := golden[l];
        complete(d1.op);
      case A_FULL:
        l := ops[d1.op].line;
        golden[l][0] := (d1.op + 1) % VAL_MOD;
        golden[l][1] := (d1.op + 2) % VAL_MOD;
        result := golden[l];
        complete(d1.op);
      case A_MAINT:
        -- INVALIDATE discards dirty data, so the line's value is what memory will hold
        l := ops[d1.op].line;
        if mk = K_INVAL then
          golden[l] := mem_view(l);
        else
          assert same_line(mem_view(l), golden[l]) "clean leaves memory behind the latest write";
        endif;
        complete(d1.op);
      case A_ACK, A_ERROR:
        complete(d1.op);
      case A_NONE:
      endswitch;

      -- One array write: the op's own line, or the line that a take displaces
      if d1.wr_line & !is_update then
        data[d1.way] := result;
      endif;
      if is_take & cb[d1.cb_idx].dirty then
        data[cb[d1.cb_idx].data_way] := cb[d1.cb_idx].data;
      endif;
      if is_update | is_take then
        cb[d1.cb_idx].data := result;
        cb[d1.cb_idx].dirty := true;
      endif;
      if is_take then
        cb[d1.cb_idx].data_way := d1.way;
      endif;
      if is_copy then
        cb[d1.cb_idx].dirty := false;
      endif;
      if is_drop then
        cb[d1.cb_idx].dirty := false;
        undefine cb[d1.cb_idx].data;
        undefine cb[d1.cb_idx].data_way;
      endif;
      clear_dop(d1);
    endif;

    da_ready := !d1.valid;
    stall := dop.valid & !da_ready;
    if dop.valid & da_ready then
      d1 := dop;
      clear_dop(dop);
    endif;

    -- T2 decision
    t2_fire := t2.valid & !stall;
    tag_we := false;
    plru_we := false;
    alloc := false;
    cancel := false;
    park_now := false;
    retire_replay := false;
    cb_take := false;
    cb_free := false;
    cb_touch_now := false;
    new_tags := t2.tags;
    clear_dop(new_dop);
    if t2_fire then
      o := t2.op;
      s := src_of(o);
      k := ops[o].kind;
      l := ops[o].line;
      hit := exists x : way_t do t2.tags[x].state != T_INVALID & t2.tags[x].line = l endexists;
      if hit then
        for x : way_t do
          if t2.tags[x].state != T_INVALID & t2.tags[x].line = l then
            w := x;
          endif;
        endfor;
      endif;
      pend := false;
      for x : mshr_t do
        if t2.line_match[x] & mshrs[x].valid & !(t2.replay & x = t2.mshr) then
          pend := true;
          pend_id := x;
        endif;
      endfor;
      any_allowed := false;
      any_inv := false;
      for x : way_t do
        allowed[x] := in_mask(s, x)
                      & !(exists y : mshr_t do t2.set_match[y] & mshrs[y].valid & mshrs[y].way = x endexists);
        any_allowed := any_allowed | allowed[x];
        any_inv := any_inv | (allowed[x] & t2.tags[x].state = T_INVALID);
      endfor;
      free_ok := exists x : mshr_t do !mshrs[x].valid endexists;
      for x : mshr_t do
        if !mshrs[NUM_MSHRS - 1 - x].valid then
          free_id := NUM_MSHRS - 1 - x;
        endif;
      endfor;

      -- Buffered ways: the match registered in T1 and the live valid bits
      for x : way_t do
        buffered[x] := false;
      endfor;
      for e : cb_t do
        if t2.cb_match[e] & cb[e].valid then
          buffered[cb[e].way] := true;
          cb_idx_of[cb[e].way] := e;
        endif;
      endfor;
      -- Take the lowest free entry, else the least recently used
      take_id := cb_lru;
      for x : cb_t do
        if !cb[NUM_CB - 1 - x].valid then
          take_id := NUM_CB - 1 - x;
        endif;
      endfor;

      new_dop.valid := false;
      new_dop.to_wbb := false;
      new_dop.victim_done := false;
      new_dop.wr_line := false;
      new_dop.cb_hit := false;
      new_dop.op := o;

      -- A replay acts on its MSHR's way
      if t2.replay then
        assert mshrs[t2.mshr].valid & mshrs[t2.mshr].state = M_REPLAY "replay of an idle MSHR";
        w := mshrs[t2.mshr].way;
        assert t2.tags[w].state != T_INVALID & t2.tags[w].line = l "replay finds its line gone";
        retire_replay := true;
      endif;
      maint := k = K_CLEAN | k = K_INVAL | k = K_CLEAN_INVAL;

      if (t2.replay & (t2.failed | !maint)) | (!pend & hit & !maint) then
        new_dop.valid := true;
        new_dop.way := w;
        if t2.replay & t2.failed then
          new_dop.action := A_ERROR;
          if mshrs[t2.mshr].count = 1 then
            tag_we := true;
            new_tags[w].state := T_INVALID;
            undefine new_tags[w].line;
          endif;
        else
          plru_we := true;
          new_plru := 1 - w;
          switch k
          case K_READ:
            new_dop.action := A_READ;
          case K_FULL:
            new_dop.action := A_FULL;
            new_dop.wr_line := true;
          case K_UPDATE:
            new_dop.action := A_UPDATE;
          endswitch;
          if k != K_READ & t2.tags[w].state = T_CLEAN then
            tag_we := true;
            new_tags[w].state := T_DIRTY;
          endif;
          -- Serve a buffered line from its entry, and bring an updated one in
          if buffered[w] then
            new_dop.cb_hit := true;
            new_dop.cb_idx := cb_idx_of[w];
            cb_touch_now := true;
            cb_touch_id := cb_idx_of[w];
            if k = K_UPDATE then
              new_dop.wr_line := true;
            endif;
          elsif k = K_UPDATE then
            new_dop.cb_idx := take_id;
            cb_take := true;
            cb_touch_now := true;
            cb_touch_id := take_id;
          endif;
        endif;

      elsif pend & !t2.replay then
        if maint then
          cancel := true;
          cancel_why := B_MSHR;
        else
          park_now := true;
          park_id := pend_id;
        endif;

      elsif hit | t2.replay then
        -- Maintenance on a resident line; a replay would only come if maintenance parked
        if t2.tags[w].state = T_DIRTY & k != K_INVAL & wbb.state != W_FREE then
          assert !t2.replay "maintenance replay lacks a write-back entry";
          cancel := true;
          cancel_why := B_WBB;
        else
          new_dop.valid := true;
          new_dop.action := A_MAINT;
          new_dop.way := w;
          if buffered[w] then
            new_dop.cb_hit := true;
            new_dop.cb_idx := cb_idx_of[w];
          endif;
          if t2.tags[w].state = T_DIRTY & k != K_INVAL then
            new_dop.to_wbb := true;
            new_dop.wr_line := buffered[w] & k = K_CLEAN;
            wbb.state := W_WAIT_DATA;
            wbb.line := l;
            tag_we := true;
            new_tags[w].state := T_CLEAN;
          endif;
          if k != K_CLEAN then
            tag_we := true;
            new_tags[w].state := T_INVALID;
            undefine new_tags[w].line;
            if buffered[w] then
              cb_free := true;
              cb_free_id := cb_idx_of[w];
            endif;
          endif;
        endif;

      elsif maint then
        new_dop.valid := true;
        new_dop.action := A_ACK;
        new_dop.way := 0;

      elsif !any_allowed | (k != K_FULL & !free_ok) then
        cancel := true;
        cancel_why := B_MSHR;

      else
        -- Victim: lowest invalid allowed way, else the PLRU way steered into the mask
        if any_inv then
          for x : way_t do
            if allowed[NUM_WAYS - 1 - x] & t2.tags[NUM_WAYS - 1 - x].state = T_INVALID then
              v := NUM_WAYS - 1 - x;
            endif;
          endfor;
        elsif allowed[t2.plru] then
          v := t2.plru;
        else
          v := 1 - t2.plru;
        endif;
        assert allowed[v] & in_mask(s, v) "victim outside the allowed ways";
        if t2.tags[v].state = T_DIRTY & wbb.state != W_FREE then
          cancel := true;
          cancel_why := B_WBB;
        else
          new_dop.valid := true;
          new_dop.way := v;
          -- A buffered victim leaves the buffer; a dirty one is read from its entry
          if buffered[v] then
            cb_free := true;
            cb_free_id := cb_idx_of[v];
          endif;
          if t2.tags[v].state = T_DIRTY then
            new_dop.to_wbb := true;
            if buffered[v] then
              new_dop.cb_hit := true;
              new_dop.cb_idx := cb_idx_of[v];
            endif;
            wbb.state := W_WAIT_DATA;
            wbb.line := t2.tags[v].line;
          endif;
          tag_we := true;
          new_tags[v].line := l;
          plru_we := true;
          new_plru := 1 - v;
          if k = K_FULL then
            new_tags[v].state := T_DIRTY;
            new_dop.action := A_FULL;
            new_dop.wr_line := true;
          else
            new_tags[v].state := (k = K_READ) ? T_CLEAN : T_DIRTY;
            new_dop.action := A_NONE;
            new_dop.victim_done := true;
            new_dop.mshr := free_id;
            alloc := true;
            alloc_id := free_id;
            alloc_line := l;
            park_now := true;
            park_id := free_id;
          endif;
        endif;
      endif;

      -- Apply T2 results
      if new_dop.valid then
        if new_dop.action != A_NONE then
          ops[o].state := OP_DATA;
        endif;
        dop := new_dop;
      endif;
      if tag_we then
        tags := new_tags;
      endif;
      if plru_we then
        plru := new_plru;
      endif;
      if cb_take then
        cb[take_id].valid := true;
        cb[take_id].way := w;
      endif;
      if cb_free then
        cb[cb_free_id].valid := false;
        undefine cb[cb_free_id].way;
      endif;
      if cb_touch_now then
        cb_touch(cb_touch_id);
      endif;
      if alloc then
        assert !mshrs[alloc_id].valid "allocating a busy MSHR";
        undefine mshrs[alloc_id];
        mshrs[alloc_id].valid := true;
        mshrs[alloc_id].state := M_VICTIM;
        mshrs[alloc_id].line := alloc_line;
        mshrs[alloc_id].way := v;
        mshrs[alloc_id].failed := false;
        mshrs[alloc_id].unsent := 0;
        mshrs[alloc_id].count := 0;
      endif;
      if retire_replay then
        alias ms : mshrs[t2.mshr] do
          assert ms.expect[0] = o "replay out of arrival order";
          for j : 0 .. NUM_OPS - 2 do
            if j + 1 < ms.count then
              ms.expect[j] := ms.expect[j + 1];
            endif;
          endfor;
          undefine ms.expect[ms.count - 1];
          ms.count := ms.count - 1;
          if ms.count = 0 then
            assert ms.unsent = 0 "MSHR freed with unsent ops";
            undefine ms;
            ms.valid := false;
            mshr_freed := true;
          endif;
        endalias;
      elsif cancel then
        assert seq_of(o) = head[s] "cancelled op is not the head of its source";
        cancel_src := s;
      else
        assert seq_of(o) = head[s] "op leaves T2 out of source order";
        head[s] := head[s] + 1;
      endif;
    endif;

    -- T1 to T2, with the bypass from T2
    if !stall then
      next_t1 := t1;
      if next_t1.valid & cancel & !next_t1.replay & src_of(next_t1.op) = cancel_src then
        clear_stage(next_t1);
      endif;
      if next_t1.valid then
        if tag_we then
          next_t1.tags := new_tags;
        endif;
        if plru_we then
          next_t1.plru := new_plru;
        endif;
        for x : mshr_t do
          next_t1.line_match[x] := (mshrs_seen[x].valid & mshrs_seen[x].line = ops[next_t1.op].line)
                                   | (alloc & alloc_id = x & alloc_line = ops[next_t1.op].line);
          next_t1.set_match[x] := mshrs_seen[x].valid | (alloc & alloc_id = x);
        endfor;
        -- Buffer match on the previous edge, with the entry that T2 changes now
        for e : cb_t do
          next_t1.cb_match[e] := cb_seen[e]
                                 & !(cb_take & take_id = e) & !(cb_free & cb_free_id = e);
          if cb_take & take_id = e then
            next_t1.cb_match[e] := true;
          endif;
        endfor;
        -- Frees in this cycle are caught by the live check in T2
      endif;
      t2 := next_t1;
    endif;

    -- T0: replay first, then round robin over unblocked sources
    if !stall then
      clear_stage(t1);
      take := false;
      if !(t2_fire & tag_we) then
        if replay_q.valid then
          take := true;
          t1.valid := true;
          t1.op := replay_q.op;
          t1.replay := true;
          t1.mshr := replay_q.mshr;
          t1.failed := replay_q.failed;
          undefine replay_q;
          replay_q.valid := false;
        else
          found := false;
          for x : src_t do
            c := (rr_last + 1 + x) % NUM_SRCS;
            if !found & issue[c] < arrived[c] & blocked[c] = B_NONE then
              found := true;
              pick := c;
            endif;
          endfor;
          if found then
            rr_last := pick;
            issue[pick] := issue[pick] + 1;
            if !(cancel & cancel_src = pick) then
              take := true;
              t1.valid := true;
              t1.op := op_at(pick, issue[pick] - 1);
              t1.replay := false;
              t1.failed := false;
            endif;
          endif;
        endif;
        if take then
          t1.tags := tags_read;
          -- PLRU read of a set that T2 writes this cycle returns old data; take T2's bits
          t1.plru := plru_we ? new_plru : plru_read;
          if !t1.replay then
            undefine t1.mshr;
          endif;
        endif;
      endif;
    endif;

    -- Cancel rewinds the source; a free in the same cycle leaves it unblocked
    if cancel then
      issue[cancel_src] := head[cancel_src];
      blocked[cancel_src] := cancel_why;
    endif;

    -- MSHRs: read request, fill beats, replay pop
    found := false;
    for x : mshr_t do
      if !found & mshrs[x].valid & mshrs[x].state = M_SEND
         & !(wbb.state != W_FREE & wbb.line = mshrs[x].line) then
        found := true;
        mshrs[x].state := M_SENT;
        rd_out[x].valid := true;
        rd_out[x].line := mshrs[x].line;
        rd_out[x].half := 0;
      endif;
    endfor;

    if r_in.valid then
      m := r_in.mshr;
      if !mshrs[m].valid | (r_in.half = 0 & mshrs[m].state != M_SENT)
         | (r_in.half = 1 & mshrs[m].state != M_BEAT1) then
        error "fill beat for an MSHR that does not expect it";
      endif;
      mshrs[m].failed := mshrs[m].failed | r_in.failed;
      mshrs[m].state := (r_in.half = 0) ? M_BEAT1 : M_FILLED;
      fill_q := r_in;
      undefine r_in;
      r_in.valid := false;
    endif;

    if !replay_q.valid then
      found := false;
      for x : mshr_t do
        if !found & mshrs[x].valid & mshrs[x].state = M_REPLAY & mshrs[x].unsent > 0 then
          found := true;
          replay_q.valid := true;
          replay_q.op := mshrs[x].head;
          replay_q.mshr := x;
          replay_q.failed := mshrs[x].failed;
          mshrs[x].unsent := mshrs[x].unsent - 1;
          if mshrs[x].unsent > 0 then
            mshrs[x].head := ops[mshrs[x].head].next;
          endif;
        endif;
      endfor;
    endif;

    -- Park on the MSHR list, after the replay pop of this cycle
    if park_now then
      alias ms : mshrs[park_id] do
        if ms.unsent = 0 then
          ms.head := o;
        else
          ops[ms.tail].next := o;
        endif;
        ms.tail := o;
        ms.expect[ms.count] := o;
        ms.unsent := ms.unsent + 1;
        ms.count := ms.count + 1;
      endalias;
      ops[o].state := OP_PARKED;
    endif;

    -- Write-back entry: send, then free on its response
    if wbb.state = W_HOLD then
      wbb.state := W_SENT;
      wr_out := true;
    endif;
    if b_in then
      assert wbb.state = W_SENT "write response for an entry that does not expect it";
      undefine wbb;
      wbb.state := W_FREE;
      b_in := false;
      wbb_freed := true;
    endif;

    -- Wake-ups
    for x : src_t do
      if (mshr_freed & blocked[x] = B_MSHR) | (wbb_freed & blocked[x] = B_WBB) then
        blocked[x] := B_NONE;
      endif;
    endfor;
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
  forall o : op_t do
    ops[o].state = OP_PARKED ->
      exists m : mshr_t do mshrs[m].valid &
        exists j : 0 .. NUM_OPS - 1 do j < mshrs[m].count & mshrs[m].expect[j] = o endexists
      endexists
  endforall;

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
    (forall e : cb_t do cb[e].valid -> (cb[e].data_way = cb[e].way) endforall)
    & forall l : line_t do
      (exists w : way_t do tags[w].state != T_INVALID & tags[w].line = l endexists)
        ? (forall w : way_t do (tags[w].state != T_INVALID & tags[w].line = l) ->
             ((exists e : cb_t do cb[e].valid & cb[e].way = w endexists)
                ? (forall e : cb_t do (cb[e].valid & cb[e].way = w) ->
                     (same_line(cb[e].data, golden[l]) & (!cb[e].dirty -> same_line(data[w], golden[l])))
                   endforall)
                : same_line(data[w], golden[l]))
             & (tags[w].state = T_CLEAN -> same_line(mem[l], golden[l]))
           endforall)
        : same_line(mem[l], golden[l])
    endforall;

liveness "every op completes"
  all_done();
