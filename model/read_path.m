-- inbound read path messages

const
  NumStreams: 2;
  NumJobs: 4;
  NumSlots: 2;
  QueueDepth: 2;
  CntMod: 16;
  CntHalf: 8;
  Window: 1;
  SkipLimit: 2;
  MaxFaults: 3;
  JumpSize: 3;

type
  stream_t: 0..NumStreams-1;
  slot_t: 0..NumSlots-1;
  queue_t: 0..QueueDepth-1;
  count_t: 0..QueueDepth;
  job_t: 0..NumJobs;
  seq_t: 0..NumJobs;
  cnt_t: 0..CntMod-1;
  skip_t: 0..SkipLimit;
  fault_t: 0..MaxFaults;
  beat_t: 0..1;

  kind_t: enum { ObjGood, ObjCorrupt, ObjReplay, ObjJump };
  verdict_t: enum { VerdictOk, VerdictAxi, VerdictCrc, VerdictCounter };
  rx_state_t: enum { RxHeader, RxData };
  slot_state_t: enum { SlotFree, SlotClaimed, SlotDone };

  -- read command tag, carried with every beat
  tag_t: record
    stream: stream_t;
    land: slot_t;
    skip_add: job_t;
    seq: seq_t;
  end;

  -- object as it sits in memory
  object_t: record
    counter: cnt_t;
    crc_ok: boolean;
    kind: kind_t;
    content_seq: seq_t;
  end;

  burst_t: record
    tag: tag_t;
    obj: object_t;
    next_beat: beat_t;
    err_seen: boolean;
  end;

  -- hd_axi outstanding table, one fifo per ID
  id_queue_t: record
    count: count_t;
    entry: array [queue_t] of burst_t;
  end;

  -- checker state per stream
  rx_t: record
    state: rx_state_t;
    ref_valid: boolean;
    ref_cnt: cnt_t;
    skip: skip_t;
    hdr_counter: cnt_t;
    hdr_err: boolean;
    seq: seq_t;
  end;

  verdict_msg_t: record
    seq: seq_t;
    land: slot_t;
    verdict: verdict_t;
  end;

  verdict_queue_t: record
    count: count_t;
    entry: array [queue_t] of verdict_msg_t;
  end;

  slot_rec_t: record
    state: slot_state_t;
    owner_stream: stream_t;
    owner_seq: seq_t;
    beats_written: 0..2;
    content_seq: seq_t;
    content_good: boolean;
    content_kind: kind_t;
  end;

  -- hd_jobs and ghost state per stream
  jobs_t: record
    issued: job_t;
    retired: job_t;
    in_flight: job_t;
    pending_skip: job_t;
    jump_offset: 0..JumpSize;
    last_commit_seq: seq_t;
    losses: job_t;
    jump_open: boolean;
    order_count: job_t;
    order_poisoned: array [0..NumJobs-1] of boolean;
  end;

var
  axi: array [stream_t] of id_queue_t;
  rx: array [stream_t] of rx_t;
  verdicts: array [stream_t] of verdict_queue_t;
  slots: array [slot_t] of slot_rec_t;
  jobs: array [stream_t] of jobs_t;
  faults: fault_t;
  resync_fault: array [stream_t] of boolean;

function counter_diff(a: cnt_t; b: cnt_t): cnt_t;
begin
  return (a + CntMod - b) % CntMod;
end;

function all_done(): boolean;
begin
  for s: stream_t do
    if jobs[s].retired != NumJobs then
      return false;
    endif;
  endfor;
  return true;
end;

