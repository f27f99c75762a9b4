-- CONSTANTS

const
  NUM_INSTR: 2;    -- instructions the core issues before the run restarts
  NUM_SLOTS: 2;    -- window slots
  NUM_ELEMS: 2;    -- elements per load or store, element e on page e
  RESP_DEPTH: 2;   -- response FIFO towards the core

-- TYPES

type
  Index: 0..NUM_INSTR-1;
  InstrCount: 0..NUM_INSTR;
  Elem: 0..NUM_ELEMS-1;
  ElemCount: 0..NUM_ELEMS;
  Epoch: 0..1;
  RespIndex: 0..RESP_DEPTH-1;
  RespCount: 0..RESP_DEPTH;
  RegValue: 0..2;  -- 0 reset value, 1 loaded an unwritten word, 2 loaded a stored word

  Kind: enum { K_LOAD, K_STORE, K_FP, K_VSET, K_SCALAR };
  CoreState: enum { C_NONE, C_SPEC, C_COMMIT, C_KILLED, C_DONE, C_DEAD };
  Phase: enum { PH_NONE, PH_QUEUE, PH_RUN, PH_FREE, PH_DEAD };
  Outcome: enum { O_NONE, O_TRAP, O_STOP, O_TRIM };
  ElemState: enum { E_IDLE, E_MMU, E_OK, E_FAULT, E_READ, E_DONE, E_BUSERR };
  BufState: enum { SB_NONE, SB_HELD, SB_RELEASED, SB_WAIT_B, SB_DONE };
  RespKind: enum { RK_EARLY, RK_RETIRE, RK_FLAGS };

  Instr: record
    phase: Phase;
    core_commit: boolean;
    committed: boolean;
    done: boolean;
    outcome: Outcome;
    vstart: ElemCount;
    resolved: boolean;
    responded: boolean;
    stop_req: boolean;
    irq_stop: boolean;
    flags_sent: boolean;
    xlate_next: ElemCount;
    xlate_halt: boolean;
    elem: array [Elem] of ElemState;
    epoch: array [Elem] of Epoch;         -- defined from translation to the end of the access
    elem_commit: array [Elem] of boolean;
  end;

  MmuPort: record
    busy: boolean;
    served: boolean;
    owner: Index;
    elem: Elem;
    is_store: boolean;
    pre_shootdown: boolean;
    fault: boolean;
    epoch: Epoch;
  end;

  TlbEntry: record
    valid: boolean;
    epoch: Epoch;
    read_ok: boolean;
    write_ok: boolean;
  end;

  Access: record
    owner: Index;
    elem: Elem;
  end;

  Response: record
    kind: RespKind;
    tag: Index;
    outcome: Outcome;
    vstart: ElemCount;
  end;

-- STATE

var
  -- core
  program: array [Index] of Kind;
  first_only: array [Index] of boolean;
  issued: InstrCount;
  core: array [Index] of CoreState;
  core_flags: array [Index] of boolean;
  irq: boolean;
  irq_used: boolean;
  fence_pending: boolean;
  fence_none: boolean;
  fence_tag: Index;
  fence_used: boolean;

  -- host MMU and shootdown
  host_epoch: Epoch;
  shootdown_pending: boolean;
  shootdown_seen: boolean;
  shootdown_used: boolean;
  mmu: MmuPort;

  -- vector unit
  instr: array [Index] of Instr;
  drop_issue: boolean;
  tlb: array [Elem] of TlbEntry;
  store_buf: array [Elem] of BufState;
  store_epoch: array [Elem] of Epoch;
  resp: array [RespIndex] of Response;
  resp_count: RespCount;
  error_logged: boolean;

  -- AXI and memory
  reads: array [Elem] of Access;
  read_count: ElemCount;
  writes: array [Elem] of Access;
  write_count: ElemCount;
  mem: array [Elem] of boolean;
  reg: array [Elem] of RegValue;

  -- golden sequential state
  golden_mem: array [Elem] of boolean;
  golden_reg: array [Elem] of RegValue;

-- HELPERS

function is_mem(i: Index): boolean;
begin
  return program[i] = K_LOAD | program[i] = K_STORE;
