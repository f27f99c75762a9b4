-- CONSTANTS

const
  NUM_ELEMS: 4;     -- one element group per memory element
  NUM_GROUPS: 8;    -- va then vb
  NUM_SLOTS: 4;     -- vle va, vadd vb vb, vadd vb va, vse vb
  UNDO_DEPTH: 7;     -- most groups the program can log before the load commits
  WB_DEPTH: 2;
  SQUASH_WAIT: 3;

-- TYPES

type
  Group: 0..NUM_GROUPS-1;
  Elem: 0..NUM_ELEMS-1;
  ElemCount: 0..NUM_ELEMS;
  Slot: 0..NUM_SLOTS-1;
  Bank: 0..1;
  UndoIndex: 0..UNDO_DEPTH-1;
  UndoCount: 0..UNDO_DEPTH;
  WbIndex: 0..WB_DEPTH-1;
  WbCount: 0..WB_DEPTH;
  AluStep: 0..2*NUM_ELEMS;   -- slot 1 groups, then slot 2 groups, then finished
  WaitCount: 0..SQUASH_WAIT;

  Value: enum { V_INIT, V_LOAD, V_ALU1, V_ALU2, V_BAD };
  LoadState: enum { L_IDLE, L_WAIT, L_DATA, L_GRANTED, L_FAULT, L_BUSERR };
  XlateState: enum { X_IDLE, X_OK, X_FAULT };
  CtlState: enum { CTL_RUN, CTL_WAIT, CTL_RESTORE, CTL_END };

  SlotInfo: record
    live: boolean;
    cpl: boolean;
    committed: boolean;
    trapped: boolean;
    stopped: boolean;
    vstart: ElemCount;
    pw: array [Group] of boolean;
    pr: array [Group] of boolean;
  end;

  SlotTable: array [Slot] of SlotInfo;

  WritePort: record
    valid: boolean;
    slot: Slot;
    group: Group;
    value: Value;
    log: boolean;
    restore: boolean;
  end;

  UndoEntry: record
    slot: Slot;
    group: Group;
    old: Value;
  end;

  Capture: record
    valid: boolean;
    slot: Slot;
    group: Group;
    old: Value;
  end;

  AluResult: record
    step: AluStep;
    value: Value;
  end;

-- STATE

var
  undo_limit: UndoCount;                  -- undo entries in use, 2 or 3
  slot: SlotTable;
  reg: array [Group] of Value;
  mem: array [Elem] of Value;
  written: array [Elem] of boolean;
  irq: boolean;
  ctl: CtlState;
  wait: WaitCount;
  trap_slot: Slot;

  -- load unit
  load_elem: array [Elem] of LoadState;
  load_next: ElemCount;
  load_stop: boolean;

  -- ALU unit
  alu_step: AluStep;
  alu_read: boolean;
  alu_read_step: AluStep;
  alu_done: array [Slot] of ElemCount;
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

function alu_slot(s: AluStep): Slot;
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

function bank_of(g: Group): Bank;
begin
  return g % 2;
end;

function older_writes(table: SlotTable; s: Slot; g: Group): boolean;
begin
  return exists t: Slot do t < s & table[t].live & table[t].pw[g] end;
end;

function older_reads(table: SlotTable; s: Slot; g: Group): boolean;
begin
  return exists t: Slot do t < s & table[t].live & table[t].pr[g] end;
end;

function oldest_uncommitted(): Slot;
begin
  for t: Slot do
    if slot[t].live & !slot[t].committed then return t; end;
  end;
  return NUM_SLOTS - 1;
end;

function all_older_committed(s: Slot): boolean;
begin
  return forall t: Slot do t < s -> (slot[t].committed | !slot[t].live) end;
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

-- Sequential program state after elements 0 to vstart-1 of the trapping slot.
function applied(i: Slot; e: Elem): boolean;
begin
  if ctl != CTL_END then return true; end;
  return trap_slot > i | (trap_slot = i & e < slot[i].vstart);
end;

function golden_reg(g: Group): Value;
begin
  if g < NUM_ELEMS then
    return (applied(0, g) ? V_LOAD : V_INIT);
  end;
  if applied(2, g - NUM_ELEMS) then return V_ALU2; end;
  if applied(1, g - NUM_ELEMS) then return V_ALU1; end;
  return V_INIT;
end;

function golden_mem(e: Elem): Value;
begin
  return (applied(3, e) ? V_ALU2 : V_INIT);
end;

procedure clear_pending(s: Slot);
begin
  for g: Group do
    slot[s].pw[g] := false;
    slot[s].pr[g] := false;
  end;
end;

procedure clear_capture(var x: Capture);
begin
  x.valid := false;
  undefine x.slot;
  undefine x.group;
  undefine x.old;
