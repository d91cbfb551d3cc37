-- Reduction accumulator pipeline model, one rule firing per clock

const
  NUM_BANKS : 4;
  NUM_SLOTS : 3;
  MAX_BEATS : 5;
  WQ_DEPTH : 2;
  OUT_DEPTH : 4;
  -- R looks only at the head of the op FIFO, so one entry shows every order
  OPQ_DEPTH : 1;
  VAL_MOD : 4;
  WATCH_SLOT : 0;
  WATCH_VERSION : 0;
  -- Fail when R holds a slot with a credit in hand and the queue empty
  CHECK_RATE : true;

type
  beats_t : 1 .. MAX_BEATS;
  beat_t : 0 .. MAX_BEATS - 1;
  pos_t : 0 .. MAX_BEATS;
  bank_t : 0 .. NUM_BANKS - 1;
  slot_t : 0 .. NUM_SLOTS - 1;
  version_t : 0 .. 1;
  row_t : 0 .. NUM_SLOTS * 4 - 1;
  val_t : 0 .. VAL_MOD - 1;
  wq_count_t : 0 .. WQ_DEPTH;
  wq_index_t : 0 .. WQ_DEPTH - 1;
  out_count_t : 0 .. OUT_DEPTH;
  opq_count_t : 0 .. OPQ_DEPTH;
  opq_index_t : 0 .. OPQ_DEPTH - 1;

  act_t : enum { ACT_STORE, ACT_ADD, ACT_RESEND, ACT_DROP };

  op_rec : record
    act : act_t;
    result : boolean;
    slot : slot_t;
    version : version_t;
    tag : boolean;
  end;

  stage_rec : record
    valid : boolean;
    act : act_t;
    header : boolean;
    beat : beat_t;
    slot : slot_t;
    version : version_t;
    output : boolean;
    tag : boolean;
    data : val_t;
  end;

  wq_rec : record
    beat : beat_t;
    slot : slot_t;
    version : version_t;
    data : val_t;
  end;

var
  beats : beats_t;
  watch_beat : beat_t;

  opq : array [opq_index_t] of op_rec;
  opq_count : opq_count_t;
  pos : pos_t;
  credits : out_count_t;

  x_stage : stage_rec;
  w_stage : stage_rec;
  wq : array [wq_index_t] of wq_rec;
  wq_count : wq_count_t;

  bank_data : val_t;
  out_count : out_count_t;

  golden : val_t;
  arrive_tag : boolean;
  out_tag : boolean;
  out_open : boolean;
  out_next : pos_t;

function outputs(o : op_rec) : boolean;
begin
  return o.act = ACT_RESEND | ((o.act = ACT_STORE | o.act = ACT_ADD) & o.result);
end;

function writes(s : stage_rec) : boolean;
begin
  return s.valid & !s.header & (s.act = ACT_STORE | s.act = ACT_ADD);
end;

function reads(s : stage_rec) : boolean;
begin
  return s.valid & !s.header & (s.act = ACT_ADD | s.act = ACT_RESEND);
end;

-- Bank and row of beat b of a slot version, as the RTL maps them
function bank_of(s : slot_t; b : beat_t) : bank_t;
begin
  return (s + b) % NUM_BANKS;
end;

function row_of(s : slot_t; v : version_t; b : beat_t) : row_t;
begin
  return (s * 2 + v) * 2 + b / NUM_BANKS;
end;

-- Same bank and row, the only test that the rules of the design make
function same_place(s1 : slot_t; v1 : version_t; b1 : beat_t; s2 : slot_t; v2 : version_t; b2 : beat_t) : boolean;
begin
  return bank_of(s1, b1) = bank_of(s2, b2) & row_of(s1, v1, b1) = row_of(s2, v2, b2);
end;

-- The watched beat itself, whose value the checks follow
function watched(s : slot_t; v : version_t; b : beat_t) : boolean;
begin
  return s = WATCH_SLOT & v = WATCH_VERSION & b = watch_beat;
end;

-- The bank word that holds the watched beat
function at_watch(s : slot_t; v : version_t; b : beat_t) : boolean;
begin
  return same_place(s, v, b, WATCH_SLOT, WATCH_VERSION, watch_beat);
end;

function drained() : boolean;
begin
  return opq_count = 0 & !x_stage.valid & !w_stage.valid & wq_count = 0 & out_count = 0;
end;

procedure clear_stage(var s : stage_rec);
begin
  undefine s;
  s.valid := false;
end;

