-- Per-bin state pipeline of car_bin_list, cycle by cycle, and the replay's two read streams.

const
  -- SIZES OF THE LIST PIPELINE
  NBINS:   2;            -- bins of the grid
  SLOTS:   4;            -- entries a chunk, the last one the link slot
  LINE:    4;            -- entries an open line
  BEAT:    2;            -- entries a write beat
  OPEN:    1;            -- open lines
  QDEPTH:  1;            -- bursts each write queue holds
  MAXREFS: 4;            -- refs of one pass
  MAXTOK:  1;            -- highest token index of a pass
  PASSES:  2;

  -- SIZES OF THE READ STREAMS
  CBUF:    4;            -- chunk buffer, beats
  DBUF:    3;            -- record and token buffer, beats
  RECB:    2;            -- beats of a record read
  MAXRD:   4;            -- read requests in flight on both streams

  NCHUNKS: NBINS + MAXREFS;
  MAXE:    2 * MAXREFS;
  LINES:   SLOTS / LINE;
  BEATS:   LINE / BEAT;
  CBEATS:  SLOTS / BEAT;
  VMAX:    NBINS + MAXREFS;

type
  bin_t:   0..NBINS-1;
  walk_t:  0..NBINS;
  chunk_t: 0..NCHUNKS-1;
  slot_t:  0..SLOTS-1;
  lslot_t: 0..LINE-1;
  line_t:  0..LINES-1;
  beat_t:  0..BEATS-1;
  bslot_t: 0..BEAT-1;
  open_t:  0..OPEN-1;
  tok_t:   0..MAXTOK;
  ref_t:   0..MAXREFS;
  val_t:   0..VMAX;
  alloc_t: 0..MAXREFS;
  qcnt_t:  0..QDEPTH;
  bank_t:  0..1;
  pass_t:  0..PASSES;
  elen_t:  0..MAXE;
  kind_t:  enum { KTri, KState, KLink, KEnd };
  src_t:   enum { SrcNone, SrcA, SrcB };

  entry_t: record
    kind: kind_t;
    val:  val_t;
  end;

  state_t: record
    last: tok_t;
    fill: slot_t;        -- next free slot of the tail chunk
    tail: chunk_t;
    held: boolean;       -- the triangle entry in slot fill - 1 is not written yet
    hrec: ref_t;
  end;

  pair_t: array [0..1] of entry_t;
  trio_t: array [0..2] of entry_t;

  burst_t: record
    chunk: chunk_t;
    line:  line_t;
    data:  array [lslot_t] of entry_t;
    mask:  array [lslot_t] of boolean;
  end;

  queue_t: record
    cnt:  qcnt_t;
    item: array [0..QDEPTH-1] of burst_t;
  end;

  open_line_t: record
    valid: boolean;
    bin:   bin_t;
    body:  burst_t;
  end;

  cell_t: record
    written: boolean;
    e:       entry_t;
  end;

  tail_t: record
    nonempty: boolean;
    fill:     0..SLOTS;
    tail:     chunk_t;
  end;

  -- READ SIDE
  rreq_t: record
    data:  boolean;      -- record or token read, else chunk read
    chunk: chunk_t;
    beats: 1..CBEATS;
    done:  0..CBEATS;    -- beats answered
    link:  boolean;      -- a chunk that is not its list's tail, so its last beat holds a link
  end;

  cbeat_t: record
    chunk: chunk_t;
    beat:  0..CBEATS-1;
  end;

