-- Matera-VPU memory path, cycle by cycle: pre-pass, commit pointer, data phase over AXI

const
  INSTRUCTIONS: 3;
  ELEMENTS: 2;
  TLB_DEPTH: 2;
  WRITE_DEPTH: 2;
  INTERRUPTS: 1;

  -- Decisions, each set false in a variant that must fail
  MOVE_REPORTED_AHEAD: true;
  REPORT_HELD_AT_KILL: true;
  FIRST_MOVE_HELD_IN_FLUSH: true;
  STORE_WAITS_FOR_UNSENT_LOADS: true;

type
  index_t: 0..INSTRUCTIONS - 1;
  index_ref_t: 0..INSTRUCTIONS;
  element_t: 0..ELEMENTS - 1;
  element_count_t: 0..ELEMENTS;
  value_t: 0..INSTRUCTIONS;
  tlb_index_t: 0..TLB_DEPTH - 1;
  tlb_count_t: 0..TLB_DEPTH;
  write_index_t: 0..WRITE_DEPTH - 1;
  write_count_t: 0..WRITE_DEPTH;
  interrupt_count_t: 0..INTERRUPTS;
  pick_t: 0..INSTRUCTIONS * ELEMENTS;

  kind_t: enum { LOAD, STORE, ALU };
  prepass_t: enum { PP_RUNNING, PP_CLEAR, PP_FAULT };
  -- load: read requested, data back, register written
  -- store: burst sent, write response back
  phase_t: enum { E_IDLE, E_SENT, E_DATA, E_DONE };
  answer_t: enum { NO_ANSWER, RETIRED, TRAPPED, FLUSHED };
  tlb_answer_t: enum { TLB_NONE, TLB_OK, TLB_FAULT };

  instruction_t: record
    kind: kind_t;
    live: boolean;
    answer: answer_t;
    prepass: prepass_t;
    requested: element_count_t;
    cleared: element_count_t;
    element: array[element_t] of phase_t;
    data: array[element_t] of value_t;
    reported: boolean;
    moved_late: boolean;
    moved_q: boolean;
    complete: boolean;
  end;

  tlb_request_t: record
    index: index_t;
    flushed: boolean;
  end;

  write_t: record
    index: index_t;
    element: element_t;
  end;

  state_t: record
    insn: array[index_t] of instruction_t;
    tlb: array[tlb_index_t] of tlb_request_t;
    tlb_count: tlb_count_t;
    writes: array[write_index_t] of write_t;
    write_count: write_count_t;
    memory: array[element_t] of value_t;
    kill_q: boolean;
    killing: boolean;
    core_owes_kill: boolean;
    core_trapped: boolean;
    interrupts: interrupt_count_t;
  end;

var
  s: state_t;

-- Registered state of the cycle, read by every unit

function is_mem(var q: state_t; i: index_t): boolean;
begin
  return q.insn[i].kind != ALU;
end;

function pointer(var q: state_t): index_ref_t;
var
  result: index_ref_t;
begin
  result := INSTRUCTIONS;
  for i: index_t do
    if result = INSTRUCTIONS & q.insn[i].live & is_mem(q, i)
       & q.insn[i].prepass != PP_CLEAR then
      result := i;
    end;
  end;
  return result;
end;

function pointer_committed(var q: state_t; p: index_ref_t): boolean;
begin
  return p != INSTRUCTIONS & (q.insn[p].moved_q | q.insn[p].prepass = PP_FAULT);
end;

function older_clear(var q: state_t; i: index_t): boolean;
begin
  return forall j: index_t do
    !(j < i & q.insn[j].live & is_mem(q, j) & q.insn[j].prepass != PP_CLEAR)
  end;
end;

function committed(var q: state_t; i: index_t): boolean;
begin
  if !q.insn[i].live | !older_clear(q, i) then
    return false;
  end;
  if !is_mem(q, i) | q.insn[i].prepass = PP_CLEAR then
    return true;
  end;
  return pointer_committed(q, i);