-- Check the order of the writes that land on the watched row
procedure land(e : wq_rec);
begin
  if at_watch(e.slot, e.version, e.beat) then
    assert e.data = (bank_data + 1) % VAL_MOD "writes to one row land out of order or twice";
    bank_data := e.data;
  endif;
end;

-- Check the packet framing of every output beat as W pushes it
procedure push_output(s : stage_rec);
begin
  assert out_count < OUT_DEPTH "output FIFO overflow";
  out_count := out_count + 1;
  if s.header then
    assert !out_open "header inside an output packet";
    assert s.tag = out_tag "output packet out of op order";
    out_open := true;
    out_next := 0;
  else
    assert out_open & s.tag = out_tag & s.beat = out_next "output beat out of order";
    if s.beat = beats - 1 then
      out_open := false;
      out_tag := !out_tag;
      undefine out_next;
    else
      out_next := out_next + 1;
    endif;
  endif;
end;

-- Every payload length and watched beat is a start state. The two versions
-- are symmetric, and so are the slots once the banks are renamed, so the
-- watched row is always in version 0 of slot 0.
ruleset p : beats_t; b : beat_t do
startstate "reset"
begin
  beats := p;
  watch_beat := b % p;
  undefine opq;
  opq_count := 0;
  pos := 0;
  credits := OUT_DEPTH;
  clear_stage(x_stage);
  clear_stage(w_stage);
  undefine wq;
  wq_count := 0;
  bank_data := 0;
  out_count := 0;
  golden := 0;
  arrive_tag := false;
  out_tag := false;
  out_open := false;
  undefine out_next;
end;
endruleset;

-- Slot table pushes a decided op. Only the watched slot takes both
-- versions, to keep the state count down.
ruleset a : act_t; r : boolean; s : slot_t; v : version_t do
  rule "op arrives"
    opq_count < OPQ_DEPTH & (r -> (a = ACT_STORE | a = ACT_ADD)) & (s != WATCH_SLOT -> v = WATCH_VERSION)
  ==>
  begin
    opq[opq_count].act := a;
    opq[opq_count].result := r;
    opq[opq_count].slot := s;
    opq[opq_count].version := v;
    if outputs(opq[opq_count]) then
      opq[opq_count].tag := arrive_tag;
      arrive_tag := !arrive_tag;
    else
      undefine opq[opq_count].tag;
    endif;
    opq_count := opq_count + 1;
  end;
endruleset;

-- Egress pops a beat and returns its credit
rule "egress pop"
  out_count > 0
==>
begin
  out_count := out_count - 1;
  credits := credits + 1;
end;

rule "clock"
  true
==>
var
  op : op_rec;
  slot : stage_rec;
  next_x : stage_rec;
  next_w : stage_rec;
  issue : boolean;
  last : boolean;
  read_valid : boolean;
  read_bank : bank_t;
  operand : val_t;
  entry : wq_rec;
  drain : boolean;
  drain_bank : bank_t;
  skip : boolean;
  skip_w : boolean;
  hold_w : boolean;
  bank_read : boolean;
  qbank : boolean;