var
  -- WALK OUTPUT, THE LIST'S REF INPUT
  wk_valid: boolean;
  wk_pe:    boolean;
  wk_bin:   bin_t;
  wk_rec:   ref_t;
  wk_tok:   tok_t;

  -- INPUT GENERATOR AND REFERENCE LISTS
  env_pass: pass_t;
  env_refs: ref_t;
  env_tok:  tok_t;
  env_last: array [bin_t] of tok_t;         -- undefined before the bin's first entry
  exp:      array [bank_t] of array [bin_t] of array [0..MAXE-1] of entry_t;
  expn:     array [bank_t] of array [bin_t] of elen_t;

  -- STAGE 0 AND THE STATE RAM
  blocked:  boolean;                        -- a pass end is in and its flush is not done
  ram:      array [bin_t] of state_t;
  vbit:     array [bin_t] of boolean;
  ram_q:    state_t;                        -- read data register of the RAM

  -- STAGE 1
  s1_valid: boolean;
  s1_pe:    boolean;
  s1_bin:   bin_t;
  s1_rec:   ref_t;
  s1_tok:   tok_t;
  s1_fwd:   boolean;
  s1_vb:    boolean;
  wb:       state_t;                        -- last state written, for forwarding
  alloc:    alloc_t;

  -- STAGE 2
  s2_valid: boolean;
  s2_pe:    boolean;
  s2_bin:   bin_t;
  s2_chunk1: chunk_t;
  s2_slot1: slot_t;
  s2_n1:    0..3;
  s2_e1:    trio_t;
  s2_chunk2: chunk_t;
  s2_line2: line_t;
  s2_n2:    0..2;
  s2_e2:    pair_t;

  -- OPEN LINES AND WRITE QUEUES
  lb:       array [open_t] of open_line_t;
  rr:       open_t;
  qa:       queue_t;                        -- lines from the pipeline and end entries
  qb:       queue_t;                        -- evicted lines
  ob_src:   src_t;
  ob_beat:  beat_t;
  ob_pri_b: boolean;
  out_valid: boolean;
  out_chunk: chunk_t;
  out_slot:  slot_t;                        -- first slot of the beat
  out_data:  array [bslot_t] of entry_t;
  out_mask:  array [bslot_t] of boolean;

  -- FLUSH WALK
  list_pass: pass_t;
  w0:       walk_t;
  w1_valid: boolean;
  w1_bin:   bin_t;
  w1_vb:    boolean;

  -- MEMORY AND TAIL TABLES
  mem:      array [bank_t] of array [chunk_t] of array [slot_t] of cell_t;
  tailtab:  array [bank_t] of array [bin_t] of tail_t;
  top:      array [bank_t] of 0..NCHUNKS;

  -- REPLAY OF A FLUSHED BANK
  bank_ready: array [bank_t] of boolean;
  rp_next:   bank_t;
  rp_active: boolean;
  rp_bank:   bank_t;
  rp_seq:    walk_t;                        -- bin whose chunks the sequencer reads
  rp_seq_chunk: chunk_t;                    -- its next chunk, once its head is read
  rp_seq_on: boolean;                       -- its head is read
  rp_wait:   boolean;                       -- waiting for the link of its last chunk read
  rp_dec:    walk_t;                        -- bin being decoded
  rp_j:      bslot_t;                       -- next entry of the head chunk beat
  rp_k:      elen_t;                        -- entries of the decoded bin compared
  rp_cres:   0..CBUF;                       -- chunk buffer beats reserved
  rp_dres:   0..DBUF;                       -- data buffer beats reserved
  rp_cbuf:   array [0..CBUF-1] of cbeat_t;
  rp_cn:     0..CBUF;
  rp_dn:     0..DBUF;
  rp_ar:     array [0..MAXRD-1] of rreq_t;  -- requests not fully answered, in issue order
  rp_arn:    0..MAXRD;

-- HELPERS

function mk(k: kind_t; v: val_t): entry_t;
var e: entry_t;
begin
  e.kind := k;
  e.val := v;
  return e;
end;

function qfull(var q: queue_t): boolean;
begin
  return q.cnt = QDEPTH;
end;

procedure qpush(var q: queue_t; b: burst_t);
begin
  assert q.cnt < QDEPTH "write queue overflow";
  q.item[q.cnt] := b;
  q.cnt := q.cnt + 1;
end;

procedure qpop(var q: queue_t);
begin
  assert q.cnt > 0 "write queue underflow";
  for i: 0..QDEPTH-1 do
    if i + 1 < q.cnt then
      q.item[i] := q.item[i + 1];
    end;
  end;
  q.cnt := q.cnt - 1;
  undefine q.item[q.cnt];
end;

function empty_line(c: chunk_t; l: line_t): burst_t;
var b: burst_t;
begin
  undefine b;
  b.chunk := c;
  b.line := l;
  for i: lslot_t do
    b.mask[i] := false;
  end;
  return b;
end;

function beat_used(var b: burst_t; t: beat_t): boolean;
begin
  for j: bslot_t do
    if b.mask[t * BEAT + j] then
      return true;
    end;
  end;
  return false;
end;

procedure expect(bk: bank_t; b: bin_t; e: entry_t);
begin
  assert expn[bk][b] < MAXE "reference list too long";
  exp[bk][b][expn[bk][b]] := e;
  expn[bk][b] := expn[bk][b] + 1;
end;

-- CHECK OF A FLUSHED BANK
-- Follows every list from its head and compares it with the reference list. Every written slot
-- must be reached, and every continuation chunk must be linked exactly once.
procedure check_bank(bk: bank_t);
var c: chunk_t;
    s: 0..SLOTS;
    k: elen_t;
    reached: 0..NCHUNKS * SLOTS;
    written: 0..NCHUNKS * SLOTS;
    linked: array [chunk_t] of boolean;
    done: boolean;
    e: entry_t;