end;

procedure reset_run(depth: UndoCount);
begin
  undo_limit := depth;
  for s: Slot do
    slot[s].live := true;
    slot[s].cpl := false;
    slot[s].committed := false;
    slot[s].trapped := false;
    slot[s].stopped := false;
    slot[s].vstart := 0;
    clear_pending(s);
    alu_done[s] := 0;
  end;
  for e: Elem do
    slot[0].pw[e] := true;
    slot[1].pr[NUM_ELEMS + e] := true;
    slot[1].pw[NUM_ELEMS + e] := true;
    slot[2].pr[e] := true;
    slot[2].pw[NUM_ELEMS + e] := true;
    slot[3].pr[NUM_ELEMS + e] := true;
  end;
  for g: Group do reg[g] := V_INIT; end;
  for e: Elem do
    mem[e] := V_INIT;
    written[e] := false;
    load_elem[e] := L_IDLE;
    store_xlate[e] := X_IDLE;
    undefine store_data[e];
    store_commit[e] := false;
  end;
  irq := false;
  ctl := CTL_RUN;
  wait := 0;
  undefine trap_slot;
  load_next := 0;
  load_stop := false;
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
    undefine port[b].slot;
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

function quiet(): boolean;
begin
  return !port[0].valid & !port[1].valid & undo_reserved = 0 & wb_count = 0 & !alu_read & !store_read
    & (ctl = CTL_END | (ctl = CTL_RUN & forall s: Slot do slot[s].committed end))
    & (forall s: Slot do slot[s].live -> slot[s].cpl end)
    & (forall e: Elem do store_commit[e] -> written[e] end)
    & (slot[3].live -> store_read_next >= (slot[3].trapped | slot[3].stopped ? slot[3].vstart : NUM_ELEMS));
end;

-- CLOCK

