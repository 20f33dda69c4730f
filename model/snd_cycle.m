-- ============================================================================
-- snd_cycle.m : tracker and sequencer, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes, latencies and rules
-- ----------------------------------------------------------------------------

const
  LINES       : 2;
  DATA_LINES  : 1;      -- lines whose values are tracked
  FULL_LINES  : 1;      -- lines that see every request and fill kind
  OTHER_FEW   : false;  -- other lines see partial writes and adds only
  FP_ADDS     : true;   -- FP adds among the requests
  REQS        : 2;      -- requests in flight, all lines
  SLOTS       : 2;      -- op pool slots
  BUFFERS     : 1;
  CONTEXTS    : 1;
  WP_SLOTS    : 2;      -- write-pending slots, the ids of write commands
  WP_IDLE     : 2;      -- free slots an IDLE write-back waits for
  WORDS       : 2;
  YIELD_OPS   : 1;      -- ops before a context yields to a waiting line
  WB_DELAY    : 1;      -- idle cycles before an idle dirty line is written
  LOW_MARK    : 1;      -- write back early below this many free buffers
  RD_LAT      : 1;      -- read command to read data
  WR_LAT      : 2;      -- write command to completion
  DEC_LAT     : 3;      -- read data to decoder output
  FP_LAT      : 3;      -- FP add issue to result
  STALL_CHECK : false;  -- count cycles without progress
  MAX_STALL   : 12;     -- cycles with a request pending and none applied
  CACHE       : false;  -- retained line cache
  WAYS        : 1;      -- cache entries
  ENABLE_FIXED: false;  -- ENABLE set before the first request, never written
  FAULTS      : false;  -- DRAM faults of the first line, until the next write
  ONE_READ_UE : true;   -- a UE on one returned codeword, with no stored fault
  FIRST_FEW   : false;  -- the first line sees reads, adds and scrubs, no corrections
  VECTOR_FEW  : false;  -- the first line sees writes and atomics, no corrections
  VECTOR      : false;  -- vector adds, the write data store and its limit
  STORE       : 2;      -- write data store entries
  VEC_MAX     : 1;      -- store entries that vector adds may hold
  INTAKE      : 1;      -- atomic intake FIFO, of each class with ADMIT
  ADMIT       : false;  -- requester classes, class intakes and admission
  SRCS        : 2;      -- requesters, the last one may change class
  REQ_LIMIT0  : 2;      -- ADMIT_LIMIT0.REQ
  REQ_LIMIT1  : 2;      -- ADMIT_LIMIT1.REQ
  MOVER       : true;   -- the last requester may change class
  CLASS_LIMIT : 2;      -- ADMIT_LIMIT.CLASS of both classes
  LINES_LIMIT : 1;      -- ADMIT_LIMIT.LINES of both classes
  VADDS       : true;   -- vector adds at the atomic port
  KIND_BY_SRC : false;  -- vector adds from the last requester only, adds from the others
  CLASS_CHECK : false;  -- count the cycles a class waits with its head free to go
  CLASS_BOUND : 1;      -- such cycles in a row

  -- Rules found by the models. Each false brings back its counterexample.
  RULE_LONE_READ_AHEAD : true;   -- a lone read counts as an op ahead
  RULE_FULL_BEATS_FILL : true;   -- a full write in the buffer beats any poisoned fill
  RULE_QUEUE_AT_RETURN : true;   -- no merge at once once the codeword has returned
  RULE_FREE_SEES_ACCEPT: true;   -- an entry is never freed beside an accept
  RULE_WP_DONE_STALL   : true;   -- no accept for a line whose write completes

  -- Rules of the design review. Each false shows the fault the rule fixes.
  RULE_DR2_REFUSE      : true;   -- no grant beside an accept for the line
  RULE_DR3_RETIRE      : true;   -- a context ends with its ops retired
  RULE_FORWARD         : true;   -- an enqueue reaches a draining context next cycle

  -- Rules of the cache review. Each false shows the fault the rule fixes.
  RULE_RC1_NO_POISON   : true;   -- a poisoned clean line is never retained
  RULE_RC4_ENABLE      : true;   -- ENABLE tested at every write into the cache
  RULE_RC5_QUEUE_EMPTY : true;   -- no retain write with ops queued

  -- Rules of the cache timing
  RULE_WRITE_MISS      : true;   -- a lookup beside a write of its entry misses
  RULE_VICTIM_NOT_READ : true;   -- no allocation over the entry being read
  RULE_PATROL_REPAIR   : true;   -- a patrol UE under a retained line writes it back

  -- Rule of the vector adds. False shows the fault the rule avoids.
  RULE_VEC_LEFT_OUT    : true;   -- the atomic source waits behind a stalled vector add

  -- Rules of the admission limits. Each false shows the fault the rule fixes.
  RULE_CLASS_INTAKES   : true;   -- one intake per class, a refused class skipped
  RULE_VL1_PER_CLASS   : true;   -- a waiting vector add holds its own class only
  RULE_CLASS_AT_ZERO   : true;   -- a class write takes effect at count zero

type
  line_t   : 0..LINES-1;
  req_t    : 0..REQS-1;
  pos_t    : 0..REQS-1;
  count_t  : 0..REQS;
  word_t   : 0..WORDS-1;
  value_t  : 0..3;      -- adds modulo 4, a write of request r sets r+1
  data_t   : array[word_t] of value_t;
  valid_t  : array[word_t] of boolean;
  issued_t : 0..YIELD_OPS;
  slots_t  : 0..SLOTS;
  bufs_t   : 0..BUFFERS;
  ctx_t    : 0..CONTEXTS-1;
  wp_t     : 0..WP_SLOTS-1;
  wps_t    : 0..WP_SLOTS;
  lines_t  : 0..LINES;
  stall_t  : 0..MAX_STALL;
  way_t    : 0..WAYS-1;
  waits_t  : 0..LINES+1;
  stores_t : 0..STORE;
  vec_t    : 0..VEC_MAX;
  class_t  : 0..1;
  owner_t  : 0..2;      -- class that allocated an entry, 2 for none
  src_t    : 0..SRCS-1;
  place_t  : 0..2*INTAKE-1;
  places_t : 0..2*INTAKE;
  seq_t    : 0..2*INTAKE;
  nsrc_t   : 0..REQ_LIMIT0+REQ_LIMIT1;
  ncls_t   : 0..CLASS_LIMIT;
  cwait_t  : 0..CLASS_BOUND;
  atoms_t  : 0..4*INTAKE+1;

  kind_t  : enum {K_READ, K_PWRITE, K_FWRITE, K_ADD, K_FADD, K_SCRUB, K_VADD};
  fill_t  : enum {F_CLEAN, F_CORRECTED, F_UE, F_POISON};
  state_t : enum {E_MISS, E_FILL, E_READY, E_RUN, E_IDLE, E_WB_WAIT, E_REREAD};
  end_t   : enum {END_NONE, END_EMPTY, END_YIELD, END_STRICT};
  enable_t: enum {EN_KEEP, EN_CLEAR, EN_SET};
  fault_t : enum {FAULT_NONE, FAULT_STORED, FAULT_FOUND};
  decide_t: enum {D_NONE, D_RELEASE, D_WB, D_SAVE_IDLE, D_SAVE_READY, D_REREAD,
                  D_IDLE_WB};

  request_t : record
    busy     : boolean;
    kind     : kind_t;
    line     : line_t;
    word     : word_t;
    applied  : boolean;
    answered : boolean;
    cancel   : boolean;
    stored   : boolean;   -- holds a write data store entry
    src      : src_t;     -- requester and class of an atomic
    cls      : class_t;
  end;

  -- Atomic waiting in the intake FIFO, not yet accepted
  atomic_t : record
    kind     : kind_t;
    line     : line_t;
    src      : src_t;
    cls      : class_t;   -- class under which it was admitted
    seq      : seq_t;     -- admission order of its requester
  end;

  -- Request in the port's input register, not yet admitted
  held_t : record
    busy     : boolean;
    src      : src_t;
    kind     : kind_t;
    line     : line_t;
  end;

  entry_t : record
    state     : state_t;
    queue     : array[pos_t] of req_t;
    length    : count_t;
    lone      : boolean;
    lone_id   : req_t;
    has_buf   : boolean;
    buf_data  : data_t;
    buf_valid : valid_t;
    buf_full  : boolean;
    poison    : boolean;
    dirty     : boolean;
    corrected : boolean;
    ctx       : ctx_t;
    wp        : wp_t;         -- write-pending slot waited on in WB_WAIT
    idle_left : 0..WB_DELAY;
    fresh     : boolean;      -- tail op not yet linked for the sequencer
    dec_left  : 0..DEC_LAT;   -- codeword in the decoder, 1 is the output cycle
    snap_data : data_t;       -- buffer as read for the fill merge
    snap_valid: valid_t;
    snap_full : boolean;
    from_cache: boolean;      -- the codeword in the decoder was served
    hot       : boolean;      -- a turn of the residency was hot
    patrol    : boolean;      -- first read of an entry a scrub created
    patrol_rd : boolean;      -- the read in flight is a patrol read
    owner     : owner_t;      -- class of the atomic that allocated it
  end;

  context_t : record
    valid     : boolean;
    line      : line_t;
    data      : data_t;
    poison    : boolean;
    dirty     : boolean;
    corrected : boolean;
    strict    : boolean;
    issued    : issued_t;
    fp_left   : 0..FP_LAT-1;  -- FP add in flight, 1 is the result cycle
    fp_req    : req_t;
    fp_old    : value_t;
    fp_poison : boolean;
    hot_ok    : boolean;      -- the turn issued an op other than a scrub
  end;

  -- A read carries the entry index, which is the line here. A stored fault
  -- makes every DRAM read of the line UE until the next write, and is found
  -- once a patrol read meets it while the cache holds the line.
  dram_t : record
    current  : boolean;   -- DRAM holds the reference line
    poison   : boolean;
    rd_left  : 0..RD_LAT; -- read in flight, 1 is the return cycle
    fault    : fault_t;
  end;

  -- Write-pending table and the write commands the scheduler holds, by slot
  slot_t : record
    busy     : boolean;
    line     : line_t;
  end;

  write_t : record
    left     : 0..WR_LAT; -- 1 is the completion cycle
    line     : line_t;
    poison   : boolean;
  end;

  ghost_t : record
    data     : data_t;
    poison   : boolean;
    pend     : array[pos_t] of req_t;
    count    : count_t;
    fill_due : boolean;
  end;

  -- Retained line cache. As for DRAM, the store keeps no value, only
  -- whether its codeword holds the reference line, and the line of the
  -- codeword, which the model checks against the tag.
  tag_t : record
    valid    : boolean;
    line     : line_t;
    age      : way_t;     -- 0 is the latest use
  end;

  store_t : record
    line     : line_t;
    current  : boolean;
    poison   : boolean;
  end;

  -- Codeword leaving the encoder in the next cycle
  encoded_t : record
    busy     : boolean;
    line     : line_t;
    data     : data_t;
    poison   : boolean;
    hot      : boolean;
    retain   : boolean;
    enable   : boolean;   -- ENABLE as the line entered the encoder
  end;

  -- Served read, from its lookup until its codeword enters the decoder
  served_t : record
    busy     : boolean;
    line     : line_t;
    way      : way_t;
    read     : boolean;   -- store read done
    waited   : waits_t;
    bound    : waits_t;   -- DRAM reads outstanding in the lookup cycle
  end;

  choice_t : enum {N_NONE, N_READ, N_PWRITE0, N_PWRITE1, N_FWRITE, N_ADD,
                   N_FADD, N_SCRUB, N_ATOMIC};