end;

function live(i: Index): boolean;
begin
  return instr[i].phase = PH_QUEUE | instr[i].phase = PH_RUN;
end;

function settled(i: Index): boolean;
begin
  return instr[i].phase = PH_NONE | instr[i].phase = PH_FREE | instr[i].phase = PH_DEAD
         | instr[i].committed | instr[i].resolved;
end;

function older_settled(i: Index): boolean;
begin
  return forall j: Index do j < i -> settled(j) end;
end;

function oldest_uncommitted(i: Index): boolean;
begin
  return instr[i].phase = PH_RUN & !instr[i].committed & !instr[i].resolved & older_settled(i);
end;

function slotted(i: Index): boolean;
begin
  return program[i] != K_VSET & !instr[i].irq_stop;
end;

function slots_used(): InstrCount;
var n: InstrCount;
begin
  n := 0;
  for i: Index do
    if instr[i].phase = PH_RUN & slotted(i) then n := n + 1; end;
  end;
  return n;
end;

function xlate_finished(i: Index): boolean;
begin
  return instr[i].xlate_next = NUM_ELEMS | instr[i].xlate_halt;
end;

function elem_pending(i: Index; s: ElemState): boolean;
begin
  return exists e: Elem do instr[i].elem[e] = s end;
end;

function store_index(): InstrCount;
begin
  for i: Index do
    if program[i] = K_STORE & instr[i].phase != PH_NONE then return i; end;
  end;
  return NUM_INSTR;
end;

function older_store_holds(i: Index; e: Elem): boolean;
var s: InstrCount;
begin
  s := store_index();
  return s < i & (store_buf[e] = SB_HELD | store_buf[e] = SB_RELEASED | store_buf[e] = SB_WAIT_B);
end;

function eventual_mem(e: Elem): boolean;
begin
  return mem[e] | store_buf[e] = SB_RELEASED | store_buf[e] = SB_WAIT_B
         | (store_buf[e] = SB_HELD & store_index() < NUM_INSTR & instr[store_index()].elem_commit[e]);
end;

procedure clear_instr(var x: Instr);
begin
  x.core_commit := false;
  x.committed := false;
  x.done := false;
  x.outcome := O_NONE;
  x.vstart := 0;
  x.resolved := false;
  x.responded := false;
  x.stop_req := false;
  x.irq_stop := false;
  x.flags_sent := false;
  x.xlate_next := 0;
  x.xlate_halt := false;
  for e: Elem do
    x.elem[e] := E_IDLE;
    undefine x.epoch[e];
    x.elem_commit[e] := false;
  end;
end;

procedure push_resp(k: RespKind; t: Index; o: Outcome; v: ElemCount);
begin
  assert resp_count < RESP_DEPTH "response FIFO overflow";
  resp[resp_count].kind := k;
  resp[resp_count].tag := t;
  resp[resp_count].outcome := o;
  resp[resp_count].vstart := v;
  resp_count := resp_count + 1;
end;

procedure pop_resp();
begin
  for q: RespIndex do
    if q + 1 < resp_count then resp[q] := resp[q + 1]; end;
  end;
  resp_count := resp_count - 1;
  undefine resp[resp_count];
end;

procedure pop_read();
begin
  for q: Elem do
    if q + 1 < read_count then reads[q] := reads[q + 1]; end;
  end;
  read_count := read_count - 1;
  undefine reads[read_count];
end;

procedure pop_write();
begin
  for q: Elem do
    if q + 1 < write_count then writes[q] := writes[q + 1]; end;
  end;
  write_count := write_count - 1;
  undefine writes[write_count];
end;

