-- CONSTANTS

const
  NUM_ELEMS: 4;     -- elements of the first load and the store, one group each
  TAIL_ELEMS: 2;    -- elements of the second load
  NUM_GROUPS: 10;   -- va, vb, then the first groups of vc
  NUM_INSNS: 5;     -- vle va, vadd vb vb, vadd vb va, vse vb, vle vc
  WINDOW: 5;        -- most window slots, the whole program
  BUFFER: 2;        -- load data buffer beats
  STORE: 3;         -- program position of the store
  UNDO_DEPTH: 7;    -- most groups the program can log before the load commits
  WB_DEPTH: 2;
  SQUASH_WAIT: 3;

-- TYPES

type
  Group: 0..NUM_GROUPS-1;
  Elem: 0..NUM_ELEMS-1;
  ElemCount: 0..NUM_ELEMS;
  Insn: 0..NUM_INSNS-1;
  Load: 0..1;
  Bank: 0..1;
  SlotCount: 0..WINDOW;
  BufferCount: 0..BUFFER;
  UndoIndex: 0..UNDO_DEPTH-1;
  UndoCount: 0..UNDO_DEPTH;
  WbIndex: 0..WB_DEPTH-1;
  WbCount: 0..WB_DEPTH;
  AluStep: 0..2*NUM_ELEMS;   -- instruction 1 groups, then instruction 2 groups, then finished
  WaitCount: 0..SQUASH_WAIT;

  Value: enum { V_INIT, V_LOAD, V_ALU1, V_ALU2, V_BAD };
  LoadState: enum { L_IDLE, L_WAIT, L_DATA, L_GRANTED, L_FAULT, L_BUSERR };
  XlateState: enum { X_IDLE, X_OK, X_FAULT };
  CtlState: enum { CTL_RUN, CTL_WAIT, CTL_RESTORE, CTL_END };

  InsnInfo: record
    live: boolean;
    entered: boolean;   -- has taken a window slot
    held: boolean;      -- still holds it
    cpl: boolean;
    committed: boolean;
    trapped: boolean;
    stopped: boolean;
    vstart: ElemCount;
    pw: array [Group] of boolean;
    pr: array [Group] of boolean;
  end;

  InsnTable: array [Insn] of InsnInfo;

  WritePort: record
    valid: boolean;
    insn: Insn;
    group: Group;
    value: Value;
    log: boolean;
    restore: boolean;
  end;

  UndoEntry: record
    insn: Insn;
    group: Group;
    old: Value;
  end;

  Capture: record
    valid: boolean;
    insn: Insn;
    group: Group;
    old: Value;
  end;

  AluResult: record
    step: AluStep;
    value: Value;
  end;

-- STATE

var
  undo_limit: UndoCount;
  window: SlotCount;                      -- window slots of this run
  insn: InsnTable;
  reg: array [Group] of Value;
  mem: array [Elem] of Value;
  written: array [Elem] of boolean;
  irq: boolean;
  ctl: CtlState;
  wait: WaitCount;
  trap_insn: Insn;

  -- load units and the load data buffer
  load_elem: array [Load] of array [Elem] of LoadState;
  load_next: array [Load] of ElemCount;
  load_stop: array [Load] of boolean;
  buffer_free: BufferCount;
  stale: BufferCount;                     -- reads of squashed loads still in flight

  -- ALU unit
  alu_step: AluStep;
  alu_read: boolean;
  alu_read_step: AluStep;
  alu_done: array [Insn] of ElemCount;
  wb: array [WbIndex] of AluResult;
  wb_count: WbCount;

  -- store unit and store buffer
  store_xlate: array [Elem] of XlateState;
  store_xnext: ElemCount;
  store_stop: boolean;
  store_read_next: ElemCount;
  store_read: boolean;
  store_data: array [Elem] of Value;      -- defined once the data read has landed
  store_commit: array [Elem] of boolean;

  -- VRF write ports and undo log
  port: array [Bank] of WritePort;
  undo: array [UndoIndex] of UndoEntry;
  undo_count: UndoCount;
  undo_reserved: UndoCount;
  capture: array [Bank] of array [0..1] of Capture;  -- old group returns two cycles after the write

-- HELPERS

function alu_insn(s: AluStep): Insn;
begin
  return (s < NUM_ELEMS ? 1 : 2);
