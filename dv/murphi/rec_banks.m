-- Measurement banks shared by the epochs, the record writer and the host

const
  Latches: 2;
  LastEpoch: 5;

type
  bank_t: 0..1;
  epoch_t: 0..LastEpoch;
  latch_t: 0..Latches;

var
  full: array[bank_t] of boolean;
  readable: array[bank_t] of boolean;
  content: array[bank_t] of epoch_t;
  oldest: bank_t;
  epoch: epoch_t;

  -- Record writer
  records: boolean;
  busy: boolean;
  release: boolean;
  bank: bank_t;
  taken: epoch_t;
  progress: latch_t;
  last_taken: epoch_t;
  took_one: boolean;

procedure free_oldest();
begin
  full[oldest] := false;
  readable[oldest] := false;
  undefine content[oldest];
  oldest := 1 - oldest;
end;

startstate
  for b: bank_t do
    full[b] := false;
    readable[b] := false;
    undefine content[b];
  endfor;
  oldest := 0;
  epoch := 0;
  records := false;
  busy := false;
  release := false;
  undefine bank;
  undefine taken;
  progress := 0;
  undefine last_taken;
  took_one := false;
endstartstate

-- Fill a free bank on an epoch, or drop the epoch when both are full
rule "epoch"
  epoch < LastEpoch
==>
var fill: bank_t;
begin
  epoch := epoch + 1;
  if !(full[0] & full[1]) then
    if full[oldest] then fill := 1 - oldest; else fill := oldest; endif;
    full[fill] := true;
    content[fill] := epoch;
  endif;
endrule;

ruleset b: bank_t do
  rule "bank settles"
    full[b] & !readable[b]
  ==>
  begin
    readable[b] := true;
  endrule;
endruleset;

ruleset on: boolean do
  rule "host sets the record enable"
    records != on
  ==>
  begin
    records := on;
  endrule;
endruleset;

-- The writer takes the oldest readable bank while records are enabled
rule "writer takes a bank"
  records & !busy & readable[oldest]
==>
begin
  busy := true;
  bank := oldest;
  taken := content[oldest];
  progress := 0;
  if took_one then
    assert taken > last_taken "banks taken out of epoch order";
  endif;
  took_one := true;
  last_taken := taken;
endrule;

rule "writer reads a latch"
  busy & !release & progress < Latches
==>
begin
  assert readable[bank] & bank = oldest & content[bank] = taken
    "bank changed under the writer";
  progress := progress + 1;
  if progress = Latches then release := true; endif;
endrule;

-- The timebase frees the bank for the writer
rule "writer frees the bank"
  release
==>
begin
  assert readable[oldest] & bank = oldest "writer freed a bank it did not read";
  free_oldest();
  release := false;
  busy := false;
  undefine bank;
  undefine taken;
  progress := 0;
endrule;

-- MEAS_RELEASE is refused while the writer owns the banks
rule "host frees the bank"
  readable[oldest] & !records & !busy
==>
begin
  free_oldest();
endrule;

invariant "the oldest bank is full whenever the other is"
  full[1 - oldest] -> full[oldest];

invariant "the writer holds only the oldest bank"
  busy -> bank = oldest & full[oldest];
