-- CONSTANTS

const
  NUM_ELEMS: 2;     -- elements of every load and store, one group each
  NUM_POS: 5;       -- vle va, vadd vb vb, vadd vb va, vse vb, vle vc over the stored words
  NUM_INSNS: 10;    -- the program, then its restart after the first trap
  NUM_GROUPS: 6;    -- va, vb, vc
  WINDOW: 4;        -- most window slots
  BUFFER: 2;        -- load data buffer beats
  UNDO_DEPTH: 3;    -- largest undo log
  WB_DEPTH: 2;
  SQUASH_WAIT: 3;

  FIRST_LOAD: 0;
  BUMP: 1;          -- independent of the load, so its writes are logged
  ADD: 2;           -- chained on the load, WAW and WAR on vb
  STORE: 3;
  LAST_LOAD: 4;

-- TYPES

type
  Group: 0..NUM_GROUPS-1;
  Elem: 0..NUM_ELEMS-1;
  ElemCount: 0..NUM_ELEMS;
  Insn: 0..NUM_INSNS-1;
  InsnOrNone: 0..NUM_INSNS;
  Pos: 0..NUM_POS-1;
  Pass: 0..1;
  Bank: 0..1;
  SlotCount: 0..WINDOW;
  BufferCount: 0..BUFFER;
  StaleCount: 0..2*BUFFER;
  UndoIndex: 0..UNDO_DEPTH-1;
  UndoCount: 0..UNDO_DEPTH;
  WbIndex: 0..WB_DEPTH-1;
  WbCount: 0..WB_DEPTH;
  WaitCount: 0..SQUASH_WAIT;

  Value: enum { V_INIT, V_LOAD, V_ONE, V_SUM, V_BAD };
  LoadState: enum { L_IDLE, L_WAIT, L_DATA, L_DONE, L_FAULT, L_BUSERR, L_NONE };
  StoreState: enum { S_IDLE, S_XLATED, S_FAULT, S_COMMIT, S_SENT, S_DONE, S_NONE };
  CtlState: enum { CTL_RUN, CTL_WAIT, CTL_RESTORE, CTL_END };

  InsnInfo: record
    live: boolean;
    entered: boolean;   -- has taken a window slot
    held: boolean;      -- still holds it
    cpl: boolean;
    committed: boolean;
    trapped: boolean;
    stopped: boolean;
    stop_req: boolean;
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
    insn: Insn;
    elem: Elem;
    value: Value;
  end;

  ElemTable: array [Insn] of ElemCount;

-- STATE

var
  window: SlotCount;                      -- window slots of this run
  undo_limit: UndoCount;                  -- undo log entries of this run
  forms: boolean;                         -- last load fault-only-first, store one segment of two fields
  fof_vl: ElemCount;                      -- vl left by a fault-only-first trim
  seg_cut: ElemCount;                     -- fields of segment 0 a segment store cut has committed
  insn: InsnTable;
  pass: Pass;
  reg: array [Group] of Value;
  mem: array [Elem] of Value;             -- words of the store, read back by the last load
  written: array [Elem] of boolean;
  irq: boolean;
  ctl: CtlState;
  wait: WaitCount;
  trap_insn: Insn;

  -- loads and the load data buffer
  load_elem: array [Insn] of array [Elem] of LoadState;
  load_value: array [Insn] of array [Elem] of Value;   -- defined while a beat is read or held
  buffer_free: BufferCount;
  stale: StaleCount;                      -- released or squashed reads still in flight

  -- ALU
  alu_next: ElemTable;                    -- groups read, per instruction
  alu_done: ElemTable;                    -- groups written
  alu_read: boolean;
  alu_read_insn: Insn;
  alu_read_elem: Elem;
  wb: array [WbIndex] of AluResult;
  wb_count: WbCount;

  -- store unit, store-address entries and store buffer
  store_elem: array [Insn] of array [Elem] of StoreState;
  store_read_next: array [Insn] of ElemCount;
  store_data: array [Insn] of array [Elem] of Value;  -- defined from the data read to the W beat
  store_read: boolean;
  store_read_insn: Insn;

  -- VRF write ports and undo log
  port: array [Bank] of WritePort;
  undo: array [UndoIndex] of UndoEntry;
  undo_count: UndoCount;
  undo_reserved: UndoCount;
  capture: array [Bank] of array [0..1] of Capture;  -- old group returns two cycles after the write