var
  req        : array[req_t] of request_t;
  entry      : array[line_t] of entry_t;
  ctx        : array[ctx_t] of context_t;
  dram       : array[line_t] of dram_t;
  wp         : array[wp_t] of slot_t;
  wr_cmd     : array[wp_t] of write_t;
  ghost      : array[line_t] of ghost_t;
  ready      : array[line_t] of line_t;   -- ready list, oldest first
  ready_n    : lines_t;
  rr         : ctx_t;
  free_slots : slots_t;
  free_bufs  : bufs_t;
  stall      : stall_t;                   -- cycles without progress
  enable     : boolean;                   -- RETAIN_CTRL.ENABLE
  tag        : array[way_t] of tag_t;
  store      : array[way_t] of store_t;
  encoded    : encoded_t;
  served     : served_t;
  rq         : array[line_t] of line_t;   -- reads waiting for the lookup
  rq_n       : lines_t;
  free_store : stores_t;
  vec_held   : vec_t;                     -- store entries held by vector adds
  vec_wait   : array[class_t] of boolean; -- intake out of arbitration
  intake     : array[class_t] of array[place_t] of atomic_t;
  intake_n   : array[class_t] of places_t;
  turn       : class_t;                   -- intake first in the round-robin
  held       : held_t;
  eff        : array[src_t] of class_t;   -- effective class
  n_src      : array[src_t] of nsrc_t;    -- outstanding atomics
  n_cls      : array[class_t] of ncls_t;
  adm_seq    : array[src_t] of seq_t;
  cls_wait   : array[class_t] of cwait_t;

-- ----------------------------------------------------------------------------
-- Values and reference memory
-- ----------------------------------------------------------------------------

-- Values are tracked on the first DATA_LINES lines. The others keep 0, so
-- they take part in every protocol step without multiplying the states.
-- Lines from FULL_LINES on see reads, partial writes of word 0, full writes
-- and adds, with clean or corrected fills, which is enough for them to hold
-- buffers, contexts, slots and the tracker. With OTHER_FEW they see partial
-- writes and adds only.
function written(r: req_t): value_t;
begin
  if req[r].line >= DATA_LINES then return 0; end;
  return (r + 1) % 4;
end;

function added(r: req_t; v: value_t): value_t;
begin
  if req[r].line >= DATA_LINES then return v; end;
  return (v + 1) % 4;
end;

procedure apply_ref(var d: data_t; var p: boolean; r: req_t);
begin
  switch req[r].kind
  case K_PWRITE:
    if !req[r].cancel then d[req[r].word] := written(r); end;
  case K_FWRITE:
    for w: word_t do d[w] := written(r); end;
    p := false;
  case K_ADD, K_FADD:
    if !p then d[req[r].word] := added(r, d[req[r].word]); end;
  case K_VADD:
    if !p then
      for w: word_t do d[w] := added(r, d[w]); end;
    end;
  else
  end;
end;

procedure ref_before(l: line_t; r: req_t; var d: data_t; var p: boolean);
var found: boolean;
begin
  assert !ghost[l].fill_due "answer before the fill of its line";
  d := ghost[l].data;
  p := ghost[l].poison;
  found := false;
  for i: pos_t do
    if i < ghost[l].count & !found then
      if ghost[l].pend[i] = r then
        found := true;
      else
        apply_ref(d, p, ghost[l].pend[i]);
      end;
    end;
  end;
  assert found "answered request not pending";
end;

procedure release_req(r: req_t);
begin
  undefine req[r];
  req[r].busy := false;
end;

procedure fold(l: line_t);
var r: req_t; done: boolean; before: data_t;
begin
  done := false;
  while !done do
    if ghost[l].count = 0 | ghost[l].fill_due then
      done := true;
    else
      r := ghost[l].pend[0];
      if !req[r].applied then
        done := true;
      else
        before := ghost[l].data;
        apply_ref(ghost[l].data, ghost[l].poison, r);
        if ghost[l].data != before then
          dram[l].current := false;
          for i: way_t do
            if tag[i].valid & tag[i].line = l then store[i].current := false; end;
          end;
        end;
        for i: pos_t do
          if i + 1 < ghost[l].count then
            ghost[l].pend[i] := ghost[l].pend[i + 1];
          end;
        end;
        ghost[l].count := ghost[l].count - 1;
        undefine ghost[l].pend[ghost[l].count];
        release_req(r);
      end;
    end;
  end;
end;

-- A response lowers the counts under which its request was admitted
procedure responded(r: req_t);
begin
  if ADMIT then
    assert n_src[req[r].src] > 0 & n_cls[req[r].cls] > 0
      "response of an atomic that is not counted";
    n_src[req[r].src] := n_src[req[r].src] - 1;
    n_cls[req[r].cls] := n_cls[req[r].cls] - 1;
  end;
end;

procedure answer_read(r: req_t; d: data_t; p: boolean);
var rd: data_t; rp: boolean;
begin
  assert req[r].busy & req[r].kind = K_READ "read answer to no read";
  assert !req[r].answered "second read answer";
  ref_before(req[r].line, r, rd, rp);
  assert rp = p "read poison differs from reference";
  if !p then
    assert rd = d "read data differs from reference";
  end;
  req[r].answered := true;
  req[r].applied := true;
end;

procedure answer_atomic(r: req_t; v: value_t; p: boolean);
var rd: data_t; rp: boolean;
begin
  assert req[r].busy & (req[r].kind = K_ADD | req[r].kind = K_FADD)
    "atomic answer to no atomic";
  assert !req[r].answered "second atomic answer";
  ref_before(req[r].line, r, rd, rp);
  assert rp = p "atomic status differs from reference";
  assert rd[req[r].word] = v "atomic old value differs from reference";
  req[r].answered := true;
  req[r].applied := true;
  responded(r);
end;

procedure answer_vadd(r: req_t; p: boolean);
var rd: data_t; rp: boolean;
begin
  assert req[r].busy & req[r].kind = K_VADD "vector answer to no vector add";
  assert !req[r].answered "second vector answer";
  ref_before(req[r].line, r, rd, rp);
  assert rp = p "vector add status differs from reference";
  req[r].answered := true;
  req[r].applied := true;
  responded(r);
end;

-- ----------------------------------------------------------------------------
-- Tables
-- ----------------------------------------------------------------------------

-- A queued write and a vector add take a write data store entry
function needs_store(k: kind_t; queued: boolean): boolean;
begin
  return VECTOR & (k = K_VADD | (queued & (k = K_PWRITE | k = K_FWRITE)));
end;

procedure enqueue(l: line_t; r: req_t);
var stop: boolean; q: req_t;
begin
  assert free_slots > 0 "enqueue with no pool slot";
  free_slots := free_slots - 1;
  if req[r].kind = K_FWRITE then
    stop := false;
    for i := REQS-1 to 0 by -1 do
      if i < entry[l].length & !stop then
        q := entry[l].queue[i];
        if req[q].kind = K_READ | req[q].kind = K_ADD | req[q].kind = K_FADD
           | req[q].kind = K_SCRUB | req[q].kind = K_VADD then
          stop := true;
        elsif req[q].kind = K_PWRITE then
          req[q].cancel := true;
        end;
      end;
    end;
  end;
  if needs_store(req[r].kind, true) then
    assert free_store > 0 "store entry taken with none free";
    free_store := free_store - 1;
    req[r].stored := true;
    if req[r].kind = K_VADD then
      assert vec_held < VEC_MAX "vector add past the limit";
      vec_held := vec_held + 1;
    end;
  end;
  entry[l].queue[entry[l].length] := r;
  entry[l].length := entry[l].length + 1;
end;

-- Pool slots freed in a cycle are free from the next cycle
function dequeue(l: line_t; var slots_back: slots_t): req_t;
var r: req_t;
begin
  assert entry[l].length > 0 "dequeue of an empty queue";
  r := entry[l].queue[0];
  for i: pos_t do
    if i + 1 < entry[l].length then
      entry[l].queue[i] := entry[l].queue[i + 1];
    end;
  end;
  entry[l].length := entry[l].length - 1;
  undefine entry[l].queue[entry[l].length];
  slots_back := slots_back + 1;
  return r;
end;

procedure ready_push(l: line_t);
begin
  assert ready_n < LINES "ready list overflow";
  ready[ready_n] := l;
  ready_n := ready_n + 1;
end;

procedure ready_pop();
begin
  for i: line_t do
    if i + 1 < ready_n then ready[i] := ready[i + 1]; end;
  end;
  ready_n := ready_n - 1;
  undefine ready[ready_n];
end;

-- Write-pending table
function wr_out(l: line_t): boolean;
begin
  return exists s: wp_t do wp[s].busy & wp[s].line = l end;
end;

function wp_slot(l: line_t): wp_t;
var found: wp_t;
begin
  for s: wp_t do
    if wp[s].busy & wp[s].line = l then found := s; end;
  end;
  return found;
end;

function free_wp(): wps_t;
var n: wps_t;
begin
  n := 0;
  for s: wp_t do
    if !wp[s].busy then n := n + 1; end;
  end;
  return n;
end;

-- A write of line l completes in this cycle
function wr_done(l: line_t): boolean;
begin
  return exists s: wp_t do wr_cmd[s].left = 1 & wr_cmd[s].line = l end;
end;

-- A context end takes the lowest free slot, an IDLE write-back the highest
function pick_wp(highest: boolean): wp_t;
var found: wp_t; seen: boolean;
begin
  seen := false;
  for s: wp_t do
    if !wp[s].busy & (highest | !seen) then found := s; seen := true; end;
  end;
  assert seen "write-back with no free write-pending slot";
  return found;
end;

function queued(l: line_t): boolean;
begin
  return exists i: line_t do i < rq_n & rq[i] = l end;
end;

function served_for(l: line_t): boolean;
begin
  return served.busy & served.line = l;
end;

-- With the cache a read waits for its lookup, one per cycle
procedure issue_read(l: line_t);
begin
  assert dram[l].rd_left = 0 & !queued(l) & !served_for(l) & !wr_out(l)
    "second DRAM operation on a line";
  if CACHE then
    rq[rq_n] := l;
    rq_n := rq_n + 1;
  else
    dram[l].rd_left := RD_LAT;
  end;
end;

procedure issue_write(l: line_t; d: data_t; p: boolean; s: wp_t);
begin
  assert dram[l].rd_left = 0 & !wr_out(l) "second DRAM operation on a line";
  assert !wp[s].busy & wr_cmd[s].left = 0 "write id in use";
  assert !ghost[l].fill_due "write-back of a line never filled";
  assert ghost[l].poison = p "written poison differs from reference";
  assert ghost[l].data = d "written data differs from reference";
  wp[s].busy := true;
  wp[s].line := l;
  wr_cmd[s].left := WR_LAT;
  wr_cmd[s].line := l;
  wr_cmd[s].poison := p;
end;

procedure clear_buf(l: line_t);
begin
  entry[l].has_buf := false;
  undefine entry[l].buf_data;
  undefine entry[l].buf_valid;
  undefine entry[l].buf_full;
end;

