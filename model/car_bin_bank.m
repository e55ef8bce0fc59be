-- Bank and pass protocol of the tile binner, as messages between its units.

-- SIZES
const
  NBank:   2;
  NBin:    2;
  MaxTri:  2;    -- triangles in a pass
  NTag:    2;    -- pass numbers are kept modulo NTag
  FrontQ:  1;    -- writes waiting at the front's port
  ListQ:   1;    -- writes waiting at the list's port
  WalkQ:   1;    -- items between the front and the list
  WrQ:     2;    -- write bursts awaiting a response
  RdQ:     1;    -- reads in flight on each ID

type
  bank_t:  0..NBank-1;
  bin_t:   0..NBin-1;
  tri_t:   0..MaxTri-1;
  tag_t:   0..NTag-1;
  ntri_t:  0..MaxTri;

  state_e: enum { Free, Binning, Flushing, Draining, Ready, Replaying };

  -- Memory objects of a bank: token 0, two records, the chunk of each bin
  loc_e:   enum { Tok0, Rec0, Rec1, List0, List1 };

  wr_t: record
    bank: bank_t;
    loc:  loc_e;
    tag:  tag_t;
  end;

  item_t: record
    pass_end: boolean;
    bank:     bank_t;
    bins:     array [bin_t] of boolean;
  end;

var
  -- BANK AND PASS RECORD
  bank: array [bank_t] of record
    state:   state_e;
    tag:     tag_t;
    first:   boolean;
    last:    boolean;
    ntri:    ntri_t;
    flushed: boolean;    -- flush_done came while the pass was still binning
  end;

  -- FRONT
  front: record
    open:       boolean;
    bank:       bank_t;
    ntri:       ntri_t;
    next_bank:  bank_t;
    next_tag:   tag_t;
    first:      boolean;    -- the next pass is the first of its frame
    closing:    boolean;    -- an ended pass waits for its writes before pass_close
    close_bank: bank_t;
    close_last: boolean;
    close_ntri: ntri_t;
    wq:         array [0..FrontQ-1] of wr_t;
    wn:         0..FrontQ;
  end;

  -- WALK
  walk: record
    q: array [0..WalkQ-1] of item_t;
    n: 0..WalkQ;
  end;

  -- LIST
  list: record
    flushing: boolean;
    bank:     bank_t;
    bin:      0..NBin;
    listed:   array [bin_t] of boolean;
    wq:       array [0..ListQ-1] of wr_t;
    wn:       0..ListQ;
  end;
  tail: array [bank_t] of array [bin_t] of boolean;   -- the bin has a list

  -- WRITE PORT AND MEMORY
  wr: record
    q:           array [0..WrQ-1] of wr_t;
    n:           0..WrQ;
    outstanding: array [bank_t] of 0..WrQ;
  end;
  mem: array [bank_t] of array [loc_e] of boolean;   -- written by the bank's pass

  -- REPLAY
  rp: record
    active:       boolean;
    next:         bank_t;
    bank:         bank_t;
    expect_tag:   tag_t;
    expect_first: boolean;
    cbin:         0..NBin;      -- next bin of the chunk sequencer
    cq:           array [0..RdQ-1] of bin_t;
    cn:           0..RdQ;
    got:          array [bin_t] of boolean;
    dbin:         0..NBin;      -- bin whose entries are read
    dq:           array [0..RdQ-1] of bin_t;
    dn:           0..RdQ;
    frame_end:    boolean;      -- the frame-end token has been sent for the last pass
  end;

  resets_left: 0..1;

-- HELPERS
function list_loc(b: bin_t): loc_e;
begin
  if b = 0 then return List0; else return List1; end;
end;

function rec_loc(t: tri_t): loc_e;
begin
  if t = 0 then return Rec0; else return Rec1; end;
end;

function writes_queued(b: bank_t): boolean;
begin
  for i := 0 to FrontQ-1 do
    if i < front.wn then if front.wq[i].bank = b then return true; end; end;
  end;
  for i := 0 to ListQ-1 do
    if i < list.wn then if list.wq[i].bank = b then return true; end; end;
  end;
  for i := 0 to WrQ-1 do
    if i < wr.n then if wr.q[i].bank = b then return true; end; end;
  end;
  return false;
end;

function bursts_of(b: bank_t): 0..WrQ;
var count: 0..WrQ;
begin
  count := 0;
  for i := 0 to WrQ-1 do
    if i < wr.n then if wr.q[i].bank = b then count := count + 1; end; end;
  end;
  return count;
end;

function quiet(): boolean;
begin
  return !front.open & !front.closing & front.wn = 0 & walk.n = 0 & !list.flushing &
         list.wn = 0 & wr.n = 0 & !rp.active &
         bank[0].state = Free & bank[1].state = Free;