-- HELPERS

function pos(i: Insn): Pos;
begin
  return i % NUM_POS;
end;

function is_load(i: Insn): boolean;
begin
  return pos(i) = FIRST_LOAD | pos(i) = LAST_LOAD;
end;

function is_store(i: Insn): boolean;
begin
  return pos(i) = STORE;
end;

function is_fof(i: Insn): boolean;
begin
  return forms & pos(i) = LAST_LOAD;
end;

-- The elements of the segment store are the two fields of segment 0.
function is_seg(i: Insn): boolean;
begin
  return forms & pos(i) = STORE;
end;

-- vstart reported for a cut at element k, a segment index for the segment store
function cut_vstart(i: Insn; k: ElemCount): ElemCount;
begin
  return (is_seg(i) & k < NUM_ELEMS ? 0 : k);
end;

function is_alu(i: Insn): boolean;
begin
  return pos(i) = BUMP | pos(i) = ADD;
end;

function alu_src(i: Insn; e: Elem): Group;
begin
  return (pos(i) = ADD ? e : NUM_ELEMS + e);
end;

-- Value each ALU instruction must read, from the sequential program
function alu_expected(i: Insn): Value;
begin
  return (pos(i) = ADD ? V_LOAD : V_INIT);
end;

function alu_result(i: Insn): Value;
begin
  return (pos(i) = ADD ? V_SUM : V_ONE);
end;

function load_group(i: Insn; e: Elem): Group;
begin
  return (pos(i) = FIRST_LOAD ? e : 2 * NUM_ELEMS + e);
end;

function sum_group(e: Elem): Group;
begin
  return NUM_ELEMS + e;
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

function oldest_uncommitted(): InsnOrNone;
begin
  for t: Insn do
    if insn[t].live & !insn[t].committed then return t; end;
  end;
  return NUM_INSNS;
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

function buffer_held(): 0..NUM_INSNS*NUM_ELEMS;
var
  n: 0..NUM_INSNS*NUM_ELEMS;
begin
  n := 0;
  for t: Insn do
    for e: Elem do
      if load_elem[t][e] = L_WAIT | load_elem[t][e] = L_DATA then n := n + 1; end;
    end;
  end;
  return n;
end;

function store_limit(i: Insn): ElemCount;
begin
  return (insn[i].trapped | insn[i].stopped ? insn[i].vstart : NUM_ELEMS);
end;

function entry_open(x: StoreState): boolean;
begin
  return x = S_XLATED | x = S_COMMIT | x = S_SENT;
end;

-- An older store's open entry on the same word holds the read until its B response.
function store_blocks(i: Insn; e: Elem): boolean;
begin
  return pos(i) = LAST_LOAD
    & exists s: Insn do s < i & is_store(s) & entry_open(store_elem[s][e]) end;
end;

-- Sequential program state after elements 0 to vstart-1 of the last trapping
-- instruction. The restart repeats the program from the first trap, so only a
-- trap of the restart shows in the final state.
function applied(p: Pos; e: Elem): boolean;
begin
  if !(ctl = CTL_END & pass = 1) then return true; end;
  return pos(trap_insn) > p | (pos(trap_insn) = p & e < insn[trap_insn].vstart);
end;

function golden_reg(g: Group): Value;
begin
  if g < NUM_ELEMS then
    return (applied(FIRST_LOAD, g) ? V_LOAD : V_INIT);
  elsif g < 2 * NUM_ELEMS then
    if applied(ADD, g - NUM_ELEMS) then return V_SUM; end;
    return (applied(BUMP, g - NUM_ELEMS) ? V_ONE : V_INIT);
  end;
  return (applied(LAST_LOAD, g - 2 * NUM_ELEMS) & g - 2 * NUM_ELEMS < fof_vl ? V_SUM : V_INIT);
end;

-- A restart from segment 0 leaves the fields that an earlier cut committed.
function golden_mem(e: Elem): Value;
begin
  return (applied(STORE, e) | e < seg_cut ? V_SUM : V_INIT);
end;

-- A load or store of the first pass that trapped or stopped still writes its
-- committed elements.
function trimmed_writing(): boolean;
begin
  return exists o: Insn do
    o < NUM_POS & insn[o].live & (insn[o].trapped | insn[o].stopped) & !insn[o].cpl
  end;
end;