procedure new_buf(l: line_t);
begin
  entry[l].has_buf := true;
  for w: word_t do entry[l].buf_valid[w] := false; end;
  entry[l].buf_full := false;
end;

procedure line_gone(l: line_t);
begin
  ghost[l].fill_due := true;
  undefine ghost[l].poison;
  undefine entry[l].hot;
  entry[l].lone := false;
  undefine entry[l].lone_id;
  undefine entry[l].poison;
  undefine entry[l].dirty;
  undefine entry[l].corrected;
  undefine entry[l].ctx;
  undefine entry[l].idle_left;
end;

-- A quiet line restarts from the initial value
procedure normalize(l: line_t);
begin
  if entry[l].state = E_MISS & ghost[l].count = 0 & dram[l].rd_left = 0
     & !queued(l) & !wr_out(l) & dram[l].current
     & !(encoded.busy & encoded.line = l) then
    for w: word_t do ghost[l].data[w] := 0; end;
  end;
end;

procedure free_entry(l: line_t);
begin
  assert entry[l].length = 0 "entry freed with ops queued";
  assert !entry[l].lone "entry freed with a lone read";
  assert !entry[l].has_buf "entry freed with a buffer";
  undefine entry[l];
  entry[l].state := E_MISS;
  entry[l].length := 0;
  entry[l].lone := false;
  entry[l].has_buf := false;
  entry[l].dec_left := 0;
  entry[l].fresh := false;
  entry[l].from_cache := false;
  normalize(l);
end;

-- ----------------------------------------------------------------------------
-- Retained line cache
-- ----------------------------------------------------------------------------

function holds(l: line_t; var h: way_t): boolean;
var found: boolean;
begin
  found := false;
  for i: way_t do
    if !found & tag[i].valid & tag[i].line = l then found := true; h := i; end;
  end;
  return found;
end;

-- The invalid entry of lowest index, else the least recently used
function victim(): way_t;
var v: way_t; found: boolean;
begin
  found := false;
  for i: way_t do
    if !found & !tag[i].valid then found := true; v := i; end;
  end;
  if !found then
    for i: way_t do
      if tag[i].age = WAYS-1 then v := i; end;
    end;
  end;
  return v;
end;

procedure touch(h: way_t);
begin
  for i: way_t do
    if tag[i].age < tag[h].age then tag[i].age := tag[i].age + 1; end;
  end;
  tag[h].age := 0;
end;

procedure drop_way(i: way_t);
begin
  tag[i].valid := false;
  undefine tag[i].line;
  undefine store[i];
end;

procedure clear_encoded();
begin
  undefine encoded;
  encoded.busy := false;
end;

procedure clear_served();
begin
  undefine served;
  served.busy := false;
end;

procedure encode(l: line_t; d: data_t; p: boolean; hot: boolean; retain: boolean);
begin
  assert !encoded.busy "two lines enter the encoder in one cycle";
  encoded.busy := true;
  encoded.line := l;
  encoded.data := d;
  encoded.poison := p;
  encoded.hot := hot;
  encoded.retain := retain;
  encoded.enable := enable;
end;

-- The line moves to the write-pending table. The entry is freed at once,
-- or waits in WB_WAIT on the slot while ops are queued.
procedure start_wb(l: line_t; d: data_t; p: boolean; highest: boolean);
var s: wp_t;
begin
  s := pick_wp(highest);
  issue_write(l, d, p, s);
  if CACHE then
    encode(l, d, p, entry[l].hot, false);
  end;
  line_gone(l);
  if entry[l].length = 0 then
    free_entry(l);
  else
    entry[l].state := E_WB_WAIT;
    entry[l].wp := s;
  end;
end;

procedure start_reread(l: line_t);
begin
  entry[l].state := E_REREAD;
  line_gone(l);
end;

procedure free_ctx(c: ctx_t);
begin
  undefine ctx[c];
  ctx[c].valid := false;
  ctx[c].fp_left := 0;
end;

-- The context holds the line from the next cycle
procedure load_ctx(c: ctx_t; l: line_t; d: data_t; strict: boolean);
begin
  assert !ctx[c].valid "load into a busy context";
  ctx[c].valid := true;
  ctx[c].line := l;
  ctx[c].data := d;
  ctx[c].poison := entry[l].poison;
  ctx[c].dirty := entry[l].dirty;
  ctx[c].corrected := entry[l].corrected;
  ctx[c].strict := strict;
  ctx[c].issued := 0;
  ctx[c].fp_left := 0;
  ctx[c].hot_ok := false;
  entry[l].state := E_RUN;
  entry[l].ctx := c;
end;

procedure save_line(c: ctx_t; s: state_t);
var l: line_t;
begin
  l := ctx[c].line;
  assert free_bufs > 0 "save with no free buffer";
  free_bufs := free_bufs - 1;
  entry[l].has_buf := true;
  entry[l].buf_data := ctx[c].data;
  for w: word_t do entry[l].buf_valid[w] := true; end;
  entry[l].buf_full := false;
  entry[l].poison := ctx[c].poison;
  entry[l].dirty := ctx[c].dirty;
  entry[l].corrected := ctx[c].corrected;
  entry[l].state := s;
  undefine entry[l].ctx;
  if s = E_IDLE then
    entry[l].idle_left := WB_DELAY;
  else
    ready_push(l);
  end;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  for r: req_t do undefine req[r]; req[r].busy := false; end;
  for l: line_t do
    undefine entry[l];
    entry[l].state := E_MISS;
    entry[l].length := 0;
    entry[l].lone := false;
    entry[l].has_buf := false;
    entry[l].dec_left := 0;
    entry[l].fresh := false;
    entry[l].from_cache := false;
    dram[l].current := true;
    dram[l].poison := false;
    dram[l].rd_left := 0;
    dram[l].fault := FAULT_NONE;
    for w: word_t do ghost[l].data[w] := 0; end;
    undefine ghost[l].poison;
    undefine ghost[l].pend;
    ghost[l].count := 0;
    ghost[l].fill_due := true;
  end;
  for c: ctx_t do free_ctx(c); end;
  for s: wp_t do
    undefine wp[s];
    wp[s].busy := false;
    undefine wr_cmd[s];
    wr_cmd[s].left := 0;
  end;
  undefine ready;
  ready_n := 0;
  rr := 0;
  free_slots := SLOTS;
  free_bufs := BUFFERS;
  stall := 0;
  enable := CACHE & ENABLE_FIXED;
  for i: way_t do
    undefine tag[i];
    drop_way(i);
    tag[i].age := i;
  end;
  clear_encoded();
  clear_served();
  undefine rq;
  rq_n := 0;
  free_store := STORE;
  vec_held := 0;
  undefine intake;
  for q: class_t do
    vec_wait[q] := false;
    intake_n[q] := 0;
    n_cls[q] := 0;
    cls_wait[q] := 0;
  end;
  turn := 0;
  undefine held;
  held.busy := false;
  for s: src_t do
    eff[s] := s % 2;
    n_src[s] := 0;
    adm_seq[s] := 0;
  end;
end;

-- ----------------------------------------------------------------------------
-- Decisions, all from the state at the start of the cycle
-- ----------------------------------------------------------------------------

function unapplied(): count_t;
var n: count_t;
begin
  n := 0;
  for r: req_t do
    if req[r].busy & !req[r].applied then n := n + 1; end;
  end;
  return n;
end;

function queued_ops(): slots_t;
var n: slots_t;
begin
  n := 0;
  for l: line_t do n := n + entry[l].length; end;
  return n;
end;

function sum_bufs(): bufs_t;
var n: bufs_t;
begin
  n := 0;
  for l: line_t do
    if entry[l].has_buf then n := n + 1; end;
  end;
  return n;
end;

function free_id(): boolean;
begin
  return exists r: req_t do !req[r].busy end;
end;

function lowest_free_id(): req_t;
var r: req_t;
begin
  r := 0;
  for i := REQS-1 to 0 by -1 do
    if !req[i].busy then r := i; end;
  end;
  return r;
end;

function free_context(): boolean;
begin
  return exists c: ctx_t do !ctx[c].valid end;
end;

-- A READY line waits for a context
function line_waits(): boolean;
begin
  return ready_n > 0 & !free_context();
end;

-- The head op waits for an FP add in flight when their bytes overlap
function fp_blocks(c: ctx_t; r: req_t): boolean;
begin
  if ctx[c].fp_left = 0 then return false; end;
  if req[ctx[c].fp_req].kind = K_VADD then return true; end;
  switch req[r].kind
  case K_PWRITE:
    return req[r].word = req[ctx[c].fp_req].word;
  case K_SCRUB:
    return false;
  else
    return true;
  end;
end;

-- Queue length as the sequencer sees it
function seen_length(l: line_t): count_t;
begin
  if entry[l].fresh then return entry[l].length - 1; end;
  return entry[l].length;
end;

function may_issue(c: ctx_t): boolean;
var l: line_t;
begin
  if !ctx[c].valid then return false; end;
  l := ctx[c].line;
  return seen_length(l) > 0
         & !(ctx[c].strict & ctx[c].issued > 0)
         & !(ctx[c].issued = YIELD_OPS & line_waits())
         & !fp_blocks(c, entry[l].queue[0]);
end;

-- A context ends only with its ops retired
function end_reason(c: ctx_t): end_t;
var l: line_t;
begin
  if !ctx[c].valid | (RULE_DR3_RETIRE & ctx[c].fp_left > 0) then
    return END_NONE;
  end;
  l := ctx[c].line;
  if seen_length(l) = 0 then return END_EMPTY; end;
  if ctx[c].strict & ctx[c].issued > 0 then return END_STRICT; end;
  if ctx[c].issued = YIELD_OPS & line_waits() then return END_YIELD; end;
  return END_NONE;
end;

-- An IDLE write-back waits for WP_IDLE free write-pending slots
function idle_wants_wb(l: line_t): boolean;
begin
  return entry[l].state = E_IDLE & free_wp() >= WP_IDLE
         & (entry[l].idle_left = 0 | free_bufs < LOW_MARK);
end;

-- What the tracker does with the end of context c. A dirty context does not
-- end while the write-pending table is full.
function decide(c: ctx_t): decide_t;
begin
  if ctx[c].valid then
    if ctx[c].dirty & free_wp() = 0 then return D_NONE; end;
  end;
  switch end_reason(c)
  case END_EMPTY:
    if !ctx[c].dirty then return D_RELEASE; end;
    if ctx[c].strict | WB_DELAY = 0 | free_bufs < LOW_MARK | free_bufs = 0 then
      return D_WB;
    end;
    return D_SAVE_IDLE;
  case END_YIELD:
    if free_bufs > 0 then return D_SAVE_READY; end;
    if ctx[c].dirty then return D_WB; end;
    return D_REREAD;
  case END_STRICT:
    if ctx[c].dirty then return D_WB; end;
    return D_REREAD;
  else
    return D_NONE;
  end;
end;

-- One release or write-back request reaches the tracker per cycle:
-- contexts first, then idle lines
procedure port_pick(var kind: decide_t; var pc: ctx_t; var pl: line_t);
var c: ctx_t;
begin
  kind := D_NONE;
  for i: ctx_t do
    c := (rr + i) % CONTEXTS;
    if kind = D_NONE & decide(c) != D_NONE then
      kind := decide(c);
      pc := c;
      pl := ctx[c].line;
    end;
  end;
  if kind = D_NONE then
    for l: line_t do
      if kind = D_NONE & idle_wants_wb(l) then
        kind := D_IDLE_WB;
        pl := l;
      end;
    end;
  end;