procedure reset_all();
begin
  for i: Index do
    program[i] := K_FP;
    first_only[i] := false;
    core[i] := C_NONE;
    core_flags[i] := false;
    instr[i].phase := PH_NONE;
    clear_instr(instr[i]);
  end;
  issued := 0;
  irq := false;
  irq_used := false;
  fence_pending := false;
  fence_none := false;
  undefine fence_tag;
  fence_used := false;
  host_epoch := 0;
  shootdown_pending := false;
  shootdown_seen := false;
  shootdown_used := false;
  mmu.busy := false;
  mmu.served := false;
  undefine mmu.owner;
  undefine mmu.elem;
  mmu.is_store := false;
  mmu.pre_shootdown := false;
  mmu.fault := false;
  undefine mmu.epoch;
  drop_issue := false;
  for e: Elem do
    tlb[e].valid := false;
    undefine tlb[e].epoch;
    tlb[e].read_ok := false;
    tlb[e].write_ok := false;
    store_buf[e] := SB_NONE;
    undefine store_epoch[e];
    undefine reads[e];
    undefine writes[e];
    mem[e] := false;
    reg[e] := 0;
    golden_mem[e] := false;
    golden_reg[e] := 0;
  end;
  for q: RespIndex do undefine resp[q]; end;
  resp_count := 0;
  error_logged := false;
  read_count := 0;
  write_count := 0;
end;

-- Squash everything younger than the trapping or stopped instruction.
procedure squash_younger(i: Index);
begin
  for j: Index do
    if j > i & live(j) then
      if program[j] = K_STORE then
        for e: Elem do
          assert store_buf[e] = SB_NONE | store_buf[e] = SB_HELD "squashed store had released data";
          store_buf[e] := SB_NONE;
          undefine store_epoch[e];
        end;
      end;
      if program[j] = K_LOAD then
        for e: Elem do reg[e] := 0; end;
      end;
      instr[j].phase := PH_DEAD;
      clear_instr(instr[j]);
    end;
  end;
  drop_issue := true;
end;

-- Translated elements that will never issue are abandoned at the stop point.
procedure abandon_unissued(i: Index);
begin
  for e: Elem do
    if instr[i].elem[e] = E_OK & program[i] = K_LOAD then
      instr[i].elem[e] := E_IDLE;
      undefine instr[i].epoch[e];
    end;
  end;
end;

-- CORE

ruleset k: Kind; ff: boolean do
  rule "core issue"
    issued < NUM_INSTR
    & (ff -> k = K_LOAD)
    & (k = K_LOAD -> !exists j: Index do j < issued & program[j] = K_LOAD end)
    & (k = K_STORE -> !exists j: Index do j < issued & program[j] = K_STORE end)
  ==>
  begin
    program[issued] := k;
    first_only[issued] := ff;
    core[issued] := C_SPEC;
    clear_instr(instr[issued]);
    if drop_issue then
      instr[issued].phase := PH_DEAD;
    else
      instr[issued].phase := PH_QUEUE;
    end;
    issued := issued + 1;
  end;
end;

ruleset t: Index do
  rule "core commit"
    core[t] = C_SPEC & forall j: Index do j < t -> core[j] != C_SPEC end
  ==>
  begin
    core[t] := C_COMMIT;
    switch instr[t].phase
    case PH_QUEUE:
      assert !instr[t].core_commit "second commit of a queued tag";
      instr[t].core_commit := true;
    case PH_DEAD:
    else
      error "commit for a tag the unit does not hold in its queue";
    end;
  end;

  rule "core kill"
    core[t] = C_SPEC
  ==>
  begin
    for j: Index do
      if j >= t & core[j] = C_SPEC then
        core[j] := C_KILLED;
        switch instr[j].phase
        case PH_QUEUE:
          assert !instr[j].core_commit "kill of a committed tag";
          instr[j].phase := PH_DEAD;
          clear_instr(instr[j]);
        case PH_DEAD:
        else
          error "kill for a tag that has left the queue";
        end;
      end;
    end;
  end;
end;

-- One of interrupt, fence and shootdown per run, to bound the state count.
function event_used(): boolean;
begin
  return irq_used | fence_used | shootdown_used;
end;

rule "core raises interrupt"
  !event_used()
==>
begin
  irq := true;
  irq_used := true;
end;

rule "core drops interrupt"
  irq
==>
begin
  irq := false;
end;

rule "core fence request"
  !event_used() & issued > 0
  & forall j: Index do core[j] != C_SPEC end