procedure clear_pending(s: Insn);
begin
  for g: Group do
    insn[s].pw[g] := false;
    insn[s].pr[g] := false;
  end;
end;

-- Pending masks are set when an instruction takes its slot, for the elements
-- it still has to write or read.
procedure enter_masks(t: Insn);
begin
  for e: Elem do
    if is_load(t) then
      insn[t].pw[load_group(t, e)] := load_elem[t][e] != L_NONE & load_elem[t][e] != L_DONE;
    elsif is_alu(t) then
      insn[t].pr[alu_src(t, e)] := true;
      insn[t].pw[sum_group(e)] := true;
    else
      insn[t].pr[sum_group(e)] := e >= store_read_next[t] & e < store_limit(t);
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

-- Elements below first were done before the restart.
procedure issue(i: Insn; first: ElemCount);
begin
  insn[i].live := true;
  insn[i].entered := false;
  insn[i].held := false;
  insn[i].cpl := false;
  insn[i].committed := false;
  insn[i].trapped := false;
  insn[i].stopped := false;
  insn[i].stop_req := false;
  insn[i].vstart := first;
  clear_pending(i);
  for e: Elem do
    load_elem[i][e] := (is_load(i) & e >= first ? L_IDLE : L_NONE);
    undefine load_value[i][e];
    store_elem[i][e] := (is_store(i) & e >= first ? S_IDLE : S_NONE);
    undefine store_data[i][e];
  end;
  store_read_next[i] := (is_store(i) ? first : 0);
  alu_next[i] := 0;
  alu_done[i] := 0;
end;

procedure reset_run(slots: SlotCount; depth: UndoCount; with_forms: boolean);
begin
  window := slots;
  undo_limit := depth;
  forms := with_forms;
  fof_vl := NUM_ELEMS;
  seg_cut := 0;
  for s: Insn do
    issue(s, (s < NUM_POS ? 0 : NUM_ELEMS));
    insn[s].live := s < NUM_POS;
  end;
  pass := 0;
  for g: Group do reg[g] := V_INIT; end;
  for e: Elem do
    mem[e] := V_INIT;
    written[e] := false;
  end;
  buffer_free := BUFFER;
  stale := 0;
  irq := false;
  ctl := CTL_RUN;
  wait := 0;
  undefine trap_insn;
  alu_read := false;
  undefine alu_read_insn;
  undefine alu_read_elem;
  for w: WbIndex do undefine wb[w]; end;
  wb_count := 0;
  store_read := false;
  undefine store_read_insn;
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

-- Work past the cut point is released as for a squashed instruction:
-- outstanding reads are counted off as stale, buffer beats are returned and
-- store-address entries are dropped.
procedure release(i: Insn; k: ElemCount);
begin
  for e: Elem do
    if e >= k then
      if load_elem[i][e] = L_WAIT then
        stale := stale + 1;
        buffer_free := buffer_free + 1;
      elsif load_elem[i][e] = L_DATA then
        buffer_free := buffer_free + 1;
      end;
      load_elem[i][e] := L_NONE;
      undefine load_value[i][e];
      assert !(store_elem[i][e] = S_COMMIT | store_elem[i][e] = S_SENT | store_elem[i][e] = S_DONE)
        "committed store element past the cut point";
      store_elem[i][e] := S_NONE;
      undefine store_data[i][e];
      if is_load(i) then insn[i].pw[load_group(i, e)] := false; end;
      if is_store(i) then insn[i].pr[sum_group(e)] := false; end;
    end;
  end;
end;

function reads_outstanding(): boolean;
begin
  return stale > 0 | exists t: Insn do exists e: Elem do load_elem[t][e] = L_WAIT end end;
end;

-- The address pipeline takes memory instructions in program order, one
-- element per cycle. A fault does not stop it, because the requests of
-- later elements may already be out. A stop ends it at the next segment
-- boundary, so the segment store translates the rest of segment 0.
function xlate_insn(): InsnOrNone;
begin
  for t: Insn do
    if insn[t].live & !insn[t].trapped & !insn[t].stopped
       & (!insn[t].stop_req | (is_seg(t) & store_elem[t][0] != S_IDLE))
       & exists e: Elem do load_elem[t][e] = L_IDLE | store_elem[t][e] = S_IDLE end then
      return t;
    end;
  end;
  return NUM_INSNS;
end;