end;

function alu_src(s: AluStep): Group;
begin
  return (s < NUM_ELEMS ? NUM_ELEMS + s : s - NUM_ELEMS);
end;

function result_group(e: Elem): Group;
begin
  return NUM_ELEMS + e;
end;

function alu_dst(s: AluStep): Group;
begin
  return NUM_ELEMS + s % NUM_ELEMS;
end;

function load_insn(l: Load): Insn;
begin
  return (l = 0 ? 0 : NUM_INSNS - 1);
end;

function load_length(l: Load): ElemCount;
begin
  return (l = 0 ? NUM_ELEMS : TAIL_ELEMS);
end;

function load_group(l: Load; e: Elem): Group;
begin
  return (l = 0 ? e : 2 * NUM_ELEMS + e);
end;

function bank_of(g: Group): Bank;
begin
  return g % 2;
end;

function older_writes(table: InsnTable; s: Insn; g: Group): boolean;
begin
  return exists t: Insn do t < s & table[t].live & table[t].pw[g] end;
end;

function older_reads(table: InsnTable; s: Insn; g: Group): boolean;
begin
  return exists t: Insn do t < s & table[t].live & table[t].pr[g] end;
end;

function oldest_uncommitted(): Insn;
begin
  for t: Insn do
    if insn[t].live & !insn[t].committed then return t; end;
  end;
  return NUM_INSNS - 1;
end;

function all_older_committed(s: Insn): boolean;
begin
  return forall t: Insn do t < s -> (insn[t].committed | !insn[t].live) end;
end;

function slots_held(): SlotCount;
var
  n: SlotCount;
begin
  n := 0;
  for t: Insn do
    if insn[t].held then n := n + 1; end;
  end;
  return n;
end;

function queued(t: Insn): boolean;
begin
  return insn[t].live & !insn[t].entered;
end;

function buffer_held(): 0..2*NUM_ELEMS;
var
  n: 0..2*NUM_ELEMS;
begin
  n := 0;
  for l: Load do
    if insn[load_insn(l)].live then
      for d: Elem do
        if load_elem[l][d] = L_WAIT | load_elem[l][d] = L_DATA then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

-- Value the chained reader must see, from the sequential program.
function expected_source(s: AluStep): Value;
begin
  return (s < NUM_ELEMS ? V_INIT : V_LOAD);
end;

function compute(s: AluStep; v: Value): Value;
begin
  if v != expected_source(s) then return V_BAD; end;
  return (s < NUM_ELEMS ? V_ALU1 : V_ALU2);
end;

-- Sequential program state after elements 0 to vstart-1 of the trapping instruction.
function applied(i: Insn; e: Elem): boolean;
begin
  if ctl != CTL_END then return true; end;
  return trap_insn > i | (trap_insn = i & e < insn[i].vstart);
end;

function golden_reg(g: Group): Value;
begin
  if g < NUM_ELEMS then
    return (applied(0, g) ? V_LOAD : V_INIT);
  end;
  if g >= 2 * NUM_ELEMS then
    return (applied(NUM_INSNS - 1, g - 2 * NUM_ELEMS) ? V_LOAD : V_INIT);
  end;
  if applied(2, g - NUM_ELEMS) then return V_ALU2; end;
  if applied(1, g - NUM_ELEMS) then return V_ALU1; end;
  return V_INIT;
end;

function golden_mem(e: Elem): Value;
begin
  return (applied(STORE, e) ? V_ALU2 : V_INIT);
end;

procedure clear_pending(s: Insn);
begin
  for g: Group do
    insn[s].pw[g] := false;
    insn[s].pr[g] := false;
  end;
end;

-- Pending masks are set when an instruction takes its slot. A load that
-- faulted at element 0 in the dispatch queue has nothing left to write.
procedure enter_masks(t: Insn);
begin
  for e: Elem do
    switch t
      case 0: insn[t].pw[e] := !insn[t].cpl;
      case 1:
        insn[t].pr[NUM_ELEMS + e] := true;
        insn[t].pw[NUM_ELEMS + e] := true;
      case 2:
        insn[t].pr[e] := true;
        insn[t].pw[NUM_ELEMS + e] := true;
      case STORE: insn[t].pr[NUM_ELEMS + e] := true;
    else
      if e < TAIL_ELEMS then insn[t].pw[2 * NUM_ELEMS + e] := !insn[t].cpl; end;
    end;
  end;