==>
begin
  fence_used := true;
  fence_pending := true;
  fence_none := true;
  for j: Index do
    if core[j] = C_COMMIT | core[j] = C_DONE then
      fence_none := false;
      fence_tag := j;
    end;
  end;
end;

rule "core takes response"
  resp_count > 0
==>
var t: Index; o: Outcome; v: ElemCount;
begin
  t := resp[0].tag;
  o := resp[0].outcome;
  v := resp[0].vstart;

  switch resp[0].kind
  case RK_EARLY:
    assert program[t] = K_VSET "early result for an instruction that is not a vsetvl";
    assert core[t] = C_COMMIT "early result for a dead or retired tag";

  case RK_FLAGS:
    assert program[t] = K_FP "flags update for a non-FP instruction";
    assert core[t] = C_DONE "flags update ahead of its retirement response";
    assert !core_flags[t] "second flags update";
    assert forall j: Index do (j < t & program[j] = K_FP & core[j] = C_DONE) -> core_flags[j] end
      "flags updates out of program order";
    core_flags[t] := true;

  case RK_RETIRE:
    assert core[t] = C_COMMIT "retirement response for a tag that is not committed";
    assert forall j: Index do j < t -> (core[j] = C_DONE | core[j] = C_KILLED | core[j] = C_DEAD) end
      "retirement responses out of program order";
    core[t] := C_DONE;

    -- response legality
    if o = O_TRIM then
      assert program[t] = K_LOAD & first_only[t] & v > 0 "trim on an instruction that cannot trim";
    end;
    if o = O_TRAP then
      assert is_mem(t) | program[t] = K_SCALAR "trap from an instruction that cannot trap";
      assert (program[t] = K_LOAD & first_only[t]) -> v = 0 "fault-only-first load trapped past element 0";
      assert program[t] = K_SCALAR -> v = 0 "scalar-returning trap with nonzero vstart";
    end;
    if o = O_STOP then
      assert !is_mem(t) -> v = 0 "interrupt stopped a non-memory instruction mid-way";
    end;

    -- golden sequential state
    if program[t] = K_LOAD then
      for e: Elem do
        if (o = O_NONE) | e < v then
          golden_reg[e] := (golden_mem[e] ? 2 : 1);
          assert reg[e] = golden_reg[e] "load element holds the wrong value";
        end;
      end;
    end;
    if program[t] = K_STORE then
      for e: Elem do
        if (o = O_NONE) | e < v then golden_mem[e] := true; end;
      end;
    end;

    if o = O_TRAP | o = O_STOP then
      for j: Index do
        if j > t & (core[j] = C_SPEC | core[j] = C_COMMIT) then core[j] := C_DEAD; end;
      end;
      for e: Elem do
        assert reg[e] = golden_reg[e] "register state after trap differs from elements 0 to vstart-1";
        assert eventual_mem(e) = golden_mem[e] "memory after trap differs from elements 0 to vstart-1";
      end;
      drop_issue := false;
    end;
    if o = O_STOP then
      irq := false;
    end;
    if program[t] = K_FP & o != O_NONE then
      core_flags[t] := true;
    end;
  end;

  pop_resp();
end;

-- HOST MMU

rule "host shootdown"
  !event_used()
==>
begin
  shootdown_used := true;
  shootdown_pending := true;
  host_epoch := 1 - host_epoch;
end;

ruleset f: boolean do
  rule "mmu serves request"
    mmu.busy & !mmu.served
  ==>
  begin
    mmu.served := true;
    mmu.fault := f;
    mmu.epoch := host_epoch;
  end;
end;

-- ISSUE AND DISPATCH

