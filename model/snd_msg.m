-- ============================================================================
-- snd_msg.m : per-line ordering protocol, message level
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and rules
-- ----------------------------------------------------------------------------

-- Line A is modelled in full. Every other line of the pipeline is modelled
-- only by the buffers, contexts and pool slots it holds.
const
  LINES       : 1;
  OTHER_LINES : true;
  REQS        : 2;      -- requests in flight on line A
  SLOTS       : 2;      -- op pool slots
  BUFFERS     : 2;
  CONTEXTS    : 1;
  WP_SLOTS    : 1;      -- write-pending slots, the ids of write commands
  WP_IDLE     : 1;      -- free slots an IDLE write-back waits for
  WORDS       : 2;
  YIELD_OPS   : 1;      -- ops before a context yields to a waiting line
  CACHE       : false;  -- retained line cache
  FAULTS      : false;  -- DRAM faults that last until the next write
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
  FOLLOW      : false;  -- the upstream presents only requesters whose admit bit is high
  OTHER_ENTRIES: true;  -- entries of other lines held by class 1

  -- Rules found by the models. Each false brings back its counterexample.
  RULE_LONE_READ_AHEAD : true;   -- a lone read counts as an op ahead
  RULE_FULL_BEATS_FILL : true;   -- a full write in the buffer beats any poisoned fill

  -- Rules of the cache review. Each false shows the fault the rule fixes.
  RULE_RC1_NO_POISON   : true;   -- a poisoned clean line is never retained
  RULE_RC4_ENABLE      : true;   -- ENABLE tested at every write into the cache
  RULE_RC5_QUEUE_EMPTY : true;   -- no retain write with ops queued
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
  -- A word value counts adds modulo 4, and a write of request r sets it to
  -- r+1. The initial content is 0.
  value_t  : 0..3;
  issued_t : 0..YIELD_OPS;
  slots_t  : 0..SLOTS;
  bufs_t   : 0..BUFFERS;
  ctx_t    : 0..CONTEXTS-1;
  wp_t     : 0..WP_SLOTS-1;
  wps_t    : 0..WP_SLOTS;
  store_t  : 0..STORE;
  vec_t    : 0..VEC_MAX;
  class_t  : 0..1;
  owner_t  : 0..2;      -- class that allocated an entry, 2 for none
  src_t    : 0..SRCS-1;
  place_t  : 0..2*INTAKE-1;
  places_t : 0..2*INTAKE;
  seq_t    : 0..2*INTAKE;
  nsrc_t   : 0..REQ_LIMIT0+REQ_LIMIT1;
  ncls_t   : 0..CLASS_LIMIT;
  nlines_t : 0..LINES_LIMIT+1;
  atoms_t  : 0..4*INTAKE+1;

  data_t : array[word_t] of value_t;

  kind_t  : enum {K_READ, K_PWRITE, K_FWRITE, K_ADD, K_SCRUB, K_VADD};
  fill_t  : enum {F_CLEAN, F_CORRECTED, F_UE, F_POISON};
  state_t : enum {E_MISS, E_FILL, E_READY, E_RUN, E_IDLE, E_WB_WAIT, E_REREAD};
  cstate_t: enum {C_FREE, C_RUN, C_ENDING, C_OTHER};
  reason_t: enum {END_EMPTY, END_YIELD, END_STRICT};
  source_t: enum {SRC_LOOKUP, SRC_DRAM, SRC_CACHE};
  fault_t : enum {FAULT_NONE, FAULT_STORED, FAULT_FOUND};

  request_t : record
    busy     : boolean;
    kind     : kind_t;
    line     : line_t;
    word     : word_t;
    applied  : boolean;   -- effect taken by the line
    answered : boolean;   -- read data or atomic response sent
    cancel   : boolean;   -- partial write cancelled by a later full write
    stored   : boolean;   -- holds a write data store entry
    src      : src_t;     -- requester and class of an atomic
    cls      : class_t;
  end;

  -- Atomic waiting in the intake FIFO, not yet accepted
  atomic_t : record
    kind     : kind_t;
    line     : line_t;
    word     : word_t;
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
    lone      : boolean;  -- lone read waiting for its fill
    lone_id   : req_t;
    has_buf   : boolean;
    buf_data  : data_t;
    buf_valid : array[word_t] of boolean;
    buf_full  : boolean;  -- a full write sits in the buffer
    poison    : boolean;
    dirty     : boolean;
    corrected : boolean;
    ctx       : ctx_t;
    wp        : wp_t;     -- write-pending slot waited on in WB_WAIT
    hot       : boolean;  -- a turn of the residency was hot
    patrol    : boolean;  -- first read of an entry a scrub created
    owner     : owner_t;  -- class of the atomic that allocated it
  end;

  context_t : record
    state     : cstate_t;
    line      : line_t;
    data      : data_t;
    poison    : boolean;
    dirty     : boolean;
    corrected : boolean;
    strict    : boolean;
    issued    : issued_t;
    reason    : reason_t;
    hot_ok    : boolean;  -- the turn issued an op other than a scrub
  end;

  -- DRAM keeps no data of its own. It holds the reference line whenever
  -- current is set, and a fill of a line that is not current is an error.
  -- A read carries the entry index, which is the line here. With the cache
  -- a read waits for its lookup, then goes to DRAM or is served. A stored
  -- fault makes every DRAM read of the line UE until the next write, and is
  -- found once a patrol read meets it while the cache holds the line.
  dram_t : record
    current  : boolean;
    poison   : boolean;
    rd_out   : boolean;
    source   : source_t;
    served_poison : boolean;
    patrol   : boolean;   -- the read in flight is a patrol read
    fault    : fault_t;
  end;

  -- Retained line cache entry of a line, and the codeword of the line on its
  -- way from the encoder to the cache
  cache_t : record
    valid    : boolean;
    data     : data_t;
    poison   : boolean;
  end;

  encoded_t : record
    busy     : boolean;
    retain   : boolean;
    data     : data_t;
    poison   : boolean;
    hot      : boolean;
    enable   : boolean;   -- ENABLE as the line entered the encoder
  end;

  -- Write-pending table of the tracker, and the write commands that the
  -- scheduler holds, both by slot. Other lines hold slots too.
  slot_t : record
    busy     : boolean;
    other    : boolean;
    line     : line_t;
  end;

  write_t : record
    out      : boolean;
    other    : boolean;
    line     : line_t;
    poison   : boolean;
  end;

  -- Reference memory in engine arrival order. A fill pending means the next
  -- fill of the line decides its poison, ahead of every request in pend.
  ghost_t : record
    data     : data_t;
    poison   : boolean;
    pend     : array[pos_t] of req_t;
    count    : count_t;
    fill_due : boolean;
  end;

var
  req     : array[req_t] of request_t;
  entry   : array[line_t] of entry_t;
  ctx     : array[ctx_t] of context_t;
  dram    : array[line_t] of dram_t;
  wp      : array[wp_t] of slot_t;
  wr_cmd  : array[wp_t] of write_t;
  ghost   : array[line_t] of ghost_t;
  free_slots : slots_t;
  free_bufs  : bufs_t;
  other_bufs : bufs_t;    -- buffers held by other lines
  other_ready: bufs_t;    -- other lines waiting for a context
  other_slots: slots_t;   -- ops queued for other lines
  enable     : boolean;   -- RETAIN_CTRL.ENABLE
  cache      : array[line_t] of cache_t;
  encoded    : array[line_t] of encoded_t;
  free_store : store_t;
  vec_held   : vec_t;     -- store entries held by vector adds of line A
  other_store: store_t;   -- store entries held by other lines
  other_vec  : vec_t;     -- of which by their vector adds
  intake     : array[class_t] of array[place_t] of atomic_t;
  intake_n   : array[class_t] of places_t;
  held       : held_t;
  eff        : array[src_t] of class_t;   -- effective class
  n_src      : array[src_t] of nsrc_t;    -- outstanding atomics
  n_cls      : array[class_t] of ncls_t;
  adm_seq    : array[src_t] of seq_t;
  other_entries : array[class_t] of 0..LINES_LIMIT;