end;

procedure clear_capture(var x: Capture);
begin
  x.valid := false;
  undefine x.insn;
  undefine x.group;
  undefine x.old;
end;

procedure reset_run(depth: UndoCount; slots: SlotCount);
begin
  undo_limit := depth;
  window := slots;
  for s: Insn do
    insn[s].live := true;
    insn[s].entered := false;
    insn[s].held := false;
    insn[s].cpl := false;
    insn[s].committed := false;
    insn[s].trapped := false;
    insn[s].stopped := false;
    insn[s].vstart := 0;
    clear_pending(s);
    alu_done[s] := 0;
  end;
  for g: Group do reg[g] := V_INIT; end;
  for e: Elem do
    mem[e] := V_INIT;
    written[e] := false;
    store_xlate[e] := X_IDLE;
    undefine store_data[e];
    store_commit[e] := false;
  end;
  -- Elements past the second load's length stay granted, so they never hold it back.
  for l: Load do
    for e: Elem do
      load_elem[l][e] := (e < load_length(l) ? L_IDLE : L_GRANTED);
    end;
    load_next[l] := 0;
    load_stop[l] := false;
  end;
  buffer_free := BUFFER;
  stale := 0;
  irq := false;
  ctl := CTL_RUN;
  wait := 0;
  undefine trap_insn;
  alu_step := 0;
  alu_read := false;
  undefine alu_read_step;
  for w: WbIndex do undefine wb[w]; end;
  wb_count := 0;
  store_xnext := 0;
  store_stop := false;
  store_read_next := 0;
  store_read := false;
  for b: Bank do
    port[b].valid := false;
    undefine port[b].insn;
    undefine port[b].group;
    undefine port[b].value;
    port[b].log := false;
    port[b].restore := false;
  end;
  for u: UndoIndex do undefine undo[u]; end;
  for b: Bank do
    for c: 0..1 do clear_capture(capture[b][c]); end;
  end;
  undo_count := 0;
  undo_reserved := 0;
end;

procedure pop_wb();
begin
  for w: WbIndex do
    if w + 1 < wb_count then wb[w] := wb[w + 1]; end;
  end;
  wb_count := wb_count - 1;
  undefine wb[wb_count];
end;

procedure remove_undo(u: UndoIndex);
begin
  for w: UndoIndex do
    if w >= u & w + 1 < undo_count then undo[w] := undo[w + 1]; end;
  end;
  undo_count := undo_count - 1;
  undefine undo[undo_count];
end;

function reads_outstanding(): boolean;
begin
  return stale > 0 | exists l: Load do exists d: Elem do load_elem[l][d] = L_WAIT end end;
end;

function quiet(): boolean;
begin
  return !port[0].valid & !port[1].valid & undo_reserved = 0 & wb_count = 0 & !alu_read & !store_read
    & !reads_outstanding()
    & (ctl = CTL_END | (ctl = CTL_RUN & forall s: Insn do insn[s].committed end))
    & (forall s: Insn do insn[s].live -> insn[s].cpl end)
    & (forall e: Elem do store_commit[e] -> written[e] end)
    & (insn[STORE].live
       -> store_read_next >= (insn[STORE].trapped | insn[STORE].stopped ? insn[STORE].vstart : NUM_ELEMS));
end;

-- The address pipeline takes the memory instructions in program order.
function address_turn(l: Load): boolean;
begin
  if l = 0 then return true; end;
  return (!insn[0].live | insn[0].cpl | load_next[0] = NUM_ELEMS)
    & (!insn[STORE].live | insn[STORE].cpl | store_xnext = NUM_ELEMS);
end;

function address_busy(): boolean;
begin
  return (insn[0].live & !insn[0].cpl & load_next[0] < NUM_ELEMS)
    | (insn[STORE].live & !insn[STORE].cpl & store_xnext < NUM_ELEMS)
    | (insn[NUM_INSNS - 1].live & !insn[NUM_INSNS - 1].cpl & load_next[1] < TAIL_ELEMS);
end;

function write_wanted(): boolean;
begin
  return wb_count > 0 | exists l: Load do exists d: Elem do load_elem[l][d] = L_DATA end end;