ruleset i: Index do
  rule "dispatch"
    instr[i].phase = PH_QUEUE & instr[i].core_commit
    & (forall j: Index do j < i -> instr[j].phase != PH_QUEUE end)
    & !exists j: Index do instr[j].phase = PH_RUN & program[j] = K_LOAD & first_only[j]
                          & !instr[j].committed & !instr[j].resolved end
    & (program[i] = K_VSET -> resp_count < RESP_DEPTH)
    & (irq | program[i] = K_VSET | slots_used() < NUM_SLOTS)
  ==>
  begin
    if irq & forall j: Index do instr[j].phase = PH_RUN -> settled(j) end then
      -- interrupt taken before the instruction starts
      instr[i].phase := PH_RUN;
      instr[i].irq_stop := true;
      instr[i].outcome := O_STOP;
      instr[i].vstart := 0;
      instr[i].done := true;
    elsif program[i] = K_VSET | slots_used() < NUM_SLOTS then
      instr[i].phase := PH_RUN;
      if program[i] = K_VSET then
        instr[i].done := true;
        push_resp(RK_EARLY, i, O_NONE, 0);
      end;
    end;
  end;
end;

-- TRANSLATION

ruleset i: Index; e: Elem do
  rule "translate element"
    instr[i].phase = PH_RUN & is_mem(i) & !instr[i].stop_req
    & !instr[i].xlate_halt & instr[i].xlate_next = e & instr[i].elem[e] = E_IDLE
    & instr[i].outcome = O_NONE
    & (forall j: Index do (j < i & instr[j].phase = PH_RUN & is_mem(j)) -> xlate_finished(j) end)
    & ((tlb[e].valid & (program[i] = K_STORE -> tlb[e].write_ok) & (program[i] = K_LOAD -> tlb[e].read_ok))
       | !mmu.busy)
  ==>
  var store: boolean;
  begin
    store := program[i] = K_STORE;
    if tlb[e].valid & ((store & tlb[e].write_ok) | (!store & tlb[e].read_ok)) then
      instr[i].elem[e] := E_OK;
      instr[i].epoch[e] := tlb[e].epoch;
      instr[i].xlate_next := e + 1;
      if store then
        assert store_buf[e] = SB_NONE "store buffer entry reused";
        store_buf[e] := SB_HELD;
        store_epoch[e] := tlb[e].epoch;
      end;
    elsif !mmu.busy then
      instr[i].elem[e] := E_MMU;
      mmu.busy := true;
      mmu.served := false;
      mmu.owner := i;
      mmu.elem := e;
      mmu.is_store := store;
      mmu.pre_shootdown := false;
    end;
  end;
end;

rule "mmu response"
  mmu.busy & mmu.served
==>
var i: Index; e: Elem;
begin
  i := mmu.owner;
  e := mmu.elem;

  -- fill only from requests sent after the last shootdown
  if !mmu.fault & !mmu.pre_shootdown then
    tlb[e].valid := true;
    tlb[e].epoch := mmu.epoch;
    if mmu.is_store then tlb[e].write_ok := true; else tlb[e].read_ok := true; end;
  end;

  switch instr[i].phase
  case PH_DEAD:
  case PH_RUN:
    if instr[i].elem[e] != E_MMU then
      error "MMU response for an element that is not waiting";
    end;
    if mmu.fault then
      instr[i].elem[e] := E_FAULT;
      instr[i].xlate_halt := true;
    else
      instr[i].elem[e] := E_OK;
      instr[i].epoch[e] := mmu.epoch;
      instr[i].xlate_next := e + 1;
      if program[i] = K_STORE then
        assert store_buf[e] = SB_NONE "store buffer entry reused";
        store_buf[e] := SB_HELD;
        store_epoch[e] := mmu.epoch;
      end;
    end;
  else
    error "MMU response for an instruction that is not running";
  end;

  mmu.busy := false;
  mmu.served := false;
  undefine mmu.owner;
  undefine mmu.elem;
  mmu.is_store := false;
  mmu.pre_shootdown := false;
  mmu.fault := false;
  undefine mmu.epoch;
end;

-- SHOOTDOWN

rule "shootdown received"
  shootdown_pending & !shootdown_seen
==>
begin
  shootdown_seen := true;
  for e: Elem do
    tlb[e].valid := false;
    undefine tlb[e].epoch;
    tlb[e].read_ok := false;
    tlb[e].write_ok := false;
  end;
  mmu.pre_shootdown := mmu.busy;
end;