function xlate_elem(t: Insn): Elem;
begin
  for e: Elem do
    if load_elem[t][e] = L_IDLE | store_elem[t][e] = S_IDLE then return e; end;
  end;
  error "no element to translate";
end;

-- A load element translates only when it can send its read at once.
function can_translate(): boolean;
var
  t: InsnOrNone;
begin
  t := xlate_insn();
  if t = NUM_INSNS then return false; end;
  if is_store(t) then return true; end;
  return buffer_free > 0 & !store_blocks(t, xlate_elem(t));
end;

function load_writer(): InsnOrNone;
begin
  for t: Insn do
    if insn[t].live & insn[t].held & is_load(t) then
      for e: Elem do
        if load_elem[t][e] = L_DATA
           & forall c: Elem do c < e -> (load_elem[t][c] = L_DONE | load_elem[t][c] = L_NONE) end then
          return t;
        end;
      end;
    end;
  end;
  return NUM_INSNS;
end;

-- A write can be granted in this cycle from a result or beat that lands in it.
function write_wanted(): boolean;
begin
  return wb_count > 0 | alu_read
    | exists t: Insn do insn[t].live & insn[t].held & is_load(t)
        & exists e: Elem do load_elem[t][e] = L_WAIT | load_elem[t][e] = L_DATA end end;
end;

function quiet(): boolean;
begin
  return !port[0].valid & !port[1].valid & undo_reserved = 0 & undo_count = 0 & wb_count = 0
    & !alu_read & !store_read & !reads_outstanding()
    & ((ctl = CTL_END & pass = 1) | (ctl = CTL_RUN & forall s: Insn do insn[s].live -> insn[s].committed end))
    & (forall s: Insn do insn[s].live -> insn[s].cpl end)
    & (forall s: Insn do forall e: Elem do !entry_open(store_elem[s][e]) end end);
end;

-- CLOCK