end;

-- CLOCK

-- A miss holds the translation for a cycle, as an MMU walk would. A held
-- write-back stands for a long-running unit or another unit on the write
-- ports. Choices that cannot change the next state are left out.
ruleset beat: boolean; bus_error: boolean; fault: boolean; miss: boolean; raise: boolean; hold: boolean do
  rule "cycle"
    !quiet() & (bus_error -> beat) & !(fault & miss) & (beat -> reads_outstanding())
    & ((fault | miss) -> address_busy()) & (raise -> !irq & ctl = CTL_RUN) & (hold -> write_wanted())
  ==>
  var
    before: InsnTable;
    u: UndoCount;
    grant_bank: array [Bank] of boolean;
    reservations: UndoCount;
    oldest: Insn;
    k: ElemCount;
    e: Elem;
    g: Group;
    s: Insn;
    sent: boolean;
    delivered: boolean;
    translated: boolean;
    squash: boolean;
    squash_insn: Insn;
    entering: boolean;
    next_port: array [Bank] of WritePort;
  begin
    for b: Bank do
      grant_bank[b] := false;
      next_port[b].valid := false;
      undefine next_port[b].insn;
      undefine next_port[b].group;
      undefine next_port[b].value;
      next_port[b].log := false;
      next_port[b].restore := false;
    end;
    reservations := 0;
    before := insn;
    oldest := oldest_uncommitted();
    squash := false;
    translated := false;

    -- INTERRUPT
    -- The oldest uncommitted memory instruction is stopped, in the window or
    -- still in the dispatch queue.
    if raise & ctl = CTL_RUN then irq := true; end;
    if irq & ctl = CTL_RUN & insn[oldest].live & !insn[oldest].committed then
      for l: Load do
        if oldest = load_insn(l) then load_stop[l] := true; end;
      end;
      if oldest = STORE then store_stop := true; end;
    end;

    -- OPERAND READS PRESENTED
    if alu_read then
      s := alu_insn(alu_read_step);
      if insn[s].live then
        g := alu_src(alu_read_step);
        assert reg[g] = expected_source(alu_read_step) "chained reader saw a group before its producer wrote it";
        assert wb_count < WB_DEPTH "write-back queue overrun";
        wb[wb_count].step := alu_read_step;
        wb[wb_count].value := compute(alu_read_step, reg[g]);
        wb_count := wb_count + 1;
      end;
      alu_read := false;
      undefine alu_read_step;
    end;
    if store_read then
      e := store_read_next - 1;
      if insn[STORE].live then
        assert reg[result_group(e)] = V_ALU2 "store read its data before the producer wrote it";
        store_data[e] := reg[result_group(e)];
      end;
      store_read := false;
    end;

    -- UNDO CAPTURE
    for b: Bank do
      if capture[b][1].valid then
        assert undo_count < UNDO_DEPTH "undo log overflow";
        undo[undo_count].insn := capture[b][1].insn;
        undo[undo_count].group := capture[b][1].group;
        undo[undo_count].old := capture[b][1].old;
        undo_count := undo_count + 1;
        undo_reserved := undo_reserved - 1;
      end;
      capture[b][1] := capture[b][0];
      clear_capture(capture[b][0]);
    end;

    -- VRF WRITES PRESENTED
    for b: Bank do
      if port[b].valid then
        if port[b].log then
          capture[b][0].valid := true;
          capture[b][0].insn := port[b].insn;
          capture[b][0].group := port[b].group;
          capture[b][0].old := reg[port[b].group];
        end;
        reg[port[b].group] := port[b].value;
      end;
    end;

    -- UNDO RESTORE
    -- Restore writes own the bank write port, youngest entry first. An entry of a
    -- writer that survived the squash is dropped, because its write was granted
    -- before the writer committed and must stay.
    while ctl = CTL_RESTORE & undo_count > 0 & insn[undo[undo_count - 1].insn].live do
      remove_undo(undo_count - 1);
    end;
    if ctl = CTL_RESTORE & undo_count > 0 then
      g := undo[undo_count - 1].group;
      grant_bank[bank_of(g)] := true;
      next_port[bank_of(g)].valid := true;
      next_port[bank_of(g)].insn := undo[undo_count - 1].insn;
      next_port[bank_of(g)].group := g;
      next_port[bank_of(g)].value := undo[undo_count - 1].old;
      next_port[bank_of(g)].restore := true;
      remove_undo(undo_count - 1);
    end;

    -- READ DATA
    -- One ID, so beats return in request order: the first load, the second,
    -- then reads of squashed loads, which are dropped without buffer space.
    delivered := !beat;
    for l: Load do
      for d: Elem do
        if !delivered & load_elem[l][d] = L_WAIT then
          delivered := true;
          if exists c: Elem do c < d & (load_elem[l][c] = L_BUSERR | load_elem[l][c] = L_FAULT) end then
            load_elem[l][d] := L_IDLE;
            buffer_free := buffer_free + 1;
          elsif bus_error then
            load_elem[l][d] := L_BUSERR;
            buffer_free := buffer_free + 1;
          else
            load_elem[l][d] := L_DATA;
          end;
        end;
      end;
    end;
    if !delivered & stale > 0 then
      stale := stale - 1;
    end;

    -- LOAD UNITS
    for l: Load do
      s := load_insn(l);
      if insn[s].live & !insn[s].cpl then
        -- write-back of the oldest returned beat, only while the load holds a slot
        for d: Elem do
          if !hold & insn[s].held & load_elem[l][d] = L_DATA
             & (forall c: Elem do c < d -> load_elem[l][c] != L_DATA end)
             & !grant_bank[bank_of(load_group(l, d))]
             & (s = oldest | before[s].committed | undo_count + undo_reserved + reservations < undo_limit) then
            g := load_group(l, d);
            grant_bank[bank_of(g)] := true;
            next_port[bank_of(g)].valid := true;
            next_port[bank_of(g)].insn := s;
            next_port[bank_of(g)].group := g;
            next_port[bank_of(g)].value := V_LOAD;
            next_port[bank_of(g)].log := s != oldest & !before[s].committed;
            if s != oldest & !before[s].committed then reservations := reservations + 1; end;
            insn[s].pw[g] := false;
            load_elem[l][d] := L_GRANTED;
            buffer_free := buffer_free + 1;
          end;
        end;

        -- translate and send the read once a buffer beat is reserved, from the
        -- dispatch queue on
        if !translated & address_turn(l) & load_next[l] < load_length(l) & !load_stop[l] & !miss
           & buffer_free > 0 & (forall c: Elem do load_elem[l][c] != L_FAULT end) then
          translated := true;
          if fault then
            load_elem[l][load_next[l]] := L_FAULT;
          else
            load_elem[l][load_next[l]] := L_WAIT;
            load_next[l] := load_next[l] + 1;
            buffer_free := buffer_free - 1;
          end;
        end;

        -- completion
        k := NUM_ELEMS;
        for d: Elem do
          if k = NUM_ELEMS & load_elem[l][d] != L_GRANTED then k := d; end;
        end;
        if k = NUM_ELEMS then
          insn[s].cpl := true;
        elsif load_elem[l][k] = L_FAULT | load_elem[l][k] = L_BUSERR then
          insn[s].cpl := true;
          insn[s].trapped := true;
          insn[s].vstart := k;
        elsif load_stop[l] & forall c: Elem do load_elem[l][c] != L_WAIT & load_elem[l][c] != L_DATA end then
          insn[s].cpl := true;
          insn[s].stopped := true;
          insn[s].vstart := k;
        end;
        if insn[s].cpl then clear_pending(s); end;
      end;
    end;

    -- ALU UNIT
    if wb_count > 0 then
      s := alu_insn(wb[0].step);
      g := alu_dst(wb[0].step);
      if !insn[s].live then
        pop_wb();
      elsif !hold & !older_writes(before, s, g) & !older_reads(before, s, g) & !grant_bank[bank_of(g)]
            & (s = oldest | before[s].committed | undo_count + undo_reserved + reservations < undo_limit) then
        grant_bank[bank_of(g)] := true;
        next_port[bank_of(g)].valid := true;
        next_port[bank_of(g)].insn := s;
        next_port[bank_of(g)].group := g;
        next_port[bank_of(g)].value := wb[0].value;
        next_port[bank_of(g)].log := s != oldest & !before[s].committed;
        if s != oldest & !before[s].committed then reservations := reservations + 1; end;
        insn[s].pw[g] := false;
        alu_done[s] := alu_done[s] + 1;
        if alu_done[s] = NUM_ELEMS then
          insn[s].cpl := true;
          clear_pending(s);
        end;
        pop_wb();
      end;
    end;
    while alu_step < 2 * NUM_ELEMS & !insn[alu_insn(alu_step)].live do
      alu_step := alu_step + 1;
    end;
    if alu_step < 2 * NUM_ELEMS & !alu_read & wb_count < WB_DEPTH & before[alu_insn(alu_step)].held then
      s := alu_insn(alu_step);
      g := alu_src(alu_step);
      if !older_writes(before, s, g) then
        insn[s].pr[g] := false;
        alu_read := true;
        alu_read_step := alu_step;
        alu_step := alu_step + 1;
      end;
    end;

    -- STORE UNIT
    if insn[STORE].live then
      -- store data read, only while the store holds a slot
      if !store_read & store_read_next < NUM_ELEMS & before[STORE].held
         & (!insn[STORE].cpl | store_read_next < insn[STORE].vstart
            | !(insn[STORE].trapped | insn[STORE].stopped)) then
        g := result_group(store_read_next);
        if !older_writes(before, STORE, g) then
          insn[STORE].pr[g] := false;
          store_read := true;
          store_read_next := store_read_next + 1;
        end;
      end;

      -- one beat per cycle, committed elements only
      sent := false;
      for d: Elem do
        if !sent & store_commit[d] & !written[d] & !isundefined(store_data[d])
           & (forall c: Elem do c < d -> written[c] end) then
          assert all_older_committed(STORE) & store_xlate[d] = X_OK "store beat carries an uncommitted element";
          assert !written[d] "element written twice";
          mem[d] := store_data[d];
          written[d] := true;
          sent := true;
        end;
      end;

      -- address translation from the dispatch queue on, behind the first load
      if !translated & !insn[STORE].cpl & store_xnext < NUM_ELEMS & !store_stop & !miss
         & (forall c: Elem do store_xlate[c] != X_FAULT end)
         & (!insn[0].live | insn[0].cpl | load_next[0] = NUM_ELEMS) then
        translated := true;
        if fault then
          store_xlate[store_xnext] := X_FAULT;
        else
          store_xlate[store_xnext] := X_OK;
          store_xnext := store_xnext + 1;
        end;
      end;

      -- completion
      if !insn[STORE].cpl then
        if store_xnext = NUM_ELEMS & store_read_next = NUM_ELEMS & !store_read then
          insn[STORE].cpl := true;
        elsif exists c: Elem do store_xlate[c] = X_FAULT end then
          insn[STORE].cpl := true;
          insn[STORE].trapped := true;
          insn[STORE].vstart := store_xnext;
        elsif store_stop & store_xnext < NUM_ELEMS then
          insn[STORE].cpl := true;
          insn[STORE].stopped := true;
          insn[STORE].vstart := store_xnext;
        end;
        if insn[STORE].cpl then
          for c: Group do insn[STORE].pw[c] := false; end;
        end;
      end;
    end;

    -- COMMIT
    -- In the dispatch queue an arithmetic instruction commits at once. A load
    -- commits once every beat is back, and traps at a fault or stops for an
    -- interrupt once every earlier beat is back; it then stays queued,
    -- trimmed and committed, and writes its elements when it has its slot.
    -- A store waits for its slot.
    if ctl = CTL_RUN then
      for t: Insn do
        if insn[t].live & queued(t) & !insn[t].committed & all_older_committed(t) & !squash then
          for l: Load do
            if t = load_insn(l) then
              k := NUM_ELEMS;
              for d: Elem do
                if k = NUM_ELEMS & load_elem[l][d] != L_DATA & load_elem[l][d] != L_GRANTED then k := d; end;
              end;
              if k = NUM_ELEMS then
                insn[t].committed := true;
              elsif load_elem[l][k] = L_FAULT then
                insn[t].committed := true;
                insn[t].trapped := true;
                insn[t].vstart := k;
                squash := true;
                squash_insn := t;
              elsif load_stop[l] & load_elem[l][k] = L_IDLE
                    & forall c: Elem do load_elem[l][c] != L_WAIT end then
                insn[t].committed := true;
                insn[t].stopped := true;
                insn[t].vstart := k;
                squash := true;
                squash_insn := t;
              end;
            end;
          end;
          if t = 1 | t = 2 then insn[t].committed := true; end;
        end;
      end;
      for t: Insn do
        if insn[t].live & before[t].held & !insn[t].committed & all_older_committed(t) & !squash then
          -- Translated store elements below the trap point commit before the squash.
          if t = STORE then
            for c: Elem do
              if store_xlate[c] = X_OK & (forall d: Elem do d < c -> store_commit[d] end) then
                store_commit[c] := true;
              end;
            end;
          end;

          if (insn[t].trapped | insn[t].stopped) & insn[t].cpl then
            squash := true;
            squash_insn := t;
          elsif t = load_insn(0) then
            if forall c: Elem do load_elem[0][c] = L_DATA | load_elem[0][c] = L_GRANTED end then
              insn[t].committed := true;
            end;
          elsif t = load_insn(1) then
            if forall c: Elem do load_elem[1][c] = L_DATA | load_elem[1][c] = L_GRANTED end then
              insn[t].committed := true;
            end;
          elsif t = STORE then
            if forall c: Elem do store_commit[c] end then insn[t].committed := true; end;
          else
            insn[t].committed := true;
          end;
        end;
      end;
    end;

    -- UNDO FREE
    if ctl = CTL_RUN then
      u := 0;
      while u < undo_count do
        if insn[undo[u].insn].live
           & (insn[undo[u].insn].committed | undo[u].insn = oldest_uncommitted()) then
          remove_undo(u);
        else
          u := u + 1;
        end;
      end;
    end;

    -- SQUASH
    -- Younger instructions leave the window and the dispatch queue, and the
    -- buffer beats of squashed loads are freed at once.
    if squash then
      for t: Insn do
        if t > squash_insn then
          assert !insn[t].committed "committed instruction squashed";
          insn[t].live := false;
          insn[t].held := false;
          clear_pending(t);
          if t = STORE then
            for c: Elem do
              assert !written[c] "squashed store had sent data";
              store_commit[c] := false;
            end;
          end;
          for l: Load do
            if t = load_insn(l) then
              cover "squash frees a returned beat of a queued load"
                !insn[t].entered & exists d: Elem do load_elem[l][d] = L_DATA end;
              for d: Elem do
                if load_elem[l][d] = L_WAIT then
                  stale := stale + 1;
                  buffer_free := buffer_free + 1;
                elsif load_elem[l][d] = L_DATA then
                  buffer_free := buffer_free + 1;
                end;
                if d < load_length(l) then load_elem[l][d] := L_IDLE; end;
              end;
            end;
          end;
        end;
      end;
      if alu_read & alu_insn(alu_read_step) > squash_insn then
        alu_read := false;
        undefine alu_read_step;
      end;
      ctl := CTL_WAIT;
      wait := SQUASH_WAIT;
      trap_insn := squash_insn;
    elsif ctl = CTL_WAIT then
      if wait <= 1 then ctl := CTL_RESTORE; wait := 0; else wait := wait - 1; end;
    elsif ctl = CTL_RESTORE & undo_count = 0
          & !next_port[0].restore & !next_port[1].restore & !port[0].restore & !port[1].restore then
      ctl := CTL_END;
      irq := false;
    end;

    -- SLOT RELEASE
    -- The window is a ring, so slots free from its oldest end once committed
    -- and complete.
    for t: Insn do
      if insn[t].held & insn[t].committed & insn[t].cpl
         & (forall o: Insn do o < t -> !insn[o].held end) then
        insn[t].held := false;
      end;
    end;

    -- WINDOW ENTRY
    -- A load trimmed in the dispatch queue takes its slot after the trap.
    entering := false;
    if (ctl = CTL_RUN | ctl = CTL_END) & !squash then
      for t: Insn do
        if !entering & queued(t) & (forall o: Insn do o < t -> !queued(o) end) then
          entering := true;
          if slots_held() < window then
            insn[t].entered := true;
            insn[t].held := true;
            enter_masks(t);
          end;
        end;
      end;
    end;

    undo_reserved := undo_reserved + reservations;
    port := next_port;
  end;