function old_access_in_flight(): boolean;
begin
  return mmu.pre_shootdown
    | (exists i: Index do exists e: Elem do
         instr[i].phase = PH_RUN & program[i] = K_LOAD
         & (instr[i].elem[e] = E_OK | instr[i].elem[e] = E_READ)
         & instr[i].epoch[e] != host_epoch end end)
    | (exists e: Elem do
         (store_buf[e] = SB_HELD | store_buf[e] = SB_RELEASED | store_buf[e] = SB_WAIT_B)
         & store_epoch[e] != host_epoch end);
end;

rule "shootdown ack"
  shootdown_seen & !old_access_in_flight()
==>
begin
  assert shootdown_pending "shootdown ack without a request";
  assert forall e: Elem do tlb[e].valid -> tlb[e].epoch = host_epoch end "stale TLB entry at shootdown ack";
  shootdown_pending := false;
  shootdown_seen := false;
end;

-- LOAD ACCESS

ruleset i: Index; e: Elem do
  rule "load read request"
    instr[i].phase = PH_RUN & program[i] = K_LOAD & instr[i].elem[e] = E_OK
    & !instr[i].stop_req & instr[i].outcome = O_NONE
    & (forall d: Elem do d < e -> instr[i].elem[d] != E_OK end)
    & !older_store_holds(i, e)
  ==>
  begin
    assert shootdown_pending | instr[i].epoch[e] = host_epoch "read issued with a stale translation";
    instr[i].elem[e] := E_READ;
    reads[read_count].owner := i;
    reads[read_count].elem := e;
    read_count := read_count + 1;
  end;
end;

ruleset err: boolean do
  rule "read response"
    read_count > 0
  ==>
  var i: Index; e: Elem;
  begin
    i := reads[0].owner;
    e := reads[0].elem;
    switch instr[i].phase
    case PH_DEAD:
    case PH_RUN:
      if instr[i].elem[e] != E_READ then
        error "R beat for an element that has no read outstanding";
      end;
      -- A beat above an element that already failed must not reach the register file.
      if instr[i].resolved | exists d: Elem do d < e & (instr[i].elem[d] = E_BUSERR | instr[i].elem[d] = E_FAULT) end then
        instr[i].elem[e] := E_IDLE;
        undefine instr[i].epoch[e];
      elsif err then
        instr[i].elem[e] := E_BUSERR;
      else
        instr[i].elem[e] := E_DONE;
        reg[e] := (mem[e] ? 2 : 1);
      end;
    else
      error "R beat for an instruction that is not running";
    end;
    pop_read();
  end;
end;

-- STORE ACCESS

ruleset e: Elem do
  rule "store release"
    store_buf[e] = SB_HELD & store_index() < NUM_INSTR & instr[store_index()].elem_commit[e]
  ==>
  begin
    store_buf[e] := SB_RELEASED;
  end;

  rule "store AW and W"
    store_buf[e] = SB_RELEASED
    & (forall d: Elem do d < e -> (store_buf[d] = SB_NONE | store_buf[d] = SB_WAIT_B | store_buf[d] = SB_DONE) end)
  ==>
  var s: InstrCount;
  begin
    s := store_index();
    assert s < NUM_INSTR "store beat without a store";
    assert core[s] != C_SPEC & core[s] != C_KILLED "store beat before the core committed the store";
    assert forall j: Index do j < s -> settled(j) end
      "store beat while an older instruction can still trap";
    assert instr[s].outcome = O_NONE | e < instr[s].vstart "store beat past the trap point";
    assert shootdown_pending | store_epoch[e] = host_epoch "write issued with a stale translation";
    assert !mem[e] "element written twice";
    mem[e] := true;
    store_buf[e] := SB_WAIT_B;
    writes[write_count].owner := s;
    writes[write_count].elem := e;
    write_count := write_count + 1;
  end;
end;

ruleset err: boolean do
  rule "write response"
    write_count > 0
  ==>
  var e: Elem;
  begin
    e := writes[0].elem;
    if store_buf[e] != SB_WAIT_B then
      error "B response for a burst that is not outstanding";
    end;
    if err then error_logged := true; end;
    store_buf[e] := SB_DONE;
    undefine store_epoch[e];
    pop_write();
  end;
end;