-- A miss holds the translation for a cycle, as an MMU walk would. A held
-- write-back stands for a long-running unit or another unit on the write
-- ports. Choices that cannot change the next state are left out.
ruleset beat: boolean; bus_error: boolean; fault: boolean; miss: boolean; raise: boolean; hold: boolean do
  rule "cycle"
    (bus_error -> beat & stale = 0) & !(fault & miss)
    & (raise -> !irq & ctl = CTL_RUN & (pass = 0 | (forms & trimmed_writing())))
    & (beat -> reads_outstanding()) & ((fault | miss) -> can_translate())
    & (raise -> oldest_uncommitted() != NUM_INSNS) & (hold -> write_wanted()) & !quiet()
  ==>
  var
    before: InsnTable;
    ctl_before: CtlState;
    oldest: InsnOrNone;
    grant_bank: array [Bank] of boolean;
    next_port: array [Bank] of WritePort;
    reservations: UndoCount;
    u: UndoCount;
    k: ElemCount;
    e: Elem;
    g: Group;
    s: Insn;
    x: InsnOrNone;
    a: InsnOrNone;
    done: boolean;
    earlier_written: boolean;
    squash: boolean;
    squash_insn: Insn;
    squash_self: boolean;
    entering: boolean;
    load_first: boolean;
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
    ctl_before := ctl;
    oldest := oldest_uncommitted();
    squash := false;
    squash_self := false;
    undefine squash_insn;

    if raise then irq := true; end;

    -- OPERAND READS PRESENTED
    if alu_read then
      a := alu_read_insn;
      if insn[a].live then
        g := alu_src(a, alu_read_elem);
        assert reg[g] = alu_expected(a) "chained reader saw a group before its producer wrote it";
        assert wb_count < WB_DEPTH "write-back queue overrun";
        wb[wb_count].insn := a;
        wb[wb_count].elem := alu_read_elem;
        wb[wb_count].value := (reg[g] = alu_expected(a) ? alu_result(a) : V_BAD);
        wb_count := wb_count + 1;
      end;
      alu_read := false;
      undefine alu_read_insn;
      undefine alu_read_elem;
    end;
    if store_read then
      s := store_read_insn;
      if insn[s].live then
        e := store_read_next[s] - 1;
        assert reg[sum_group(e)] = V_SUM "store read its data before the producer wrote it";
        if store_elem[s][e] != S_NONE then store_data[s][e] := reg[sum_group(e)]; end;
      end;
      store_read := false;
      undefine store_read_insn;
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
    -- Restore writes own the bank write port, youngest entry first. An entry of
    -- a writer that survived the squash is dropped, because its write was
    -- granted before the writer committed and must stay.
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
    -- One ID, so beats return in request order. Reads released at a cut or
    -- squash were sent before every live one and are dropped first, without
    -- buffer space.
    if beat then
      if stale > 0 then
        stale := stale - 1;
      else
        done := false;
        for t: Insn do
          for d: Elem do
            if !done & load_elem[t][d] = L_WAIT then
              done := true;
              if bus_error then
                load_elem[t][d] := L_BUSERR;
                undefine load_value[t][d];
                buffer_free := buffer_free + 1;
              else
                load_elem[t][d] := L_DATA;
              end;
            end;
          end;
        end;
      end;
    end;

    -- B RESPONSE
    -- One cycle after the W beat
    for t: Insn do
      for d: Elem do
        if store_elem[t][d] = S_SENT then store_elem[t][d] := S_DONE; end;
      end;
    end;

    -- VRF WRITE GRANTS
    -- The load unit and the ALU are served oldest instruction first.
    x := load_writer();
    a := NUM_INSNS;
    if wb_count > 0 then
      if !insn[wb[0].insn].live then
        pop_wb();
      else
        a := wb[0].insn;
      end;
    end;
    load_first := x < a;
    for turn: 0..1 do
      if (turn = 0) = load_first & x != NUM_INSNS then
        -- load write-back, only while the load holds a slot
        s := x;
        for d: Elem do
          if load_elem[s][d] = L_DATA
             & forall c: Elem do c < d -> (load_elem[s][c] = L_DONE | load_elem[s][c] = L_NONE) end then
            g := load_group(s, d);
            if !hold & !grant_bank[bank_of(g)] & !older_writes(before, s, g) & !older_reads(before, s, g)
               & (s = oldest | before[s].committed | undo_count + undo_reserved + reservations < undo_limit) then
              grant_bank[bank_of(g)] := true;
              next_port[bank_of(g)].valid := true;
              next_port[bank_of(g)].insn := s;
              next_port[bank_of(g)].group := g;
              next_port[bank_of(g)].value := load_value[s][d];
              next_port[bank_of(g)].log := s != oldest & !before[s].committed;
              if s != oldest & !before[s].committed then reservations := reservations + 1; end;
              insn[s].pw[g] := false;
              load_elem[s][d] := L_DONE;
              undefine load_value[s][d];
              buffer_free := buffer_free + 1;
            end;
          end;
        end;
      elsif (turn = 0) != load_first & a != NUM_INSNS then
        s := a;
        g := sum_group(wb[0].elem);
        if !hold & !grant_bank[bank_of(g)] & !older_writes(before, s, g) & !older_reads(before, s, g)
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
          pop_wb();
        end;
      end;
    end;

    -- ALU OPERAND READ
    -- In program order, only while the instruction holds a slot
    done := false;
    for t: Insn do
      if !done & is_alu(t) & insn[t].live & alu_next[t] < NUM_ELEMS then
        done := true;
        g := alu_src(t, alu_next[t]);
        if !alu_read & wb_count < WB_DEPTH & before[t].held & !older_writes(before, t, g) then
          insn[t].pr[g] := false;
          alu_read := true;
          alu_read_insn := t;
          alu_read_elem := alu_next[t];
          alu_next[t] := alu_next[t] + 1;
        end;
      end;
    end;

    -- STORE DATA READ
    -- In element order, only while the store holds a slot
    done := false;
    for t: Insn do
      if !done & !store_read & is_store(t) & insn[t].live & before[t].held & store_read_next[t] < store_limit(t) then
        done := true;
        g := sum_group(store_read_next[t]);
        if !older_writes(before, t, g) then
          insn[t].pr[g] := false;
          store_read := true;
          store_read_insn := t;
          store_read_next[t] := store_read_next[t] + 1;
        end;
      end;
    end;

    -- W BEAT
    -- One beat per cycle in program and element order, committed elements only
    done := false;
    for t: Insn do
      for d: Elem do
        if !done & store_elem[t][d] = S_COMMIT then
          done := true;
          if !isundefined(store_data[t][d]) then
            assert all_older_committed(t) "store beat carries an uncommitted element";
            assert !written[d] | (is_seg(t) & t >= NUM_POS) "element written twice";
            assert !exists o: Insn do o < t & (store_elem[o][d] = S_XLATED | store_elem[o][d] = S_COMMIT) end
              "store beat overtook an older store to its word";
            cover "restart rewrites a field that the cut segment store sent"
              is_seg(t) & t >= NUM_POS & written[d];
            mem[d] := store_data[t][d];
            written[d] := true;
            store_elem[t][d] := S_SENT;
            undefine store_data[t][d];
          end;
        end;
      end;
    end;

    -- ADDRESS PIPELINE
    -- From the dispatch queue on. A load element sends its read in the cycle it
    -- is translated, once it has a buffer beat and no older store entry covers
    -- its word.
    if !miss & can_translate() then
      s := xlate_insn();
      e := xlate_elem(s);
      if is_load(s) then
        if fault then
          load_elem[s][e] := L_FAULT;
        else
          load_elem[s][e] := L_WAIT;
          load_value[s][e] := (pos(s) = FIRST_LOAD ? V_LOAD : mem[e]);
          buffer_free := buffer_free - 1;
        end;
      else
        store_elem[s][e] := (fault ? S_FAULT : S_XLATED);
      end;
    end;

    -- COMPLETION
    for t: Insn do
      if insn[t].live & !insn[t].cpl then
        if is_load(t) then
          if forall d: Elem do load_elem[t][d] = L_DONE | load_elem[t][d] = L_NONE end then
            insn[t].cpl := true;
          end;
        elsif is_alu(t) then
          if alu_done[t] = NUM_ELEMS then insn[t].cpl := true; end;
        elsif insn[t].committed & store_read_next[t] >= store_limit(t)
              & !(store_read & store_read_insn = t) then
          insn[t].cpl := true;
        end;
        if insn[t].cpl then clear_pending(t); end;
      end;
    end;

    -- COMMIT
    -- Over the window and the dispatch queue in program order. The instruction
    -- at the commit point commits, traps or stops wherever it waits.
    if ctl = CTL_RUN then
      for t: Insn do
        if !squash & insn[t].live & !insn[t].committed & all_older_committed(t) then
          if irq & !is_alu(t) then insn[t].stop_req := true; end;

          if is_alu(t) then
            -- Not started, so the interrupt stops it with vstart unchanged.
            if irq & queued(t) then
              insn[t].stopped := true;
              insn[t].committed := true;
              squash := true;
              squash_insn := t;
              squash_self := true;
            else
              insn[t].committed := true;
            end;

          elsif is_load(t) then
            k := NUM_ELEMS;
            for d: Elem do
              if k = NUM_ELEMS & load_elem[t][d] != L_DATA & load_elem[t][d] != L_DONE
                 & load_elem[t][d] != L_NONE then
                k := d;
              end;
            end;
            -- A load in the window traps or stops once its earlier elements are
            -- written, and one in the dispatch queue once they are in the buffer.
            earlier_written := forall d: Elem do d < k -> (load_elem[t][d] = L_DONE | load_elem[t][d] = L_NONE) end;
            if k = NUM_ELEMS then
              insn[t].committed := true;
            elsif (load_elem[t][k] = L_FAULT | load_elem[t][k] = L_BUSERR) & (earlier_written | !insn[t].entered)
                  & is_fof(t) & k > 0 then
              -- The trim commits the elements below k and releases the rest like a trap.
              cover "fault-only-first load trimmed in the dispatch queue"
                queued(t);
              cover "fault-only-first load trimmed by a bus error"
                load_elem[t][k] = L_BUSERR;
              insn[t].committed := true;
              fof_vl := k;
              release(t, k);
            elsif (load_elem[t][k] = L_FAULT | load_elem[t][k] = L_BUSERR) & (earlier_written | !insn[t].entered) then
              cover "read past the cut point released"
                exists d: Elem do d > k & load_elem[t][d] = L_WAIT end;
              insn[t].trapped := true;
            elsif insn[t].stop_req & (earlier_written | !insn[t].entered)
                  & forall d: Elem do load_elem[t][d] != L_WAIT end then
              insn[t].stopped := true;
            end;
            if insn[t].trapped | insn[t].stopped then
              insn[t].committed := true;
              insn[t].vstart := k;
              release(t, k);
              squash := true;
              squash_insn := t;
            end;

          else
            -- Translated elements commit up to the trap or stop point.
            for d: Elem do
              if store_elem[t][d] = S_XLATED
                 & forall c: Elem do c < d -> !(store_elem[t][c] = S_IDLE | store_elem[t][c] = S_XLATED
                                                 | store_elem[t][c] = S_FAULT) end then
                store_elem[t][d] := S_COMMIT;
              end;
            end;
            k := NUM_ELEMS;
            for d: Elem do
              if k = NUM_ELEMS & (store_elem[t][d] = S_IDLE | store_elem[t][d] = S_XLATED
                                  | store_elem[t][d] = S_FAULT) then
                k := d;
              end;
            end;
            if k = NUM_ELEMS then
              insn[t].committed := true;
            elsif store_elem[t][k] = S_FAULT then
              cover "store-address entry past the cut point dropped"
                exists d: Elem do d > k & store_elem[t][d] = S_XLATED end;
              insn[t].trapped := true;
            elsif insn[t].stop_req & (!is_seg(t) | k = 0) then
              insn[t].stopped := true;
            end;
            if insn[t].trapped | insn[t].stopped then
              insn[t].committed := true;
              insn[t].vstart := k;
              release(t, k);
              squash := true;
              squash_insn := t;
              if is_seg(t) & k > seg_cut then seg_cut := k; end;
              cover "segment store cut after field 0 in the dispatch queue"
                is_seg(t) & k = 1 & queued(t);
            end;
          end;

          if insn[t].committed & queued(t) then
            cover "store element committed in the dispatch queue"
              is_store(t) & exists d: Elem do store_elem[t][d] = S_COMMIT end;
            cover "load trapped in the dispatch queue after element 0 returned"
              is_load(t) & insn[t].trapped & insn[t].vstart = 1;
            cover "store trapped in the dispatch queue after element 0 committed"
              is_store(t) & insn[t].trapped & insn[t].vstart = 1;
            cover "load stopped in the dispatch queue after element 0 returned"
              is_load(t) & insn[t].stopped & insn[t].vstart = 1;
            cover "store stopped in the dispatch queue after element 0 committed"
              is_store(t) & insn[t].stopped & insn[t].vstart = 1;
            cover "queued arithmetic instruction stopped before it starts"
              is_alu(t) & insn[t].stopped;
            cover "trap behind a trimmed instruction in the dispatch queue"
              (insn[t].trapped | insn[t].stopped) & pass = 1
              & exists o: Insn do o < NUM_POS & queued(o) & (before[o].trapped | before[o].stopped) end;
          end;
          cover "interrupt while a trimmed instruction writes its committed elements"
            insn[t].stopped & pass = 1 & trimmed_writing();
        end;
      end;
    end;

    -- UNDO FREE
    -- Nothing is freed in a squash cycle. The trapping instruction commits
    -- with its trap, so the next one looks like the oldest uncommitted
    -- instruction although its entries must still be restored.
    if ctl = CTL_RUN & !squash then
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
    -- Only younger instructions leave the window and the dispatch queue. An
    -- instruction stopped before it starts leaves with them.
    if squash then
      for t: Insn do
        if insn[t].live & (t > squash_insn | (squash_self & t = squash_insn)) then
          assert t = squash_insn | !insn[t].committed "committed instruction squashed";
          cover "squash frees a returned beat of a queued load"
            queued(t) & exists d: Elem do load_elem[t][d] = L_DATA end;
          for d: Elem do
            assert !(store_elem[t][d] = S_COMMIT | store_elem[t][d] = S_SENT | store_elem[t][d] = S_DONE)
              "squashed store had committed data";
          end;
          release(t, 0);
          insn[t].live := false;
          insn[t].held := false;
          clear_pending(t);
        end;
      end;
      if alu_read then
        if !insn[alu_read_insn].live then
          alu_read := false;
          undefine alu_read_insn;
          undefine alu_read_elem;
        end;
      end;
      if store_read then
        if !insn[store_read_insn].live then
          store_read := false;
          undefine store_read_insn;
        end;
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
    -- An instruction trimmed in the dispatch queue takes its slot after the trap.
    entering := false;
    if (ctl = CTL_RUN | ctl = CTL_END) & !squash then
      for t: Insn do
        if !entering & queued(t) then
          entering := true;
          if slots_held() < window then
            insn[t].entered := true;
            insn[t].held := true;
            enter_masks(t);
          end;
        end;
      end;
    end;

    -- RESTART
    -- After the first trap response the core sends the program again from the
    -- trapping instruction, which starts at its vstart.
    if ctl_before = CTL_END & pass = 0 then
      pass := 1;
      ctl := CTL_RUN;
      for p: Pos do
        if p >= pos(trap_insn) then
          issue(NUM_POS + p, (p = pos(trap_insn) ? cut_vstart(trap_insn, insn[trap_insn].vstart) : 0));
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
  assert buffer_free = BUFFER & stale = 0 "load buffer space lost at the end of the run";
  reset_run(window, undo_limit, forms);