-- ----------------------------------------------------------------------------
-- Values
-- ----------------------------------------------------------------------------

function written(r: req_t): value_t;
begin
  return (r + 1) % 4;
end;

function added(v: value_t): value_t;
begin
  return (v + 1) % 4;
end;

-- ----------------------------------------------------------------------------
-- Reference memory
-- ----------------------------------------------------------------------------

procedure apply_ref(var d: data_t; var p: boolean; r: req_t);
begin
  switch req[r].kind
  case K_PWRITE:
    if !req[r].cancel then d[req[r].word] := written(r); end;
  case K_FWRITE:
    for w: word_t do d[w] := written(r); end;
    p := false;
  case K_ADD:
    if !p then d[req[r].word] := added(d[req[r].word]); end;
  case K_VADD:
    if !p then
      for w: word_t do d[w] := added(d[w]); end;
    end;
  else
  end;
end;

-- Reference line as seen by request r, every earlier request applied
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

-- Retire applied requests at the head of the arrival order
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

-- ----------------------------------------------------------------------------
-- Responses
-- ----------------------------------------------------------------------------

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

procedure answer_add(r: req_t; v: value_t; p: boolean);
var rd: data_t; rp: boolean;
begin
  assert req[r].busy & req[r].kind = K_ADD "atomic answer to no atomic";
  assert !req[r].answered "second atomic answer";
  ref_before(req[r].line, r, rd, rp);
  assert rp = p "atomic status differs from reference";
  assert rd[req[r].word] = v "atomic old value differs from reference";
  req[r].answered := true;
  req[r].applied := true;
  responded(r);
end;

-- A vector add answers with its status only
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
-- Queues and DRAM
-- ----------------------------------------------------------------------------

-- A queued write and a vector add take a write data store entry, and a
-- vector add stalls while vector adds hold VEC_MAX entries
function needs_store(l: line_t; k: kind_t; queued: boolean): boolean;
begin
  return VECTOR & (k = K_VADD | (queued & (k = K_PWRITE | k = K_FWRITE)));
end;

procedure enqueue(l: line_t; r: req_t);
var stop: boolean; q: req_t;
begin
  assert free_slots > 0 "enqueue with no pool slot";
  free_slots := free_slots - 1;

  -- a full write cancels the partial writes ahead of it, back to the last
  -- read, atomic or scrub
  if req[r].kind = K_FWRITE then
    stop := false;
    for i := REQS-1 to 0 by -1 do
      if i < entry[l].length & !stop then
        q := entry[l].queue[i];
        if req[q].kind = K_READ | req[q].kind = K_ADD | req[q].kind = K_SCRUB
           | req[q].kind = K_VADD then
          stop := true;
        elsif req[q].kind = K_PWRITE then
          req[q].cancel := true;
        end;
      end;
    end;
  end;

  if needs_store(l, req[r].kind, true) then
    assert free_store > 0 "store entry taken with none free";
    free_store := free_store - 1;
    req[r].stored := true;
    if req[r].kind = K_VADD then vec_held := vec_held + 1; end;
  end;

  entry[l].queue[entry[l].length] := r;
  entry[l].length := entry[l].length + 1;
end;

function dequeue(l: line_t): req_t;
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
  free_slots := free_slots + 1;
  return r;
end;

-- Write-pending table
function wr_out(l: line_t): boolean;
begin
  return exists s: wp_t do wp[s].busy & !wp[s].other & wp[s].line = l end;
end;

function wp_slot(l: line_t): wp_t;
var found: wp_t;
begin
  for s: wp_t do
    if wp[s].busy & !wp[s].other & wp[s].line = l then found := s; end;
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

procedure issue_read(l: line_t);
begin
  assert !dram[l].rd_out & !wr_out(l) "second DRAM operation on a line";
  dram[l].rd_out := true;
  dram[l].source := (CACHE ? SRC_LOOKUP : SRC_DRAM);
end;

procedure issue_write(l: line_t; d: data_t; p: boolean; s: wp_t);
begin
  assert !dram[l].rd_out & !wr_out(l) "second DRAM operation on a line";
  assert !wp[s].busy & !wr_cmd[s].out "write id in use";
  -- the codeword written is the reference line
  assert !ghost[l].fill_due "write-back of a line never filled";
  assert ghost[l].poison = p "written poison differs from reference";
  assert ghost[l].data = d "written data differs from reference";
  wp[s].busy := true;
  wp[s].other := false;
  wp[s].line := l;
  wr_cmd[s].out := true;
  wr_cmd[s].other := false;
  wr_cmd[s].line := l;
  wr_cmd[s].poison := p;
end;

procedure take_buf();
begin
  assert free_bufs > 0 "buffer taken with none free";
  free_bufs := free_bufs - 1;
end;

procedure drop_buf(l: line_t);
begin
  assert entry[l].has_buf "buffer released twice";
  free_bufs := free_bufs + 1;
  entry[l].has_buf := false;
  undefine entry[l].buf_data;
  undefine entry[l].buf_valid;
  undefine entry[l].buf_full;
end;

-- Data independence: a quiet line restarts from the initial value in both
-- DRAM and the reference, so old values do not multiply the states. A
-- retained line moves by the same amount, so that it stays equal to the
-- reference, or unequal.
procedure normalize(l: line_t);
begin
  if entry[l].state = E_MISS & ghost[l].count = 0 & !dram[l].rd_out
     & !wr_out(l) & dram[l].current & !encoded[l].busy then
    if cache[l].valid then
      for w: word_t do
        cache[l].data[w] := (cache[l].data[w] + 4 - ghost[l].data[w]) % 4;
      end;
    end;
    for w: word_t do ghost[l].data[w] := 0; end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Retained line cache
-- ----------------------------------------------------------------------------

procedure drop_entry(l: line_t);
begin
  undefine cache[l];
  cache[l].valid := false;
end;

procedure clear_encoded(l: line_t);
begin
  undefine encoded[l];
  encoded[l].busy := false;
end;

-- The codeword leaves the encoder. A line the cache holds is overwritten,
-- and an absent line is allocated when its residency was hot.
procedure cache_write(l: line_t);
var on: boolean;
begin
  on := (RULE_RC4_ENABLE ? enable : encoded[l].enable);
  cover "a codeword leaves the encoder after ENABLE was cleared" encoded[l].enable & !enable; -- cache
  if on & (cache[l].valid | encoded[l].hot) then
    cover "a write-through overwrites a retained line" cache[l].valid & !encoded[l].retain; -- cache
    cover "a hot write-back allocates an entry" !cache[l].valid & !encoded[l].retain; -- cache
    cover "a retain write allocates an entry" !cache[l].valid & encoded[l].retain; -- cache
    cache[l].valid := true;
    cache[l].data := encoded[l].data;
    cache[l].poison := encoded[l].poison;
  end;
  clear_encoded(l);
  normalize(l);