-- FUNCTIONAL UNITS

ruleset i: Index; poison: boolean do
  rule "execute scalar or FP"
    instr[i].phase = PH_RUN & !instr[i].done
    & (program[i] = K_FP | program[i] = K_SCALAR)
    & (poison -> program[i] = K_SCALAR)
  ==>
  begin
    instr[i].done := true;
    if poison then
      instr[i].outcome := O_TRAP;
      instr[i].vstart := 0;
    end;
  end;
end;

-- COMMIT

ruleset i: Index do
  rule "stop request"
    irq & oldest_uncommitted(i) & is_mem(i) & !instr[i].stop_req & instr[i].outcome = O_NONE
  ==>
  begin
    instr[i].stop_req := true;
  end;

  rule "commit"
    oldest_uncommitted(i) & instr[i].outcome = O_NONE
  ==>
  var k: ElemCount; bad: boolean;
  begin
    switch program[i]
    case K_FP, K_VSET:
      instr[i].committed := true;

    case K_SCALAR:
      if instr[i].done then instr[i].committed := true; end;

    case K_STORE:
      -- element commit, then trap or stop point
      for e: Elem do
        if instr[i].elem[e] = E_OK & (forall d: Elem do d < e -> instr[i].elem_commit[d] end) then
          instr[i].elem_commit[e] := true;
        end;
      end;
      if forall e: Elem do instr[i].elem_commit[e] end then
        instr[i].committed := true;
        instr[i].done := true;
      else
        for e: Elem do
          if instr[i].elem[e] = E_FAULT & forall d: Elem do d < e -> instr[i].elem_commit[d] end then
            instr[i].outcome := O_TRAP;
            instr[i].vstart := e;
          end;
        end;
        if instr[i].outcome = O_NONE & instr[i].stop_req & !elem_pending(i, E_MMU)
           & forall d: Elem do d < instr[i].xlate_next -> instr[i].elem_commit[d] end then
          instr[i].outcome := O_STOP;
          instr[i].vstart := instr[i].xlate_next;
          instr[i].xlate_halt := true;
        end;
      end;

    case K_LOAD:
      k := NUM_ELEMS;
      bad := false;
      for e: Elem do
        if k = NUM_ELEMS & instr[i].elem[e] != E_DONE then
          k := e;
          bad := instr[i].elem[e] = E_FAULT | instr[i].elem[e] = E_BUSERR;
        end;
      end;
      if k = NUM_ELEMS then
        instr[i].committed := true;
        instr[i].done := true;
      elsif bad & first_only[i] & k > 0 then
        instr[i].outcome := O_TRIM;
        instr[i].vstart := k;
        instr[i].committed := true;
        instr[i].done := true;
        abandon_unissued(i);
      elsif bad then
        instr[i].outcome := O_TRAP;
        instr[i].vstart := k;
      elsif instr[i].stop_req & !elem_pending(i, E_MMU) & !elem_pending(i, E_READ) then
        instr[i].outcome := O_STOP;
        instr[i].vstart := k;
      end;
    end;
  end;

  -- The squash, the undo restore and the dispatch-state restore are one step here.
  rule "trap or stop"
    oldest_uncommitted(i) & (instr[i].outcome = O_TRAP | instr[i].outcome = O_STOP)
  ==>
  begin
    squash_younger(i);
    abandon_unissued(i);
    instr[i].resolved := true;
    instr[i].done := true;
    instr[i].xlate_halt := true;
  end;

  rule "retirement response"
    instr[i].phase = PH_RUN & !instr[i].responded & resp_count < RESP_DEPTH
    & (forall j: Index do j < i -> !live(j) | instr[j].responded end)
    & ((instr[i].committed & (program[i] != K_SCALAR | instr[i].done)) | instr[i].resolved)
  ==>
  begin
    push_resp(RK_RETIRE, i, instr[i].outcome, instr[i].vstart);
    instr[i].responded := true;
  end;

  rule "flags update"
    instr[i].phase = PH_RUN & program[i] = K_FP & instr[i].responded & instr[i].done
    & !instr[i].irq_stop & !instr[i].flags_sent & resp_count < RESP_DEPTH
    & (forall j: Index do (j < i & program[j] = K_FP & instr[j].phase = PH_RUN & !instr[j].irq_stop)
                          -> instr[j].flags_sent end)
  ==>
  begin
    push_resp(RK_FLAGS, i, O_NONE, 0);
    instr[i].flags_sent := true;
  end;

  rule "free slot"
    instr[i].phase = PH_RUN & instr[i].responded & instr[i].done
    & (program[i] = K_FP & !instr[i].irq_stop -> instr[i].flags_sent)
    & !elem_pending(i, E_READ) & !elem_pending(i, E_MMU)
  ==>
  begin
    instr[i].phase := PH_FREE;
    for e: Elem do
      if program[i] != K_STORE then
        instr[i].elem[e] := E_IDLE;
        undefine instr[i].epoch[e];
      end;
    end;
  end;