end;

function port_saves(): boolean;
var kind: decide_t; pc: ctx_t; pl: line_t;
begin
  port_pick(kind, pc, pl);
  return kind = D_SAVE_IDLE | kind = D_SAVE_READY;
end;

function wants_reread(l: line_t): boolean;
begin
  return entry[l].state = E_REREAD;
end;

-- Buffers left for the accept after saves and re-reads, which go first
function bufs_for_accept(): bufs_t;
var n: 0..BUFFERS;
begin
  n := free_bufs;
  if port_saves() then n := n - 1; end;
  for l: line_t do
    if wants_reread(l) & n > 0 then n := n - 1; end;
  end;
  return n;
end;

function codeword_back(l: line_t): boolean;
begin
  return entry[l].dec_left > 0;
end;

function merges_now(l: line_t; k: kind_t): boolean;
begin
  if k != K_PWRITE & k != K_FWRITE then return false; end;
  return (entry[l].state = E_FILL & entry[l].length = 0
          & !(RULE_LONE_READ_AHEAD & entry[l].lone)
          & !(RULE_QUEUE_AT_RETURN & codeword_back(l)))
         | entry[l].state = E_IDLE;
end;

function choice_kind(nc: choice_t; q: class_t): kind_t;
begin
  switch nc
  case N_READ:             return K_READ;
  case N_PWRITE0, N_PWRITE1: return K_PWRITE;
  case N_FWRITE:           return K_FWRITE;
  case N_ADD:              return K_ADD;
  case N_FADD:             return K_FADD;
  case N_ATOMIC:           return intake[q][0].kind;
  else                     return K_SCRUB;
  end;
end;

-- Tracker entries allocated by the atomics of a class
function lines_of(c: class_t): lines_t;
var n: lines_t;
begin
  n := 0;
  for l: line_t do
    if (entry[l].state != E_MISS ? entry[l].owner = c : false) then n := n + 1; end;
  end;
  return n;
end;

-- Whether a request of kind k for line l fits the resources of this cycle.
-- An atomic of class c that would allocate an entry also needs its class
-- below LINES_LIMIT (c is 2 for other requests).
function fits(k: kind_t; l: line_t; c: owner_t): boolean;
var needs_slot, needs_buf: boolean;
begin
  if !free_id() then return false; end;
  if RULE_WP_DONE_STALL & wr_done(l) then return false; end;
  if ADMIT & c < 2 & entry[l].state = E_MISS then
    if lines_of(c) >= LINES_LIMIT then return false; end;
  end;
  switch entry[l].state
  case E_MISS:
    needs_buf := k != K_READ & !wr_out(l);
    needs_slot := k = K_ADD | k = K_FADD | k = K_SCRUB | k = K_VADD | wr_out(l);
  case E_FILL:
    needs_buf := !entry[l].has_buf;
    needs_slot := !merges_now(l, k);
  case E_IDLE:
    needs_buf := false;
    needs_slot := !merges_now(l, k);
  else
    needs_buf := false;
    needs_slot := true;
  end;
  if needs_store(k, needs_slot) & free_store = 0 then return false; end;
  if k = K_VADD & vec_held = VEC_MAX then return false; end;
  return !(needs_buf & bufs_for_accept() = 0) & !(needs_slot & free_slots = 0);
end;

-- Class of an atomic waiting in intake q, 2 without the classes
function owner_at(q: class_t; i: place_t): owner_t;
begin
  if ADMIT then return intake[q][i].cls; end;
  return 2;
end;

-- A request that would stall is not offered, which is the same as a source
-- holding it at the tracker input. Atomics come from the head of intake q.
function accepts_now(nc: choice_t; q: class_t; l: line_t): boolean;
begin
  if nc = N_NONE then return false; end;
  if nc = N_ATOMIC then return fits(intake[q][0].kind, l, owner_at(q, 0)); end;
  return fits(choice_kind(nc, q), l, 2);
end;

function choice_line(nc: choice_t; q: class_t; nl: line_t): line_t;
begin
  if nc = N_ATOMIC then return intake[q][0].line; end;
  return nl;
end;

-- Places of an intake. Without the class intakes both classes share intake
-- 0, of the places of the two.
function capacity(): places_t;
begin
  if ADMIT & !RULE_CLASS_INTAKES then return 2 * INTAKE; end;
  return INTAKE;
end;

-- A vector add at the head of intake q that can take no store entry, at the
-- limit or with the store full
function head_stalled(q: class_t): boolean;
begin
  return VECTOR & intake_n[q] > 0 & intake[q][0].kind = K_VADD
         & (vec_held = VEC_MAX | free_store = 0);
end;

-- Under VL-1 an intake whose head was presented and refused at the store
-- limit sits out. The rule of release 1.3 left the whole source out.
function left_out(q: class_t): boolean;
begin
  if !RULE_VEC_LEFT_OUT then return false; end;
  if RULE_VL1_PER_CLASS then return vec_wait[q]; end;
  return exists i: class_t do vec_wait[i] end;
end;

-- An intake takes part in the round-robin when its head can be accepted, or
-- is a stalled vector add to be presented. A head refused for any other
-- resource is skipped.
function candidate(q: class_t): boolean;
begin
  if q > 0 & !(ADMIT & RULE_CLASS_INTAKES) then return false; end;
  if intake_n[q] = 0 | left_out(q) then return false; end;
  return head_stalled(q) | accepts_now(N_ATOMIC, q, intake[q][0].line);
end;

-- Intake granted by the atomic source this cycle
function atomic_pick(var q: class_t): boolean;
var found: boolean; c: class_t;
begin
  found := false;
  for i: class_t do
    c := (turn + i) % 2;
    if !found & candidate(c) then found := true; q := c; end;
  end;
  return found;
end;

function picked(q: class_t): boolean;
var p: class_t;
begin
  return atomic_pick(p) & (p = q);
end;

-- The tracker takes the granted head in a cycle with no other accept once
-- nothing stalls it
function head_accepted(): boolean;
var p: class_t;
begin
  if !atomic_pick(p) then return false; end;
  return accepts_now(N_ATOMIC, p, intake[p][0].line);
end;

-- The stalled head is presented to the tracker in a cycle with no other
-- accept. With the rule it is presented in the first such cycle only, as the
-- arbiter learns of the stall from that presentation, and its intake then
-- waits. Without it, it is presented in every such cycle.
function vector_presented(nc: choice_t; var l: line_t; var q: class_t): boolean;
begin
  if nc != N_NONE | !atomic_pick(q) then return false; end;
  if !head_stalled(q) then return false; end;
  l := intake[q][0].line;
  return true;
end;

-- The oldest atomic of class c can go by its resources
function class_free(c: class_t): boolean;
var q: class_t; found: boolean; i: places_t;
begin
  q := (RULE_CLASS_INTAKES ? c : 0);
  found := false;
  i := 0;
  while !found & i < intake_n[q] do
    if intake[q][i].cls = c then found := true; else i := i + 1; end;
  end;
  if !found then return false; end;
  return fits(intake[q][i].kind, intake[q][i].line, c);
end;

-- Admit bit of requester s: room in its class intake and counts below the
-- limits
function req_limit(c: class_t): nsrc_t;
begin
  return (c = 0 ? REQ_LIMIT0 : REQ_LIMIT1);
end;

function admit_bit(s: src_t): boolean;
var e: class_t;
begin
  e := eff[s];
  return intake_n[RULE_CLASS_INTAKES ? e : 0] < capacity()
         & n_src[s] < req_limit(e) & n_cls[e] < CLASS_LIMIT;
end;

procedure admit(s: src_t; k: kind_t; l: line_t);
var e: class_t; q: class_t;
begin
  e := eff[s];
  q := (RULE_CLASS_INTAKES ? e : 0);
  assert n_src[s] < req_limit(e) & n_cls[e] < CLASS_LIMIT "admission past a limit";
  assert intake_n[q] < capacity() "admission with no intake place";
  intake[q][intake_n[q]].kind := k;
  intake[q][intake_n[q]].line := l;
  intake[q][intake_n[q]].src := s;
  intake[q][intake_n[q]].cls := e;
  intake[q][intake_n[q]].seq := adm_seq[s];
  intake_n[q] := intake_n[q] + 1;
  adm_seq[s] := adm_seq[s] + 1;
  n_src[s] := n_src[s] + 1;
  n_cls[e] := n_cls[e] + 1;
end;

-- Every requester keeps its handshake order at the tracker. The sequence
-- numbers count from the oldest atomic of each requester still waiting.
procedure taken_in_order(a: atomic_t);
begin
  if a.seq != 0 then
    error "atomics of one requester accepted out of handshake order";
  end;
  for q: class_t do
    for i: place_t do
      if i < intake_n[q] then
        if intake[q][i].src = a.src then intake[q][i].seq := intake[q][i].seq - 1; end;
      end;
    end;
  end;
  adm_seq[a.src] := adm_seq[a.src] - 1;
end;

function queued_atomics(): atoms_t;
begin
  return intake_n[0] + intake_n[1] + (held.busy ? 1 : 0);
end;

-- A clean hot line that leaves with no op queued and no poison is also
-- passed to the encoder as a retain write
function retains(c: ctx_t): boolean;
var l: line_t;
begin
  l := ctx[c].line;
  return CACHE & enable & entry[l].hot & !ctx[c].dirty
         & (!ctx[c].poison | !RULE_RC1_NO_POISON)
         & (entry[l].length = 0 | !RULE_RC5_QUEUE_EMPTY);
end;

function decoding_line(var l: line_t): boolean;
var found: boolean;
begin
  found := false;
  for i: line_t do
    if !found & entry[i].dec_left = 1 then found := true; l := i; end;
  end;
  return found;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle. The ruleset picks the inputs of the cycle: the request
-- accepted, the kind of a fill leaving the decoder and the mode bits as
-- sampled.
-- ----------------------------------------------------------------------------

-- With the cache the inputs also hold a write of RETAIN_CTRL.ENABLE and
-- whether a context turn that ends is hot (MIN_OPS as sampled), which it can
-- be once it issued an op other than a scrub.
ruleset nc: choice_t; ac: class_t; nl: line_t; fk: fill_t; strict: boolean;
        demand: boolean; hot: boolean; eo: enable_t do