end;

rule "run complete"
  quiet()
==>
begin
  for g: Group do
    assert reg[g] = golden_reg(g) "register state differs from elements 0 to vstart-1";
  end;
  for e: Elem do
    assert mem[e] = golden_mem(e) "memory differs from elements 0 to vstart-1";
  end;
  assert buffer_free = BUFFER "load buffer space lost at the end of the run";
  reset_run(undo_limit, window);
end;

-- The smallest and largest undo log, each with a window of one slot fewer
-- than the program and with one that holds it all.
ruleset large: boolean; slots: WINDOW-1..WINDOW do
  startstate
  begin
    reset_run((large ? UNDO_DEPTH : NUM_ELEMS), slots);
  end;
end;

-- PROPERTIES

invariant "undo log within its depth"
  undo_count + undo_reserved <= undo_limit;

invariant "pending write of a live older instruction blocks the reader"
  forall e: Elem do
    (store_read & store_read_next = e + 1) -> !older_writes(insn, STORE, result_group(e))
  end;

invariant "window within its slots"
  slots_held() <= window;

invariant "only loads and arithmetic instructions commit in the dispatch queue"
  queued(STORE) -> !insn[STORE].committed;

invariant "no store element commits outside the window"
  forall e: Elem do store_commit[e] -> insn[STORE].entered end;

