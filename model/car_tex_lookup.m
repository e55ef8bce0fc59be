-- Two-stage lookup of car_tex_tag, cycle by cycle, with the fill path, the latency FIFO and its head.

-- SIZES
const
  NBank: 2;     -- tag banks, one set each
  NWay:  2;     -- ways of bank 0's set
  NBlk:  3;     -- blocks of bank 0's set
  NWay1: 1;     -- ways of bank 1's set
  NBlk1: 2;     -- blocks of bank 1's set
  FifoD: 2;     -- latency FIFO, probes
  MissQ: 2;     -- lines allocated and not yet filled
  NSeq:  4;     -- probe numbers, counted from the FIFO head

type
  bank_t: 0..NBank-1;
  way_t:  0..NWay-1;
  blk_t:  0..NBlk-1;
  look_t: 0..NBlk;       -- NBlk: no lookup in the bank
  seq_t:  0..NSeq-1;
  cnt_t:  0..FifoD;

  line_t: record
    valid:  boolean;
    filled: boolean;
    err:    boolean;
    blk:    blk_t;
    count:  cnt_t;
  end;

  data_t: record
    zero: boolean;
    blk:  blk_t;
  end;

  -- Stage 1 holds the probe for the compare, stage 2 its compare result.
  s1_t: record
    valid: boolean;
    seq:   seq_t;
    look:  array [bank_t] of look_t;
  end;

  s2_t: record
    valid: boolean;
    seq:   seq_t;
    look:  array [bank_t] of look_t;
    hit:   array [bank_t] of boolean;
    way:   array [bank_t] of way_t;
  end;

  use_t: record
    used: boolean;
    way:  way_t;
    blk:  blk_t;
  end;

  entry_t: record
    seq: seq_t;
    use: array [bank_t] of use_t;
  end;

  miss_t: record
    bank: bank_t;
    way:  way_t;
    blk:  blk_t;
  end;

var
  -- TAGS, COUNTS AND FLAGS IN FLOPS; DATA BANKS
  line: array [bank_t] of array [way_t] of line_t;
  data: array [bank_t] of array [way_t] of data_t;

  -- LOOKUP STAGES
  s1: s1_t;
  s2: s2_t;

  -- LATENCY FIFO
  fifo:   array [0..FifoD-1] of entry_t;
  fifo_n: 0..FifoD;

  -- MISSES QUEUED OR READ, IN ORDER
  rd:      array [0..MissQ-1] of miss_t;
  rd_n:    0..MissQ;

  -- REQUESTER
  next_seq: seq_t;

-- HELPERS
function ways(b: bank_t): 1..NWay;
begin
  if b = 0 then return NWay; else return NWay1; end;
end;

function look_of(l0: look_t; l1: look_t; b: bank_t): look_t;
begin
  if b = 0 then return l0; else return l1; end;
end;

function unfilled(): 0..NBank * NWay;
var n: 0..NBank * NWay;
begin
  n := 0;
  for b: bank_t do
    for w: way_t do
      if line[b][w].valid & !line[b][w].filled then n := n + 1; end;
    end;
  end;
  return n;
end;