rule "cycle"
  (nc != N_NONE | nl = 0)
  & (nc = N_ATOMIC | ac = 0)
  & (nc != N_FADD | FP_ADDS)
  & (nc != N_PWRITE1 | WORDS > 1)
  & (VECTOR ? (nc != N_ADD & nc != N_FADD) : nc != N_ATOMIC)
  & (nc != N_ATOMIC | nl = 0)
  & (nc = N_NONE | nc = N_READ | nc = N_SCRUB | nc = N_ADD | nc = N_ATOMIC
     | nl > 0 | !FIRST_FEW)
  & (nc = N_NONE | nc = N_PWRITE0 | nc = N_FWRITE | nc = N_ATOMIC
     | nl > 0 | !VECTOR_FEW)
  & (fk != F_CORRECTED | !VECTOR_FEW)
  & (fk != F_CORRECTED | !FIRST_FEW)
  & (!hot | CACHE & exists c: ctx_t do ctx[c].valid & ctx[c].hot_ok end)
  & (eo = EN_KEEP | CACHE & !ENABLE_FIXED & ((eo = EN_CLEAR) = enable))
  & (forall l: line_t do (entry[l].dec_left = 1 & entry[l].from_cache)
       -> (fk = F_CLEAN | fk = F_POISON) end)
  & (nl < FULL_LINES
     | nc = N_NONE | nc = N_PWRITE0 | nc = N_ADD | nc = N_ATOMIC
     | ((nc = N_READ | nc = N_FWRITE) & !OTHER_FEW))
  & (fk = F_CLEAN | fk = F_CORRECTED
     | exists l: line_t do entry[l].dec_left = 1 & l < FULL_LINES end)
  & (forall l: line_t do (entry[l].dec_left = 1 & !entry[l].from_cache)
       -> (dram[l].fault != FAULT_NONE ? fk = F_UE : (fk != F_UE | ONE_READ_UE)) end)
  & (exists l: line_t do entry[l].dec_left = 1
       & ((fk = F_POISON)
          = (dram[l].poison & (entry[l].from_cache | dram[l].fault = FAULT_NONE))) end
     | (fk = F_CLEAN & forall l: line_t do entry[l].dec_left != 1 end))
  & (!demand | exists l: line_t do entry[l].dec_left = 1 end)
  & (!strict | (free_context()
                & (ready_n > 0 | exists l: line_t do entry[l].dec_left = 1 end)))
  & (nc != N_ATOMIC | picked(ac))
  & (nc != N_NONE | !head_accepted())
  & (nc = N_NONE | accepts_now(nc, ac, choice_line(nc, ac, nl)))
==>
var
  E          : array[line_t] of entry_t;   -- state at the start of the cycle
  C          : array[ctx_t] of context_t;
  D          : array[line_t] of dram_t;
  W          : array[wp_t] of write_t;
  free0      : bufs_t;
  ready0     : lines_t;
  acc        : boolean;
  al         : line_t;
  ar         : req_t;
  ak         : kind_t;
  issue_c    : ctx_t;
  issuing    : boolean;
  pk         : decide_t;
  pc         : ctx_t;
  pl         : line_t;
  granted    : boolean;
  out_any    : boolean;
  ol         : line_t;
  ret_any    : boolean;
  ret_l      : line_t;
  load_c     : ctx_t;
  load_ready : boolean;
  fill_c     : ctx_t;
  fill_ctx   : boolean;
  rl         : line_t;
  slots_back : slots_t;
  bufs_back  : bufs_t;
  r          : req_t;
  w          : word_t;
  q_now      : count_t;
  bad, p     : boolean;
  d, fill    : data_t;
  waiting0   : count_t;
  aw         : word_t;
  scrub      : boolean;
  wd         : data_t;
  wpoison    : boolean;
  leaving    : encoded_t;                  -- codeword leaving the encoder
  writes     : boolean;                    -- it is written into the cache
  through    : boolean;                    -- over the entry of its line
  wr_way     : way_t;
  served_in  : boolean;                    -- served codeword enters the decoder
  waiting    : boolean;                    -- served codeword held by a return
  hot_now    : boolean;
  h          : way_t;
  hit        : boolean;
  ll         : line_t;                     -- line looked up
  sl         : line_t;                     -- line of the served codeword
  outstanding: waits_t;
  repair     : boolean;                    -- patrol UE taken from the cache
  rp_way     : way_t;
  from_dram  : boolean;
  patrol     : boolean;
  fh         : way_t;
  store_back : stores_t;
  vec_back   : vec_t;
  vp         : boolean;                    -- a vector add presented, held
  vpl        : line_t;
  vpq        : class_t;
  from_intake: boolean;
  atom       : atomic_t;                   -- atomic taken from its intake
  free_class : array[class_t] of boolean;  -- its oldest atomic can go
