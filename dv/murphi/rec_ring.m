-- Record ring shared by the record writer and the host

const
  RingSize: 4;
  MaxLength: 2;
  MaxFlight: 2;
  LastSeq: 6;

type
  ptr_t: 0..RingSize-1;
  length_t: 1..MaxLength;
  part_t: 0..MaxLength-1;
  seq_t: 0..LastSeq;
  count_t: 0..MaxFlight;
  slot_t: 0..MaxFlight-1;
  done_t: 0..MaxLength;

  unit_t: record
    valid: boolean;
    seq: seq_t;
    part: part_t;
    length: length_t;
  end;

  record_t: record
    start: ptr_t;
    length: length_t;
    seq: seq_t;
    landed: array[part_t] of boolean;
    failed: boolean;
  end;

var
  memory: array[ptr_t] of unit_t;

  -- Writer registers
  enable: boolean;
  stopped: boolean;
  next: ptr_t;
  write: ptr_t;
  seq: seq_t;
  read_seen: ptr_t;

  -- Reserved records in flight, oldest first, and the responses of the oldest
  flight: array[slot_t] of record_t;
  count: count_t;
  answered: done_t;

  -- Host
  read: ptr_t;
  consumed: boolean;
  last_seq: seq_t;

function wrap(value: 0..2*RingSize): ptr_t;
begin
  if value >= RingSize then return value - RingSize; endif;
  return value;
end;

function distance(from: ptr_t; upto: ptr_t): 0..RingSize-1;
begin
  if upto >= from then return upto - from; endif;
  return upto + RingSize - from;
end;

-- Unit u lies in the ring interval [from, upto)
function inside(u: ptr_t; from: ptr_t; upto: ptr_t): boolean;
begin
  return distance(from, u) < distance(from, upto);
end;

procedure forget(u: ptr_t);
begin
  memory[u].valid := false;
  undefine memory[u].seq;
  undefine memory[u].part;
  undefine memory[u].length;
end;

procedure reset_writer();
begin
  for u: ptr_t do forget(u); endfor;
  enable := false;
  stopped := false;
  next := 0;
  write := 0;
  seq := 0;
  read_seen := 0;
  count := 0;
  answered := 0;
  for s: slot_t do undefine flight[s]; endfor;
  read := 0;
  consumed := false;
  undefine last_seq;
end;

procedure pop_record();
begin
  for s: slot_t do
    if s < MaxFlight - 1 then flight[s] := flight[s + 1]; endif;
  endfor;
  undefine flight[MaxFlight - 1];
  count := count - 1;
  answered := 0;
end;

-- Units the host has consumed, and every unit after a core reset, are
-- forgotten, so a unit read again must have been written again.
startstate
  reset_writer();
endstartstate

-- Offer a record to the ring; the check sees a READ that may lag the host
-- Sequence numbers do not wrap here, which bounds the records of one reset.
ruleset length: length_t do
  rule "offer"
    count < MaxFlight & seq < LastSeq
  ==>
  begin
    if enable & length <= RingSize - 1 - distance(read_seen, next) then
      flight[count].start := next;
      flight[count].length := length;
      flight[count].seq := seq;
      for p: part_t do flight[count].landed[p] := false; endfor;
      flight[count].failed := false;
      count := count + 1;
      next := wrap(next + length);
    endif;
    seq := seq + 1;
  endrule;
endruleset;

-- Land the data of one unit, in any order before its response
ruleset s: slot_t; p: part_t do
  rule "land"
    s < count & p < flight[s].length & !flight[s].landed[p]
  ==>
  var u: ptr_t;
  begin
    u := wrap(flight[s].start + p);
    assert !inside(u, read, write) "writer overwrote a unit the host owns";
    memory[u].valid := true;
    memory[u].seq := flight[s].seq;
    memory[u].part := p;
    memory[u].length := flight[s].length;
    flight[s].landed[p] := true;
  endrule;
endruleset;

-- Answer the units of the oldest record in order
ruleset okay: boolean do
  rule "respond"
    count > 0 & (flight[0].landed[answered] | !okay)
  ==>
  begin
    if !okay then
      flight[0].failed := true;
      flight[0].landed[answered] := true;
      stopped := true;
      enable := false;
    endif;
    answered := answered + 1;
    if answered = flight[0].length then
      if !flight[0].failed & !stopped then
        write := wrap(write + flight[0].length);
      endif;
      pop_record();
    endif;
  endrule;
endruleset;

-- Take one record from READ and check it
rule "consume"
  read != write
==>
var first: unit_t;
begin
  first := memory[read];
  assert first.valid & first.part = 0 "record does not start at READ";
  assert first.length <= distance(read, write) "record runs past WRITE";
  for p: part_t do
    if p < first.length then
      assert memory[wrap(read + p)].valid & memory[wrap(read + p)].seq = first.seq &
             memory[wrap(read + p)].part = p "record mixed from two writes";
    endif;
  endfor;
  if consumed then
    assert first.seq > last_seq "records out of order";
  endif;
  consumed := true;
  last_seq := first.seq;
  for p: part_t do
    if p < first.length then forget(wrap(read + p)); endif;
  endfor;
  read := wrap(read + first.length);
endrule;

rule "read pointer reaches the writer"
  read_seen != read
==>
begin
  read_seen := read;
endrule;

rule "enable"
  !enable & count = 0
==>
begin
  enable := true;
  stopped := false;
  next := write;
endrule;

rule "disable"
  enable
==>
begin
  enable := false;
endrule;

-- A core reset abandons the bursts, and the memory keeps what landed
rule "core reset"
  count > 0
==>
begin
  reset_writer();
endrule;

invariant "reservations stay behind READ"
  distance(read, next) <= RingSize - 1 &
  (stopped | distance(read, write) <= distance(read, next));

invariant "nothing in flight on an idle ring"
  count = 0 & !stopped -> next = write;

invariant "records in flight lie between WRITE and the reservation"
  forall s: slot_t do
    s < count -> inside(flight[s].start, write, next) | stopped
  endforall;