begin
  reached := 0;
  written := 0;
  for i: chunk_t do
    linked[i] := false;
    for j: slot_t do
      if mem[bk][i][j].written then
        written := written + 1;
      end;
    end;
  end;
  assert top[bk] = NBINS + alloc "chunk_top differs from the allocator";

  for b: bin_t do
    if expn[bk][b] = 0 then
      assert !tailtab[bk][b].nonempty "tail word of an empty bin is marked nonempty";
      for j: slot_t do
        assert !mem[bk][b][j].written "entry written into the head of an empty bin";
      end;
    else
      c := b;
      s := 0;
      k := 0;
      done := false;
      for step: 0..NCHUNKS * SLOTS do
        if !done then
          assert s < SLOTS "list runs past its chunk";
          assert mem[bk][c][s].written "list entry missing";
          e := mem[bk][c][s].e;
          reached := reached + 1;
          if k < expn[bk][b] & s = SLOTS - 1 then
            assert e.kind = KLink "slot 63 of a continued list is not a link";
            assert e.val > c & e.val >= NBINS & e.val < top[bk] "link outside the allocated chunks";
            assert !linked[e.val] "continuation chunk linked twice";
            linked[e.val] := true;
            c := e.val;
            s := 0;
          elsif k < expn[bk][b] then
            assert e.kind = exp[bk][b][k].kind & e.val = exp[bk][b][k].val "list entry out of order";
            k := k + 1;
            s := s + 1;
          else
            assert e.kind = KEnd "list without its end entry";
            assert tailtab[bk][b].nonempty & tailtab[bk][b].fill = s + 1 & tailtab[bk][b].tail = c
              "tail word differs from the list";
            done := true;
          end;
        end;
      end;
      assert done "list without an end";
    end;
  end;

  for i: chunk_t do
    if i >= NBINS & i < top[bk] then
      assert linked[i] "continuation chunk allocated and never linked";
    end;
  end;
  assert reached = written "entry written outside every list";
end;

-- ONE CLOCK CYCLE OF THE LIST
-- act: 0 no new ref, 1 ref, 2 ref after a token change, 3 pass end. wready: the write port takes
-- the output beat. Every stage reads the values of the cycle before, so stages are updated from
-- the last to the first.
procedure cycle(act: 0..3; bin: bin_t; wready: boolean);
var accept: boolean;
    s1_fire: boolean;
    s2_fire: boolean;
    bk: bank_t;
    st: state_t;
    first: boolean;
    need: boolean;
    n: 0..4;
    h: 0..1;
    ech: array [0..3] of chunk_t;
    esl: array [0..3] of slot_t;
    ent: array [0..3] of entry_t;
    newc: chunk_t;
    alloced: boolean;
    hit: boolean;
    hidx: open_t;
    m: burst_t;
    done1: boolean;
    slot_free: boolean;
    fidx: open_t;
    head: burst_t;
    last: boolean;
    nxt: beat_t;
    found: boolean;
    pos: lslot_t;
    wbin: bin_t;
    fwd_now: boolean;
    rd_vb: boolean;
    rd_st: state_t;
    wr_now: boolean;
    wr_bin: bin_t;