end;

-- A write-back or retain write enters the encoder. An earlier codeword of
-- the line still in the encoder leaves first.
procedure encode(l: line_t; d: data_t; p: boolean; hot: boolean; retain: boolean);
begin
  if encoded[l].busy then
    cover "two codewords of a line in the encoder" true; -- cache
    cache_write(l);
  end;
  encoded[l].busy := true;
  encoded[l].retain := retain;
  encoded[l].data := d;
  encoded[l].poison := p;
  encoded[l].hot := hot;
  encoded[l].enable := enable;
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
  undefine entry[l].wp;
  normalize(l);
end;

procedure free_ctx(c: ctx_t);
begin
  undefine ctx[c];
  ctx[c].state := C_FREE;
end;

-- The line leaves the engine. Later requests see the next fill.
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

-- A line leaves without a write and reads again
procedure start_reread(l: line_t);
begin
  entry[l].state := E_REREAD;
  line_gone(l);
end;

-- ----------------------------------------------------------------------------
-- Context operations
-- ----------------------------------------------------------------------------

-- MODE.STRICT is sampled here and may hold either value
procedure load_ctx(c: ctx_t; l: line_t; d: data_t; strict: boolean);
begin
  assert ctx[c].state = C_FREE "load into a busy context";
  ctx[c].state := C_RUN;
  ctx[c].line := l;
  ctx[c].data := d;
  ctx[c].poison := entry[l].poison;
  ctx[c].dirty := entry[l].dirty;
  ctx[c].corrected := entry[l].corrected;
  ctx[c].strict := strict;
  ctx[c].issued := 0;
  undefine ctx[c].reason;
  ctx[c].hot_ok := false;
  entry[l].state := E_RUN;
  entry[l].ctx := c;
  if entry[l].has_buf then
    drop_buf(l);
  end;
end;

function free_context(): boolean;
begin
  return exists c: ctx_t do ctx[c].state = C_FREE end;
end;

function queued_ops(): slots_t;
var n: slots_t;
begin
  n := 0;
  for l: line_t do n := n + entry[l].length; end;
  return n;
end;

function held_bufs(): bufs_t;
var n: bufs_t;
begin
  n := 0;
  for l: line_t do
    if entry[l].has_buf then n := n + 1; end;
  end;
  return n;
end;

function line_waits(): boolean;
begin
  return other_ready > 0 | exists l: line_t do entry[l].state = E_READY end;
end;

function other_running(): boolean;
begin
  return exists c: ctx_t do ctx[c].state = C_OTHER end;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  for r: req_t do release_req(r); end;
  for l: line_t do
    undefine entry[l];
    entry[l].state := E_MISS;
    entry[l].length := 0;
    entry[l].lone := false;
    entry[l].has_buf := false;
    dram[l].current := true;
    dram[l].poison := false;
    dram[l].rd_out := false;
    dram[l].fault := FAULT_NONE;
    drop_entry(l);
    clear_encoded(l);
    for w: word_t do ghost[l].data[w] := 0; end;
    ghost[l].poison := false;
    undefine ghost[l].pend;
    ghost[l].count := 0;
    ghost[l].fill_due := true;
  end;
  for c: ctx_t do free_ctx(c); end;
  for s: wp_t do
    undefine wp[s];
    wp[s].busy := false;
    undefine wr_cmd[s];
    wr_cmd[s].out := false;
  end;
  free_slots := SLOTS;
  free_bufs := BUFFERS;
  other_bufs := 0;
  other_ready := 0;
  other_slots := 0;
  enable := false;
  free_store := STORE;
  vec_held := 0;
  other_store := 0;
  other_vec := 0;
  undefine intake;
  for q: class_t do
    intake_n[q] := 0;
    n_cls[q] := 0;
    other_entries[q] := 0;
  end;
  undefine held;
  held.busy := false;
  for s: src_t do
    eff[s] := s % 2;
    n_src[s] := 0;
    adm_seq[s] := 0;
  end;
end;

-- ----------------------------------------------------------------------------
-- Environment
-- ----------------------------------------------------------------------------

-- Tracker accept. A request that needs a resource that is not free stalls.
function merges_now(l: line_t; k: kind_t): boolean;
begin
  if k != K_PWRITE & k != K_FWRITE then return false; end;
  return (entry[l].state = E_FILL & entry[l].length = 0
          & !(RULE_LONE_READ_AHEAD & entry[l].lone))
         | entry[l].state = E_IDLE;
end;

function can_accept(l: line_t; k: kind_t): boolean;
var needs_slot, needs_buf: boolean;
begin
  if !exists r: req_t do !req[r].busy end then return false; end;
  switch entry[l].state
  case E_MISS:
    needs_buf := k != K_READ & !wr_out(l);
    needs_slot := k = K_ADD | k = K_VADD | k = K_SCRUB | wr_out(l);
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
  if needs_store(l, k, needs_slot) & free_store = 0 then return false; end;
  if k = K_VADD & vec_held + other_vec >= VEC_MAX then return false; end;
  return !(needs_buf & free_bufs = 0) & !(needs_slot & free_slots = 0);
end;

-- A vector add at the head of intake q that can take no store entry, at the
-- limit or with the store full
function head_stalled(q: class_t): boolean;
begin
  return VECTOR & intake_n[q] > 0 & intake[q][0].kind = K_VADD
         & (free_store = 0 | vec_held + other_vec >= VEC_MAX);
end;

-- Without the rule the stalled head stays presented to the tracker, which
-- grants no release, write-back, save or re-read of its line meanwhile
function held_back(l: line_t): boolean;
begin
  return !RULE_VEC_LEFT_OUT
         & exists q: class_t do head_stalled(q) & intake[q][0].line = l end;
end;

-- Tracker entries allocated by the atomics of a class
function lines_of(c: class_t): nlines_t;
var n: nlines_t;
begin
  n := other_entries[c];
  for l: line_t do
    if (entry[l].state != E_MISS ? entry[l].owner = c : false) then n := n + 1; end;
  end;
  return n;
end;

-- Places of an intake. Without the class intakes both classes share intake
-- 0, of the places of the two.
function capacity(): places_t;
begin
  if ADMIT & !RULE_CLASS_INTAKES then return 2 * INTAKE; end;
  return INTAKE;
end;

-- An atomic fits when the tracker can take it, and one that allocates an
-- entry needs its class below LINES_LIMIT
function fits(q: class_t; i: place_t): boolean;
var l: line_t;
begin
  l := intake[q][i].line;
  if !can_accept(l, intake[q][i].kind) then return false; end;
  if ADMIT & entry[l].state = E_MISS then
    return lines_of(intake[q][i].cls) < LINES_LIMIT;
  end;
  return true;
end;

-- Under VL-1 a stalled head holds back its own intake only. The rule of
-- release 1.3 held back the whole atomic source.
function source_out(q: class_t): boolean;
begin
  return !RULE_VL1_PER_CLASS & exists i: class_t do head_stalled(i) end;
end;

-- Place of the oldest atomic of class c, if any
function oldest(c: class_t; var q: class_t; var i: place_t): boolean;
var found: boolean;
begin
  q := (RULE_CLASS_INTAKES ? c : 0);
  found := false;
  for j := 2*INTAKE-1 to 0 by -1 do
    if j < intake_n[q] then
      if intake[q][j].cls = c then found := true; i := j; end;
    end;
  end;
  return found;