-- landing write, only into the burst's own claimed slot
procedure land_beat(tag: tag_t; obj: object_t; beat: beat_t; err: boolean);
begin
  assert slots[tag.land].state = SlotClaimed "beat lands in a slot that is not claimed";
  assert slots[tag.land].owner_stream = tag.stream & slots[tag.land].owner_seq = tag.seq
    "beat lands in another fetch's slot";
  assert slots[tag.land].beats_written = beat "landing beats out of order";
  slots[tag.land].beats_written := slots[tag.land].beats_written + 1;
  if beat = 0 then
    slots[tag.land].content_seq := obj.content_seq;
    slots[tag.land].content_kind := obj.kind;
    slots[tag.land].content_good := obj.crc_ok & !err;
  else
    slots[tag.land].content_good := slots[tag.land].content_good & obj.crc_ok & !err;
  endif;
end;

procedure add_skip(s: stream_t; amount: job_t);
begin
  if rx[s].skip + amount >= SkipLimit then
    if rx[s].skip != SkipLimit then
      resync_fault[s] := true;
    endif;
    rx[s].skip := SkipLimit;
  else
    rx[s].skip := rx[s].skip + amount;
  endif;
end;

-- checker, one beat at a time
procedure check_beat(tag: tag_t; obj: object_t; beat: beat_t; err: boolean);
var
  diff: cnt_t;
  limit: 0..Window+SkipLimit;
  verdict: verdict_t;
  counter_ok: boolean;
  msg: verdict_msg_t;
begin
  land_beat(tag, obj, beat, err);

  if beat = 0 then
    if rx[tag.stream].state != RxHeader then
      error "header beat while an object is open";
    endif;
    add_skip(tag.stream, tag.skip_add);
    rx[tag.stream].state := RxData;
    rx[tag.stream].hdr_counter := obj.counter;
    rx[tag.stream].hdr_err := err;
    rx[tag.stream].seq := tag.seq;
  else
    if rx[tag.stream].state != RxData then
      error "data beat with no object open";
    endif;
    assert rx[tag.stream].seq = tag.seq "beats of two fetches mixed on one stream";

    -- counter window
    diff := counter_diff(rx[tag.stream].hdr_counter, rx[tag.stream].ref_cnt);
    limit := Window + rx[tag.stream].skip;
    counter_ok := !rx[tag.stream].ref_valid | (diff >= 1 & diff <= limit);

    if rx[tag.stream].hdr_err | err then
      verdict := VerdictAxi;
    elsif !obj.crc_ok then
      verdict := VerdictCrc;
    elsif !counter_ok then
      verdict := VerdictCounter;
    else
      verdict := VerdictOk;
    endif;

    -- stream table update
    if verdict = VerdictOk then
      rx[tag.stream].ref_valid := true;
      rx[tag.stream].ref_cnt := rx[tag.stream].hdr_counter;
      rx[tag.stream].skip := 0;
    elsif verdict = VerdictCounter & diff > limit & diff < CntHalf then
      rx[tag.stream].ref_cnt := rx[tag.stream].hdr_counter;
      rx[tag.stream].skip := 0;
    else
      add_skip(tag.stream, 1);
    endif;
    rx[tag.stream].state := RxHeader;
    undefine rx[tag.stream].hdr_counter;
    undefine rx[tag.stream].hdr_err;
    undefine rx[tag.stream].seq;

    slots[tag.land].state := SlotDone;

    assert verdicts[tag.stream].count < QueueDepth "verdict queue overflow";
    msg.seq := tag.seq;
    msg.land := tag.land;
    msg.verdict := verdict;
    verdicts[tag.stream].entry[verdicts[tag.stream].count] := msg;
    verdicts[tag.stream].count := verdicts[tag.stream].count + 1;
  endif;
end;

procedure pop_job(s: stream_t);
begin
  for q: 0..NumJobs-1 do
    if q + 1 < jobs[s].order_count then
      jobs[s].order_poisoned[q] := jobs[s].order_poisoned[q + 1];
    else
      undefine jobs[s].order_poisoned[q];
    endif;
  endfor;
  jobs[s].order_count := jobs[s].order_count - 1;
  jobs[s].retired := jobs[s].retired + 1;
  jobs[s].in_flight := jobs[s].in_flight - 1;
end;