begin
  wr_now := false;
  bk := list_pass % 2;

  -- OUTPUT BEAT AND MEMORY
  if out_valid & wready then
    for j: bslot_t do
      if out_mask[j] then
        assert !mem[bk][out_chunk][out_slot + j].written "entry written twice";
        mem[bk][out_chunk][out_slot + j].written := true;
        mem[bk][out_chunk][out_slot + j].e := out_data[j];
      end;
    end;
    out_valid := false;
    undefine out_chunk;
    undefine out_slot;
    undefine out_data;
    undefine out_mask;
  end;

  if !out_valid then
    if ob_src = SrcNone then
      if qa.cnt > 0 & (!ob_pri_b | qb.cnt = 0) then
        ob_src := SrcA;
      elsif qb.cnt > 0 then
        ob_src := SrcB;
      end;
      if ob_src != SrcNone then
        ob_pri_b := (ob_src = SrcA);
        if ob_src = SrcA then head := qa.item[0]; else head := qb.item[0]; end;
        found := false;
        for t: beat_t do
          if !found & beat_used(head, t) then
            ob_beat := t;
            found := true;
          end;
        end;
        assert found "burst without an entry";
      end;
    end;
    if ob_src != SrcNone then
      if ob_src = SrcA then head := qa.item[0]; else head := qb.item[0]; end;
      out_valid := true;
      out_chunk := head.chunk;
      out_slot := head.line * LINE + ob_beat * BEAT;
      for j: bslot_t do
        out_mask[j] := head.mask[ob_beat * BEAT + j];
        if out_mask[j] then
          out_data[j] := head.data[ob_beat * BEAT + j];
        else
          undefine out_data[j];
        end;
      end;
      last := true;
      for t: beat_t do
        if t > ob_beat & beat_used(head, t) then
          if last then nxt := t; end;
          last := false;
        end;
      end;
      if last then
        if ob_src = SrcA then qpop(qa); else qpop(qb); end;
        ob_src := SrcNone;
        undefine ob_beat;
      else
        assert nxt = ob_beat + 1 "gap inside a line burst";
        ob_beat := nxt;
      end;
    end;
  end;

  -- STALLS
  s2_fire := s2_valid & !s2_pe & !qfull(qa) & !qfull(qb);
  s1_fire := s1_valid & (!s2_valid | s2_fire);
  accept := wk_valid & !blocked & (!s1_valid | s1_fire);
  fwd_now := accept & !wk_pe & s1_fire & !s1_pe & s1_bin = wk_bin;

  -- The RAM and the valid bits are read before this edge's write-back
  if accept & !wk_pe then
    rd_vb := vbit[wk_bin];
    if rd_vb then
      rd_st := ram[wk_bin];
    else
      undefine rd_st;
    end;
  end;

  -- FLUSH WALK, SECOND STEP: END ENTRY AND TAIL WORD
  -- An empty bin writes only its tail word, so it does not wait for queue A.
  -- A bin's open line, if it has one, leaves with the end entry merged in.
  if w1_valid & (!w1_vb | !qfull(qa)) then
    if w1_vb then
      m := empty_line(ram_q.tail, ram_q.fill / LINE);
      pos := ram_q.fill % LINE;
      for i: open_t do
        if lb[i].valid & lb[i].bin = w1_bin then
          assert lb[i].body.chunk = ram_q.tail & lb[i].body.line = ram_q.fill / LINE
            "open line is not the tail line";
          assert !lb[i].body.mask[pos] "end entry over a written entry";
          m := lb[i].body;
          lb[i].valid := false;
          undefine lb[i].bin;
          undefine lb[i].body;
        end;
      end;
      if ram_q.held then
        assert pos > 0 "held entry outside the end entry's line";
        assert !m.mask[pos - 1] "held entry over a written entry";
        m.data[pos - 1] := mk(KTri, ram_q.hrec);
        m.mask[pos - 1] := true;
      end;
      m.data[pos] := mk(KEnd, 0);
      m.mask[pos] := true;
      qpush(qa, m);
      tailtab[bk][w1_bin].nonempty := true;
      tailtab[bk][w1_bin].fill := ram_q.fill + 1;
      tailtab[bk][w1_bin].tail := ram_q.tail;
    else
      tailtab[bk][w1_bin].nonempty := false;
      tailtab[bk][w1_bin].fill := 0;
      tailtab[bk][w1_bin].tail := 0;
    end;
    w1_valid := false;
    undefine w1_bin;
    undefine w1_vb;
  end;

  -- FLUSH WALK, FIRST STEP: STATE READ
  if s2_valid & s2_pe & w0 < NBINS & !w1_valid then
    wbin := w0;
    assert !s1_valid "state read of the walk beside a ref";
    ram_q := ram[wbin];
    w1_vb := vbit[wbin];
    if !w1_vb then undefine ram_q; end;
    w1_bin := wbin;
    w1_valid := true;
    w0 := w0 + 1;
  end;

  -- FLUSH DONE
  -- Only after the last beat of the pass has been taken by the write port.
  if s2_valid & s2_pe & w0 = NBINS & !w1_valid & qa.cnt = 0 & qb.cnt = 0 & ob_src = SrcNone &
     !out_valid then
    found := false;
    for i: open_t do
      if lb[i].valid then found := true; end;
    end;
    assert !found "open line left after the flush walk";
    if !found then
      top[bk] := NBINS + alloc;
      check_bank(bk);
      for i: chunk_t do
        for j: slot_t do
          undefine mem[bk][i][j].written;
        end;
      end;
      assert !bank_ready[bk] "flushed bank not replayed yet";
      bank_ready[bk] := true;
      for b: bin_t do
        vbit[b] := false;
        undefine ram[b];
      end;
      undefine ram_q;
      undefine wb;
      alloc := 0;
      s2_valid := false;
      s2_pe := false;
      blocked := false;
      w0 := 0;
      list_pass := list_pass + 1;
    end;
  end;

  -- STAGE 2: OPEN LINES
  if s2_fire then
    hit := false;
    for i: open_t do
      if lb[i].valid & lb[i].bin = s2_bin then
        assert !hit "two open lines of one bin";
        hit := true;
        hidx := i;
      end;
    end;
    if hit then
      m := lb[hidx].body;
      assert m.chunk = s2_chunk1 & m.line = s2_slot1 / LINE "open line is not the bin's tail line";
    else
      m := empty_line(s2_chunk1, s2_slot1 / LINE);
    end;
    for j: 0..2 do
      if j < s2_n1 then
        pos := (s2_slot1 + j) % LINE;
        assert !m.mask[pos] "entry slot taken twice in a line";
        m.data[pos] := s2_e1[j];
        m.mask[pos] := true;
      end;
    end;
    done1 := (s2_slot1 + s2_n1 - 1) % LINE = LINE - 1;
    assert s2_n2 = 0 | done1 "second line without the end of the first";

    if done1 then
      qpush(qa, m);
      if hit then
        lb[hidx].valid := false;
        undefine lb[hidx].bin;
        undefine lb[hidx].body;
      end;
    elsif hit then
      lb[hidx].body := m;
    end;

    if !done1 & !hit | s2_n2 > 0 then
      if s2_n2 > 0 then
        m := empty_line(s2_chunk2, s2_line2);
        for j: 0..1 do
          if j < s2_n2 then
            m.data[j] := s2_e2[j];
            m.mask[j] := true;
          end;
        end;
        assert s2_n2 < LINE "second line full at once";
      end;
      slot_free := false;
      for i: open_t do
        if !slot_free & !lb[i].valid then
          slot_free := true;
          fidx := i;
        end;
      end;
      if !slot_free then
        fidx := rr;
        qpush(qb, lb[fidx].body);
        rr := (rr + 1) % OPEN;
      end;
      lb[fidx].valid := true;
      lb[fidx].bin := s2_bin;
      lb[fidx].body := m;
    end;

    s2_valid := false;
    undefine s2_bin;
    undefine s2_chunk1; undefine s2_slot1; undefine s2_n1; undefine s2_e1;
    undefine s2_chunk2; undefine s2_line2; undefine s2_n2; undefine s2_e2;
  end;

  -- STAGE 1: STATE UPDATE
  if s1_fire then
    if s1_pe then
      s2_valid := true;
      s2_pe := true;
    else
      first := !s1_fwd & !s1_vb;
      if s1_fwd then
        st := wb;
      elsif s1_vb then
        st := ram_q;
      else
        undefine st;
        st.fill := 0;
        st.tail := s1_bin;
        st.held := false;
      end;
      need := first;
      if !first then
        need := st.last != s1_tok;
      end;

      -- Entries in order, each with its chunk and slot, starting with a held entry
      n := 0;
      alloced := false;
      newc := NBINS + alloc;
      if st.held then
        assert st.fill % BEAT = 1 "held entry not at the start of its beat";
        ech[0] := st.tail; esl[0] := st.fill - 1; ent[0] := mk(KTri, st.hrec);
        n := 1;
      end;
      h := n;
      if need then
        if st.fill = SLOTS - 1 then
          ech[h]     := st.tail; esl[h]     := st.fill; ent[h]     := mk(KLink, newc);
          ech[h + 1] := newc;    esl[h + 1] := 0;       ent[h + 1] := mk(KState, s1_tok);
          ech[h + 2] := newc;    esl[h + 2] := 1;       ent[h + 2] := mk(KTri, s1_rec);
          n := h + 3; alloced := true;
          st.fill := 2;
        elsif st.fill = SLOTS - 2 then
          ech[h]     := st.tail; esl[h]     := st.fill;     ent[h]     := mk(KState, s1_tok);
          ech[h + 1] := st.tail; esl[h + 1] := st.fill + 1; ent[h + 1] := mk(KLink, newc);
          ech[h + 2] := newc;    esl[h + 2] := 0;           ent[h + 2] := mk(KTri, s1_rec);
          n := h + 3; alloced := true;
          st.fill := 1;
        else
          ech[h]     := st.tail; esl[h]     := st.fill;     ent[h]     := mk(KState, s1_tok);
          ech[h + 1] := st.tail; esl[h + 1] := st.fill + 1; ent[h + 1] := mk(KTri, s1_rec);
          n := h + 2;
          st.fill := st.fill + 2;
        end;
        st.last := s1_tok;
      else
        if st.fill = SLOTS - 1 then
          ech[h]     := st.tail; esl[h]     := st.fill; ent[h]     := mk(KLink, newc);
          ech[h + 1] := newc;    esl[h + 1] := 0;       ent[h + 1] := mk(KTri, s1_rec);
          n := h + 2; alloced := true;
          st.fill := 1;
        else
          ech[h] := st.tail; esl[h] := st.fill; ent[h] := mk(KTri, s1_rec);
          n := h + 1;
          st.fill := st.fill + 1;
        end;
      end;

      -- A triangle entry that opens a beat behind another entry of the ref is held in the
      -- state word and goes out with the bin's next ref or its end entry.
      if n >= 2 & esl[n - 1] % BEAT = 0 then
        st.held := true;
        st.hrec := s1_rec;
        n := n - 1;
      else
        st.held := false;
        undefine st.hrec;
      end;

      if alloced then
        st.tail := newc;
        assert alloc < MAXREFS "allocator past the pool";
        alloc := alloc + 1;
      end;

      -- Split into the tail line and the line after it
      s2_valid := true;
      s2_pe := false;
      s2_bin := s1_bin;
      s2_chunk1 := ech[0];
      s2_slot1 := esl[0];
      s2_n1 := 0;
      s2_n2 := 0;
      undefine s2_e1;
      undefine s2_e2;
      undefine s2_chunk2;
      undefine s2_line2;
      for i: 0..3 do
        if i < n then
          if ech[i] = ech[0] & esl[i] / LINE = esl[0] / LINE then
            assert s2_n2 = 0 "entries of one line out of order";
            s2_e1[s2_n1] := ent[i];
            s2_n1 := s2_n1 + 1;
          else
            if s2_n2 = 0 then
              s2_chunk2 := ech[i];
              s2_line2 := esl[i] / LINE;
              assert esl[i] % LINE = 0 "second line does not start at its first slot";
            end;
            assert ech[i] = s2_chunk2 & esl[i] / LINE = s2_line2 "ref spans three lines";
            s2_e2[s2_n2] := ent[i];
            s2_n2 := s2_n2 + 1;
          end;
        end;
      end;

      -- Write-back
      wr_now := true;
      wr_bin := s1_bin;
      ram[s1_bin] := st;
      vbit[s1_bin] := true;
      wb := st;
    end;
    s1_valid := false;
    s1_pe := false;
    undefine s1_bin; undefine s1_rec; undefine s1_tok; undefine s1_fwd; undefine s1_vb;
  end;

  -- STAGE 0: ACCEPT AND READ
  -- When the item ahead writes this bin's word at this edge, the RAM is not read and the word
  -- comes from the write-back register instead.
  if accept then
    s1_valid := true;
    s1_pe := wk_pe;
    if wk_pe then
      blocked := true;
    else
      s1_bin := wk_bin;
      s1_rec := wk_rec;
      s1_tok := wk_tok;
      s1_fwd := fwd_now;
      if fwd_now then
        undefine s1_vb;
      else
        assert !(wr_now & wr_bin = wk_bin) "state RAM read and written at one address";
        s1_vb := rd_vb;
        if s1_vb then
          ram_q := rd_st;
        end;
      end;
    end;
    wk_valid := false;
    wk_pe := false;
    undefine wk_bin; undefine wk_rec; undefine wk_tok;
  end;