end;

-- A window of two keeps the chained add, the store and the last load in the
-- dispatch queue, and an undo log of one entry stalls the independent add.
-- It runs with the plain program and with the fault-only-first load and the
-- segment store. A window of four lets the store hold its slot and read its
-- data before the first load commits, which needs room for three logged
-- groups.
ruleset run: 0..2 do
  startstate
  begin
    reset_run((run = 2 ? WINDOW : WINDOW / 2), (run = 2 ? UNDO_DEPTH : 1), run = 0);
  end;
end;

-- PROPERTIES

invariant "undo log within its depth"
  undo_count + undo_reserved <= undo_limit;

invariant "window within its slots"
  slots_held() <= window;

invariant "load buffer beats match the reservations"
  buffer_free + buffer_held() = BUFFER;

invariant "store elements commit only at the commit point"
  forall t: Insn do forall e: Elem do
    (store_elem[t][e] = S_COMMIT | store_elem[t][e] = S_SENT | store_elem[t][e] = S_DONE)
    -> all_older_committed(t)
  end end;

invariant "nothing held past the cut point"
  forall t: Insn do forall e: Elem do
    (insn[t].live & (insn[t].trapped | insn[t].stopped) & e >= insn[t].vstart)
    -> (load_elem[t][e] = L_NONE & store_elem[t][e] = S_NONE)
  end end;