function uses(b: bank_t; w: way_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for i := 0 to FifoD-1 do
    if i < fifo_n then
      if fifo[i].use[b].used & fifo[i].use[b].way = w then n := n + 1; end;
    end;
  end;
  return n;
end;

function head_ready(): boolean;
begin
  if fifo_n = 0 then return false; end;
  for b: bank_t do
    if fifo[0].use[b].used then
      if !line[b][fifo[0].use[b].way].filled then return false; end;
    end;
  end;
  return true;
end;

-- Stage 2 goes when every missing bank has a way with a zero count, the FIFO has room and the
-- miss queue has room for all its misses.
function s2_go(): boolean;
var nmiss: 0..NBank;
    found: boolean;
begin
  if !s2.valid | fifo_n = FifoD then return false; end;
  nmiss := 0;
  for b: bank_t do
    if s2.look[b] != NBlk then
      if !s2.hit[b] then
        nmiss := nmiss + 1;
        found := false;
        for w: way_t do
          if w < ways(b) & line[b][w].count = 0 then found := true; end;
        end;
        if !found then return false; end;
      end;
    end;
  end;
  return unfilled() + nmiss <= MissQ;
end;

-- The victim choice matters only when stage 2 misses in bank 0 and both ways have a zero count.
function two_victims(): boolean;
begin
  if !s2.valid then return false; end;
  if s2.look[0] = NBlk then return false; end;
  return !s2.hit[0] & line[0][0].count = 0 & line[0][1].count = 0;
end;

function unit_empty(): boolean;
begin
  return !s1.valid & !s2.valid & fifo_n = 0;
end;

procedure clear_line(b: bank_t; w: way_t);
begin
  line[b][w].valid := false;
  line[b][w].filled := false;
  undefine line[b][w].err;
  undefine line[b][w].blk;
  line[b][w].count := 0;
  undefine data[b][w];
end;

procedure clear_s1();
begin
  s1.valid := false;
  undefine s1.seq;
  undefine s1.look;
end;

procedure clear_s2();
begin
  s2.valid := false;
  undefine s2.seq;
  undefine s2.look;
  undefine s2.hit;
  undefine s2.way;
end;

-- ONE CLOCK CYCLE
-- l0, l1: the probe offered at the input, a block or no lookup (NBlk) in each bank; no probe when
-- both are NBlk.
-- resp: 0 no read data, 1 the oldest read answers OKAY, 2 it answers with an error.
-- oready: the data unit's output takes the head. vpref: the way taken when both have a zero count.
-- Every signal is formed from the flops before the edge, and the edge is applied last.
procedure cycle(l0: look_t; l1: look_t; resp: 0..2; oready: boolean; vpref: way_t);
var
  head_go: boolean;
  dec:     array [bank_t] of boolean;
  dec_way: array [bank_t] of way_t;
  fill:    boolean;
  go:      boolean;
  vic:     array [bank_t] of way_t;
  found:   boolean;
  move:    boolean;
  take:    boolean;
  any:     boolean;
  hitv:    array [bank_t] of array [way_t] of boolean;
  drop:    array [bank_t] of array [way_t] of boolean;
  inc:     boolean;
  cnt:     0..FifoD + 1;
  nhit:    0..NWay;
  old2:    s2_t;
  e:       entry_t;
  m:       miss_t;
begin
  -- HEAD OF THE LATENCY FIFO
  -- It waits until every line that it uses is filled, reads them and releases them.
  head_go := false;
  for b: bank_t do
    dec[b] := false;
    undefine dec_way[b];
  end;
  head_go := oready & head_ready();
  if head_go then
    assert fifo[0].seq = 0 "response out of order";
    for b: bank_t do
      if fifo[0].use[b].used then
        e.use[b] := fifo[0].use[b];
        assert line[b][e.use[b].way].valid & line[b][e.use[b].way].blk = e.use[b].blk
          "head's line holds another block";
        assert !isundefined(data[b][e.use[b].way].zero) "head reads a line before its data";
        if line[b][e.use[b].way].err then
          assert data[b][e.use[b].way].zero "error line with data";
        else
          assert !data[b][e.use[b].way].zero "line without error holds no data";
          assert data[b][e.use[b].way].blk = e.use[b].blk "probe reads another block";
        end;
        dec[b] := true;
        dec_way[b] := e.use[b].way;
      end;
    end;
  end;
  undefine e;

  -- FILL WRITE
  fill := resp != 0 & rd_n > 0;

  -- STAGE 2: VICTIMS AND THE ATOMIC GO
  -- A victim is a way whose count is zero before the edge.
  go := s2_go();
  for b: bank_t do
    undefine vic[b];
  end;
  if s2.valid then
    for b: bank_t do
      if s2.look[b] != NBlk then
        if s2.hit[b] then
          assert line[b][s2.way[b]].valid & line[b][s2.way[b]].blk = s2.look[b]
            "stage 2 hits a line that does not hold its block";
        else
          for w: way_t do
            assert !(line[b][w].valid & line[b][w].blk = s2.look[b])
              "stage 2 misses a block that a line holds";
          end;
          found := false;
          if vpref < ways(b) & line[b][vpref].count = 0 then
            vic[b] := vpref;
            found := true;
          else
            for w: way_t do
              if !found & w < ways(b) & line[b][w].count = 0 then
                vic[b] := w;
                found := true;
              end;
            end;
          end;
        end;
      end;
    end;
  end;

  -- STAGE 1: COMPARE AGAINST THE TAG FLOPS
  move := s1.valid & (!s2.valid | go);
  any := false;
  for b: bank_t do
    if look_of(l0, l1, b) != NBlk then any := true; end;
  end;
  take := any & (!s1.valid | move);
  for b: bank_t do
    for w: way_t do
      hitv[b][w] := false;
      if s1.valid then
        if s1.look[b] != NBlk then
          hitv[b][w] := line[b][w].valid & line[b][w].blk = s1.look[b];
        end;
      end;
    end;
  end;

  -- EDGE
  old2 := s2;

  -- Reference counts: one raise from stage 2 and one release from the head a bank. An error
  -- line whose count falls to zero is dropped, so its next use fetches it again.
  for b: bank_t do
    for w: way_t do
      drop[b][w] := false;
      inc := false;
      if go & s2.look[b] != NBlk then
        if s2.hit[b] then
          inc := s2.way[b] = w;
        else
          inc := vic[b] = w;
        end;
      end;
      cnt := line[b][w].count;
      if inc then cnt := cnt + 1; end;
      if dec[b] & dec_way[b] = w then
        assert cnt > 0 "release of a line with no waiting probe";
        assert line[b][w].filled "release of a line that is not filled";
        cnt := cnt - 1;
        if cnt = 0 & line[b][w].err then drop[b][w] := true; end;
      end;
      assert cnt <= FifoD "reference count overflow";
      line[b][w].count := cnt;
    end;
  end;

  -- Probe numbers count from the head, so they shift down when it leaves.
  if head_go then
    next_seq := (next_seq + NSeq - 1) % NSeq;
    if s1.valid then s1.seq := (s1.seq + NSeq - 1) % NSeq; end;
    if s2.valid then s2.seq := (s2.seq + NSeq - 1) % NSeq; end;
    for i := 0 to FifoD-1 do
      if i < fifo_n then fifo[i].seq := (fifo[i].seq + NSeq - 1) % NSeq; end;
    end;
    for i := 0 to FifoD-1 do
      if i + 1 < fifo_n then fifo[i] := fifo[i+1]; end;
    end;
    undefine fifo[fifo_n - 1];
    fifo_n := fifo_n - 1;
  end;

  for b: bank_t do
    for w: way_t do
      if drop[b][w] then
        if go & s2.look[b] != NBlk then
          if !s2.hit[b] then
            assert vic[b] != w "victim dropped in its own cycle";
          end;
        end;
        clear_line(b, w);
      end;
    end;
  end;

  -- The write and the filled bit take the same edge, so the head reads the line a cycle later.
  if fill then
    m := rd[0];
    assert line[m.bank][m.way].valid & !line[m.bank][m.way].filled & line[m.bank][m.way].blk = m.blk
      "read data for a line that is not waiting for it";
    line[m.bank][m.way].filled := true;
    line[m.bank][m.way].err := resp = 2;
    data[m.bank][m.way].zero := resp = 2;
    if resp = 2 then
      undefine data[m.bank][m.way].blk;
    else
      data[m.bank][m.way].blk := m.blk;
    end;
    for i := 0 to MissQ-1 do
      if i + 1 < rd_n then rd[i] := rd[i+1]; end;
    end;
    undefine rd[rd_n - 1];
    rd_n := rd_n - 1;
  end;
  undefine m;

  -- Stage 2 allocates its victims, queues their fills and pushes the probe.
  if go then
    assert fifo_n < FifoD "latency FIFO overflow";
    e.seq := s2.seq;
    for b: bank_t do
      if s2.look[b] = NBlk then
        e.use[b].used := false;
        undefine e.use[b].way;
        undefine e.use[b].blk;
      else
        if !s2.hit[b] then
          assert !line[b][vic[b]].valid | line[b][vic[b]].filled "victim with a fill in flight";
          assert line[b][vic[b]].count = 1 "victim with other waiting probes";
          line[b][vic[b]].valid := true;
          line[b][vic[b]].filled := false;
          line[b][vic[b]].err := false;
          line[b][vic[b]].blk := s2.look[b];
          undefine data[b][vic[b]];
          assert rd_n < MissQ "miss queue overflow";
          rd[rd_n].bank := b;
          rd[rd_n].way := vic[b];
          rd[rd_n].blk := s2.look[b];
          rd_n := rd_n + 1;
          e.use[b].way := vic[b];
        else
          e.use[b].way := s2.way[b];
        end;
        e.use[b].used := true;
        e.use[b].blk := s2.look[b];
      end;
    end;
    fifo[fifo_n] := e;
    fifo_n := fifo_n + 1;
  end;

  -- A probe held in stage 2 loses a hit on a line dropped at this edge.
  if old2.valid & !go then
    for b: bank_t do
      if old2.look[b] != NBlk then
        if old2.hit[b] then
          if drop[b][old2.way[b]] then
            s2.hit[b] := false;
            undefine s2.way[b];
          end;
        end;
      end;
    end;
  end;

  -- Stage 1 to stage 2, with the allocation of the probe ahead and this edge's drops forwarded.
  if move then
    s2.valid := true;
    s2.seq := s1.seq;
    s2.look := s1.look;
    for b: bank_t do
      if s1.look[b] = NBlk then
        undefine s2.hit[b];
        undefine s2.way[b];
      else
        if go & old2.look[b] != NBlk then
          if !old2.hit[b] then
            hitv[b][vic[b]] := s1.look[b] = old2.look[b];
          end;
        end;
        nhit := 0;
        s2.hit[b] := false;
        undefine s2.way[b];
        for w: way_t do
          if hitv[b][w] & !drop[b][w] then
            nhit := nhit + 1;
            s2.hit[b] := true;
            s2.way[b] := w;
          end;
        end;
        assert nhit <= 1 "a block hits two ways";
      end;
    end;
  elsif go then
    clear_s2();
  end;

  if take then
    s1.valid := true;
    s1.seq := next_seq;
    next_seq := (next_seq + 1) % NSeq;
    for b: bank_t do
      s1.look[b] := look_of(l0, l1, b);
    end;
  elsif move then
    clear_s1();
  end;
end;

-- RESET
startstate "reset"
begin
  for b: bank_t do
    for w: way_t do
      clear_line(b, w);
    end;
  end;
  clear_s1();
  clear_s2();
  undefine fifo;
  fifo_n := 0;
  undefine rd;
  rd_n := 0;
  next_seq := 0;
end;

ruleset l0: look_t; l1: look_t; resp: 0..2; oready: boolean; vpref: way_t do
  rule "cycle"
    (l1 = NBlk | l1 < NBlk1) & (l0 != NBlk | l1 = NBlk) &
    -- Choices that cannot change the cycle are left out.
    ((l0 = NBlk & l1 = NBlk) | !s1.valid | !s2.valid | s2_go()) &
    (resp = 0 | rd_n > 0) &
    (oready | head_ready()) &
    (vpref = 0 | two_victims())
  ==>
  begin
    cycle(l0, l1, resp, oready, vpref);
  end;
end;

-- PROPERTIES
ruleset b: bank_t; w: way_t do
  invariant "the reference count is the number of probes waiting on the line"
    line[b][w].count = uses(b, w);

  invariant "a line being filled has a waiting probe"
    (line[b][w].valid & !line[b][w].filled) -> line[b][w].count > 0;

  invariant "an error line without waiting probes is dropped"
    (line[b][w].valid & line[b][w].filled & line[b][w].err) -> line[b][w].count > 0;

  invariant "an invalid line has no count"
    !line[b][w].valid -> line[b][w].count = 0;

  invariant "a block is held by one line of its set at most"
    forall v: way_t do
      (v != w & line[b][v].valid & line[b][w].valid) -> line[b][v].blk != line[b][w].blk
    end;
end;

invariant "every probe in the FIFO finds its blocks in its lines"
  forall i: 0..FifoD-1 do
    i < fifo_n -> forall b: bank_t do
      fifo[i].use[b].used ->
        (line[b][fifo[i].use[b].way].valid & line[b][fifo[i].use[b].way].blk = fifo[i].use[b].blk)
    end
  end;

invariant "lines being filled are in the miss queue"
  unfilled() = rd_n & unfilled() <= MissQ;

liveness "the unit can always drain"
  unit_empty();