end;

-- ONE CLOCK CYCLE OF THE REPLAY'S READ SIDE
-- rdata: 0 no read beat, 1 a beat of the oldest chunk read, 2 a beat of the oldest record or
-- token read (one R channel, in order within each ID). arb_data: the AR port takes the data
-- stream's request when both streams have one. sink: the output takes a data beat.
procedure replay_cycle(rdata: 0..2; arb_data: boolean; sink: boolean);
var found: boolean;
    idx: 0..MAXRD-1;
    e: entry_t;
    slot: slot_t;
    tw: tail_t;
    chunk_want: boolean;
    chunk_req: rreq_t;
    data_want: boolean;
    data_req: rreq_t;
    ar_chunk: boolean;
    ar_data: boolean;
    pop_beat: boolean;
    step: boolean;
begin
  if !rp_active then
    if bank_ready[rp_next] then
      rp_active := true;
      rp_bank := rp_next;
      rp_seq := 0;
      rp_seq_on := false;
      rp_wait := false;
      undefine rp_seq_chunk;
      rp_dec := 0;
      rp_j := 0;
      rp_k := 0;
      rp_cres := 0;
      rp_dres := 0;
      rp_cn := 0;
      rp_dn := 0;
      rp_arn := 0;
    end;
    return;
  end;

  -- OUTPUT FREES DATA BEATS
  if sink & rp_dn > 0 then
    rp_dn := rp_dn - 1;
    rp_dres := rp_dres - 1;
  end;

  -- R CHANNEL
  -- The beat that holds a link gives the sequencer its next chunk as it arrives.
  if rdata != 0 then
    found := false;
    for i: 0..MAXRD-1 do
      if !found & i < rp_arn then
        if rp_ar[i].data = (rdata = 2) then
          found := true;
          idx := i;
        end;
      end;
    end;
    if found then
      if rdata = 1 then
        assert rp_cn < rp_cres "chunk beat without its reservation";
        rp_cbuf[rp_cn].chunk := rp_ar[idx].chunk;
        rp_cbuf[rp_cn].beat := rp_ar[idx].done;
        rp_cn := rp_cn + 1;
        if rp_ar[idx].link & rp_ar[idx].done = CBEATS - 1 then
          e := mem[rp_bank][rp_ar[idx].chunk][SLOTS - 1].e;
          assert e.kind = KLink "continued chunk without a link";
          assert rp_wait "link that the sequencer does not wait for";
          rp_wait := false;
          rp_seq_chunk := e.val;
        end;
      else
        assert rp_dn < rp_dres "data beat without its reservation";
        rp_dn := rp_dn + 1;
      end;
      rp_ar[idx].done := rp_ar[idx].done + 1;
      if rp_ar[idx].done = rp_ar[idx].beats then
        for i: 0..MAXRD-1 do
          if i >= idx & i + 1 < rp_arn then
            rp_ar[i] := rp_ar[i + 1];
          end;
        end;
        rp_arn := rp_arn - 1;
        undefine rp_ar[rp_arn];
      end;
    end;
  end;

  -- CHUNK STREAM REQUEST
  -- Chunk reads go out in list order: the sequencer follows a list's links before it reads the
  -- head of the next bin, because the chunk buffer hands beats to the decoder in arrival order.
  chunk_want := false;
  undefine chunk_req;
  if rp_seq < NBINS & !rp_wait then
    tw := tailtab[rp_bank][rp_seq];
    if tw.nonempty then
      chunk_want := true;
      chunk_req.data := false;
      chunk_req.done := 0;
      chunk_req.chunk := rp_seq_on ? rp_seq_chunk : rp_seq;
      chunk_req.link := tw.tail != chunk_req.chunk;
      if chunk_req.link then
        chunk_req.beats := CBEATS;
      else
        chunk_req.beats := (tw.fill + BEAT - 1) / BEAT;
      end;
      chunk_want := CBUF - rp_cres >= chunk_req.beats & rp_arn < MAXRD;
    end;
  end;

  -- DECODE, ONE ENTRY A CYCLE
  data_want := false;
  undefine data_req;
  step := false;
  if rp_dec < NBINS then
    if !tailtab[rp_bank][rp_dec].nonempty then
      assert expn[rp_bank][rp_dec] = 0 "bin with entries marked empty";
      rp_dec := rp_dec + 1;
    elsif rp_cn > 0 then
      slot := rp_cbuf[0].beat * BEAT + rp_j;
      e := mem[rp_bank][rp_cbuf[0].chunk][slot].e;
      if e.kind = KTri | e.kind = KState then
        assert rp_k < expn[rp_bank][rp_dec] "entry past the bin's list";
        assert e.kind = exp[rp_bank][rp_dec][rp_k].kind & e.val = exp[rp_bank][rp_dec][rp_k].val
          "replay reads an entry out of order";
        data_req.data := true;
        data_req.done := 0;
        data_req.link := false;
        data_req.beats := (e.kind = KTri) ? RECB : 1;
        data_want := DBUF - rp_dres >= data_req.beats & rp_arn < MAXRD;
        step := data_want;
      else
        step := true;
      end;
    end;
  end;

  -- AR PORT, ONE REQUEST A CYCLE
  ar_data := data_want & (arb_data | !chunk_want);
  ar_chunk := chunk_want & !ar_data;
  if ar_data then
    rp_ar[rp_arn] := data_req;
    rp_arn := rp_arn + 1;
    rp_dres := rp_dres + data_req.beats;
  end;
  if ar_chunk then
    rp_ar[rp_arn] := chunk_req;
    rp_arn := rp_arn + 1;
    rp_cres := rp_cres + chunk_req.beats;
    if chunk_req.link then
      rp_wait := true;
      rp_seq_on := true;
      undefine rp_seq_chunk;
    else
      rp_seq := rp_seq + 1;
      rp_seq_on := false;
      undefine rp_seq_chunk;
    end;
  elsif rp_seq < NBINS & !rp_wait then
    if !tailtab[rp_bank][rp_seq].nonempty then
      rp_seq := rp_seq + 1;
    end;
  end;

  -- DECODER STEP
  -- A tri or state entry steps only when its data read went out this cycle.
  if step & (ar_data | !data_want) then
    slot := rp_cbuf[0].beat * BEAT + rp_j;
    e := mem[rp_bank][rp_cbuf[0].chunk][slot].e;
    pop_beat := rp_j = BEAT - 1;
    if e.kind = KTri | e.kind = KState then
      rp_k := rp_k + 1;
    elsif e.kind = KLink then
      assert slot = SLOTS - 1 "link before slot 63";
      pop_beat := true;
      assert rp_cn >= 1 "link without its beat";
    else
      assert rp_k = expn[rp_bank][rp_dec] "end entry before the end of the list";
      rp_dec := rp_dec + 1;
      rp_k := 0;
      pop_beat := true;
    end;
    if pop_beat then
      for i: 0..CBUF-1 do
        if i + 1 < rp_cn then
          rp_cbuf[i] := rp_cbuf[i + 1];
        end;
      end;
      rp_cn := rp_cn - 1;
      undefine rp_cbuf[rp_cn];
      rp_cres := rp_cres - 1;
      rp_j := 0;
    else
      rp_j := rp_j + 1;
    end;
  end;

  -- END OF THE BANK
  if rp_seq = NBINS & rp_dec = NBINS & rp_arn = 0 & rp_dn = 0 & rp_cn = 0 then
    assert rp_cres = 0 & rp_dres = 0 "reservations left at the end of a bank";
    bank_ready[rp_bank] := false;
    for b: bin_t do
      expn[rp_bank][b] := 0;
      undefine exp[rp_bank][b];
    end;
    undefine mem[rp_bank];
    undefine tailtab[rp_bank];
    undefine top[rp_bank];
    rp_active := false;
    rp_next := 1 - rp_next;
    undefine rp_bank; undefine rp_seq; undefine rp_seq_on; undefine rp_wait; undefine rp_dec;
    undefine rp_j;
    undefine rp_k; undefine rp_cres; undefine rp_dres; undefine rp_cn; undefine rp_dn;
    undefine rp_arn;
  end;