end;

-- Elements an instruction will move: all, or those below its fault
function limit(var q: state_t; i: index_t): element_count_t;
begin
  if q.insn[i].prepass = PP_FAULT then
    return q.insn[i].cleared;
  end;
  return ELEMENTS;
end;

-- A load or store has moved from its first bus request
function moved_any(var q: state_t; i: index_t): boolean;
begin
  if q.insn[i].kind != ALU then
    return exists e: element_t do q.insn[i].element[e] != E_IDLE end;
  end;
  return q.insn[i].complete;
end;

-- May start data movement: committed, or the pointer on a cleared page
function may_move(var q: state_t; i: index_t; e: element_t): boolean;
begin
  return q.insn[i].live & e < q.insn[i].cleared
    & (committed(q, i) | pointer(q) = i);
end;

-- Value a load must see: the youngest older store that writes the element
function expected(var q: state_t; i: index_t; e: element_t): value_t;
var
  value: value_t;
begin
  value := 0;
  for j: index_t do
    if j < i & q.insn[j].kind = STORE & q.insn[j].live & e < limit(q, j) then
      value := j + 1;
    end;
  end;
  return value;
end;

function store_writes_done(var q: state_t; j: index_t): boolean;
begin
  return forall e: element_t do
    e >= limit(q, j) | q.insn[j].element[e] = E_DONE
  end;
end;

function load_data_done(var q: state_t; j: index_t): boolean;
begin
  return forall e: element_t do
    e >= limit(q, j) | q.insn[j].element[e] = E_DATA | q.insn[j].element[e] = E_DONE
  end;
end;

function load_reads_out(var q: state_t; j: index_t): boolean;
begin
  return exists e: element_t do q.insn[j].element[e] = E_SENT end;
end;

-- Ordering by address range: every memory instruction covers both elements
function read_allowed(var q: state_t; i: index_t): boolean;
begin
  return forall j: index_t do
    !(j < i & q.insn[j].kind = STORE & q.insn[j].live & !store_writes_done(q, j))
  end;
end;

function write_allowed(var q: state_t; i: index_t): boolean;
begin
  return forall j: index_t do
    !(j < i & q.insn[j].kind = LOAD & q.insn[j].live
      & (STORE_WAITS_FOR_UNSENT_LOADS & !load_data_done(q, j)
         | !STORE_WAITS_FOR_UNSENT_LOADS & load_reads_out(q, j)))
  end;
end;

function data_finished(var q: state_t; i: index_t): boolean;
begin
  if q.insn[i].kind = LOAD then
    return forall e: element_t do e >= limit(q, i) | q.insn[i].element[e] = E_DONE end;
  end;
  if q.insn[i].kind = STORE then
    return store_writes_done(q, i);
  end;
  return q.insn[i].complete;
end;

function next_answer(var q: state_t): index_ref_t;
var
  result: index_ref_t;
begin
  result := INSTRUCTIONS;
  for i: index_t do
    if result = INSTRUCTIONS & q.insn[i].live & q.insn[i].answer = NO_ANSWER then
      result := i;
    end;
  end;
  return result;
end;

function response_ready(var q: state_t): boolean;
var
  i: index_ref_t;
begin
  i := next_answer(q);
  if i = INSTRUCTIONS then
    return false;
  end;
  if !committed(q, i) then
    return false;
  end;
  if is_mem(q, i) then
    return q.insn[i].prepass != PP_RUNNING;
  end;
  return q.insn[i].complete;
end;

function orphan_reads(var q: state_t): boolean;
begin
  return exists i: index_t do
    !q.insn[i].live & q.insn[i].kind = LOAD & load_reads_out(q, i)
  end;
end;