-- admission of one job: poisoned before fetch, or fetch into a free slot
ruleset s: stream_t do
  rule "job poisoned before fetch"
    jobs[s].issued < NumJobs & faults < MaxFaults
  ==>
  begin
    jobs[s].issued := jobs[s].issued + 1;
    jobs[s].in_flight := jobs[s].in_flight + 1;
    jobs[s].pending_skip := jobs[s].pending_skip + 1;
    jobs[s].order_poisoned[jobs[s].order_count] := true;
    jobs[s].order_count := jobs[s].order_count + 1;
    faults := faults + 1;
  end;
end;

ruleset s: stream_t; l: slot_t; k: kind_t do
  rule "fetch issued"
    jobs[s].issued < NumJobs & slots[l].state = SlotFree & axi[s].count < QueueDepth
    & (k = ObjGood | faults < MaxFaults)
    & (k != ObjJump | jobs[s].jump_offset = 0)
    & (k != ObjReplay | jobs[s].issued > 0)
  ==>
  var
    burst: burst_t;
    seq: seq_t;
  begin
    seq := jobs[s].issued + 1;
    if k != ObjGood then
      faults := faults + 1;
    endif;
    if k = ObjJump then
      jobs[s].jump_offset := JumpSize;
    endif;

    burst.tag.stream := s;
    burst.tag.land := l;
    burst.tag.skip_add := jobs[s].pending_skip;
    burst.tag.seq := seq;
    burst.obj.kind := k;
    burst.obj.crc_ok := (k != ObjCorrupt);
    if k = ObjReplay then
      burst.obj.counter := (seq - 1 + jobs[s].jump_offset) % CntMod;
      burst.obj.content_seq := seq - 1;
    else
      burst.obj.counter := (seq + jobs[s].jump_offset) % CntMod;
      burst.obj.content_seq := seq;
    endif;
    burst.next_beat := 0;
    burst.err_seen := false;

    slots[l].state := SlotClaimed;
    slots[l].owner_stream := s;
    slots[l].owner_seq := seq;
    slots[l].beats_written := 0;
    undefine slots[l].content_seq;
    undefine slots[l].content_good;
    undefine slots[l].content_kind;

    axi[s].entry[axi[s].count] := burst;
    axi[s].count := axi[s].count + 1;
    jobs[s].issued := jobs[s].issued + 1;
    jobs[s].in_flight := jobs[s].in_flight + 1;
    jobs[s].pending_skip := 0;
    jobs[s].order_poisoned[jobs[s].order_count] := false;
    jobs[s].order_count := jobs[s].order_count + 1;
  end;
end;

-- R beat of the oldest burst of an ID, any ID first
ruleset s: stream_t; slverr: boolean do
  rule "R beat returned"
    axi[s].count > 0 & (!slverr | faults < MaxFaults)
  ==>
  var
    burst: burst_t;
    beat: beat_t;
  begin
    burst := axi[s].entry[0];
    assert burst.tag.stream = s "ID returns another stream's burst";
    beat := burst.next_beat;
    if slverr then
      faults := faults + 1;
    endif;
    check_beat(burst.tag, burst.obj, beat, slverr);

    if beat = 1 then
      for q: queue_t do
        if q < QueueDepth - 1 then
          axi[s].entry[q] := axi[s].entry[q + 1];
        endif;
      endfor;
      undefine axi[s].entry[QueueDepth - 1];
      axi[s].count := axi[s].count - 1;
    else
      axi[s].entry[0].next_beat := 1;
    endif;
  end;
end;

