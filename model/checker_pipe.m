-- inbound checker pipeline, one rule firing per clock cycle
-- stream 1 sends only good objects, to keep the state count down

const
  NumStreams: 2;
  Depth: 3;
  LoopStage: 1;
  TableStage: 2;
  -- a header check ahead of the table stage misses the verdict written
  -- in the same cycle, and the model then fails
  HeaderStage: 2;
  CntMod: 8;
  CntHalf: 4;
  Window: 1;
  SkipLimit: 2;
  MaxObjects: 2;
  MaxFaults: 2;

type
  stream_t: 0..NumStreams-1;
  source_t: 0..NumStreams;
  stage_t: 0..Depth-1;
  cnt_t: 0..CntMod-1;
  skip_t: 0..SkipLimit;
  step_t: 0..2;
  object_count_t: 0..MaxObjects;
  fault_t: 0..MaxFaults;
  queue_t: 0..MaxObjects-1;

  kind_t: enum { KindOk, KindAxi, KindCrc, KindCounter };

  beat_t: record
    valid: boolean;
    stream: stream_t;
    first: boolean;
    last: boolean;
    counter: cnt_t;
    corrupt: boolean;
    err: boolean;
    skip_add: 0..1;
    crc_ok: boolean;
    cnt_ok: boolean;
    jump: boolean;
  end;

  table_t: record
    ref_valid: boolean;
    ref_cnt: cnt_t;
    skip: skip_t;
    open: boolean;
    hdr_cnt: cnt_t;
    hdr_cnt_ok: boolean;
    hdr_jump: boolean;
    err: boolean;
  end;

  crc_state_t: record
    open: boolean;
    ok: boolean;
  end;

  -- sequential reading of the rules, applied when a beat enters
  ghost_t: record
    ref_valid: boolean;
    ref_cnt: cnt_t;
    skip: skip_t;
    open: boolean;
    gen_cnt: cnt_t;
    hdr_cnt: cnt_t;
    err: boolean;
    corrupt: boolean;
    objects: object_count_t;
    in_pipe: 0..Depth;
    expect_count: 0..MaxObjects;
    expect: array [queue_t] of kind_t;
  end;

var
  pipe: array [stage_t] of beat_t;
  crc: array [stream_t] of crc_state_t;
  table: array [stream_t] of table_t;
  ghost: array [stream_t] of ghost_t;
  faults: fault_t;

function diff_of(a: cnt_t; b: cnt_t): cnt_t;
begin
  return (a + CntMod - b) % CntMod;
end;

function saturate(value: 0..SkipLimit+1): skip_t;
begin
  if value > SkipLimit then
    return SkipLimit;
  endif;
  return value;
end;

function done(): boolean;
begin
  for s: stream_t do
    if ghost[s].objects != MaxObjects | ghost[s].open | ghost[s].in_pipe != 0 then
      return false;
    endif;
  endfor;
  return true;
end;

function cost(open: boolean; step: step_t; bad: boolean): 0..2;
var
  total: 0..2;
begin
  total := 0;
  if !open & step != 1 then
    total := total + 1;
  endif;
  if bad then
    total := total + 1;
  endif;
  return total;
end;

-- counter check of a header beat against the stream table
procedure header_check(var b: beat_t);
var
  diff: cnt_t;
  limit: 0..Window+SkipLimit;
begin
  diff := diff_of(b.counter, table[b.stream].ref_cnt);
  limit := Window + saturate(table[b.stream].skip + b.skip_add);
  b.cnt_ok := !table[b.stream].ref_valid | (diff >= 1 & diff <= limit);
  b.jump := table[b.stream].ref_valid & diff > limit & diff < CntHalf;
end;

-- table stage, reads and writes the stream table and emits the verdict
procedure table_stage(b: beat_t);
var
  kind: kind_t;
  s: stream_t;