end;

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
  intake[q][intake_n[q]].word := 0;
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

procedure accept_req(l: line_t; k: kind_t; w: word_t; owner: owner_t; s: src_t);
var r: req_t; merge_now: boolean;
begin
  -- lowest free request id
  r := 0;
  for i := REQS-1 to 0 by -1 do
    if !req[i].busy then r := i; end;
  end;
  merge_now := merges_now(l, k);

  req[r].busy := true;
  req[r].kind := k;
  req[r].line := l;
  if k = K_PWRITE | k = K_ADD then req[r].word := w; end;
  req[r].applied := false;
  req[r].answered := false;
  req[r].cancel := false;
  req[r].stored := false;
  if ADMIT & owner < 2 then
    req[r].src := s;
    req[r].cls := owner;
  end;

  assert ghost[l].count < REQS "reference order overflow";
  ghost[l].pend[ghost[l].count] := r;
  ghost[l].count := ghost[l].count + 1;

  switch entry[l].state
  case E_MISS:
    entry[l].poison := false;
    entry[l].dirty := false;
    entry[l].corrected := false;
    if ADMIT then
      entry[l].owner := owner;
    end;
    if CACHE & k = K_SCRUB then
      entry[l].patrol := true;
    end;
    if !wr_out(l) then
      entry[l].hot := false;
    end;
    if wr_out(l) then
      -- the line waits for its write, and every kind is queued
      cover "a request waits for the write pending on its line" true;
      entry[l].state := E_WB_WAIT;
      entry[l].wp := wp_slot(l);
      enqueue(l, r);
    elsif k = K_READ then
      entry[l].state := E_FILL;
      entry[l].lone := true;
      entry[l].lone_id := r;
      issue_read(l);
    elsif k = K_FWRITE then
      -- a full write needs no read
      take_buf();
      entry[l].has_buf := true;
      entry[l].state := E_IDLE;
      for i: word_t do
        entry[l].buf_data[i] := written(r);
        entry[l].buf_valid[i] := true;
      end;
      entry[l].buf_full := true;
      entry[l].dirty := true;
      req[r].applied := true;
      ghost[l].fill_due := false;
    else
      take_buf();
      entry[l].has_buf := true;
      entry[l].state := E_FILL;
      for i: word_t do entry[l].buf_valid[i] := false; end;
      entry[l].buf_full := false;
      issue_read(l);
      if k = K_PWRITE then
        entry[l].buf_data[w] := written(r);
        entry[l].buf_valid[w] := true;
        entry[l].dirty := true;
        req[r].applied := true;
      else
        enqueue(l, r);
      end;
    end;

  case E_FILL:
    if !entry[l].has_buf then
      take_buf();
      entry[l].has_buf := true;
      for i: word_t do entry[l].buf_valid[i] := false; end;
      entry[l].buf_full := false;
    end;
    if merge_now then
      cover "a write merged at once during a fill" true;
      if k = K_PWRITE then
        entry[l].buf_data[w] := written(r);
        entry[l].buf_valid[w] := true;
      else
        for i: word_t do
          entry[l].buf_data[i] := written(r);
          entry[l].buf_valid[i] := true;
        end;
        entry[l].buf_full := true;
      end;
      entry[l].dirty := true;
      req[r].applied := true;
    else
      enqueue(l, r);
    end;

  case E_READY, E_RUN, E_WB_WAIT, E_REREAD:
    enqueue(l, r);

  case E_IDLE:
    if merge_now then
      cover "a write merged at once into an IDLE line" true;
      if k = K_PWRITE then
        entry[l].buf_data[w] := written(r);
      else
        for i: word_t do entry[l].buf_data[i] := written(r); end;
        entry[l].poison := false;
      end;
      req[r].applied := true;
    else
      enqueue(l, r);
      entry[l].state := E_READY;
      cover "an idle line hit becomes READY" true;
    end;
  end;

  fold(l);
end;

-- With VECTOR every atomic passes the atomic intake, and only its head can
-- be accepted, so a vector add that can take no store entry holds the
-- scalar adds behind it
ruleset l: line_t; k: kind_t; w: word_t do
rule "accept"
  (w = 0 | k = K_PWRITE) & k != K_VADD & !(VECTOR & k = K_ADD) & can_accept(l, k)
==>
begin
  accept_req(l, k, w, 2, 0);
end;
end;

-- With ADMIT a request of requester s whose admit bit is low waits in the
-- input register, and the port takes nothing else meanwhile
ruleset s: src_t; l: line_t; vector: boolean do
rule "atomic port"
  VECTOR & (ADMIT ? !held.busy : (s = 0 & intake_n[0] < INTAKE)) & (!vector | VADDS)
  & (!KIND_BY_SRC | vector = (s = SRCS-1)) & (!FOLLOW | admit_bit(s))
==>
var k: kind_t;
begin
  k := (vector ? K_VADD : K_ADD);
  if !ADMIT then
    intake[0][intake_n[0]].kind := k;
    intake[0][intake_n[0]].line := l;
    intake[0][intake_n[0]].word := 0;
    intake_n[0] := intake_n[0] + 1;
  elsif admit_bit(s) then
    admit(s, k, l);
  else
    cover "a request held for its intake" intake_n[RULE_CLASS_INTAKES ? eff[s] : 0] = capacity(); -- admit, held
    cover "a request held at its REQ limit" n_src[s] = req_limit(eff[s]); -- admit, held
    cover "a request held at its CLASS limit" -- admit, fixed classes
      n_cls[eff[s]] = CLASS_LIMIT & n_src[s] < req_limit(eff[s]); -- admit, fixed classes
    held.busy := true;
    held.src := s;
    held.kind := k;
    held.line := l;
  end;
end;
end;

rule "held request admitted"
  ADMIT & held.busy & admit_bit(held.src)
==>
begin
  admit(held.src, held.kind, held.line);
  undefine held;
  held.busy := false;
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

-- Entries of other lines allocated by atomics of class 1
ruleset c: class_t do
rule "other line entry of a class taken"
  ADMIT & OTHER_ENTRIES & c = 1 & lines_of(c) < LINES_LIMIT
==>
begin
  other_entries[c] := other_entries[c] + 1;
end;
end;

ruleset c: class_t do
rule "other line entry of a class freed"
  other_entries[c] > 0
==>
begin
  other_entries[c] := other_entries[c] - 1;
end;
end;

ruleset q: class_t do
rule "accept atomic"
  intake_n[q] > 0 & fits(q, 0) & !source_out(q)
==>
var a: atomic_t;
begin
  a := intake[q][0];
  for i: place_t do
    if i + 1 < intake_n[q] then intake[q][i] := intake[q][i + 1]; end;
  end;
  intake_n[q] := intake_n[q] - 1;
  undefine intake[q][intake_n[q]];
  cover "a vector add accepted behind a full intake" a.kind = K_VADD & intake_n[q] + 1 = INTAKE; -- vector
  cover "an atomic accepted while the other class cannot go" -- admit
    intake_n[1 - q] > 0 & !fits(1 - q, 0); -- admit
  cover "an atomic accepted while the other class waits at the store limit" -- admit, vector
    head_stalled(1 - q); -- admit, vector
  cover "an atomic accepted while the other class is at its LINES limit" -- admit, other entries
    intake_n[1 - q] > 0 & lines_of(1 - q) = LINES_LIMIT -- admit, other entries
    & entry[intake[1 - q][0].line].state = E_MISS; -- admit, other entries
  if ADMIT then
    taken_in_order(a);
    accept_req(a.line, a.kind, a.word, a.cls, a.src);
  else
    accept_req(a.line, a.kind, a.word, 2, 0);
  end;