end;

-- INPUT GENERATOR
-- Loads the walk's output register with a ref or a pass end and keeps the reference lists.
procedure offer(act: 0..3; bin: bin_t);
var bk: bank_t;
begin
  if wk_valid | act = 0 | env_pass = PASSES then
    return;
  end;
  -- The next pass's items wait while a flushed bank replays. The two sides share no state, so
  -- their interleavings would only multiply the states.
  if env_pass = list_pass & (rp_active | bank_ready[0] | bank_ready[1]) then
    return;
  end;
  bk := env_pass % 2;
  if act = 3 then
    wk_valid := true;
    wk_pe := true;
    env_pass := env_pass + 1;
    env_refs := 0;
    env_tok := 0;
    undefine env_last;
    return;
  end;
  if env_refs = MAXREFS | (act = 2 & env_tok = MAXTOK) then
    return;
  end;
  if act = 2 then
    env_tok := env_tok + 1;
  end;
  wk_valid := true;
  wk_pe := false;
  wk_bin := bin;
  wk_rec := env_refs;
  wk_tok := env_tok;
  if isundefined(env_last[bin]) then
    expect(bk, bin, mk(KState, env_tok));
  elsif env_last[bin] != env_tok then
    expect(bk, bin, mk(KState, env_tok));
  end;
  env_last[bin] := env_tok;
  expect(bk, bin, mk(KTri, env_refs));
  env_refs := env_refs + 1;