invariant "committed instructions form a prefix"
  forall t: Insn do forall o: Insn do
    (o < t & insn[t].live & insn[t].committed & insn[o].live) -> insn[o].committed
  end end;

liveness "every run can finish"
  ctl = CTL_RUN & pass = 0 & alu_next[BUMP] = 0 & load_elem[FIRST_LOAD][0] = L_IDLE & store_elem[STORE][0] = S_IDLE;

-- REACHABILITY

cover "restore of every undo entry"
  ctl = CTL_RESTORE & undo_count = undo_limit;

cover "undo capture still in flight after the squash"
  ctl = CTL_WAIT & (capture[0][1].valid | capture[1][1].valid | capture[0][0].valid | capture[1][0].valid);

cover "write-back stalled on a full undo log"
  ctl = CTL_RUN & wb_count > 0 & undo_count + undo_reserved = undo_limit;

cover "squash with run-ahead reads outstanding"
  ctl = CTL_WAIT & stale > 0;

cover "stale reads still in flight after the restart"
  pass = 1 & ctl = CTL_RUN & stale > 0;

cover "oldest uncommitted instruction queued behind a window of committed instructions"
  ctl = CTL_RUN & exists t: Insn do queued(t) & !insn[t].committed & all_older_committed(t) end
  & slots_held() = window;

cover "uncommitted store element with its data read"
  exists t: Insn do exists e: Elem do
    store_elem[t][e] = S_XLATED & !isundefined(store_data[t][e])
  end end;

cover "trimmed store sends element 0 after its trap response"
  ctl != CTL_WAIT & ctl != CTL_RESTORE & insn[STORE].trapped & store_elem[STORE][0] = S_SENT;

cover "trimmed load writes element 0 after its trap response"
  pass = 1 & insn[LAST_LOAD].live & insn[LAST_LOAD].trapped & load_elem[LAST_LOAD][0] = L_DONE
  & insn[NUM_POS + LAST_LOAD].live;

cover "read of the restart waits for the trimmed store"
  pass = 1 & insn[STORE].live & insn[STORE].trapped & entry_open(store_elem[STORE][0])
  & insn[NUM_POS + LAST_LOAD].live & load_elem[NUM_POS + LAST_LOAD][0] = L_IDLE;

cover "restarted add reads a group of the trimmed load"
  pass = 1 & insn[NUM_POS + ADD].live & insn[FIRST_LOAD].trapped & insn[FIRST_LOAD].vstart = 1
  & alu_read & alu_read_insn = NUM_POS + ADD & alu_read_elem = 0;