end;
end;

-- ----------------------------------------------------------------------------
-- DRAM returns. Each is a message to the tracker, and a state that does not
-- expect it is an error.
-- ----------------------------------------------------------------------------

-- MODE.DEMAND_SCRUB is sampled as the fill leaves the decoder, and MODE.STRICT
-- as it enters a context
ruleset l: line_t; f: fill_t; demand: boolean; strict: boolean do
rule "fill"
  dram[l].rd_out
  & (dram[l].source = SRC_DRAM
     & (dram[l].fault != FAULT_NONE ? f = F_UE : (f = F_POISON) = dram[l].poison)
     | dram[l].source = SRC_CACHE
       & f = (dram[l].served_poison ? F_POISON : F_CLEAN))
==>
var d, fill: data_t; p, bad, patrol, repair, from_dram: boolean; c: ctx_t;
    found: boolean;
begin
  from_dram := dram[l].source = SRC_DRAM;
  patrol := from_dram & FAULTS & dram[l].patrol;
  dram[l].rd_out := false;
  undefine dram[l].source;
  undefine dram[l].served_poison;
  undefine dram[l].patrol;
  bad := f = F_UE | f = F_POISON;

  if entry[l].state != E_FILL then
    error "fill in a state that has no read";
  end;

  -- A fault that a patrol read found under the retained line is never seen
  -- by another read. The repair write removes it.
  if from_dram & dram[l].fault = FAULT_FOUND & !patrol then
    error "read returns a found DRAM fault, not the line as last written";
  end;
  cover "a read served over a stored fault" !from_dram & dram[l].fault != FAULT_NONE; -- faults
  if patrol & dram[l].fault = FAULT_STORED & enable & cache[l].valid then
    dram[l].fault := FAULT_FOUND;
  end;

  -- A patrol read found UE while the cache holds the line takes the
  -- retained codeword instead, dirty, so that the residency writes it back
  repair := RULE_PATROL_REPAIR & patrol & f = F_UE & enable & cache[l].valid;
  if repair then
    cover "a patrol UE repaired from the retained line" true; -- faults
    cover "a stored fault repaired" dram[l].fault = FAULT_FOUND; -- faults
    cover "a repaired line with ops queued" entry[l].length > 1; -- faults
    if cache[l].data != ghost[l].data then
      error "retained line for the repair differs from the reference";
    end;
    if cache[l].poison != dram[l].poison then
      error "retained line for the repair decodes unlike the last write";
    end;
    bad := cache[l].poison;
  end;

  -- the fill decides the poison ahead of every request since the line left
  assert ghost[l].fill_due "fill with no fill due";
  if !dram[l].current then
    error "DRAM line differs from reference";
  end;
  fill := ghost[l].data;
  ghost[l].poison := bad;
  ghost[l].fill_due := false;

  entry[l].corrected := f = F_CORRECTED;

  if entry[l].lone & !entry[l].has_buf then
    -- lone read, straight to its reorder buffer slot
    answer_read(entry[l].lone_id, fill, bad);
    entry[l].lone := false;
    undefine entry[l].lone_id;
    fold(l);
    cover "a lone read answered from its fill" true;
    if f = F_CORRECTED & demand then
      -- the corrected line goes to a context, else a buffer, else it is
      -- read again, so that it is written back
      entry[l].poison := false;
      entry[l].dirty := true;
      found := false;
      for i: ctx_t do
        if !found & ctx[i].state = C_FREE then found := true; c := i; end;
      end;
      if found then
        cover "a corrected lone read goes to a context" true;
        load_ctx(c, l, fill, strict);
      elsif free_bufs > 0 then
        cover "a corrected lone read is saved as IDLE" true; -- other lines
        take_buf();
        entry[l].has_buf := true;
        entry[l].buf_data := fill;
        for w: word_t do entry[l].buf_valid[w] := true; end;
        entry[l].buf_full := false;
        entry[l].state := E_IDLE;
      else
        cover "a corrected lone read is read again" true; -- other lines
        start_reread(l);
      end;
    else
      line_gone(l);
      free_entry(l);
    end;
  else
    -- merge under the byte-valid mask
    for w: word_t do
      if entry[l].buf_valid[w] then
        d[w] := entry[l].buf_data[w];
      else
        d[w] := fill[w];
      end;
    end;
    if RULE_FULL_BEATS_FILL | repair then
      p := bad & !entry[l].buf_full;
    else
      p := (f = F_UE & !entry[l].buf_full) | f = F_POISON;
    end;
    entry[l].poison := p;
    entry[l].dirty := entry[l].dirty | (f = F_CORRECTED & demand) | repair;
    cover "a full write in the buffer beats a poisoned fill" bad & entry[l].buf_full;
    cover "a POISON fill" f = F_POISON;
    cover "a partial write merged ahead of a UE fill" f = F_UE & !entry[l].buf_full
      & exists w: word_t do entry[l].buf_valid[w] end;

    if entry[l].lone then
      cover "a lone read ahead of a later op" true;
      if RULE_LONE_READ_AHEAD then
        answer_read(entry[l].lone_id, fill, bad);
      else
        answer_read(entry[l].lone_id, d, p);
      end;
      entry[l].lone := false;
      undefine entry[l].lone_id;
    end;

    -- straight into a free context, else wait in the buffer
    found := false;
    for i: ctx_t do
      if !found & ctx[i].state = C_FREE then found := true; c := i; end;
    end;
    if found then
      load_ctx(c, l, d, strict);
    else
      entry[l].state := E_READY;
      entry[l].buf_data := d;
      for w: word_t do entry[l].buf_valid[w] := true; end;
    end;
  end;
  fold(l);
end;
end;

-- A write completion carries its write-pending slot. It frees the slot and
-- wakes the entry that waits on it. The codeword of the write has left the
-- encoder by then.
ruleset s: wp_t do
rule "write done"
  wr_cmd[s].out & (wr_cmd[s].other | !encoded[wr_cmd[s].line].busy)
==>
var l: line_t;
begin
  wr_cmd[s].out := false;
  if !wp[s].busy then
    error "write completion for a free write-pending slot";
  elsif wp[s].other != wr_cmd[s].other | (!wp[s].other & wp[s].line != wr_cmd[s].line) then
    error "write completion for a slot that holds another line";
  end;
  undefine wp[s];
  wp[s].busy := false;

  if !wr_cmd[s].other then
    l := wr_cmd[s].line;
    dram[l].current := true;
    dram[l].poison := wr_cmd[s].poison;
    cover "a write completes over a found fault" dram[l].fault = FAULT_FOUND; -- faults
    dram[l].fault := FAULT_NONE;
    switch entry[l].state
    case E_MISS:
      normalize(l);
    case E_WB_WAIT:
      if entry[l].wp != s then
        error "write completion for a line that waits on another slot";
      end;
      cover "a write completion wakes a line in WB_WAIT" true;
      if entry[l].length = 0 then
        free_entry(l);
      else
        entry[l].state := E_REREAD;
        undefine entry[l].wp;
      end;
    else
      error "write completion for a line that the tracker holds";
    end;
  end;
  undefine wr_cmd[s];
  wr_cmd[s].out := false;
