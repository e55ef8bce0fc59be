-- Miss protocol of the texture cache, as messages between the tag bank, the fill unit, the
-- latency FIFO and the data unit.

-- SIZES
const
  NWay:  2;     -- ways of the one set
  NBlk:  3;     -- blocks that map to the set
  FifoD: 2;     -- latency FIFO, probes
  MissQ: 2;     -- lines allocated and not yet filled
  NSeq:  4;     -- probe numbers are kept modulo NSeq
  NRewr: 2;     -- rewrites of memory blocks by software

type
  way_t:  0..NWay-1;
  blk_t:  0..NBlk-1;
  ver_t:  0..NRewr;
  seq_t:  0..NSeq-1;
  cnt_t:  0..FifoD;

  -- Life of a line: allocated and queued for its fill, read issued, data written, filled.
  line_e: enum { Invalid, Queued, Reading, Written, Filled };

  data_t: record
    zero: boolean;      -- written by an error response
    blk:  blk_t;
    ver:  ver_t;
  end;

  line_t: record
    state: line_e;
    blk:   blk_t;       -- the tag
    err:   boolean;
    count: cnt_t;       -- probes in the latency FIFO that use the line
  end;

  probe_t: record
    blk: blk_t;
    seq: seq_t;
  end;

  entry_t: record
    way: way_t;
    blk: blk_t;
    seq: seq_t;
  end;

  miss_t: record
    way: way_t;
    blk: blk_t;
  end;

var
  -- REQUESTER
  rq_valid: boolean;     -- the probe at the tag's input
  rq:       probe_t;
  next_seq: seq_t;
  out_seq:  seq_t;

  -- TAG BANK AND DATA BANKS
  line: array [way_t] of line_t;
  data: array [way_t] of data_t;

  -- LATENCY FIFO
  fifo:   array [0..FifoD-1] of entry_t;
  fifo_n: 0..FifoD;

  -- FILL: MISS QUEUE, READS IN FLIGHT, WRITE-TO-FILLED MESSAGE
  missq:   array [0..MissQ-1] of miss_t;
  missq_n: 0..MissQ;
  rd:      array [0..MissQ-1] of miss_t;
  rd_n:    0..MissQ;
  wr_valid: boolean;     -- a line written, its filled message not yet taken by the tag
  wr_way:   way_t;
  wr_err:   boolean;

  -- MEMORY AND COMMIT
  mem_ver:    array [blk_t] of ver_t;
  comm_ver:   array [blk_t] of ver_t;
  rewrites:   0..NRewr;
  commit_req: boolean;

-- HELPERS
function holds(b: blk_t): boolean;
begin
  return exists w: way_t do line[w].state != Invalid & line[w].blk = b end;
end;

function unfilled(): 0..NWay;
var n: 0..NWay;
begin
  n := 0;
  for w: way_t do
    if line[w].state != Invalid & line[w].state != Filled then n := n + 1; end;
  end;
  return n;
end;