-- A miss holds the translation for a cycle, as an MMU walk would.
ruleset beat: boolean; bus_error: boolean; fault: boolean; miss: boolean; raise: boolean do
  rule "cycle"
    !quiet() & (bus_error -> beat) & !(fault & miss)
  ==>
  var
    before: SlotTable;
    u: UndoCount;
    grant_bank: array [Bank] of boolean;
    reservations: UndoCount;
    oldest: Slot;
    k: ElemCount;
    e: Elem;
    g: Group;
    s: Slot;
    sent: boolean;
    squash: boolean;
    squash_slot: Slot;
    next_port: array [Bank] of WritePort;
  begin
    for b: Bank do
      grant_bank[b] := false;
      next_port[b].valid := false;
      undefine next_port[b].slot;
      undefine next_port[b].group;
      undefine next_port[b].value;
      next_port[b].log := false;
      next_port[b].restore := false;
    end;
    reservations := 0;
    before := slot;
    oldest := oldest_uncommitted();
    squash := false;

    -- INTERRUPT
    if raise & ctl = CTL_RUN then irq := true; end;
    if irq & ctl = CTL_RUN then
      if oldest = 0 & slot[0].live & !slot[0].committed then load_stop := true; end;
      if oldest = 3 & slot[3].live & !slot[3].committed then store_stop := true; end;
    end;

    -- OPERAND READS PRESENTED
    if alu_read then
      s := alu_slot(alu_read_step);
      if slot[s].live then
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
      if slot[3].live then
        assert reg[result_group(e)] = V_ALU2 "store read its data before the producer wrote it";
        store_data[e] := reg[result_group(e)];
      end;
      store_read := false;
    end;

    -- UNDO CAPTURE
    for b: Bank do
      if capture[b][1].valid then
        assert undo_count < UNDO_DEPTH "undo log overflow";
        undo[undo_count].slot := capture[b][1].slot;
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
          capture[b][0].slot := port[b].slot;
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
    while ctl = CTL_RESTORE & undo_count > 0 & slot[undo[undo_count - 1].slot].live do
      remove_undo(undo_count - 1);
    end;
    if ctl = CTL_RESTORE & undo_count > 0 then
      g := undo[undo_count - 1].group;
      grant_bank[bank_of(g)] := true;
      next_port[bank_of(g)].valid := true;
      next_port[bank_of(g)].slot := undo[undo_count - 1].slot;
      next_port[bank_of(g)].group := g;
      next_port[bank_of(g)].value := undo[undo_count - 1].old;
      next_port[bank_of(g)].restore := true;
      remove_undo(undo_count - 1);
    end;

    -- LOAD UNIT
    if slot[0].live & !slot[0].cpl then
      -- write-back of the oldest returned beat
      for d: Elem do
        if load_elem[d] = L_DATA & (forall c: Elem do c < d -> load_elem[c] != L_DATA end)
           & !grant_bank[bank_of(d)] then
          grant_bank[bank_of(d)] := true;
          next_port[bank_of(d)].valid := true;
          next_port[bank_of(d)].slot := 0;
          next_port[bank_of(d)].group := d;
          next_port[bank_of(d)].value := V_LOAD;
          next_port[bank_of(d)].log := false;
          slot[0].pw[d] := false;
          load_elem[d] := L_GRANTED;
        end;
      end;

      -- read beat, in order
      if beat then
        for d: Elem do
          if load_elem[d] = L_WAIT & (forall c: Elem do c < d -> load_elem[c] != L_WAIT end) then
            if exists c: Elem do c < d & (load_elem[c] = L_BUSERR | load_elem[c] = L_FAULT) end then
              load_elem[d] := L_IDLE;
            elsif bus_error then
              load_elem[d] := L_BUSERR;
            else
              load_elem[d] := L_DATA;
            end;
          end;
        end;
      end;

      -- translate and issue the read
      if load_next < NUM_ELEMS & !load_stop & !miss
         & (forall c: Elem do load_elem[c] != L_FAULT end) then
        if fault then
          load_elem[load_next] := L_FAULT;
        else
          load_elem[load_next] := L_WAIT;
          load_next := load_next + 1;
        end;
      end;

      -- completion
      k := NUM_ELEMS;
      for d: Elem do
        if k = NUM_ELEMS & load_elem[d] != L_GRANTED then k := d; end;
      end;
      if k = NUM_ELEMS then
        slot[0].cpl := true;
      elsif load_elem[k] = L_FAULT | load_elem[k] = L_BUSERR then
        slot[0].cpl := true;
        slot[0].trapped := true;
        slot[0].vstart := k;
      elsif load_stop & forall c: Elem do load_elem[c] != L_WAIT & load_elem[c] != L_DATA end then
        slot[0].cpl := true;
        slot[0].stopped := true;
        slot[0].vstart := k;
      end;
      if slot[0].cpl then clear_pending(0); end;
    end;

    -- ALU UNIT
    if wb_count > 0 then
      s := alu_slot(wb[0].step);
      g := alu_dst(wb[0].step);
      if !slot[s].live then
        pop_wb();
      elsif !older_writes(before, s, g) & !older_reads(before, s, g) & !grant_bank[bank_of(g)]
            & (s = oldest | before[s].committed | undo_count + undo_reserved + reservations < undo_limit) then
        grant_bank[bank_of(g)] := true;
        next_port[bank_of(g)].valid := true;
        next_port[bank_of(g)].slot := s;
        next_port[bank_of(g)].group := g;
        next_port[bank_of(g)].value := wb[0].value;
        next_port[bank_of(g)].log := s != oldest & !before[s].committed;
        if s != oldest & !before[s].committed then reservations := reservations + 1; end;
        slot[s].pw[g] := false;
        alu_done[s] := alu_done[s] + 1;
        if alu_done[s] = NUM_ELEMS then
          slot[s].cpl := true;
          clear_pending(s);
        end;
        pop_wb();
      end;
    end;
    while alu_step < 2 * NUM_ELEMS & !slot[alu_slot(alu_step)].live do
      alu_step := alu_step + 1;
    end;
    if alu_step < 2 * NUM_ELEMS & !alu_read & wb_count < WB_DEPTH then
      s := alu_slot(alu_step);
      g := alu_src(alu_step);
      if !older_writes(before, s, g) then
        slot[s].pr[g] := false;
        alu_read := true;
        alu_read_step := alu_step;
        alu_step := alu_step + 1;
      end;
    end;

    -- STORE UNIT
    if slot[3].live then
      -- store data read
      if !store_read & store_read_next < NUM_ELEMS
         & (!slot[3].cpl | store_read_next < slot[3].vstart | !(slot[3].trapped | slot[3].stopped)) then
        g := result_group(store_read_next);
        if !older_writes(before, 3, g) then
          slot[3].pr[g] := false;
          store_read := true;
          store_read_next := store_read_next + 1;
        end;
      end;

      -- one beat per cycle, committed elements only
      sent := false;
      for d: Elem do
        if !sent & store_commit[d] & !written[d] & !isundefined(store_data[d])
           & (forall c: Elem do c < d -> written[c] end) then
          assert all_older_committed(3) & store_xlate[d] = X_OK "store beat carries an uncommitted element";
          assert !written[d] "element written twice";
          mem[d] := store_data[d];
          written[d] := true;
          sent := true;
        end;
      end;

      -- address translation follows the load in program order
      if !slot[3].cpl & store_xnext < NUM_ELEMS & !store_stop & !miss
         & (forall c: Elem do store_xlate[c] != X_FAULT end)
         & (!slot[0].live | slot[0].cpl | load_next = NUM_ELEMS) then
        if fault then
          store_xlate[store_xnext] := X_FAULT;
        else
          store_xlate[store_xnext] := X_OK;
          store_xnext := store_xnext + 1;
        end;
      end;

      -- completion
      if !slot[3].cpl then
        if store_xnext = NUM_ELEMS & store_read_next = NUM_ELEMS & !store_read then
          slot[3].cpl := true;
        elsif exists c: Elem do store_xlate[c] = X_FAULT end then
          slot[3].cpl := true;
          slot[3].trapped := true;
          slot[3].vstart := store_xnext;
        elsif store_stop & store_xnext < NUM_ELEMS then
          slot[3].cpl := true;
          slot[3].stopped := true;
          slot[3].vstart := store_xnext;
        end;
        if slot[3].cpl then
          for c: Group do slot[3].pw[c] := false; end;
        end;
      end;
    end;

    -- COMMIT
    if ctl = CTL_RUN then
      for t: Slot do
        if slot[t].live & !slot[t].committed & all_older_committed(t) & !squash then
          -- Translated store elements below the trap point commit before the squash.
          if t = 3 then
            for c: Elem do
              if store_xlate[c] = X_OK & (forall d: Elem do d < c -> store_commit[d] end) then
                store_commit[c] := true;
              end;
            end;
          end;

          if (slot[t].trapped | slot[t].stopped) & slot[t].cpl then
            squash := true;
            squash_slot := t;
          elsif t = 0 then
            if forall c: Elem do load_elem[c] = L_DATA | load_elem[c] = L_GRANTED end then
              slot[0].committed := true;
            end;
          elsif t = 3 then
            if forall c: Elem do store_commit[c] end then slot[3].committed := true; end;
          else
            slot[t].committed := true;
          end;
        end;
      end;

    end;

    -- UNDO FREE
    if ctl = CTL_RUN then
      u := 0;
      while u < undo_count do
        if slot[undo[u].slot].live
           & (slot[undo[u].slot].committed | undo[u].slot = oldest_uncommitted()) then
          remove_undo(u);
        else
          u := u + 1;
        end;
      end;
    end;

    -- SQUASH
    if squash then
      for t: Slot do
        if t > squash_slot then
          slot[t].live := false;
          clear_pending(t);
          if t = 3 then
            for c: Elem do
              assert !written[c] "squashed store had sent data";
              store_commit[c] := false;
            end;
          end;
        end;
      end;
      if alu_read & alu_slot(alu_read_step) > squash_slot then
        alu_read := false;
        undefine alu_read_step;
      end;
      ctl := CTL_WAIT;
      wait := SQUASH_WAIT;
      trap_slot := squash_slot;
    elsif ctl = CTL_WAIT then
      if wait <= 1 then ctl := CTL_RESTORE; wait := 0; else wait := wait - 1; end;
    elsif ctl = CTL_RESTORE & undo_count = 0
          & !next_port[0].restore & !next_port[1].restore & !port[0].restore & !port[1].restore then
      ctl := CTL_END;
      irq := false;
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
  reset_run(undo_limit);