end;
end;

-- ----------------------------------------------------------------------------
-- Retained line cache
-- ----------------------------------------------------------------------------

-- A read is looked up once the codeword of the line's last residency has
-- left the encoder. A patrol read always goes to DRAM. A served read needs
-- neither DRAM nor a credit, and its codeword is checked as the store is
-- read, since the reference line cannot change before the fill.
ruleset l: line_t do
rule "read lookup"
  dram[l].rd_out & dram[l].source = SRC_LOOKUP & !encoded[l].busy
==>
begin
  if enable & cache[l].valid & isundefined(entry[l].patrol) then
    cover "a read served from the cache" true; -- cache
    cover "a lone read served from the cache" entry[l].lone; -- cache
    cover "a POISON line served from the cache" cache[l].poison; -- cache
    if cache[l].data != ghost[l].data then
      error "served line differs from the reference";
    end;
    if !dram[l].current | cache[l].poison != dram[l].poison then
      error "served line decodes unlike DRAM";
    end;
    dram[l].source := SRC_CACHE;
    dram[l].served_poison := cache[l].poison;
  else
    cover "a patrol read goes to DRAM past a retained line" enable & cache[l].valid; -- cache
    dram[l].source := SRC_DRAM;
    if FAULTS then
      dram[l].patrol := !isundefined(entry[l].patrol);
    end;
  end;
  undefine entry[l].patrol;
end;
end;

ruleset l: line_t do
rule "codeword leaves the encoder"
  encoded[l].busy
==>
begin
  cache_write(l);
end;
end;

-- Best effort: a write-back took the encoder in the same cycle
ruleset l: line_t do
rule "retain write dropped"
  encoded[l].busy & encoded[l].retain
==>
begin
  cover "a retain write dropped" true; -- cache
  clear_encoded(l);
  normalize(l);
end;
end;

rule "ENABLE set"
  CACHE & !enable
==>
begin
  enable := true;
end;

rule "ENABLE cleared"
  enable
==>
begin
  cover "ENABLE cleared with a line retained" exists l: line_t do cache[l].valid end; -- cache
  enable := false;
  for l: line_t do drop_entry(l); end;
end;

-- A device fault in the stored copy, also after a repair
ruleset l: line_t do
rule "DRAM fault"
  FAULTS & dram[l].fault != FAULT_STORED
==>
begin
  cover "DRAM fails again after a repair" dram[l].fault = FAULT_FOUND; -- faults
  dram[l].fault := FAULT_STORED;
end;
end;

-- Another line takes the entry
ruleset l: line_t do
rule "retained line replaced"
  enable & cache[l].valid
==>
begin
  cover "a retained line replaced by another line" true; -- cache
  drop_entry(l);
end;
end;

-- ----------------------------------------------------------------------------
-- Tracker
-- ----------------------------------------------------------------------------

-- Re-read after a write-back or release, for the ops still queued
ruleset l: line_t do
rule "re-read"
  entry[l].state = E_REREAD & free_bufs > 0 & !held_back(l)
==>
begin
  cover "a line read again for its queued ops" true;
  take_buf();
  entry[l].has_buf := true;
  for i: word_t do entry[l].buf_valid[i] := false; end;
  entry[l].buf_full := false;
  entry[l].poison := false;
  entry[l].dirty := false;
  entry[l].corrected := false;
  entry[l].hot := false;
  entry[l].state := E_FILL;
  issue_read(l);
end;
end;

ruleset l: line_t; strict: boolean do
rule "load ready line"
  entry[l].state = E_READY & free_context()
==>
var c: ctx_t; found: boolean;
begin
  found := false;
  for i: ctx_t do
    if !found & ctx[i].state = C_FREE then found := true; c := i; end;
  end;
  load_ctx(c, l, entry[l].buf_data, strict);
end;
end;

-- Idle write-back after WB_DELAY, or early at the watermark. It waits for
-- WP_IDLE free write-pending slots and takes the highest.
ruleset l: line_t do
rule "idle write-back"
  entry[l].state = E_IDLE & free_wp() >= WP_IDLE & !held_back(l)
==>
var d: data_t; p: boolean;
begin
  d := entry[l].buf_data;
  p := entry[l].poison;
  drop_buf(l);
  start_wb(l, d, p, true);
end;
end;

-- End request of a context. The tracker decides, and refuses a request that
-- finds an op queued since the context saw its queue empty. A dirty folded
-- line with a free buffer may be saved as IDLE or written back at once, which
-- stands for every WB_DELAY and watermark timing.
function may_save(c: ctx_t): boolean;
begin
  return entry[ctx[c].line].length = 0 & ctx[c].dirty & !ctx[c].strict
         & free_bufs > 0;
end;

procedure save_line(c: ctx_t; s: state_t);
var l: line_t;
begin
  l := ctx[c].line;
  take_buf();
  entry[l].has_buf := true;
  entry[l].buf_data := ctx[c].data;
  for w: word_t do entry[l].buf_valid[w] := true; end;
  entry[l].buf_full := false;
  entry[l].poison := ctx[c].poison;
  entry[l].dirty := ctx[c].dirty;
  entry[l].corrected := ctx[c].corrected;
  entry[l].state := s;
  undefine entry[l].ctx;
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

-- A dirty context does not end while the write-pending table is full. The
-- turn is hot or not by MIN_OPS, sampled here, once it issued an op other
-- than a scrub.
ruleset c: ctx_t; save: boolean; hot: boolean do
rule "end request"
  ctx[c].state = C_ENDING & (!save | may_save(c)) & (!ctx[c].dirty | free_wp() > 0)
  & (!hot | ctx[c].hot_ok) & !held_back(ctx[c].line)
==>
var l: line_t;
begin
  l := ctx[c].line;
  if entry[l].state != E_RUN then
    error "end request for a line that is not running";
  elsif entry[l].ctx != c then
    error "end request from a context that does not hold the line";
  end;

  if ctx[c].reason = END_EMPTY & entry[l].length > 0 then
    -- refused
    cover "an end request refused for an op accepted meanwhile" true;
    ctx[c].state := C_RUN;
    undefine ctx[c].reason;
    return;
  end;

  if hot then
    entry[l].hot := true;
  end;
  if retains(c) then
    cover "a retain write of a clean hot line" true; -- cache
    encode(l, ctx[c].data, ctx[c].poison, true, true);
    if entry[l].length > 0 then
      line_gone(l);
      free_entry(l);
      free_ctx(c);
      return;
    end;
  end;

  if entry[l].length = 0 then
    if !ctx[c].dirty then
      line_gone(l);
      free_entry(l);
    elsif save then
      cover "a dirty line saved as IDLE" true;
      save_line(c, E_IDLE);
    else
      cover "a dirty line written back with no buffer to save it" free_bufs = 0 & !ctx[c].strict; -- other lines
      start_wb(l, ctx[c].data, ctx[c].poison, false);
    end;
    free_ctx(c);
  else
    cover "a strict line leaves with ops queued" ctx[c].reason = END_STRICT;
    if ctx[c].reason = END_YIELD & free_bufs > 0 then
      cover "a yield saves the line as READY" true; -- other lines
      save_line(c, E_READY);
    elsif ctx[c].dirty then
      cover "a yield with no free buffer writes the line back" ctx[c].reason = END_YIELD; -- other lines
      start_wb(l, ctx[c].data, ctx[c].poison, false);
    else
      cover "a clean line released to be read again" true;
      start_reread(l);
    end;
    free_ctx(c);
  end;
