-- Reduction slot protocol model

const
  NUM_WORKERS : 2;
  NUM_CHUNKS : 3;
  CHAN_DEPTH : 3;
  -- Set false to let each channel deliver its messages in any order
  ORDERED : true;
  -- Part of worker w for chunk k is 2^(w * NUM_CHUNKS + k)
  VAL_MAX : 64;

type
  worker_t : 0 .. NUM_WORKERS - 1;
  chunk_t : 0 .. NUM_CHUNKS - 1;
  progress_t : 0 .. NUM_CHUNKS;
  version_t : 0 .. 1;
  count_t : 0 .. NUM_WORKERS - 1;
  depth_t : 0 .. CHAN_DEPTH;
  slot_t : 0 .. CHAN_DEPTH - 1;
  value_t : 0 .. VAL_MAX;

  kind_t : enum { RESULT, RESEND };

  part_chan_t : record
    count : depth_t;
    chunk : array [slot_t] of chunk_t;
  end;

  result_msg_t : record
    kind : kind_t;
    version : version_t;
    data : value_t;
  end;

  result_chan_t : record
    count : depth_t;
    msg : array [slot_t] of result_msg_t;
  end;

var
  progress : array [worker_t] of progress_t;
  to_engine : array [worker_t] of part_chan_t;
  to_worker : array [worker_t] of result_chan_t;

  seen : array [version_t] of array [worker_t] of boolean;
  count : array [version_t] of count_t;
  stored : array [version_t] of value_t;

  taken : array [worker_t] of array [chunk_t] of boolean;

function part(w : worker_t; k : chunk_t) : value_t;
var p : value_t;
begin
  p := 1;
  for i : 0 .. NUM_WORKERS * NUM_CHUNKS - 1 do
    if i < w * NUM_CHUNKS + k then
      p := p * 2;
    endif;
  endfor;
  return p;
end;

function chunk_sum(k : chunk_t) : value_t;
var s : value_t;
begin
  s := 0;
  for w : worker_t do
    s := s + part(w, k);
  endfor;
  return s;
end;

function taken_count(k : chunk_t) : count_t;
var n : 0 .. NUM_WORKERS;
begin
  n := 0;
  for w : worker_t do
    if taken[w][k] then
      n := n + 1;
    endif;
  endfor;
  if n = NUM_WORKERS then
    return 0;
  endif;
  return n;
end;

function all_finished() : boolean;
begin
  return forall w : worker_t do progress[w] = NUM_CHUNKS endforall;
end;

function channels_empty() : boolean;
begin
  return forall w : worker_t do to_engine[w].count = 0 & to_worker[w].count = 0 endforall;
end;

-- Remove entry i of a channel and close the gap
procedure pop_part(w : worker_t; i : slot_t);
begin
  alias c : to_engine[w] do
    for j : slot_t do
      if j >= i & j + 1 < c.count then
        c.chunk[j] := c.chunk[j + 1];
      endif;
    endfor;
    undefine c.chunk[c.count - 1];
    c.count := c.count - 1;
  endalias;
end;

procedure pop_result(w : worker_t; i : slot_t);
begin
  alias c : to_worker[w] do
    for j : slot_t do
      if j >= i & j + 1 < c.count then
        c.msg[j] := c.msg[j + 1];
      endif;
    endfor;
    undefine c.msg[c.count - 1];
    c.count := c.count - 1;
  endalias;
end;

-- A full channel loses the message
procedure send_result(w : worker_t; k : kind_t; v : version_t);
begin
  alias c : to_worker[w] do
    if c.count < CHAN_DEPTH then
      c.msg[c.count].kind := k;
      c.msg[c.count].version := v;
      c.msg[c.count].data := stored[v];
      c.count := c.count + 1;
    endif;
  endalias;
end;

-- Slot protocol for one part that passed every check
procedure engine_take(w : worker_t; k : chunk_t);
var v : version_t;
begin
  v := k % 2;
  if !seen[v][w] then
    assert !taken[w][k] "part counted twice";
    taken[w][k] := true;
    seen[v][w] := true;
    seen[1 - v][w] := false;
    if count[v] = 0 then
      assert forall u : worker_t do k < 2 | progress[u] >= k - 1 endforall
        "version started again before every worker had its result";
      stored[v] := part(w, k);
    else
      stored[v] := stored[v] + part(w, k);
    endif;
    if count[v] + 1 = NUM_WORKERS then
      count[v] := 0;
      for u : worker_t do
        send_result(u, RESULT, v);
      endfor;
    else
      count[v] := count[v] + 1;
    endif;
  elsif count[v] = 0 then
    send_result(w, RESEND, v);
  endif;
end;

startstate "reset"
begin
  for w : worker_t do
    progress[w] := 0;
    to_engine[w].count := 0;
    undefine to_engine[w].chunk;
    to_worker[w].count := 0;
    undefine to_worker[w].msg;
    for k : chunk_t do
      taken[w][k] := false;
    endfor;
  endfor;

  -- State after a CLEAR walk; the stored data is left as it was
  for v : version_t do
    for w : worker_t do
      seen[v][w] := false;
    endfor;
    count[v] := 0;
  endfor;
  undefine stored;
end;

-- Send or resend the part of the chunk under way
ruleset w : worker_t do
  rule "worker sends part"
    progress[w] < NUM_CHUNKS & to_engine[w].count < CHAN_DEPTH
  ==>
  begin
    to_engine[w].chunk[to_engine[w].count] := progress[w];
    to_engine[w].count := to_engine[w].count + 1;
  end;
endruleset;

ruleset w : worker_t; i : slot_t do
  rule "network loses part"
    i < to_engine[w].count
  ==>
  begin
    pop_part(w, i);
  end;
endruleset;

ruleset w : worker_t; i : slot_t do
  rule "engine takes part"
    i < to_engine[w].count & (ORDERED -> i = 0)
  ==>
  var k : chunk_t;
  begin
    k := to_engine[w].chunk[i];
    pop_part(w, i);
    engine_take(w, k);
  end;
endruleset;

ruleset w : worker_t; i : slot_t do
  rule "network loses result"
    i < to_worker[w].count
  ==>
  begin
    pop_result(w, i);
  end;
endruleset;

-- A worker takes the result of its own chunk and ignores a late copy of the
-- previous one
ruleset w : worker_t; i : slot_t do
  rule "worker takes result"
    i < to_worker[w].count & (ORDERED -> i = 0)
  ==>
  var m : result_msg_t;
  begin
    m := to_worker[w].msg[i];
    pop_result(w, i);
    if progress[w] < NUM_CHUNKS & m.version = progress[w] % 2 then
      assert m.data = chunk_sum(progress[w]) "worker receives a wrong sum";
      progress[w] := progress[w] + 1;
    elsif progress[w] = 0 then
      error "result before the worker sent a part";
    else
      assert m.data = chunk_sum(progress[w] - 1) "late result differs from the one taken";
    endif;
  end;
endruleset;

rule "quiescent"
  all_finished() & channels_empty()
==>
begin
end;

invariant "count matches the parts taken"
  forall v : version_t do
    count[v] > 0 ->
      exists k : chunk_t do k % 2 = v & taken_count(k) = count[v] endexists
  endforall;

liveness "every worker finishes its chunks"
  all_finished();