invariant "load buffer beats match the reservations"
  buffer_free + buffer_held() = BUFFER;

liveness "every run can finish"
  ctl = CTL_RUN & alu_step = 0 & load_next[0] = 0 & store_xnext = 0;

-- REACHABILITY

cover "restore of more undo entries than one register holds"
  ctl = CTL_RESTORE & undo_count > NUM_ELEMS;

cover "undo capture still in flight after the squash"
  ctl = CTL_WAIT & (capture[0][1].valid | capture[1][1].valid | capture[0][0].valid | capture[1][0].valid);

cover "write-back stalled on a full undo log"
  ctl = CTL_RUN & wb_count > 0 & undo_count + undo_reserved = undo_limit & undo_limit = NUM_ELEMS;

cover "load trap at element 1 with younger writes logged"
  ctl = CTL_RESTORE & trap_insn = 0 & insn[0].trapped & insn[0].vstart = 1 & undo_count > 0;

cover "load stopped after element 0"
  ctl = CTL_END & trap_insn = 0 & insn[0].stopped & insn[0].vstart = 1;

cover "store trap after element 0 was sent"
  ctl = CTL_END & trap_insn = STORE & insn[STORE].trapped & insn[STORE].vstart = 1;

cover "store stopped by an interrupt"
  ctl = CTL_END & trap_insn = STORE & insn[STORE].stopped;