end;
end;

-- ----------------------------------------------------------------------------
-- Sequencer
-- ----------------------------------------------------------------------------

ruleset c: ctx_t do
rule "issue op"
  ctx[c].state = C_RUN
  & entry[ctx[c].line].length > 0
  & !(ctx[c].strict & ctx[c].issued > 0)
  & !(ctx[c].issued = YIELD_OPS & line_waits())
==>
var l: line_t; r: req_t; w: word_t;
begin
  l := ctx[c].line;
  r := dequeue(l);
  switch req[r].kind
  case K_READ:
    answer_read(r, ctx[c].data, ctx[c].poison);
  case K_PWRITE:
    if !req[r].cancel then
      ctx[c].data[req[r].word] := written(r);
      ctx[c].dirty := true;
    end;
    cover "a cancelled partial write skipped" req[r].cancel;
  case K_FWRITE:
    for i: word_t do ctx[c].data[i] := written(r); end;
    ctx[c].poison := false;
    ctx[c].dirty := true;
  case K_ADD:
    w := req[r].word;
    answer_add(r, ctx[c].data[w], ctx[c].poison);
    if !ctx[c].poison then
      ctx[c].data[w] := added(ctx[c].data[w]);
      ctx[c].dirty := true;
    end;
  case K_SCRUB:
    if ctx[c].corrected then ctx[c].dirty := true; end;
  case K_VADD:
    cover "a vector add on a poisoned line" ctx[c].poison; -- vector
    answer_vadd(r, ctx[c].poison);
    if !ctx[c].poison then
      for i: word_t do ctx[c].data[i] := added(ctx[c].data[i]); end;
      ctx[c].dirty := true;
    end;
    assert vec_held > 0 "vector add retired with no store entry counted";
    vec_held := vec_held - 1;
  end;
  if req[r].stored then
    free_store := free_store + 1;
  end;
  if CACHE & req[r].kind != K_SCRUB then
    ctx[c].hot_ok := true;
  end;
  req[r].applied := true;
  if ctx[c].issued < YIELD_OPS then
    ctx[c].issued := ctx[c].issued + 1;
  end;
  fold(l);
end;
end;

ruleset c: ctx_t do
rule "context end"
  ctx[c].state = C_RUN
  & (entry[ctx[c].line].length = 0
     | (ctx[c].strict & ctx[c].issued > 0)
     | (ctx[c].issued = YIELD_OPS & line_waits()))
==>
var l: line_t;
begin
  l := ctx[c].line;
  ctx[c].state := C_ENDING;
  if entry[l].length = 0 then
    ctx[c].reason := END_EMPTY;
  elsif ctx[c].strict & ctx[c].issued > 0 then
    ctx[c].reason := END_STRICT;
  else
    ctx[c].reason := END_YIELD;
  end;
end;
end;

-- ----------------------------------------------------------------------------
-- Other lines: misses, saves, fills, loads, ends and write-backs seen only
-- through the resources they take and give back
-- ----------------------------------------------------------------------------

rule "other line takes a buffer"
  OTHER_LINES & free_bufs > 0
==>
begin
  free_bufs := free_bufs - 1;
  other_bufs := other_bufs + 1;
end;

rule "other line gives back a buffer"
  other_bufs > other_ready
==>
begin
  free_bufs := free_bufs + 1;
  other_bufs := other_bufs - 1;
end;

rule "other line becomes ready"
  other_bufs > other_ready
==>
begin
  other_ready := other_ready + 1;
end;

ruleset c: ctx_t; from_ready: boolean do
rule "other line enters a context"
  ctx[c].state = C_FREE
  & (from_ready ? other_ready > 0 : other_bufs > other_ready)
==>
begin
  if from_ready then other_ready := other_ready - 1; end;
  other_bufs := other_bufs - 1;
  free_bufs := free_bufs + 1;
  ctx[c].state := C_OTHER;
end;
end;

ruleset c: ctx_t do
rule "other line leaves its context"
  ctx[c].state = C_OTHER
==>
begin
  ctx[c].state := C_FREE;
end;
end;

-- Other lines take the lowest free slot, which keeps the state count down
rule "other line writes back"
  OTHER_LINES & free_wp() > 0
==>
var s: wp_t;
begin
  s := pick_wp(false);
  wp[s].busy := true;
  wp[s].other := true;
  undefine wp[s].line;
  wr_cmd[s].out := true;
  wr_cmd[s].other := true;
  undefine wr_cmd[s].line;
  undefine wr_cmd[s].poison;
end;

rule "other line queues an op"
  OTHER_LINES & free_slots > 0
==>
begin
  free_slots := free_slots - 1;
  other_slots := other_slots + 1;
end;

rule "other line issues an op"
  other_slots > 0 & other_running()
==>
begin
  free_slots := free_slots + 1;
  other_slots := other_slots - 1;
end;

ruleset vector: boolean do
rule "other line takes a store entry"
  VECTOR & OTHER_LINES & free_store > 0
  & (!vector | vec_held + other_vec < VEC_MAX)
==>
begin
  free_store := free_store - 1;
  other_store := other_store + 1;
  if vector then other_vec := other_vec + 1; end;
end;
end;

ruleset vector: boolean do
rule "other line frees a store entry"
  other_running() & (vector ? other_vec > 0 : other_store > other_vec)
==>
begin
  free_store := free_store + 1;
  other_store := other_store - 1;
  if vector then other_vec := other_vec - 1; end;
end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "at most one DRAM operation per line"
  forall l: line_t do !(dram[l].rd_out & wr_out(l)) end;

invariant "a line holds at most one write-pending slot"
  forall s: wp_t do forall t: wp_t do
    (s < t & wp[s].busy & wp[t].busy & !wp[s].other & !wp[t].other)
      -> wp[s].line != wp[t].line
  end end;

invariant "write-pending slots and write commands agree"
  forall s: wp_t do
    wp[s].busy = wr_cmd[s].out
    & (wp[s].busy -> (wp[s].other = wr_cmd[s].other
                      & (!wp[s].other -> wp[s].line = wr_cmd[s].line)))
  end;

-- A line with a write pending has no entry, or one that waits in WB_WAIT on
-- that write and reads nothing
invariant "DRAM traffic only for lines the tracker holds"
  forall l: line_t do
    (dram[l].rd_out -> entry[l].state = E_FILL)
    & (wr_out(l) -> (entry[l].state = E_MISS
                     | (entry[l].state = E_WB_WAIT & entry[l].wp = wp_slot(l))))
    & (entry[l].state = E_WB_WAIT -> wr_out(l))
  end;

function end_waits_for_slot(): boolean;
begin
  return exists c: ctx_t do ctx[c].state = C_ENDING & ctx[c].dirty & free_wp() = 0 end;
end;

function idle_waits_for_slots(): boolean;
begin
  return exists l: line_t do entry[l].state = E_IDLE & free_wp() < WP_IDLE end;
end;

cover "a write-back waits for a write-pending slot" end_waits_for_slot(); -- other lines
cover "an IDLE line waits for free write-pending slots" idle_waits_for_slots(); -- other lines

-- Read ids are entry indices (the line here) and write ids are slots
function same_id_out(): boolean;
begin
  return exists l: line_t do exists s: wp_t do
    dram[l].rd_out & wr_cmd[s].out & s = l end end;
end;