end;

function finished(): boolean;
begin
  return list_pass = PASSES & !rp_active & !bank_ready[0] & !bank_ready[1];
end;

procedure init();
begin
  undefine wk_bin; undefine wk_rec; undefine wk_tok;
  wk_valid := false;
  wk_pe := false;
  env_pass := 0;
  env_refs := 0;
  env_tok := 0;
  undefine env_last;
  undefine exp;
  for k: bank_t do
    for b: bin_t do
      expn[k][b] := 0;
    end;
  end;
  blocked := false;
  undefine ram;
  for b: bin_t do
    vbit[b] := false;
  end;
  undefine ram_q;
  s1_valid := false;
  s1_pe := false;
  undefine s1_bin; undefine s1_rec; undefine s1_tok; undefine s1_fwd; undefine s1_vb;
  undefine wb;
  alloc := 0;
  s2_valid := false;
  s2_pe := false;
  undefine s2_bin;
  undefine s2_chunk1; undefine s2_slot1; undefine s2_n1; undefine s2_e1;
  undefine s2_chunk2; undefine s2_line2; undefine s2_n2; undefine s2_e2;
  for i: open_t do
    lb[i].valid := false;
    undefine lb[i].bin;
    undefine lb[i].body;
  end;
  rr := 0;
  qa.cnt := 0;
  undefine qa.item;
  qb.cnt := 0;
  undefine qb.item;
  ob_src := SrcNone;
  undefine ob_beat;
  ob_pri_b := false;
  out_valid := false;
  undefine out_chunk; undefine out_slot; undefine out_data; undefine out_mask;
  list_pass := 0;
  w0 := 0;
  w1_valid := false;
  undefine w1_bin;
  undefine w1_vb;
  undefine mem;
  for k: bank_t do
    for i: chunk_t do
      for j: slot_t do
        mem[k][i][j].written := false;
      end;
    end;
  end;
  undefine tailtab;
  undefine top;
  bank_ready[0] := false;
  bank_ready[1] := false;
  rp_next := 0;
  rp_active := false;
  undefine rp_bank; undefine rp_seq; undefine rp_seq_chunk; undefine rp_seq_on; undefine rp_wait;
  undefine rp_dec;
  undefine rp_j; undefine rp_k; undefine rp_cres; undefine rp_dres; undefine rp_cbuf;
  undefine rp_cn; undefine rp_dn; undefine rp_ar; undefine rp_arn;