end;

ruleset depth: NUM_ELEMS..UNDO_DEPTH do
  startstate
  begin
    reset_run(depth);
  end;
end;

-- PROPERTIES

invariant "undo log within its depth"
  undo_count + undo_reserved <= undo_limit;

invariant "pending write of a live older slot blocks the reader"
  forall e: Elem do
    (store_read & store_read_next = e + 1) -> !older_writes(slot, 3, result_group(e))
  end;

liveness "every run can finish"
  ctl = CTL_RUN & alu_step = 0 & load_next = 0 & store_xnext = 0;

-- REACHABILITY

cover "restore of more undo entries than one register holds"
  ctl = CTL_RESTORE & undo_count > NUM_ELEMS;

cover "undo capture still in flight after the squash"
  ctl = CTL_WAIT & (capture[0][1].valid | capture[1][1].valid | capture[0][0].valid | capture[1][0].valid);

cover "write-back stalled on a full undo log"
  ctl = CTL_RUN & wb_count > 0 & undo_count + undo_reserved = undo_limit & undo_limit = NUM_ELEMS;

cover "load trap at element 1 with younger writes logged"
  ctl = CTL_RESTORE & trap_slot = 0 & slot[0].trapped & slot[0].vstart = 1 & undo_count > 0;

cover "load stopped after element 0"
  ctl = CTL_END & trap_slot = 0 & slot[0].stopped & slot[0].vstart = 1;

cover "store trap after element 0 was sent"
  ctl = CTL_END & trap_slot = 3 & slot[3].trapped & slot[3].vstart = 1;

cover "store stopped by an interrupt"
  ctl = CTL_END & trap_slot = 3 & slot[3].stopped;