-- hd_jobs takes the verdict of its oldest fetch and hd_cond frees the slot
ruleset s: stream_t do
  rule "poisoned job retired"
    jobs[s].order_count > 0 & jobs[s].order_poisoned[0]
  ==>
  begin
    jobs[s].losses := jobs[s].losses + 1;
    pop_job(s);
  end;

  rule "verdict consumed"
    verdicts[s].count > 0 & jobs[s].order_count > 0 & !jobs[s].order_poisoned[0]
  ==>
  var
    msg: verdict_msg_t;
    good: boolean;
  begin
    msg := verdicts[s].entry[0];
    assert msg.seq = jobs[s].retired + 1 "verdict out of fetch order or lost";
    assert slots[msg.land].state = SlotDone "verdict for a slot that is not done";

    good := slots[msg.land].content_good & slots[msg.land].content_seq = msg.seq;

    if msg.verdict = VerdictOk then
      assert slots[msg.land].content_good "bad object committed";
      assert slots[msg.land].content_seq > jobs[s].last_commit_seq "commit out of counter order";
      jobs[s].last_commit_seq := slots[msg.land].content_seq;
      jobs[s].losses := 0;
      -- a stale object that was never read commits as new, and the next fresh
      -- object is then one count ahead of the window until the jump rule
      -- realigns the reference
      jobs[s].jump_open := (slots[msg.land].content_seq != msg.seq);
    else
      if slots[msg.land].content_kind = ObjJump then
        jobs[s].jump_open := (msg.verdict != VerdictCounter);
      elsif good & !jobs[s].jump_open then
        assert jobs[s].losses > SkipLimit "stream locked after a recoverable fault";
      elsif msg.verdict = VerdictCounter then
        -- the jump rule may have moved the reference onto a stale counter
        jobs[s].jump_open := (slots[msg.land].content_seq != msg.seq);
      endif;
      jobs[s].losses := jobs[s].losses + 1;
    endif;

    for q: queue_t do
      if q + 1 < verdicts[s].count then
        verdicts[s].entry[q] := verdicts[s].entry[q + 1];
      else
        undefine verdicts[s].entry[q];
      endif;
    endfor;
    verdicts[s].count := verdicts[s].count - 1;

    slots[msg.land].state := SlotFree;
    undefine slots[msg.land].owner_stream;
    undefine slots[msg.land].owner_seq;
    undefine slots[msg.land].content_seq;
    undefine slots[msg.land].content_good;
    undefine slots[msg.land].content_kind;
    slots[msg.land].beats_written := 0;

    pop_job(s);
  end;
end;

rule "all jobs retired"
  all_done()
==>
begin
end;

startstate
begin
  for s: stream_t do
    axi[s].count := 0;
    undefine axi[s].entry;
    rx[s].state := RxHeader;
    rx[s].ref_valid := true;
    rx[s].ref_cnt := 0;
    rx[s].skip := 0;
    undefine rx[s].hdr_counter;
    undefine rx[s].hdr_err;
    undefine rx[s].seq;
    verdicts[s].count := 0;
    undefine verdicts[s].entry;
    jobs[s].issued := 0;
    jobs[s].retired := 0;
    jobs[s].in_flight := 0;
    jobs[s].pending_skip := 0;
    jobs[s].jump_offset := 0;
    jobs[s].last_commit_seq := 0;
    jobs[s].losses := 0;
    jobs[s].jump_open := false;
    jobs[s].order_count := 0;
    undefine jobs[s].order_poisoned;
    resync_fault[s] := false;
  endfor;
  for l: slot_t do
    slots[l].state := SlotFree;
    undefine slots[l].owner_stream;
    undefine slots[l].owner_seq;
    undefine slots[l].content_seq;
    undefine slots[l].content_good;
    undefine slots[l].content_kind;
    slots[l].beats_written := 0;
  endfor;
  faults := 0;
end;

invariant "every fetch is in flight or retired"
  forall s: stream_t do
    jobs[s].issued = jobs[s].retired + jobs[s].in_flight
  endforall;

invariant "a claimed slot has exactly one fetch"
  forall a: slot_t do forall b: slot_t do
    (a != b & slots[a].state != SlotFree & slots[b].state != SlotFree)
      -> !(slots[a].owner_stream = slots[b].owner_stream & slots[a].owner_seq = slots[b].owner_seq)
  endforall endforall;