begin
  s := b.stream;
  if b.first then
    if table[s].open then
      error "header beat while the stream has an object open";
    endif;
    table[s].open := true;
    table[s].skip := saturate(table[s].skip + b.skip_add);
    table[s].hdr_cnt := b.counter;
    table[s].hdr_cnt_ok := b.cnt_ok;
    table[s].hdr_jump := b.jump;
    table[s].err := b.err;
  else
    if !table[s].open then
      error "data beat with no object open";
    endif;
    table[s].err := table[s].err | b.err;
  endif;

  if b.last then
    if table[s].err then
      kind := KindAxi;
    elsif !b.crc_ok then
      kind := KindCrc;
    elsif !table[s].hdr_cnt_ok then
      kind := KindCounter;
    else
      kind := KindOk;
    endif;

    if kind = KindOk | (kind = KindCounter & table[s].hdr_jump) then
      table[s].ref_valid := true;
      table[s].ref_cnt := table[s].hdr_cnt;
      table[s].skip := 0;
    else
      table[s].skip := saturate(table[s].skip + 1);
    endif;
    table[s].open := false;
    undefine table[s].hdr_cnt;
    undefine table[s].hdr_cnt_ok;
    undefine table[s].hdr_jump;
    undefine table[s].err;

    -- compare with the sequential reading
    assert ghost[s].expect_count > 0 "verdict for an object that has none due";
    assert ghost[s].expect[0] = kind "verdict differs from the sequential rules";
    for q: queue_t do
      if q + 1 < ghost[s].expect_count then
        ghost[s].expect[q] := ghost[s].expect[q + 1];
      else
        undefine ghost[s].expect[q];
      endif;
    endfor;
    ghost[s].expect_count := ghost[s].expect_count - 1;
  endif;
end;

-- crc loop stage, state selected by the beat's stream
procedure loop_stage(var b: beat_t);
begin
  if b.first then
    crc[b.stream].open := true;
    crc[b.stream].ok := !b.corrupt;
  else
    assert crc[b.stream].open "crc state used with no object open";
    crc[b.stream].ok := crc[b.stream].ok & !b.corrupt;
  endif;
  if b.last then
    b.crc_ok := crc[b.stream].ok;
    crc[b.stream].open := false;
    undefine crc[b.stream].ok;
  endif;
end;

-- sequential rules applied to a beat as it enters
procedure ghost_enter(b: beat_t);
var
  diff: cnt_t;
  kind: kind_t;
  cnt_ok: boolean;
  jump: boolean;
  s: stream_t;
begin
  s := b.stream;
  if b.first then
    ghost[s].open := true;
    ghost[s].hdr_cnt := b.counter;
    ghost[s].err := b.err;
    ghost[s].corrupt := b.corrupt;
    ghost[s].skip := saturate(ghost[s].skip + b.skip_add);
  else
    ghost[s].err := ghost[s].err | b.err;
    ghost[s].corrupt := ghost[s].corrupt | b.corrupt;
  endif;
  if b.last then
    diff := diff_of(ghost[s].hdr_cnt, ghost[s].ref_cnt);
    cnt_ok := !ghost[s].ref_valid | (diff >= 1 & diff <= Window + ghost[s].skip);
    jump := ghost[s].ref_valid & diff > Window + ghost[s].skip & diff < CntHalf;
    if ghost[s].err then
      kind := KindAxi;
    elsif ghost[s].corrupt then
      kind := KindCrc;
    elsif !cnt_ok then
      kind := KindCounter;
    else
      kind := KindOk;
    endif;
    if kind = KindOk | (kind = KindCounter & jump) then
      ghost[s].ref_valid := true;
      ghost[s].ref_cnt := ghost[s].hdr_cnt;
      ghost[s].skip := 0;
    else
      ghost[s].skip := saturate(ghost[s].skip + 1);
    endif;
    ghost[s].expect[ghost[s].expect_count] := kind;
    ghost[s].expect_count := ghost[s].expect_count + 1;
    ghost[s].open := false;
    ghost[s].objects := ghost[s].objects + 1;
    undefine ghost[s].hdr_cnt;
    undefine ghost[s].err;
    undefine ghost[s].corrupt;
  endif;
end;