function uses(w: way_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for i := 0 to FifoD-1 do
    if i < fifo_n then if fifo[i].way = w then n := n + 1; end; end;
  end;
  return n;
end;

function unit_empty(): boolean;
begin
  return !rq_valid & fifo_n = 0 & missq_n = 0 & rd_n = 0 & !wr_valid & unfilled() = 0;
end;

procedure fifo_push(w: way_t; b: blk_t; s: seq_t);
begin
  assert fifo_n < FifoD "latency FIFO overflow";
  fifo[fifo_n].way := w;
  fifo[fifo_n].blk := b;
  fifo[fifo_n].seq := s;
  fifo_n := fifo_n + 1;
end;

procedure fifo_pop();
begin
  for i := 0 to FifoD-1 do
    if i + 1 < fifo_n then fifo[i] := fifo[i+1]; end;
  end;
  undefine fifo[fifo_n - 1];
  fifo_n := fifo_n - 1;
end;

procedure clear_line(w: way_t);
begin
  line[w].state := Invalid;
  undefine line[w].blk;
  undefine line[w].err;
  line[w].count := 0;
  undefine data[w];
end;

-- TAG EVENTS
-- Each procedure is one message into the tag bank; one that the line's state does not expect fails.
procedure hit(w: way_t);
begin
  assert line[w].state != Invalid "hit on an invalid line";
  assert line[w].count < FifoD "reference count overflow";
  line[w].count := line[w].count + 1;
end;

procedure allocate(w: way_t; b: blk_t);
begin
  assert line[w].state = Invalid | line[w].state = Filled "victim with a fill in flight";
  assert line[w].count = 0 "victim with waiting probes";
  line[w].state := Queued;
  line[w].blk := b;
  line[w].err := false;
  line[w].count := 1;
  undefine data[w];
end;

procedure read_issued(w: way_t);
begin
  assert line[w].state = Queued "read issued for a line that is not queued";
  line[w].state := Reading;
end;

procedure data_written(w: way_t);
begin
  assert line[w].state = Reading "data for a line with no read in flight";
  line[w].state := Written;
end;

procedure filled(w: way_t; e: boolean);
begin
  assert line[w].state = Written "filled message for a line whose data is not written";
  line[w].state := Filled;
  line[w].err := e;
end;

-- An error line goes once its last waiting probe has read it, so the next use fetches it again.
procedure release(w: way_t);
begin
  assert line[w].state = Filled "release of a line that is not filled";
  assert line[w].count > 0 "release of a line with no waiting probe";
  line[w].count := line[w].count - 1;
  if line[w].err & line[w].count = 0 then
    clear_line(w);
  end;
end;

procedure invalidate();
begin
  for w: way_t do
    assert line[w].count = 0 "invalidation with waiting probes";
    assert line[w].state = Invalid | line[w].state = Filled "invalidation with a fill in flight";
    clear_line(w);
  end;
end;

-- RESET
startstate "reset"
begin
  rq_valid := false;
  undefine rq;
  next_seq := 0;
  out_seq := 0;
  for w: way_t do
    clear_line(w);
  end;
  undefine fifo;
  fifo_n := 0;
  undefine missq;
  missq_n := 0;
  undefine rd;
  rd_n := 0;
  wr_valid := false;
  undefine wr_way;
  undefine wr_err;
  for b: blk_t do
    mem_ver[b] := 0;
    comm_ver[b] := 0;
  end;
  rewrites := NRewr;
  commit_req := false;
end;

-- REQUESTER
-- The input stops while a commit is pending.
ruleset b: blk_t do
  rule "requester sends a probe"
    !rq_valid & !commit_req
  ==>
  begin
    rq_valid := true;
    rq.blk := b;
    rq.seq := next_seq;
    next_seq := (next_seq + 1) % NSeq;
  end;
end;

-- TAG BANK
-- A hit on a line still being filled is a hit.
ruleset w: way_t do
  rule "tag hits"
    rq_valid & line[w].state != Invalid & line[w].blk = rq.blk & fifo_n < FifoD
  ==>
  begin
    hit(w);
    fifo_push(w, rq.blk, rq.seq);
    rq_valid := false;
    undefine rq;
  end;

  -- The victim is any way with no waiting probe, and the probe waits while there is none.
  rule "tag misses"
    rq_valid & !holds(rq.blk) & line[w].count = 0 & fifo_n < FifoD & unfilled() < MissQ
  ==>
  begin
    allocate(w, rq.blk);
    missq[missq_n].way := w;
    missq[missq_n].blk := rq.blk;
    missq_n := missq_n + 1;
    fifo_push(w, rq.blk, rq.seq);
    rq_valid := false;
    undefine rq;
  end;
end;

-- FILL
rule "fill issues a read"
  missq_n > 0
==>
begin
  read_issued(missq[0].way);
  rd[rd_n] := missq[0];
  rd_n := rd_n + 1;
  for i := 0 to MissQ-1 do
    if i + 1 < missq_n then missq[i] := missq[i+1]; end;
  end;
  undefine missq[missq_n - 1];
  missq_n := missq_n - 1;
end;

-- One read ID, so responses come in order, after any latency. The write port of the data banks
-- belongs to fills, and the filled message follows the write.
ruleset ok: boolean do
  rule "memory answers and the fill writes the line"
    rd_n > 0 & !wr_valid
  ==>
  begin
    data_written(rd[0].way);
    if ok then
      data[rd[0].way].zero := false;
      data[rd[0].way].blk := rd[0].blk;
      data[rd[0].way].ver := mem_ver[rd[0].blk];
    else
      data[rd[0].way].zero := true;
      undefine data[rd[0].way].blk;
      undefine data[rd[0].way].ver;
    end;
    wr_valid := true;
    wr_way := rd[0].way;
    wr_err := !ok;
    for i := 0 to MissQ-1 do
      if i + 1 < rd_n then rd[i] := rd[i+1]; end;
    end;
    undefine rd[rd_n - 1];
    rd_n := rd_n - 1;
  end;
end;

rule "tag sets the filled bit"
  wr_valid
==>
begin
  filled(wr_way, wr_err);
  wr_valid := false;
  undefine wr_way;
  undefine wr_err;
end;

-- DATA UNIT
-- The head waits until its line is filled, reads it and releases it in the same step.
rule "head reads its line"
  fifo_n > 0 & line[fifo[0].way].state = Filled
==>
begin
  assert fifo[0].seq = out_seq "response out of order";
  assert line[fifo[0].way].blk = fifo[0].blk "line holds another block than the probe's";
  assert !isundefined(data[fifo[0].way].zero) "read of a line whose data is not written";
  if line[fifo[0].way].err then
    assert data[fifo[0].way].zero "error line with data";
  else
    assert !data[fifo[0].way].zero "line without error holds no data";
    assert data[fifo[0].way].blk = fifo[0].blk "probe reads another block";
    assert data[fifo[0].way].ver >= comm_ver[fifo[0].blk] "probe reads a block older than the commit";
  end;
  release(fifo[0].way);
  out_seq := (out_seq + 1) % NSeq;
  fifo_pop();
end;

-- SOFTWARE AND COMMIT
ruleset b: blk_t do
  rule "software rewrites a block"
    rewrites > 0
  ==>
  begin
    mem_ver[b] := mem_ver[b] + 1;
    rewrites := rewrites - 1;
  end;
end;

rule "software commits"
  !commit_req
==>
begin
  commit_req := true;
end;

-- The commit waits until the unit is empty, then copies the descriptors and invalidates every line.
rule "commit takes effect"
  commit_req & unit_empty()
==>
begin
  invalidate();
  for b: blk_t do
    comm_ver[b] := mem_ver[b];
  end;
  commit_req := false;
end;

-- PROPERTIES
ruleset w: way_t do
  invariant "the reference count is the number of probes waiting on the line"
    line[w].count = uses(w);

  invariant "every probe in the FIFO finds its block in its line"
    forall i: 0..FifoD-1 do
      i < fifo_n -> (line[fifo[i].way].state != Invalid & line[fifo[i].way].blk = fifo[i].blk)
    end;

  invariant "a line being filled has a waiting probe"
    (line[w].state != Invalid & line[w].state != Filled) -> line[w].count > 0;

  invariant "an error line without waiting probes is dropped"
    (line[w].state = Filled & line[w].err) -> line[w].count > 0;

  invariant "a block is held by one line at most"
    forall v: way_t do
      (v != w & line[v].state != Invalid & line[w].state != Invalid) -> line[v].blk != line[w].blk
    end;
end;

invariant "lines being filled fit in the miss queue"
  unfilled() <= MissQ & missq_n + rd_n + (wr_valid ? 1 : 0) = unfilled();

liveness "the unit can always drain"
  unit_empty() & !commit_req;