end;

startstate "reset"
begin
  assert RECB <= CBEATS & LINE % BEAT = 0 & SLOTS % LINE = 0 & LINE >= 3 "model sizes";
  init();
end;

-- CLOCK
-- A choice that cannot matter in a state is left to its first value, so that one cycle is not
-- explored several times over.
ruleset act: 0..3; bin: bin_t; wready: boolean; rdata: 0..2; arb_data: boolean; sink: boolean do
  rule "cycle"
    !finished() &
    (bin = 0 | act = 1 | act = 2) &
    (!wready | out_valid) &
    (rdata = 0 | rp_active) &
    (!arb_data | rp_active) &
    (!sink | rp_active)
  ==>
  begin
    cycle(act, bin, wready);
    replay_cycle(rdata, arb_data, sink);
    offer(act, bin);
  end;
end;

-- Once both passes have replayed, the model starts over, so that the end is not taken for a
-- deadlock.
rule "restart"
  finished()
==>
begin
  init();
end;

-- INVARIANTS
invariant "one open line a bin"
  forall i: open_t do forall j: open_t do
    (i != j & lb[i].valid & lb[j].valid) -> lb[i].bin != lb[j].bin
  end end;

invariant "write queues within their depth"
  qa.cnt <= QDEPTH & qb.cnt <= QDEPTH;

invariant "chunk buffer within its reservation"
  rp_active -> (rp_cn <= rp_cres & rp_dn <= rp_dres);