cover "a read and a write carry the same id" same_id_out(); -- other lines

-- Every accepted request not yet applied sits in exactly one place
invariant "each request held exactly once"
  forall r: req_t do
    (req[r].busy & !req[r].applied) ->
      (((entry[req[r].line].lone ? entry[req[r].line].lone_id = r : false) ? 1 : 0)
       + (exists i: pos_t do i < entry[req[r].line].length
            & entry[req[r].line].queue[i] = r end ? 1 : 0)) = 1
  end;

invariant "no request queued twice"
  forall l: line_t do forall i: pos_t do forall j: pos_t do
    (i < j & j < entry[l].length) -> entry[l].queue[i] != entry[l].queue[j]
  end end end;

invariant "a working line equals the reference"
  forall c: ctx_t do
    (ctx[c].state = C_RUN | ctx[c].state = C_ENDING) ->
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

invariant "pool and buffer counts"
  free_slots + queued_ops() + other_slots = SLOTS
  & free_bufs + held_bufs() + other_bufs = BUFFERS;

invariant "contexts and running lines agree"
  forall c: ctx_t do
    (ctx[c].state = C_RUN | ctx[c].state = C_ENDING) ->
      (entry[ctx[c].line].state = E_RUN & entry[ctx[c].line].ctx = c)
  end;

liveness "every accepted request is answered and applied"
  forall r: req_t do !req[r].busy end & queued_atomics() = 0;

-- ----------------------------------------------------------------------------
-- Write data store and vector adds
-- ----------------------------------------------------------------------------

function stored_ops(): store_t;
var n: store_t;
begin
  n := 0;
  for r: req_t do
    if req[r].busy & !req[r].applied & req[r].stored then n := n + 1; end;
  end;
  return n;
end;

function vector_ops(): vec_t;
var n: vec_t;
begin
  n := 0;
  for r: req_t do
    if req[r].busy & !req[r].applied & req[r].kind = K_VADD then n := n + 1; end;
  end;
  return n;
end;

invariant "store and vector counts"
  free_store + stored_ops() + other_store = STORE
  & vec_held = vector_ops() & vec_held + other_vec <= VEC_MAX
  & other_vec <= other_store;

invariant "every vector add holds a store entry"
  forall r: req_t do
    (req[r].busy & !req[r].applied & req[r].kind = K_VADD) -> req[r].stored
  end;

function head_at_limit(q: class_t): boolean;
begin
  return intake_n[q] > 0 & intake[q][0].kind = K_VADD & vec_held + other_vec = VEC_MAX;
end;

cover "a vector add held at the limit" exists q: class_t do head_at_limit(q) end; -- vector
cover "a full intake behind a vector add at the limit" exists q: class_t do -- vector
  head_at_limit(q) & intake_n[q] = capacity() end; -- vector
cover "a vector add of line A at the limit behind a queued op of A" -- vector
  exists q: class_t do head_at_limit(q) & intake[q][0].line = 0 end & vec_held > 0; -- vector
cover "the store full with a vector add queued" free_store = 0 & vec_held > 0; -- vector
cover "a vector add held with the store full below the limit" -- vector
  exists q: class_t do head_stalled(q) end & vec_held + other_vec < VEC_MAX; -- vector
cover "a vector add of line A held while A re-reads" -- vector
  exists q: class_t do head_stalled(q) & intake[q][0].line = 0 end -- vector
  & entry[0].state = E_REREAD; -- vector
cover "a vector add of line A held while A leaves its context" -- vector
  exists q: class_t do head_stalled(q) & intake[q][0].line = 0 end -- vector
  & exists c: ctx_t do ctx[c].state = C_ENDING & ctx[c].line = 0 end; -- vector
cover "a vector add queued behind a fill" exists r: req_t do req[r].busy -- vector
  & req[r].kind = K_VADD & !req[r].applied & entry[0].state = E_FILL end; -- vector

invariant "buffers held only by FILL, READY and IDLE lines"
  forall l: line_t do
    entry[l].has_buf ->
      (entry[l].state = E_FILL | entry[l].state = E_READY | entry[l].state = E_IDLE)
  end;

-- ----------------------------------------------------------------------------
-- Retained line cache properties
-- ----------------------------------------------------------------------------

invariant "no entry valid while the cache is disabled"
  !enable -> forall l: line_t do !cache[l].valid end;

-- Every retained codeword is the one DRAM holds, or decodes to the same data
invariant "a retained line holds what DRAM holds"
  forall l: line_t do
    (cache[l].valid & entry[l].state = E_MISS & !dram[l].rd_out & !wr_out(l)
     & !encoded[l].busy) ->
      (dram[l].current & cache[l].data = ghost[l].data
       & cache[l].poison = dram[l].poison)
  end;

-- ----------------------------------------------------------------------------
-- Requester admission limits
-- ----------------------------------------------------------------------------

function is_atomic(r: req_t): boolean;
begin
  return req[r].kind = K_ADD | req[r].kind = K_VADD;
end;

-- Outstanding from admission to response: in an intake, or accepted and not
-- yet answered
function outstanding(s: src_t; c: class_t; by_src: boolean): atoms_t;
var n: atoms_t;
begin
  n := 0;
  for q: class_t do
    for i: place_t do
      if i < intake_n[q] then
        if (by_src ? intake[q][i].src = s : intake[q][i].cls = c) then n := n + 1; end;
      end;
    end;
  end;
  for r: req_t do
    if req[r].busy then
      if is_atomic(r) & !req[r].answered then
        if (by_src ? req[r].src = s : req[r].cls = c) then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

invariant "counts equal the outstanding atomics" -- admit
  forall s: src_t do n_src[s] = outstanding(s, 0, true) end -- admit
  & forall c: class_t do n_cls[c] = outstanding(0, c, false) end; -- admit

invariant "a class holds at most LINES_LIMIT tracker entries" -- admit
  forall c: class_t do lines_of(c) <= LINES_LIMIT end; -- admit

invariant "a class intake holds atomics of its class only" -- admit
  RULE_CLASS_INTAKES -> forall q: class_t do forall i: place_t do -- admit
    i < intake_n[q] -> intake[q][i].cls = q end end; -- admit

-- The oldest atomic of a class that fits the resources never waits behind a
-- head that cannot go, or behind a stall of the other class
function class_free(c: class_t): boolean;
var q: class_t; i: place_t;
begin
  if !oldest(c, q, i) then return false; end;
  return fits(q, i);
end;

function intake_goes(c: class_t): boolean;
var q: class_t;
begin
  q := (RULE_CLASS_INTAKES ? c : 0);
  return intake_n[q] > 0 & fits(q, 0) & !source_out(q);
end;

invariant "a class free to go is not held back by the other class" -- admit
  forall c: class_t do class_free(c) -> intake_goes(c) end; -- admit

cover "both class intakes full" intake_n[0] = INTAKE & intake_n[1] = INTAKE; -- admit, class intakes
cover "a class at its LINES limit" exists c: class_t do lines_of(c) = LINES_LIMIT end; -- admit
cover "a request held while both classes have atomics outstanding" -- admit, held
  held.busy & n_cls[0] > 0 & n_cls[1] > 0; -- admit, held
cover "an atomic of line A refused by LINES" exists q: class_t do intake_n[q] > 0 -- admit, other entries
  & entry[intake[q][0].line].state = E_MISS -- admit, other entries
  & lines_of(intake[q][0].cls) = LINES_LIMIT end; -- admit, other entries