end;

-- FENCE

function fence_clear(): boolean;
begin
  return fence_none
    | forall j: Index do
        j <= fence_tag ->
          (instr[j].phase = PH_NONE | instr[j].phase = PH_DEAD
           | (instr[j].phase = PH_FREE
              & (program[j] = K_STORE -> forall e: Elem do store_buf[e] = SB_NONE | store_buf[e] = SB_DONE end)))
      end;
end;

rule "fence ack"
  fence_pending & fence_clear()
==>
begin
  assert fence_none | forall j: Index do
    (j <= fence_tag & program[j] = K_STORE & instr[j].phase != PH_DEAD)
      -> forall e: Elem do store_buf[e] != SB_WAIT_B & store_buf[e] != SB_RELEASED end
  end "fence acknowledged with an older write outstanding";
  fence_pending := false;
  fence_none := false;
  undefine fence_tag;
end;

-- RUN END

rule "run complete"
  issued = NUM_INSTR
  & (forall j: Index do core[j] = C_DONE | core[j] = C_KILLED | core[j] = C_DEAD end)
  & (forall j: Index do instr[j].phase != PH_QUEUE & instr[j].phase != PH_RUN end)
  & resp_count = 0 & read_count = 0 & write_count = 0 & !mmu.busy
  & !fence_pending & !shootdown_pending
  & (forall e: Elem do store_buf[e] = SB_NONE | store_buf[e] = SB_DONE end)
==>
begin
  for e: Elem do
    assert mem[e] = golden_mem[e] "memory differs from the sequential result";
    assert reg[e] = golden_reg[e] "register differs from the sequential result";
  end;
  reset_all();
end;

startstate
begin
  reset_all();
end;

-- PROPERTIES

invariant "released store data belongs to a committed element"
  forall e: Elem do
    store_buf[e] = SB_RELEASED -> (store_index() < NUM_INSTR & instr[store_index()].elem_commit[e])
  end;

invariant "fault-only-first load never traps past element 0"
  forall i: Index do
    (program[i] = K_LOAD & first_only[i] & instr[i].outcome = O_TRAP) -> instr[i].vstart = 0
  end;

invariant "scalar-returning instruction is never stopped"
  forall i: Index do program[i] = K_SCALAR -> !instr[i].stop_req end;

liveness "every run can finish"
  issued = 0;

-- REACHABILITY

cover "fault-only-first load trims vl"
  exists i: Index do instr[i].outcome = O_TRIM end;

cover "interrupt taken before dispatch"
  exists i: Index do instr[i].irq_stop end;

cover "store stopped after its first element"
  exists i: Index do program[i] = K_STORE & instr[i].outcome = O_STOP & instr[i].vstart = 1 end;

cover "beat returns for a squashed load"
  read_count > 0 & instr[reads[0].owner].phase = PH_DEAD;

cover "shootdown waits for an uncommitted store element"
  shootdown_seen & exists e: Elem do store_buf[e] = SB_HELD & store_epoch[e] != host_epoch end;

cover "MMU answers a request sent before the shootdown"
  mmu.busy & mmu.served & mmu.pre_shootdown;

cover "fence waits for a B response"
  fence_pending & write_count > 0;

cover "B error logged"
  error_logged;