end;

-- BANK EVENTS
-- Each procedure is one pulse into the bank unit; an event that the state does not expect fails.
procedure pass_open(b: bank_t; tag: tag_t; first: boolean);
begin
  assert bank[b].state = Free "pass_open to a bank that is not free";
  bank[b].state := Binning;
  bank[b].tag := tag;
  bank[b].first := first;
  bank[b].flushed := false;
  undefine mem[b];
  undefine tail[b];
end;

procedure pass_close(b: bank_t; last: boolean; ntri: ntri_t);
begin
  assert bank[b].state = Binning "pass_close to a bank that is not binning";
  bank[b].state := Flushing;
  bank[b].last := last;
  bank[b].ntri := ntri;
end;

procedure flush_done(b: bank_t);
begin
  assert bank[b].state = Binning | bank[b].state = Flushing
    "flush_done to a bank that is neither binning nor flushing";
  if bank[b].state = Binning then
    bank[b].flushed := true;
  else
    bank[b].state := Draining;
  end;
end;

procedure replay_start(b: bank_t);
begin
  assert bank[b].state = Ready "replay_start of a bank that is not ready";
  bank[b].state := Replaying;
end;

procedure replay_done(b: bank_t);
begin
  assert bank[b].state = Replaying "replay_done of a bank that is not replaying";
  bank[b].state := Free;
  undefine bank[b].tag;
  undefine bank[b].first;
  undefine bank[b].last;
  undefine bank[b].ntri;
  undefine bank[b].flushed;
end;

-- QUEUES
procedure front_push(b: bank_t; l: loc_e; t: tag_t);
begin
  front.wq[front.wn].bank := b;
  front.wq[front.wn].loc := l;
  front.wq[front.wn].tag := t;
  front.wn := front.wn + 1;
end;

procedure front_pop();
begin
  for i := 0 to FrontQ-1 do
    if i + 1 < front.wn then front.wq[i] := front.wq[i+1]; end;
  end;
  undefine front.wq[front.wn - 1];
  front.wn := front.wn - 1;
end;

procedure list_pop();
begin
  for i := 0 to ListQ-1 do
    if i + 1 < list.wn then list.wq[i] := list.wq[i+1]; end;
  end;
  undefine list.wq[list.wn - 1];
  list.wn := list.wn - 1;
end;

procedure walk_pop();
begin
  for i := 0 to WalkQ-1 do
    if i + 1 < walk.n then walk.q[i] := walk.q[i+1]; end;
  end;
  undefine walk.q[walk.n - 1];
  walk.n := walk.n - 1;
end;

procedure wr_accept(w: wr_t);
begin
  assert bank[w.bank].state = Binning | bank[w.bank].state = Flushing
    "write accepted for a bank that is not binning or flushing";
  wr.q[wr.n].bank := w.bank;
  wr.q[wr.n].loc := w.loc;
  wr.q[wr.n].tag := w.tag;
  wr.n := wr.n + 1;
  wr.outstanding[w.bank] := wr.outstanding[w.bank] + 1;
end;

-- READ CHECKS
procedure read_issue(b: bank_t);
begin
  assert bank[b].state = Replaying "read of a bank that is not replaying";
  assert wr.outstanding[b] = 0 & !writes_queued(b) "read of a bank with writes unanswered";
end;

procedure read_check(b: bank_t; l: loc_e);
begin
  assert !isundefined(mem[b][l]) "read of an object that the pass has not written";
end;

-- RESET
procedure reset_all();
begin
  for b: bank_t do
    bank[b].state := Free;
    undefine bank[b].tag;
    undefine bank[b].first;
    undefine bank[b].last;
    undefine bank[b].ntri;
    undefine bank[b].flushed;
  end;
  front.open := false;
  undefine front.bank;
  front.ntri := 0;
  front.next_bank := 0;
  front.next_tag := 0;
  front.first := true;
  front.closing := false;
  undefine front.close_bank;
  undefine front.close_last;
  undefine front.close_ntri;
  undefine front.wq;
  front.wn := 0;
  undefine walk.q;
  walk.n := 0;
  list.flushing := false;
  undefine list.bank;
  undefine list.bin;
  for n: bin_t do
    list.listed[n] := false;
  end;
  undefine list.wq;
  list.wn := 0;
  undefine tail;
  undefine wr.q;
  wr.n := 0;
  for b: bank_t do
    wr.outstanding[b] := 0;
  end;
  undefine mem;
  rp.active := false;
  rp.next := 0;
  undefine rp.bank;
  rp.expect_tag := 0;
  rp.expect_first := true;
  undefine rp.cbin;
  undefine rp.cq;
  rp.cn := 0;
  undefine rp.got;
  undefine rp.dbin;
  undefine rp.dq;
  rp.dn := 0;
  rp.frame_end := true;