begin
  for c: class_t do
    free_class[c] := CLASS_CHECK & class_free(c);
  end;

  -- ------------------------------------------------------------------
  -- Everything decided from the start of the cycle
  -- ------------------------------------------------------------------

  E := entry;
  C := ctx;
  D := dram;
  W := wr_cmd;
  free0 := free_bufs;
  ready0 := ready_n;
  slots_back := 0;
  bufs_back := 0;
  waiting0 := unapplied();

  store_back := 0;
  vec_back := 0;
  acc := nc != N_NONE;
  from_intake := nc = N_ATOMIC;
  if acc then
    al := choice_line(nc, ac, nl);
    ak := choice_kind(nc, ac);
    ar := lowest_free_id();
    aw := (nc = N_PWRITE1 ? 1 : 0);
  end;
  if from_intake then
    cover "a vector add accepted from a full intake" ak = K_VADD & intake_n[ac] = INTAKE; -- vector
    cover "an atomic accepted while the other class is refused" -- admit
      intake_n[1 - ac] > 0 & !candidate(1 - ac); -- admit
    cover "an atomic accepted while the other class waits at the store limit" -- admit, vector
      vec_wait[1 - ac]; -- admit, vector
    cover "an atomic accepted while the other class is at its LINES limit" -- admit, one line
      intake_n[1 - ac] > 0 & lines_of(1 - ac) = LINES_LIMIT -- admit, one line
      & entry[intake[1 - ac][0].line].state = E_MISS; -- admit, one line
    atom := intake[ac][0];
    for i: place_t do
      if i + 1 < intake_n[ac] then intake[ac][i] := intake[ac][i + 1]; end;
    end;
    intake_n[ac] := intake_n[ac] - 1;
    undefine intake[ac][intake_n[ac]];
    if ADMIT then
      taken_in_order(atom);
    end;
  end;
  vp := vector_presented(nc, vpl, vpq);
  if ADMIT & RULE_CLASS_INTAKES & (from_intake | vp) then
    turn := 1 - (from_intake ? ac : vpq);
  end;

  issuing := false;
  for i: ctx_t do
    if !issuing & may_issue((rr + i) % CONTEXTS) then
      issuing := true;
      issue_c := (rr + i) % CONTEXTS;
    end;
  end;

  port_pick(pk, pc, pl);
  granted := pk != D_NONE & !(RULE_DR2_REFUSE & acc & al = pl)
             & !(RULE_DR2_REFUSE & vp & vpl = pl);
  cover "a grant refused beside a stalled vector add" pk != D_NONE & vp & vpl = pl; -- vector
  cover "a release or write-back refused beside an accept" pk != D_NONE & acc & al = pl;

  out_any := decoding_line(ol);

  -- A patrol read that decodes UE while the cache holds its line reads the
  -- retained codeword in the decoder output cycle
  repair := false;
  if out_any & FAULTS then
    repair := RULE_PATROL_REPAIR & fk = F_UE & !E[ol].from_cache
              & E[ol].patrol_rd & enable & holds(ol, rp_way);
  end;

  ret_any := false;
  for l: line_t do
    if !ret_any & D[l].rd_left = 1 then ret_any := true; ret_l := l; end;
  end;

  -- the codeword that leaves the encoder, and the entry it writes. ENABLE
  -- is tested here.
  leaving := encoded;
  clear_encoded();
  writes := false;
  if leaving.busy & (RULE_RC4_ENABLE ? enable : leaving.enable) then
    if holds(leaving.line, h) then
      writes := true;
      wr_way := h;
    elsif leaving.hot then
      wr_way := victim();
      writes := !(RULE_VICTIM_NOT_READ & served.busy & !served.read
                  & served.way = wr_way)
                & !(RULE_VICTIM_NOT_READ & repair & rp_way = wr_way);
      cover "an allocation skipped over the entry being read" !writes; -- cache
      cover "an allocation skipped over the entry read for a repair" repair & rp_way = wr_way; -- faults
    end;
  end;

  -- store read one cycle after the lookup, then the decoder input unless a
  -- read data return takes it
  served_in := false;
  waiting := false;
  if repair then
    if writes & wr_way = rp_way then
      error "store entry read and written in one cycle";
    end;
    if served.busy & !served.read then
      error "two store reads in one cycle";
    end;
  end;

  if served.busy then
    sl := served.line;
    if !served.read then
      if writes & wr_way = served.way then
        error "store entry read and written in one cycle";
      end;
      if store[served.way].line != sl then
        error "served codeword of another line";
      end;
      if !store[served.way].current then
        error "served line differs from the reference";
      end;
      if !dram[sl].current | store[served.way].poison != dram[sl].poison then
        error "served line decodes unlike DRAM";
      end;
      served.read := true;
    end;
    if ret_any then
      cover "a served codeword waits behind a read data return" true; -- cache, one cycle reads
      waiting := true;
      served.waited := served.waited + 1;
    else
      served_in := true;
      clear_served();
    end;
  end;

  -- free contexts go to the ready list first, then to a fill
  load_ready := false;
  fill_ctx := false;
  for c: ctx_t do
    if !C[c].valid then
      if !load_ready & ready0 > 0 then
        load_ready := true;
        load_c := c;
      elsif !fill_ctx & out_any then
        fill_ctx := true;
        fill_c := c;
      end;
    end;
  end;

  for l: line_t do entry[l].fresh := false; end;

  -- ------------------------------------------------------------------
  -- Sequencer: FP results, then the op issued this cycle
  -- ------------------------------------------------------------------

  for c: ctx_t do
    if C[c].valid & C[c].fp_left = 1 then
      r := ctx[c].fp_req;
      if req[r].kind = K_VADD then
        -- the vector add retires and frees its store entry
        cover "a vector add on a poisoned line" ctx[c].fp_poison; -- vector
        answer_vadd(r, ctx[c].fp_poison);
        if !ctx[c].fp_poison then
          for i: word_t do ctx[c].data[i] := added(r, ctx[c].data[i]); end;
          ctx[c].dirty := true;
        end;
        store_back := store_back + 1;
        vec_back := vec_back + 1;
      else
        answer_atomic(r, ctx[c].fp_old, ctx[c].fp_poison);
        if !ctx[c].fp_poison then
          ctx[c].data[req[r].word] := added(r, ctx[c].fp_old);
          ctx[c].dirty := true;
        end;
      end;
      ctx[c].fp_left := 0;
      undefine ctx[c].fp_req;
      undefine ctx[c].fp_old;
      undefine ctx[c].fp_poison;
      fold(C[c].line);
    elsif C[c].valid & C[c].fp_left > 1 then
      ctx[c].fp_left := ctx[c].fp_left - 1;
    end;
  end;

  if issuing then
    alias cx: ctx[issue_c] do
      r := dequeue(cx.line, slots_back);
      switch req[r].kind
      case K_READ:
        answer_read(r, cx.data, cx.poison);
      case K_PWRITE:
        cover "a partial write issued beside an FP add in flight" cx.fp_left > 0; -- fp adds
        cover "a cancelled partial write skipped" req[r].cancel; -- first few
        if !req[r].cancel then
          cx.data[req[r].word] := written(r);
          cx.dirty := true;
        end;
        req[r].applied := true;
      case K_FWRITE:
        for i: word_t do cx.data[i] := written(r); end;
        cx.poison := false;
        cx.dirty := true;
        req[r].applied := true;
      case K_ADD:
        w := req[r].word;
        answer_atomic(r, cx.data[w], cx.poison);
        if !cx.poison then
          cx.data[w] := added(r, cx.data[w]);
          cx.dirty := true;
        end;
      case K_FADD:
        cx.fp_left := FP_LAT - 1;
        cx.fp_req := r;
        cx.fp_old := cx.data[req[r].word];
        cx.fp_poison := cx.poison;
      case K_VADD:
        cover "a vector add issued on its own fill in strict mode" cx.strict; -- vector
        cx.fp_left := FP_LAT - 1;
        cx.fp_req := r;
        cx.fp_poison := cx.poison;
      case K_SCRUB:
        if cx.corrected then cx.dirty := true; end;
        req[r].applied := true;
      end;
      if req[r].stored & req[r].kind != K_VADD then
        store_back := store_back + 1;
      end;
      if cx.issued < YIELD_OPS then
        cx.issued := cx.issued + 1;
      end;
      if CACHE & req[r].kind != K_SCRUB then
        cx.hot_ok := true;
      end;
      fold(cx.line);
    end;
    rr := (issue_c + 1) % CONTEXTS;
  end;

  -- ------------------------------------------------------------------
  -- Tracker: the release or write-back request, refused beside an accept
  -- for its line
  -- ------------------------------------------------------------------

  if granted then
    if pk != D_IDLE_WB then
      hot_now := entry[pl].hot | (hot & C[pc].hot_ok);
      entry[pl].hot := hot_now;
    end;
    switch pk
    case D_RELEASE:
      cover "a clean line released" true;
      if retains(pc) then
        cover "a retain write of a clean hot line" true; -- cache
        encode(pl, ctx[pc].data, ctx[pc].poison, true, true);
      end;
      line_gone(pl);
      free_entry(pl);
      free_ctx(pc);
    case D_WB:
      cover "a strict line written back" ctx[pc].strict;
      cover "a yield with no free buffer writes the line back" end_reason(pc) = END_YIELD; -- one buffer, one context, one line
      cover "a line written back with ops queued waits in WB_WAIT" entry[pl].length > 0;
      start_wb(pl, ctx[pc].data, ctx[pc].poison, false);
      free_ctx(pc);
    case D_SAVE_IDLE:
      cover "a dirty line saved as IDLE" true;
      save_line(pc, E_IDLE);
      free_ctx(pc);
    case D_SAVE_READY:
      cover "a yield saves the line as READY" true; -- two buffers, one context
      save_line(pc, E_READY);
      free_ctx(pc);
    case D_REREAD:
      if retains(pc) then
        encode(pl, ctx[pc].data, ctx[pc].poison, true, true);
        line_gone(pl);
        free_entry(pl);
      else
        cover "a clean line released to be read again" true;
        start_reread(pl);
      end;
      free_ctx(pc);
    case D_IDLE_WB:
      cover "an idle line written back after WB_DELAY" entry[pl].idle_left = 0 & free0 >= LOW_MARK; -- two buffers
      cover "an idle line written back at the watermark" free0 < LOW_MARK;
      wd := entry[pl].buf_data;
      wpoison := entry[pl].poison;
      clear_buf(pl);
      bufs_back := bufs_back + 1;
      start_wb(pl, wd, wpoison, true);
    end;
  end;

  -- re-reads take buffers ahead of the accept, and wait while a request for
  -- their line is presented
  for l: line_t do
    cover "a re-read held beside a stalled vector add" -- vector
      E[l].state = E_REREAD & free_bufs > 0 & vp & vpl = l; -- vector
    if E[l].state = E_REREAD & free_bufs > 0 & !(acc & al = l) & !(vp & vpl = l) then
      free_bufs := free_bufs - 1;
      new_buf(l);
      entry[l].state := E_FILL;
      entry[l].poison := false;
      entry[l].dirty := false;
      entry[l].corrected := false;
      entry[l].hot := false;
      issue_read(l);
      cover "a line read again for its queued ops" true;
    end;
  end;

  -- ------------------------------------------------------------------
  -- Tracker accept
  -- ------------------------------------------------------------------

  if acc then
    req[ar].busy := true;
    req[ar].kind := ak;
    req[ar].line := al;
    if ak = K_PWRITE | ak = K_ADD | ak = K_FADD then req[ar].word := aw; end;
    req[ar].applied := false;
    req[ar].answered := false;
    req[ar].cancel := false;
    req[ar].stored := false;
    if ADMIT & from_intake then
      req[ar].src := atom.src;
      req[ar].cls := atom.cls;
    end;
    assert ghost[al].count < REQS "reference order overflow";
    ghost[al].pend[ghost[al].count] := ar;
    ghost[al].count := ghost[al].count + 1;

    switch E[al].state
    case E_MISS:
      entry[al].poison := false;
      entry[al].dirty := false;
      entry[al].corrected := false;
      if ADMIT then
        entry[al].owner := (from_intake ? atom.cls : 2);
      end;
      if CACHE & ak = K_SCRUB then
        entry[al].patrol := true;
      end;
      if !wr_out(al) then
        entry[al].hot := false;
      end;
      if wr_out(al) then
        -- the line waits for its write, and every kind is queued
        cover "a request waits for the write pending on its line" true;
        entry[al].state := E_WB_WAIT;
        entry[al].wp := wp_slot(al);
        enqueue(al, ar);
      elsif ak = K_READ then
        entry[al].state := E_FILL;
        entry[al].lone := true;
        entry[al].lone_id := ar;
        issue_read(al);
      elsif ak = K_FWRITE then
        free_bufs := free_bufs - 1;
        new_buf(al);
        for i: word_t do
          entry[al].buf_data[i] := written(ar);
          entry[al].buf_valid[i] := true;
        end;
        entry[al].buf_full := true;
        entry[al].dirty := true;
        entry[al].state := E_IDLE;
        entry[al].idle_left := WB_DELAY;
        req[ar].applied := true;
        ghost[al].fill_due := false;
      else
        free_bufs := free_bufs - 1;
        new_buf(al);
        entry[al].state := E_FILL;
        issue_read(al);
        if ak = K_PWRITE then
          entry[al].buf_data[aw] := written(ar);
          entry[al].buf_valid[aw] := true;
          entry[al].dirty := true;
          req[ar].applied := true;
        else
          enqueue(al, ar);
        end;
      end;

    case E_FILL:
      if !E[al].has_buf then
        free_bufs := free_bufs - 1;
        new_buf(al);
      end;
      if merges_now(al, ak) then
        cover "a write merged at once during a fill" true;
        if ak = K_PWRITE then
          entry[al].buf_data[aw] := written(ar);
          entry[al].buf_valid[aw] := true;
        else
          for i: word_t do
            entry[al].buf_data[i] := written(ar);
            entry[al].buf_valid[i] := true;
          end;
          entry[al].buf_full := true;
        end;
        entry[al].dirty := true;
        req[ar].applied := true;
      else
        enqueue(al, ar);
      end;

    case E_READY, E_WB_WAIT, E_REREAD:
      enqueue(al, ar);

    case E_RUN:
      enqueue(al, ar);
      entry[al].fresh := !RULE_FORWARD;

    case E_IDLE:
      if merges_now(al, ak) then
        cover "a write merged at once into an IDLE line" true;
        if ak = K_PWRITE then
          entry[al].buf_data[aw] := written(ar);
        else
          for i: word_t do entry[al].buf_data[i] := written(ar); end;
          entry[al].poison := false;
        end;
        entry[al].idle_left := WB_DELAY;
        req[ar].applied := true;
      else
        cover "an idle line hit becomes READY" true;
        enqueue(al, ar);
        entry[al].state := E_READY;
        undefine entry[al].idle_left;
        ready_push(al);
      end;
    end;

    fold(al);
  end;

  -- ------------------------------------------------------------------
  -- Read command register: one lookup per cycle, and none while a served
  -- codeword waits
  -- ------------------------------------------------------------------

  if rq_n > 0 & !waiting then
    ll := rq[0];
    for i: line_t do
      if i + 1 < rq_n then rq[i] := rq[i + 1]; end;
    end;
    rq_n := rq_n - 1;
    undefine rq[rq_n];
    assert !served.busy "second served codeword";
    assert !(encoded.busy & encoded.line = ll)
      "lookup ahead of the line's codeword in the encoder";
    hit := enable & holds(ll, h);
    cover "a patrol read goes to DRAM past a retained line" hit & !isundefined(entry[ll].patrol); -- cache, few kinds
    hit := hit & isundefined(entry[ll].patrol);
    if hit & writes & wr_way = h & RULE_WRITE_MISS then
      cover "a lookup misses beside a write of its entry" true; -- cache
      hit := false;
    end;
    if hit then
      cover "a read served from the cache" true; -- cache
      cover "a lone read served from the cache" entry[ll].lone; -- cache
      outstanding := 0;
      for l: line_t do
        if D[l].rd_left > 0 then outstanding := outstanding + 1; end;
      end;
      served.busy := true;
      served.line := ll;
      served.way := h;
      served.read := false;
      served.waited := 0;
      served.bound := outstanding;
      touch(h);
    else
      dram[ll].rd_left := RD_LAT;
      if FAULTS then
        entry[ll].patrol_rd := !isundefined(entry[ll].patrol);
      end;
    end;
    undefine entry[ll].patrol;
  end;

  -- ------------------------------------------------------------------
  -- Ready list into a free context. The buffer is released as the line
  -- enters the context.
  -- ------------------------------------------------------------------

  if load_ready then
    rl := ready[0];
    ready_pop();
    load_ctx(load_c, rl, E[rl].buf_data, strict);
    clear_buf(rl);
    bufs_back := bufs_back + 1;
  end;

  -- ------------------------------------------------------------------
  -- Decoder output
  -- ------------------------------------------------------------------

  if out_any then
    if entry[ol].state != E_FILL then
      error "decoded fill in a state that has no read";
    end;
    bad := fk = F_UE | fk = F_POISON;

    -- A fault that a patrol read found under the retained line is never
    -- seen by another read. The repair write removes it.
    from_dram := !entry[ol].from_cache;
    patrol := FAULTS & from_dram & entry[ol].patrol_rd;
    undefine entry[ol].patrol_rd;
    if from_dram & dram[ol].fault = FAULT_FOUND & !patrol then
      error "read returns a found DRAM fault, not the line as last written";
    end;
    cover "a read served over a stored fault" !from_dram & dram[ol].fault != FAULT_NONE; -- faults
    if patrol & dram[ol].fault = FAULT_STORED & enable & holds(ol, fh) then
      dram[ol].fault := FAULT_FOUND;
    end;
    if repair then
      cover "a patrol UE repaired from the retained line" true; -- faults
      cover "a stored fault repaired" dram[ol].fault = FAULT_FOUND; -- faults
      cover "a repaired line with ops queued" entry[ol].length > 1; -- faults
      if store[rp_way].line != ol then
        error "retained codeword for the repair of another line";
      end;
      if !store[rp_way].current then
        error "retained line for the repair differs from the reference";
      end;
      if store[rp_way].poison != dram[ol].poison then
        error "retained line for the repair decodes unlike the last write";
      end;
      bad := store[rp_way].poison;
    end;
    assert ghost[ol].fill_due "fill with no fill due";
    if !dram[ol].current then
      error "DRAM line differs from reference";
    end;
    fill := ghost[ol].data;
    ghost[ol].poison := bad;
    ghost[ol].fill_due := false;
    entry[ol].corrected := fk = F_CORRECTED;
    entry[ol].dec_left := 0;
    cover "a POISON line served from the cache" entry[ol].from_cache & fk = F_POISON; -- cache, few kinds
    entry[ol].from_cache := false;

    if RULE_FREE_SEES_ACCEPT then
      q_now := entry[ol].length;
    else
      q_now := E[ol].length;
    end;

    if E[ol].lone & !E[ol].has_buf then
      -- lone read, straight to its reorder buffer slot
      answer_read(E[ol].lone_id, fill, bad);
      cover "a lone read answered beside an accept for its line" acc & al = ol; -- vector few
      entry[ol].lone := false;
      undefine entry[ol].lone_id;
      fold(ol);
      scrub := fk = F_CORRECTED & demand;
      if !scrub & q_now = 0 then
        if entry[ol].has_buf then
          -- buffer taken by an accept in this cycle
          clear_buf(ol);
          bufs_back := bufs_back + 1;
        end;
        line_gone(ol);
        free_entry(ol);
      else
        -- the corrected line goes to a context, else a buffer, else it is
        -- read again, so that it is written back
        entry[ol].poison := bad;
        entry[ol].dirty := scrub;
        if fill_ctx then
          cover "a corrected lone read goes to a context" scrub & q_now = 0; -- first few, vector few
          load_ctx(fill_c, ol, fill, strict);
          if entry[ol].has_buf then
            clear_buf(ol);
            bufs_back := bufs_back + 1;
          end;
        elsif entry[ol].has_buf then
          entry[ol].buf_data := fill;
          for i: word_t do entry[ol].buf_valid[i] := true; end;
          if entry[ol].length > 0 then
            entry[ol].state := E_READY;
            ready_push(ol);
          else
            entry[ol].state := E_IDLE;
            entry[ol].idle_left := WB_DELAY;
          end;
        elsif free_bufs > 0 then
          cover "a corrected lone read is saved as IDLE" true; -- one context, first few, vector few
          free_bufs := free_bufs - 1;
          new_buf(ol);
          entry[ol].buf_data := fill;
          for i: word_t do entry[ol].buf_valid[i] := true; end;
          entry[ol].state := E_IDLE;
          entry[ol].idle_left := WB_DELAY;
        else
          cover "a corrected lone read is read again" true; -- one context, one buffer, first few, vector few
          start_reread(ol);
        end;
      end;
    else
      -- merge with the buffer as read two cycles ago
      for i: word_t do
        if E[ol].snap_valid[i] then
          d[i] := E[ol].snap_data[i];
        else
          d[i] := fill[i];
        end;
      end;
      if RULE_FULL_BEATS_FILL | repair then
        p := bad & !E[ol].snap_full;
      else
        p := (fk = F_UE & !E[ol].snap_full) | fk = F_POISON;
      end;
      entry[ol].poison := p;
      entry[ol].dirty := entry[ol].dirty | (fk = F_CORRECTED & demand) | repair;
      cover "a fill with no free context waits as READY" !fill_ctx; -- one context, one line
      cover "a full write in the buffer beats a poisoned fill" bad & E[ol].snap_full; -- few kinds
      if E[ol].lone then
        if RULE_LONE_READ_AHEAD then
          answer_read(E[ol].lone_id, fill, bad);
        else
          answer_read(E[ol].lone_id, d, p);
        end;
        entry[ol].lone := false;
        undefine entry[ol].lone_id;
      end;
      if fill_ctx then
        load_ctx(fill_c, ol, d, strict);
        clear_buf(ol);
        bufs_back := bufs_back + 1;
      elsif q_now = 0 & !entry[ol].dirty then
        cover "a clean fill with an empty queue is released" true; -- one context, one buffer, first few, vector few
        clear_buf(ol);
        bufs_back := bufs_back + 1;
        line_gone(ol);
        free_entry(ol);
      else
        entry[ol].buf_data := d;
        for i: word_t do entry[ol].buf_valid[i] := true; end;
        entry[ol].buf_full := false;
        if q_now = 0 then
          cover "a dirty fill with an empty queue waits as IDLE" true; -- one context, one line
          entry[ol].state := E_IDLE;
          entry[ol].idle_left := WB_DELAY;
        else
          entry[ol].state := E_READY;
          ready_push(ol);
        end;
      end;
      fold(ol);
    end;
    undefine entry[ol].snap_data;
    undefine entry[ol].snap_valid;
    undefine entry[ol].snap_full;
  end;

  -- ------------------------------------------------------------------
  -- Write completions
  -- ------------------------------------------------------------------

  -- A completion carries its slot, frees it and wakes the entry that waited
  -- on it at the start of the cycle
  for s: wp_t do
    if W[s].left = 1 then
      rl := W[s].line;
      wr_cmd[s].left := 0;
      undefine wr_cmd[s].line;
      undefine wr_cmd[s].poison;
      if !wp[s].busy then
        error "write completion for a free write-pending slot";
      elsif wp[s].line != rl then
        error "write completion for a slot that holds another line";
      end;
      undefine wp[s];
      wp[s].busy := false;
      dram[rl].current := true;
      dram[rl].poison := W[s].poison;
      cover "a write completes over a found fault" dram[rl].fault = FAULT_FOUND; -- faults
      dram[rl].fault := FAULT_NONE;
      switch E[rl].state
      case E_MISS:
        cover "a write completes for a line with no entry" true;
        if entry[rl].state = E_MISS then
          free_entry(rl);
        end;
      case E_WB_WAIT:
        if E[rl].wp != s then
          error "write completion for a line that waits on another slot";
        end;
        cover "a write completion wakes a line in WB_WAIT" true;
        if RULE_FREE_SEES_ACCEPT then
          q_now := entry[rl].length;
        else
          q_now := E[rl].length;
        end;
        if q_now = 0 then
          free_entry(rl);
        else
          entry[rl].state := E_REREAD;
          undefine entry[rl].wp;
        end;
      else
        error "write completion for a line that the tracker holds";
      end;
    elsif W[s].left > 1 then
      wr_cmd[s].left := W[s].left - 1;
    end;
  end;

  -- ------------------------------------------------------------------
  -- Read returns, decoder stages and idle timers
  -- ------------------------------------------------------------------

  for l: line_t do
    if ret_any & ret_l = l then
      if entry[l].state != E_FILL then
        error "read data in a state that has no read";
      end;
      dram[l].rd_left := 0;
      entry[l].dec_left := DEC_LAT;
    elsif served_in & sl = l then
      if entry[l].state != E_FILL then
        error "served codeword in a state that has no read";
      end;
      entry[l].dec_left := DEC_LAT;
      entry[l].from_cache := true;
    end;
    if D[l].rd_left > 1 then
      dram[l].rd_left := dram[l].rd_left - 1;
    end;

    if E[l].dec_left = 2 then
      -- buffer read for the merge, one cycle ahead of the decoder output
      if E[l].has_buf then
        entry[l].snap_data := E[l].buf_data;
        entry[l].snap_valid := E[l].buf_valid;
        entry[l].snap_full := E[l].buf_full;
      else
        for i: word_t do entry[l].snap_valid[i] := false; end;
        entry[l].snap_full := false;
      end;
      entry[l].dec_left := 1;
    elsif E[l].dec_left = 3 then
      entry[l].dec_left := 2;
    end;

    if E[l].state = E_IDLE & entry[l].state = E_IDLE
       & entry[l].idle_left > 0 then
      entry[l].idle_left := entry[l].idle_left - 1;
    end;
  end;

  -- ------------------------------------------------------------------
  -- Cache write at the encoder output, then a write of ENABLE, which
  -- takes effect at the end of the cycle
  -- ------------------------------------------------------------------

  if writes then
    through := tag[wr_way].valid & tag[wr_way].line = leaving.line;
    cover "a write-through overwrites a retained line" through; -- cache
    cover "a retain write allocates an entry" !through & leaving.retain; -- cache
    cover "a hot write-back allocates an entry" !through & !leaving.retain; -- cache
    cover "a retained line replaced by the other line" tag[wr_way].valid & !through; -- cache
    tag[wr_way].valid := true;
    tag[wr_way].line := leaving.line;
    store[wr_way].line := leaving.line;
    store[wr_way].current := leaving.data = ghost[leaving.line].data;
    store[wr_way].poison := leaving.poison;
    touch(wr_way);
  end;
  if leaving.busy then
    normalize(leaving.line);
  end;
  cover "a codeword leaves the encoder after ENABLE was cleared" leaving.busy & leaving.enable & !enable; -- cache, fixed enable

  if eo = EN_CLEAR then
    cover "ENABLE cleared with a line retained" exists i: way_t do tag[i].valid end; -- cache, fixed enable
    enable := false;
    for i: way_t do
      tag[i].valid := false;
      undefine tag[i].line;
    end;
  elsif eo = EN_SET then
    enable := true;
  end;

  -- an invalid entry holds nothing, unless a served read still reads it
  for i: way_t do
    if !tag[i].valid & !(served.busy & !served.read & served.way = i) then
      undefine store[i];
    end;
  end;

  -- ------------------------------------------------------------------
  -- Freed resources and progress
  -- ------------------------------------------------------------------

  free_slots := free_slots + slots_back;
  free_bufs := free_bufs + bufs_back;
  free_store := free_store + store_back;
  vec_held := vec_held - vec_back;

  -- the atomic source waits from the cycle after the presentation until an
  -- entry is free for its head at the start of a cycle
  if RULE_VEC_LEFT_OUT then
    for q: class_t do
      vec_wait[q] := (vec_wait[q] | (vp & vpq = q)) & head_stalled(q);
    end;
  end;

  -- the request in the input register is checked again every cycle
  if ADMIT & held.busy then
    if admit_bit(held.src) then
      cover "a held request admitted" true; -- admit
      admit(held.src, held.kind, held.line);
      undefine held;
      held.busy := false;
    end;
  end;

  -- progress is a request applied or answered
  if !STALL_CHECK | unapplied() + queued_atomics() = 0 | from_intake
     | unapplied() < waiting0 + (acc ? 1 : 0) then
    stall := 0;
  else
    assert stall < MAX_STALL "more than MAX_STALL cycles without progress";
    stall := stall + 1;
  end;

  -- a class whose oldest atomic can go waits only for the round-robin turn
  -- of the other class, and cycles of another source's accept do not count
  if CLASS_CHECK & !(acc & !from_intake) then
    for c: class_t do
      if free_class[c] & !(from_intake ? atom.cls = c : false) then
        assert cls_wait[c] < CLASS_BOUND
          "a class free to go waits more than CLASS_BOUND cycles";
        cls_wait[c] := cls_wait[c] + 1;
      else
        cls_wait[c] := 0;
      end;
    end;
  end;