-- Requests whose answer will be dropped: flushed, or behind a fault
function dropped_tlb(var q: state_t): boolean;
begin
  return exists k: tlb_index_t do
    k < q.tlb_count & (q.tlb[k].flushed | q.insn[q.tlb[k].index].prepass != PP_RUNNING)
  end;
end;

function quiet(var q: state_t): boolean;
begin
  return !q.kill_q & !q.killing & !q.core_owes_kill & q.tlb_count = 0 & q.write_count = 0
    & !orphan_reads(q)
    & forall i: index_t do
        !q.insn[i].live | (q.insn[i].answer != NO_ANSWER & data_finished(q, i))
      end;
end;

procedure load_program(var q: state_t; a: kind_t; b: kind_t; c: kind_t);
begin
  undefine q;
  q.insn[0].kind := a;
  q.insn[1].kind := b;
  q.insn[2].kind := c;
  for i: index_t do
    q.insn[i].live := true;
    q.insn[i].answer := NO_ANSWER;
    q.insn[i].reported := false;
    q.insn[i].moved_late := false;
    q.insn[i].moved_q := false;
    q.insn[i].complete := false;
    if q.insn[i].kind != ALU then
      q.insn[i].prepass := PP_RUNNING;
      q.insn[i].requested := 0;
      q.insn[i].cleared := 0;
      for e: element_t do
        q.insn[i].element[e] := E_IDLE;
      end;
    end;
  end;
  q.tlb_count := 0;
  q.write_count := 0;
  for e: element_t do
    q.memory[e] := 0;
  end;
  q.kill_q := false;
  q.killing := false;
  q.core_owes_kill := false;
  q.core_trapped := false;
  q.interrupts := 0;
end;

-- lsu_data reports a first move from a register, so mvu_seq counts it a
-- cycle late. The move itself waits for the cycle after its report.
function first_move_ready(var q: state_t; i: index_t): boolean;
begin
  return moved_any(q, i) | q.insn[i].reported | !MOVE_REPORTED_AHEAD;
end;

function report_allowed(var q: state_t; kill: boolean): boolean;
begin
  return (!REPORT_HELD_AT_KILL | !kill) & (!FIRST_MOVE_HELD_IN_FLUSH | !q.kill_q);
end;

procedure note_move(var n: state_t; var q: state_t; i: index_t);
begin
  if !moved_any(q, i) & !q.insn[i].reported then
    n.insn[i].moved_late := true;
  end;
end;

procedure report_move(var n: state_t; i: index_t);
begin
  n.insn[i].reported := true;
  n.insn[i].moved_late := true;
end;

-- One clock cycle. Inputs: kill_i, resp_ready_i, a TLB response, one R burst
-- from any outstanding read, one B response.