-- one clock cycle: every stage moves, a beat of either stream or a bubble enters
ruleset source: source_t; step: step_t; last: boolean; corrupt: boolean;
        err: boolean; skip_add: 0..1 do
  rule "clock"
    source = NumStreams
    | (ghost[source].objects < MaxObjects
       & (!ghost[source].open | (step = 0 & skip_add = 0))
       & faults + cost(ghost[source].open, step, corrupt | err) <= MaxFaults
       & !(corrupt & err)
       & (source = 0 | (step = 1 & !corrupt & !err & skip_add = 0)))
  ==>
  var
    incoming: beat_t;
    leaving: beat_t;
  begin
    -- every stage reads the table as it was at the start of the cycle
    if HeaderStage < TableStage & pipe[HeaderStage].valid & pipe[HeaderStage].first then
      header_check(pipe[HeaderStage]);
    endif;

    leaving := pipe[TableStage];
    if leaving.valid then
      if HeaderStage = TableStage & leaving.first then
        header_check(leaving);
      endif;
      table_stage(leaving);
      ghost[leaving.stream].in_pipe := ghost[leaving.stream].in_pipe - 1;
    endif;
    if pipe[LoopStage].valid then
      loop_stage(pipe[LoopStage]);
    endif;

    -- shift
    for k: stage_t do
      if Depth - 1 - k > 0 then
        pipe[Depth - 1 - k] := pipe[Depth - 2 - k];
      endif;
    endfor;

    -- new beat
    if source = NumStreams then
      pipe[0].valid := false;
      undefine pipe[0].stream;
      undefine pipe[0].first;
      undefine pipe[0].last;
      undefine pipe[0].counter;
      undefine pipe[0].corrupt;
      undefine pipe[0].err;
      undefine pipe[0].skip_add;
      undefine pipe[0].crc_ok;
      undefine pipe[0].cnt_ok;
      undefine pipe[0].jump;
    else
      incoming.valid := true;
      incoming.stream := source;
      incoming.first := !ghost[source].open;
      incoming.last := last;
      incoming.corrupt := corrupt;
      incoming.err := err;
      incoming.skip_add := skip_add;
      undefine incoming.crc_ok;
      undefine incoming.cnt_ok;
      undefine incoming.jump;
      if incoming.first then
        -- next counter, a repeat, or a jump of two
        if step = 0 then
          incoming.counter := ghost[source].gen_cnt;
        elsif step = 1 then
          incoming.counter := (ghost[source].gen_cnt + 1) % CntMod;
        else
          incoming.counter := (ghost[source].gen_cnt + 3) % CntMod;
        endif;
        ghost[source].gen_cnt := incoming.counter;
        if step != 1 then
          faults := faults + 1;
        endif;
      else
        undefine incoming.counter;
      endif;
      if corrupt | err then
        faults := faults + 1;
      endif;
      pipe[0] := incoming;
      ghost[source].in_pipe := ghost[source].in_pipe + 1;
      ghost_enter(incoming);
    endif;
  end;
end;

rule "all objects checked"
  done()
==>
begin
end;

startstate
begin
  for k: stage_t do
    pipe[k].valid := false;
    undefine pipe[k].stream;
    undefine pipe[k].first;
    undefine pipe[k].last;
    undefine pipe[k].counter;
    undefine pipe[k].corrupt;
    undefine pipe[k].err;
    undefine pipe[k].skip_add;
    undefine pipe[k].crc_ok;
    undefine pipe[k].cnt_ok;
    undefine pipe[k].jump;
  endfor;
  for s: stream_t do
    crc[s].open := false;
    undefine crc[s].ok;
    table[s].ref_valid := false;
    table[s].ref_cnt := 0;
    table[s].skip := 0;
    table[s].open := false;
    undefine table[s].hdr_cnt;
    undefine table[s].hdr_cnt_ok;
    undefine table[s].hdr_jump;
    undefine table[s].err;
    ghost[s].ref_valid := false;
    ghost[s].ref_cnt := 0;
    ghost[s].skip := 0;
    ghost[s].open := false;
    ghost[s].gen_cnt := 0;
    undefine ghost[s].hdr_cnt;
    undefine ghost[s].err;
    undefine ghost[s].corrupt;
    ghost[s].objects := 0;
    ghost[s].in_pipe := 0;
    ghost[s].expect_count := 0;
    undefine ghost[s].expect;
  endfor;
  faults := 0;
end;

invariant "verdicts due never exceed objects in the pipeline"
  forall s: stream_t do
    ghost[s].expect_count <= ghost[s].in_pipe
  endforall;