end;

startstate "reset"
begin
  reset_all();
  resets_left := 1;
end;

-- The memory is reset with the block, so every transaction in flight is lost with it.
rule "reset"
  resets_left > 0
==>
begin
  reset_all();
  resets_left := 0;
end;

-- FRONT
rule "front opens a pass"
  !front.open & bank[front.next_bank].state = Free & front.wn < FrontQ
==>
begin
  pass_open(front.next_bank, front.next_tag, front.first);
  front.open := true;
  front.bank := front.next_bank;
  front.ntri := 0;
  front_push(front.next_bank, Tok0, front.next_tag);
  front.next_bank := 1 - front.next_bank;
  front.next_tag := (front.next_tag + 1) % NTag;
end;

ruleset mask: 0..3 do
  rule "front takes a triangle"
    front.open & front.ntri < MaxTri & front.wn < FrontQ & walk.n < WalkQ
  ==>
  begin
    front_push(front.bank, rec_loc(front.ntri), bank[front.bank].tag);
    walk.q[walk.n].pass_end := false;
    walk.q[walk.n].bank := front.bank;
    for n: bin_t do
      walk.q[walk.n].bins[n] := (mask / (n + 1)) % 2 = 1;
    end;
    walk.n := walk.n + 1;
    front.ntri := front.ntri + 1;
  end;
end;

-- A pass ends at a frame end (last) or at an overflow.
ruleset last: boolean do
  rule "front ends a pass"
    front.open & !front.closing & walk.n < WalkQ
  ==>
  begin
    walk.q[walk.n].pass_end := true;
    walk.q[walk.n].bank := front.bank;
    for n: bin_t do
      walk.q[walk.n].bins[n] := false;
    end;
    walk.n := walk.n + 1;
    front.closing := true;
    front.close_bank := front.bank;
    front.close_last := last;
    front.close_ntri := front.ntri;
    front.open := false;
    undefine front.bank;
    front.ntri := 0;
    front.first := last;
  end;
end;

rule "front closes the pass once its writes are accepted"
  front.closing &
  !exists i: 0..FrontQ-1 do i < front.wn & front.wq[i].bank = front.close_bank end
==>
begin
  pass_close(front.close_bank, front.close_last, front.close_ntri);
  front.closing := false;
  undefine front.close_bank;
  undefine front.close_last;
  undefine front.close_ntri;
end;

-- LIST
rule "list takes a triangle"
  !list.flushing & walk.n > 0 & !walk.q[0].pass_end
==>
begin
  for n: bin_t do
    if walk.q[0].bins[n] then
      list.listed[n] := true;
    end;
  end;
  walk_pop();
end;

rule "list starts the flush"
  !list.flushing & walk.n > 0 & walk.q[0].pass_end
==>
begin
  -- The flush reads the pass record for the grid, so the pass must be open.
  assert bank[walk.q[0].bank].state = Binning | bank[walk.q[0].bank].state = Flushing
    "flush of a bank whose pass record is not valid";
  list.flushing := true;
  list.bank := walk.q[0].bank;
  list.bin := 0;
  walk_pop();
end;

rule "list flushes a bin"
  list.flushing & list.bin < NBin & list.wn < ListQ
==>
begin
  assert bank[list.bank].state = Binning | bank[list.bank].state = Flushing
    "tail table written outside the flush";
  tail[list.bank][list.bin] := list.listed[list.bin];
  if tail[list.bank][list.bin] then
    list.wq[list.wn].bank := list.bank;
    list.wq[list.wn].loc := list_loc(list.bin);
    list.wq[list.wn].tag := bank[list.bank].tag;
    list.wn := list.wn + 1;
  end;
  list.listed[list.bin] := false;
  list.bin := list.bin + 1;
end;

rule "list ends the flush once its writes are accepted"
  list.flushing & list.bin = NBin & list.wn = 0
==>
begin
  flush_done(list.bank);
  list.flushing := false;
  undefine list.bank;
  undefine list.bin;
end;

-- WRITE PORT
rule "write port takes a front burst"
  front.wn > 0 & wr.n < WrQ
==>
begin
  wr_accept(front.wq[0]);
  front_pop();
end;

rule "write port takes a list burst"
  list.wn > 0 & wr.n < WrQ
==>
begin
  wr_accept(list.wq[0]);
  list_pop();
end;

-- A write takes effect in memory by its response at the latest, and the responses come in order.
rule "write response"
  wr.n > 0