cover "load buffer full with a beat of a queued load"
  ctl = CTL_RUN & queued(NUM_INSNS - 1) & buffer_free = 0 & load_elem[1][0] = L_DATA;

cover "squash with run-ahead reads outstanding"
  ctl = CTL_WAIT & stale > 0;

cover "run-ahead reads dropped after the squash"
  ctl = CTL_END & stale > 0;

cover "second load trapped after its queued elements were written"
  ctl = CTL_END & trap_insn = NUM_INSNS - 1 & insn[NUM_INSNS - 1].trapped & insn[NUM_INSNS - 1].vstart = 1;

cover "oldest uncommitted instruction queued behind a window of committed instructions"
  ctl = CTL_RUN & queued(NUM_INSNS - 1) & all_older_committed(NUM_INSNS - 1) & slots_held() = window;

cover "load trapped in the dispatch queue after element 0 returned"
  ctl = CTL_WAIT & trap_insn = NUM_INSNS - 1 & queued(NUM_INSNS - 1) & insn[NUM_INSNS - 1].vstart = 1;

cover "trimmed load writes element 0 after its trap response"
  ctl = CTL_END & trap_insn = NUM_INSNS - 1 & insn[NUM_INSNS - 1].held
  & load_elem[1][0] = L_GRANTED;

cover "interrupt stop asked of a queued load"
  ctl = CTL_RUN & queued(NUM_INSNS - 1) & load_stop[1];

cover "load stopped in the dispatch queue after element 0 returned"
  ctl = CTL_WAIT & trap_insn = NUM_INSNS - 1 & queued(NUM_INSNS - 1) & insn[NUM_INSNS - 1].stopped
  & insn[NUM_INSNS - 1].vstart = 1;