end;
end;

-- ----------------------------------------------------------------------------
-- Atomic port, between two cycles. A line past FULL_LINES takes scalar adds
-- only with OTHER_FEW.
-- ----------------------------------------------------------------------------

-- With ADMIT a request of requester s whose admit bit is low waits in the
-- input register, and the port takes nothing else meanwhile.
ruleset s: src_t; l: line_t; vector: boolean do
rule "atomic port"
  VECTOR & (ADMIT ? !held.busy : (s = 0 & intake_n[0] < INTAKE))
  & (l < FULL_LINES | !vector | !OTHER_FEW) & (!vector | VADDS)
  & (!KIND_BY_SRC | vector = (s = SRCS-1))
==>
var k: kind_t;
begin
  k := (vector ? K_VADD : K_ADD);
  if !ADMIT then
    intake[0][intake_n[0]].kind := k;
    intake[0][intake_n[0]].line := l;
    intake_n[0] := intake_n[0] + 1;
  elsif admit_bit(s) then
    admit(s, k, l);
  else
    cover "a request held for its intake" intake_n[RULE_CLASS_INTAKES ? eff[s] : 0] = capacity(); -- admit
    cover "a request held at its REQ limit" n_src[s] = req_limit(eff[s]); -- admit
    cover "a request held at its CLASS limit" -- admit, fixed classes
      n_cls[eff[s]] = CLASS_LIMIT & n_src[s] < req_limit(eff[s]); -- admit, fixed classes
    held.busy := true;
    held.src := s;
    held.kind := k;
    held.line := l;
  end;