begin
  clear_stage(slot);
  clear_stage(next_x);
  clear_stage(next_w);
  issue := false;
  skip := false;
  skip_w := false;
  hold_w := false;
  bank_read := false;
  qbank := false;
  last := false;
  read_valid := false;
  undefine read_bank;
  undefine operand;

  for i : wq_index_t do
    if i < wq_count & writes(w_stage) then
      if bank_of(wq[i].slot, wq[i].beat) = bank_of(w_stage.slot, w_stage.beat) then qbank := true; endif;
    endif;
  endfor;

  -- R: next slot of the head op
  if opq_count > 0 then
    op := opq[0];
    slot.valid := op.act != ACT_DROP;
    slot.act := op.act;
    slot.slot := op.slot;
    slot.version := op.version;
    slot.output := outputs(op);
    slot.header := slot.output & pos = 0;
    if slot.output then
      slot.tag := op.tag;
      last := pos = beats;
    else
      last := op.act = ACT_DROP | pos = beats - 1;
    endif;
    if slot.valid & !slot.header then
      slot.beat := slot.output ? pos - 1 : pos;
    endif;

    -- Skip the bank read of a row that X or W is writing
    skip := writes(x_stage) & reads(slot)
          & same_place(x_stage.slot, x_stage.version, x_stage.beat, slot.slot, slot.version, slot.beat);
    skip_w := writes(w_stage) & reads(slot)
            & same_place(w_stage.slot, w_stage.version, w_stage.beat, slot.slot, slot.version, slot.beat);
    bank_read := reads(slot) & !skip & !skip_w;
    issue := (!slot.output | credits > 0)
           & !(bank_read & wq_count = WQ_DEPTH & writes(w_stage)
               & bank_of(wq[0].slot, wq[0].beat) = bank_of(slot.slot, slot.beat)
               & (qbank | bank_of(w_stage.slot, w_stage.beat) = bank_of(slot.slot, slot.beat)));
    if CHECK_RATE & !issue & (!slot.output | credits > 0) & wq_count = 0 then
      error "R holds a slot with a credit although the write queue is empty";
    endif;

    -- Keep W's beat visible in the queue for a read that relies on it
    hold_w := issue & skip_w & !skip;

    if issue then
      if bank_read then
        read_valid := true;
        read_bank := bank_of(slot.slot, slot.beat);
        if at_watch(slot.slot, slot.version, slot.beat) then
          slot.data := bank_data;
        endif;
      endif;
      if slot.output then
        credits := credits - 1;
      endif;
      if slot.valid then
        next_x := slot;
      endif;
      if last then
        for i : opq_index_t do
          if i + 1 < opq_count then
            opq[i] := opq[i + 1];
          endif;
        endfor;
        undefine opq[opq_count - 1];
        opq_count := opq_count - 1;
        pos := 0;
      else
        pos := pos + 1;
      endif;
    endif;
  endif;

  -- X: operand from W, the queue youngest first, else the bank
  if x_stage.valid then
    next_w := x_stage;
    if !x_stage.header & watched(x_stage.slot, x_stage.version, x_stage.beat) then
      if reads(x_stage) then
        if !isundefined(x_stage.data) then
          operand := x_stage.data;
        endif;
        for i : wq_index_t do
          if i < wq_count
             & same_place(wq[i].slot, wq[i].version, wq[i].beat, x_stage.slot, x_stage.version, x_stage.beat) then
            operand := wq[i].data;
          endif;
        endfor;
        if writes(w_stage)
           & same_place(w_stage.slot, w_stage.version, w_stage.beat, x_stage.slot, x_stage.version, x_stage.beat) then
          operand := w_stage.data;
        endif;
        assert operand = golden "operand at X is not the newest value of its row";
      endif;
      if writes(x_stage) then
        if x_stage.act = ACT_ADD then
          golden := (operand + 1) % VAL_MOD;
        else
          golden := (golden + 1) % VAL_MOD;
        endif;
        next_w.data := golden;
      elsif x_stage.act = ACT_RESEND then
        next_w.data := operand;
      else
        undefine next_w.data;
      endif;
    else
      undefine next_w.data;
    endif;
  endif;

  -- Queue head writes its bank unless R reads that bank
  drain := wq_count > 0 & !(read_valid & read_bank = bank_of(wq[0].slot, wq[0].beat));
  undefine drain_bank;
  if drain then
    drain_bank := bank_of(wq[0].slot, wq[0].beat);
    land(wq[0]);
    for i : wq_index_t do
      if i + 1 < wq_count then
        wq[i] := wq[i + 1];
      endif;
    endfor;
    undefine wq[wq_count - 1];
  endif;

  -- W: output beat, then the write to its bank or the queue
  if w_stage.valid then
    if w_stage.output then
      push_output(w_stage);
    endif;
    if writes(w_stage) then
      undefine entry;
      entry.beat := w_stage.beat;
      entry.slot := w_stage.slot;
      entry.version := w_stage.version;
      if watched(w_stage.slot, w_stage.version, w_stage.beat) then
        entry.data := w_stage.data;
      endif;
      if !qbank & !hold_w & !(read_valid & read_bank = bank_of(w_stage.slot, w_stage.beat)) then
        -- Each bank is single-ported
        assert !(drain & drain_bank = bank_of(w_stage.slot, w_stage.beat)) "two writes to one bank in one cycle";
        land(entry);
        if drain then
          wq_count := wq_count - 1;
        endif;
      else
        assert wq_count < WQ_DEPTH | drain "write queue overflow";
        wq[wq_count - (drain ? 1 : 0)] := entry;
        if !drain then
          wq_count := wq_count + 1;
        endif;
      endif;
    elsif drain then
      wq_count := wq_count - 1;
    endif;
  elsif drain then
    wq_count := wq_count - 1;
  endif;

  x_stage := next_x;
  w_stage := next_w;
end;

invariant "credits match the beats in flight"
  credits + (x_stage.valid & x_stage.output ? 1 : 0) + (w_stage.valid & w_stage.output ? 1 : 0)
    + out_count = OUT_DEPTH;

invariant "bank holds every write when drained"
  drained() -> bank_data = golden;

liveness "pipeline drains"
  drained();