ruleset kill: boolean; ready: boolean; tlb_answer: tlb_answer_t;
        read_pick: pick_t; write_back: boolean do
  rule "cycle"
    (!kill | (!s.kill_q & !s.killing & (s.core_owes_kill | s.interrupts < INTERRUPTS)))
    & (!ready | response_ready(s))
    & (tlb_answer = TLB_NONE | s.tlb_count > 0)
    & (read_pick = INSTRUCTIONS * ELEMENTS
       | (s.insn[read_pick / ELEMENTS].kind = LOAD
          & s.insn[read_pick / ELEMENTS].element[read_pick % ELEMENTS] = E_SENT))
    & (!write_back | s.write_count > 0)
    & !quiet(s)
  ==>
  var
    q: state_t;
    n: state_t;
    p: index_ref_t;
    flush: array[index_t] of boolean;
    i: index_t;
    e: element_t;
    done: boolean;
    head: tlb_request_t;
    write: write_t;
  begin
    q := s;
    n := s;
    p := pointer(q);

    -- Flush in the cycle after kill_i, from registered state
    for j: index_t do
      flush[j] := false;
      if q.kill_q & p != INSTRUCTIONS & q.insn[j].live then
        flush[j] := j > p | (j = p & !pointer_committed(q, p));
      end;
      if flush[j] then
        assert !committed(q, j) "kill flushed a committed instruction";
        assert !moved_any(q, j) "kill flushed an instruction that moved data";
        n.insn[j].live := false;
        n.insn[j].answer := FLUSHED;
      end;
    end;
    -- seq: moved reports land one cycle on, never for a slot the flush of
    -- their cycle removes or for a gone slot
    for j: index_t do
      if q.insn[j].moved_late then
        assert q.insn[j].live & !flush[j] "moved report of a flushed instruction";
        n.insn[j].moved_late := false;
        n.insn[j].moved_q := true;
      end;
    end;
    for k: tlb_index_t do
      if k < q.tlb_count then
        if flush[q.tlb[k].index] then
          n.tlb[k].flushed := true;
        end;
      end;
    end;
    if kill then
      if !q.core_owes_kill then
        n.interrupts := q.interrupts + 1;
      end;
      n.core_owes_kill := false;
      n.kill_q := true;
    end;
    if q.kill_q then
      n.kill_q := false;
      n.killing := true;
    end;

    -- Response to the core
    if ready then
      i := next_answer(q);
      assert !q.core_trapped "response after a trap and before kill done";
      if is_mem(q, i) & q.insn[i].prepass = PP_FAULT then
        n.insn[i].answer := TRAPPED;
        n.core_trapped := true;
        if !q.killing & !q.kill_q & !kill then
          n.core_owes_kill := true;
        end;
      else
        n.insn[i].answer := RETIRED;
      end;
    end;

    -- Kill done: committed responses out, flushed TLB responses in
    if q.killing & next_answer(q) = INSTRUCTIONS & !dropped_tlb(q) then
      n.killing := false;
      n.core_trapped := false;
    end;

    -- lsu_addr: one TLB request per cycle, in instruction order
    done := false;
    for j: index_t do
      if !done & q.insn[j].live & is_mem(q, j) & q.insn[j].prepass = PP_RUNNING
         & q.insn[j].requested < ELEMENTS then
        done := true;
        if q.tlb_count < TLB_DEPTH & !flush[j] then
          n.tlb[n.tlb_count].index := j;
          n.tlb[n.tlb_count].flushed := false;
          n.tlb_count := n.tlb_count + 1;
          n.insn[j].requested := q.insn[j].requested + 1;
        end;
      end;
    end;

    -- TLB response, in request order; the pre-pass result is registered in seq
    if tlb_answer != TLB_NONE then
      head := q.tlb[0];
      for k: tlb_index_t do
        if k + 1 < n.tlb_count then
          n.tlb[k] := n.tlb[k + 1];
        end;
      end;
      n.tlb_count := n.tlb_count - 1;
      undefine n.tlb[n.tlb_count];

      i := head.index;
      if !head.flushed & !flush[i] & q.insn[i].prepass = PP_RUNNING then
        if tlb_answer = TLB_FAULT then
          n.insn[i].prepass := PP_FAULT;
        else
          n.insn[i].cleared := q.insn[i].cleared + 1;
          if q.insn[i].cleared + 1 = ELEMENTS then
            n.insn[i].prepass := PP_CLEAR;
          end;
        end;
      end;
    end;

    -- AXI read data: a flushed load's data is dropped
    if read_pick != INSTRUCTIONS * ELEMENTS then
      i := read_pick / ELEMENTS;
      e := read_pick % ELEMENTS;
      if q.insn[i].live & !flush[i] then
        n.insn[i].element[e] := E_DATA;
        n.insn[i].data[e] := q.memory[e];
      else
        n.insn[i].element[e] := E_IDLE;
      end;
    end;

    -- AXI write response: the slave has written the burst
    if write_back then
      write := q.writes[0];
      n.memory[write.element] := write.index + 1;
      n.insn[write.index].element[write.element] := E_DONE;
      for k: write_index_t do
        if k + 1 < q.write_count then
          n.writes[k] := q.writes[k + 1];
        end;
      end;
      n.write_count := q.write_count - 1;
      undefine n.writes[n.write_count];
    end;

    -- lsu_data: one read request per cycle, oldest load first, and the
    -- first one is the load's move
    done := false;
    for j: index_t do
      for f: element_t do
        if !done & q.insn[j].kind = LOAD & q.insn[j].element[f] = E_IDLE
           & may_move(q, j, f) & !flush[j] & read_allowed(q, j)
           & (!FIRST_MOVE_HELD_IN_FLUSH | !q.kill_q | moved_any(q, j)) then
          done := true;
          if first_move_ready(q, j) then
            n.insn[j].element[f] := E_SENT;
            note_move(n, q, j);
          elsif report_allowed(q, kill) then
            report_move(n, j);
          end;
        end;
      end;
    end;

    -- lsu_data: register writes in program and element order
    done := false;
    for j: index_t do
      for f: element_t do
        if !done & q.insn[j].kind = LOAD & q.insn[j].live & f < limit(q, j)
           & q.insn[j].element[f] != E_DONE then
          done := true;
          if q.insn[j].element[f] = E_DATA & may_move(q, j, f) then
            assert older_clear(q, j) | (pointer(q) = j & f < q.insn[j].cleared)
              "load wrote below an uncleared pre-pass";
            assert q.insn[j].data[f] = expected(q, j, f) "load saw the wrong store";
            n.insn[j].element[f] := E_DONE;
          end;
        end;
      end;
    end;

    -- lsu_data: one write burst per cycle, stores in program order, one id
    done := false;
    for j: index_t do
      for f: element_t do
        if !done & q.insn[j].kind = STORE & q.insn[j].live & f < limit(q, j)
           & q.insn[j].element[f] = E_IDLE then
          done := true;
          if may_move(q, j, f) & (!FIRST_MOVE_HELD_IN_FLUSH | !q.kill_q | moved_any(q, j))
             & write_allowed(q, j) & q.write_count < WRITE_DEPTH then
            if first_move_ready(q, j) then
              assert older_clear(q, j) | (pointer(q) = j & f < q.insn[j].cleared)
                "store wrote below an uncleared pre-pass";
              n.insn[j].element[f] := E_SENT;
              n.writes[n.write_count].index := j;
              n.writes[n.write_count].element := f;
              n.write_count := n.write_count + 1;
              note_move(n, q, j);
            elsif report_allowed(q, kill) then
              report_move(n, j);
            end;
          end;
        end;
      end;
    end;

    -- Compute units: dispatched only when committed
    for j: index_t do
      if q.insn[j].kind = ALU & q.insn[j].live & !q.insn[j].complete
         & committed(q, j) then
        n.insn[j].complete := true;
      end;
    end;

    s := n;
  end;
end;

-- A finished program is checked and a new one loaded

ruleset a: kind_t; b: kind_t; c: kind_t do
  rule "program ends"
    quiet(s)
  ==>
  var
    value: value_t;
  begin
    for e: element_t do
      value := 0;
      for j: index_t do
        if s.insn[j].kind = STORE & s.insn[j].live & e < limit(s, j) then
          value := j + 1;
        end;
      end;
      assert s.memory[e] = value "stores landed out of program order";
    end;
    load_program(s, a, b, c);
  end;

  startstate "reset"
  begin
    load_program(s, a, b, c);
  end;
end;

invariant "one pointer at a time moves ahead of its pre-pass"
  forall i: index_t do
    !(s.insn[i].live & s.insn[i].kind != ALU & s.insn[i].prepass = PP_RUNNING
      & moved_any(s, i))
    | pointer(s) = i
  end;

invariant "a flushed instruction moved nothing"
  forall i: index_t do s.insn[i].live | !moved_any(s, i) end;

liveness "kill done comes" !s.killing;
liveness "program finishes" quiet(s);