end;
end;

-- A class write of the last requester takes effect while it has nothing
-- outstanding
rule "class write"
  ADMIT & MOVER & (n_src[SRCS-1] = 0 | !RULE_CLASS_AT_ZERO)
==>
begin
  cover "a requester moves class with atomics outstanding" n_src[SRCS-1] > 0; -- admit, at zero
  cover "a requester moves class" true; -- admit, fixed classes
  eff[SRCS-1] := 1 - eff[SRCS-1];
end;

-- ----------------------------------------------------------------------------
-- DRAM fault of the first line while the cache holds it, between two
-- cycles, also after a repair
-- ----------------------------------------------------------------------------

rule "DRAM fault"
  FAULTS & dram[0].fault != FAULT_STORED
  & entry[0].state = E_MISS & dram[0].rd_left = 0 & !queued(0)
  & exists i: way_t do tag[i].valid & tag[i].line = 0 end
==>
begin
  cover "DRAM fails again after a repair" dram[0].fault = FAULT_FOUND; -- faults
  dram[0].fault := FAULT_STORED;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "at most one DRAM operation per line"
  forall l: line_t do !(dram[l].rd_left > 0 & wr_out(l)) end;

invariant "a line holds at most one write-pending slot"
  forall s: wp_t do forall t: wp_t do
    (s < t & wp[s].busy & wp[t].busy) -> wp[s].line != wp[t].line
  end end;

invariant "write-pending slots and write commands agree"
  forall s: wp_t do
    (wp[s].busy = (wr_cmd[s].left > 0))
    & (wp[s].busy -> wp[s].line = wr_cmd[s].line)
  end;

-- A line with a write pending has no entry, or one that waits in WB_WAIT on
-- that write and reads nothing
invariant "DRAM traffic only for lines the tracker holds"
  forall l: line_t do
    (dram[l].rd_left > 0 -> entry[l].state = E_FILL)
    & (wr_out(l) -> (entry[l].state = E_MISS
                     | (entry[l].state = E_WB_WAIT & entry[l].wp = wp_slot(l))))
    & (entry[l].state = E_WB_WAIT -> wr_out(l))
  end;

function end_waits_for_slot(): boolean;
begin
  return exists c: ctx_t do ctx[c].valid & end_reason(c) != END_NONE
    & ctx[c].dirty & free_wp() = 0 end;
end;

cover "a write-back waits for a write-pending slot" end_waits_for_slot(); -- one slot

cover "a read and a write carry the same id" exists l: line_t do exists s: wp_t do -- one line
    dram[l].rd_left > 0 & wr_cmd[s].left > 0 & s = l end end; -- one line

invariant "each request held exactly once"
  forall r: req_t do
    (req[r].busy & !req[r].applied) ->
      (((entry[req[r].line].lone ? entry[req[r].line].lone_id = r : false) ? 1 : 0)
       + (exists i: pos_t do i < entry[req[r].line].length
            & entry[req[r].line].queue[i] = r end ? 1 : 0)
       + (exists c: ctx_t do ctx[c].valid & ctx[c].fp_left > 0
            & ctx[c].fp_req = r end ? 1 : 0)) = 1
  end;

invariant "a working line equals the reference"
  forall c: ctx_t do
    (ctx[c].valid & ctx[c].fp_left = 0) ->
      (!ghost[ctx[c].line].fill_due
       & ctx[c].data = ghost[ctx[c].line].data
       & ctx[c].poison = ghost[ctx[c].line].poison)
  end;

invariant "a buffered whole line equals the reference"
  forall l: line_t do
    (entry[l].state = E_READY | entry[l].state = E_IDLE) ->
      (!ghost[l].fill_due
       & entry[l].buf_data = ghost[l].data
       & entry[l].poison = ghost[l].poison)
  end;

invariant "contexts and running lines agree"
  forall c: ctx_t do
    ctx[c].valid -> (entry[ctx[c].line].state = E_RUN & entry[ctx[c].line].ctx = c)
  end;

invariant "ready list holds the READY lines"
  forall l: line_t do
    (entry[l].state = E_READY)
      = (exists i: line_t do i < ready_n & ready[i] = l end)
  end;

function fp_waits(): boolean;
begin
  return exists c: ctx_t do ctx[c].valid & ctx[c].fp_left > 0
    & entry[ctx[c].line].length > 0 & fp_blocks(c, entry[ctx[c].line].queue[0]) end;
end;

cover "an op waits for an FP add to its bytes" fp_waits(); -- fp adds

invariant "buffers held only by FILL, READY and IDLE lines"
  forall l: line_t do
    entry[l].has_buf ->
      (entry[l].state = E_FILL | entry[l].state = E_READY | entry[l].state = E_IDLE)
  end;

invariant "pool and buffer counts"
  free_slots + queued_ops() = SLOTS & free_bufs + sum_bufs() = BUFFERS;

-- ----------------------------------------------------------------------------
-- Retained line cache properties
-- ----------------------------------------------------------------------------

invariant "one read in flight per line"
  forall l: line_t do
    ((dram[l].rd_left > 0 ? 1 : 0) + (queued(l) ? 1 : 0)
     + (served_for(l) ? 1 : 0) + (entry[l].dec_left > 0 ? 1 : 0)) <= 1
    & ((queued(l) | served_for(l)) -> (entry[l].state = E_FILL & !wr_out(l)))
  end;

invariant "no entry valid while the cache is disabled"
  !enable -> forall i: way_t do !tag[i].valid end;

-- Every retained codeword is the one DRAM holds, or decodes to the same data
invariant "a retained line holds what DRAM holds"
  forall i: way_t do
    (tag[i].valid & entry[tag[i].line].state = E_MISS & !wr_out(tag[i].line)
     & !(encoded.busy & encoded.line = tag[i].line)) ->
      (store[i].line = tag[i].line & dram[tag[i].line].current
       & store[i].current & store[i].poison = dram[tag[i].line].poison)
  end;

-- Interface Specification, section 14.2
invariant "a served codeword waits one cycle at most per DRAM read"
  served.busy -> served.waited <= served.bound;

-- ----------------------------------------------------------------------------
-- Write data store and vector adds
-- ----------------------------------------------------------------------------

function stored_ops(): stores_t;
var n: stores_t;
begin
  n := 0;
  for r: req_t do
    if req[r].busy & req[r].stored & !req[r].applied then n := n + 1; end;
  end;
  return n;
end;

function vector_ops(): vec_t;
var n: vec_t;
begin
  n := 0;
  for r: req_t do
    if req[r].busy & req[r].kind = K_VADD & !req[r].applied then n := n + 1; end;
  end;
  return n;
end;

-- Entries freed in a cycle are free from the next, so the counts are exact
-- at the start of every cycle
invariant "store and vector counts"
  free_store + stored_ops() = STORE & vec_held = vector_ops();

invariant "every vector add holds a store entry"
  forall r: req_t do
    (req[r].busy & !req[r].applied & req[r].kind = K_VADD) -> req[r].stored
  end;

function head_at_limit(q: class_t): boolean;
begin
  return intake_n[q] > 0 & intake[q][0].kind = K_VADD & vec_held = VEC_MAX;
end;

invariant "the atomic source waits only behind a stalled vector add"
  forall q: class_t do vec_wait[q] -> head_stalled(q) end;

cover "a vector add held at the limit" exists q: class_t do head_at_limit(q) end; -- vector
cover "a full intake behind a vector add at the limit" exists q: class_t do -- vector
  head_at_limit(q) & intake_n[q] = capacity() end; -- vector
cover "a vector add held at the limit while its line re-reads" exists q: class_t do -- vector
  head_at_limit(q) & entry[intake[q][0].line].state = E_REREAD end; -- vector
cover "a vector add held with the store full below the limit" -- vector
  exists q: class_t do head_stalled(q) end & vec_held < VEC_MAX; -- vector
cover "the atomic source waits while the line of its head re-reads" exists q: class_t do -- vector
  vec_wait[q] & entry[intake[q][0].line].state = E_REREAD end; -- vector
cover "the atomic source waits while the line of its head is in a context" -- vector
  exists q: class_t do vec_wait[q] & entry[intake[q][0].line].state = E_RUN end; -- vector
cover "the store full with a vector add queued" free_store = 0 & vec_held > 0; -- vector
cover "a vector add queued behind a fill" exists r: req_t do req[r].busy -- vector
  & req[r].kind = K_VADD & !req[r].applied & entry[req[r].line].state = E_FILL end; -- vector


-- ----------------------------------------------------------------------------
-- Requester admission limits
-- ----------------------------------------------------------------------------

function is_atomic(r: req_t): boolean;
begin
  return req[r].kind = K_ADD | req[r].kind = K_FADD | req[r].kind = K_VADD;
end;

-- Outstanding from admission to response: in an intake, or accepted and not
-- yet answered
function outstanding_src(s: src_t): atoms_t;
var n: atoms_t;
begin
  n := 0;
  for q: class_t do
    for i: place_t do
      if i < intake_n[q] then
        if intake[q][i].src = s then n := n + 1; end;
      end;
    end;
  end;
  for r: req_t do
    if req[r].busy then
      if is_atomic(r) & !req[r].answered then
        if req[r].src = s then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

function outstanding_cls(c: class_t): atoms_t;
var n: atoms_t;
begin
  n := 0;
  for q: class_t do
    for i: place_t do
      if i < intake_n[q] then
        if intake[q][i].cls = c then n := n + 1; end;
      end;
    end;
  end;
  for r: req_t do
    if req[r].busy then
      if is_atomic(r) & !req[r].answered then
        if req[r].cls = c then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

invariant "counts equal the outstanding atomics" -- admit
  forall s: src_t do n_src[s] = outstanding_src(s) end -- admit
  & forall c: class_t do n_cls[c] = outstanding_cls(c) end; -- admit

invariant "a class holds at most LINES_LIMIT tracker entries" -- admit
  forall c: class_t do lines_of(c) <= LINES_LIMIT end; -- admit

invariant "an intake holds at most its places" -- admit
  forall q: class_t do intake_n[q] <= capacity() -- admit
    & (q > 0 & !RULE_CLASS_INTAKES -> intake_n[q] = 0) end; -- admit

invariant "a class intake holds atomics of its class only" -- admit
  RULE_CLASS_INTAKES -> forall q: class_t do forall i: place_t do -- admit
    i < intake_n[q] -> intake[q][i].cls = q end end; -- admit

cover "both class intakes full" intake_n[0] = INTAKE & intake_n[1] = INTAKE; -- admit, class intakes
cover "a class at its LINES limit" exists c: class_t do lines_of(c) = LINES_LIMIT end; -- admit
cover "a request held while both classes have atomics outstanding" -- admit
  held.busy & n_cls[0] > 0 & n_cls[1] > 0; -- admit
cover "both classes hold entries" lines_of(0) > 0 & lines_of(1) > 0; -- admit, one line