==>
begin
  assert bank[wr.q[0].bank].state != Ready & bank[wr.q[0].bank].state != Replaying
    "write to a bank that is ready or replaying";
  assert wr.q[0].tag = bank[wr.q[0].bank].tag "write lands in another pass of its bank";
  mem[wr.q[0].bank][wr.q[0].loc] := true;
  wr.outstanding[wr.q[0].bank] := wr.outstanding[wr.q[0].bank] - 1;
  for i := 0 to WrQ-1 do
    if i + 1 < wr.n then wr.q[i] := wr.q[i+1]; end;
  end;
  undefine wr.q[wr.n - 1];
  wr.n := wr.n - 1;
end;

-- BANK
ruleset b: bank_t do
  rule "bank ends the flush it already has"
    bank[b].state = Flushing & bank[b].flushed
  ==>
  begin
    bank[b].state := Draining;
  end;

  rule "bank drained"
    bank[b].state = Draining & wr.outstanding[b] = 0
  ==>
  begin
    bank[b].state := Ready;
  end;
end;

-- REPLAY
rule "replay starts the next bank"
  !rp.active & bank[rp.next].state = Ready
==>
begin
  replay_start(rp.next);
  assert bank[rp.next].tag = rp.expect_tag "pass replayed out of order";
  assert bank[rp.next].first = rp.expect_first "first-pass flag out of step with the frames";
  assert rp.frame_end | !bank[rp.next].first "frame-end token missing before a new frame";
  rp.active := true;
  rp.bank := rp.next;
  rp.expect_tag := (rp.expect_tag + 1) % NTag;
  rp.expect_first := bank[rp.next].last;
  rp.cbin := 0;
  rp.dbin := 0;
  for n: bin_t do
    rp.got[n] := false;
  end;
  rp.frame_end := false;
end;

-- The chunk sequencer runs ahead of the entries, one chunk read a listed bin.
rule "replay reads a chunk"
  rp.active & rp.cbin < NBin & rp.cn < RdQ
==>
begin
  assert !isundefined(tail[rp.bank][rp.cbin]) "tail table not written by the pass";
  if tail[rp.bank][rp.cbin] then
    read_issue(rp.bank);
    rp.cq[rp.cn] := rp.cbin;
    rp.cn := rp.cn + 1;
  else
    rp.got[rp.cbin] := true;
  end;
  rp.cbin := rp.cbin + 1;
end;

rule "chunk read data"
  rp.active & rp.cn > 0
==>
begin
  read_check(rp.bank, list_loc(rp.cq[0]));
  rp.got[rp.cq[0]] := true;
  for i := 0 to RdQ-1 do
    if i + 1 < rp.cn then rp.cq[i] := rp.cq[i+1]; end;
  end;
  undefine rp.cq[rp.cn - 1];
  rp.cn := rp.cn - 1;
end;

-- Entries of a bin: the state entry's token and every record, one in-order read stream.
rule "replay reads a bin's token and records"
  rp.active & rp.dbin < NBin & rp.dn < RdQ & rp.got[rp.dbin]
==>
begin
  if tail[rp.bank][rp.dbin] then
    read_issue(rp.bank);
    rp.dq[rp.dn] := rp.dbin;
    rp.dn := rp.dn + 1;
  end;
  rp.dbin := rp.dbin + 1;
end;

rule "token and record read data"
  rp.active & rp.dn > 0
==>
begin
  read_check(rp.bank, Tok0);
  for t: tri_t do
    if t < bank[rp.bank].ntri then
      read_check(rp.bank, rec_loc(t));
    end;
  end;
  for i := 0 to RdQ-1 do
    if i + 1 < rp.dn then rp.dq[i] := rp.dq[i+1]; end;
  end;
  undefine rp.dq[rp.dn - 1];
  rp.dn := rp.dn - 1;
end;

-- The bank is freed once every read of it is answered.
rule "replay done"
  rp.active & rp.cbin = NBin & rp.dbin = NBin & rp.cn = 0 & rp.dn = 0
==>
begin
  rp.frame_end := bank[rp.bank].last;
  replay_done(rp.bank);
  rp.active := false;
  rp.next := 1 - rp.bank;
  undefine rp.bank;
  undefine rp.cbin;
  undefine rp.dbin;
  undefine rp.got;
end;

-- PROPERTIES
ruleset b: bank_t do
  invariant "a ready or replaying bank has no write in flight"
    (bank[b].state = Ready | bank[b].state = Replaying) ->
      (wr.outstanding[b] = 0 & !writes_queued(b));

  invariant "the write count of a bank matches its bursts"
    wr.outstanding[b] = bursts_of(b);
end;

invariant "only the replay's bank is replaying"
  forall b: bank_t do bank[b].state = Replaying -> (rp.active & rp.bank = b) end;

liveness "the block can always return to idle"
  quiet();
