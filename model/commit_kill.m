-- Matera-VPU commit, trap, kill and response protocol, message level

const
  PROGRAM_LENGTH: 3;
  QUEUE_DEPTH: 2;
  SLOTS: 3;
  PAGES: 2;
  TLB_DEPTH: 2;
  INTERRUPTS: 1;

  -- Decisions, each set false in a variant that must fail
  RETIRE_NEEDS_COMMIT: true;
  KEEP_FAULTED_SLOT: true;
  KILL_WAITS_FOR_STOPPED: true;

type
  tag_t: 0..PROGRAM_LENGTH - 1;
  count_t: 0..PROGRAM_LENGTH;
  slot_t: 0..SLOTS - 1;
  slot_ref_t: 0..SLOTS;
  page_count_t: 0..PAGES;
  queue_index_t: 0..QUEUE_DEPTH - 1;
  queue_count_t: 0..QUEUE_DEPTH;
  tlb_index_t: 0..TLB_DEPTH - 1;
  tlb_count_t: 0..TLB_DEPTH;
  interrupt_count_t: 0..INTERRUPTS;

  kind_t: enum { ALU, MEM, CSR, ILLEGAL };
  prepass_t: enum { PP_WAIT, PP_RUNNING, PP_CLEAR, PP_FAULT };
  answer_t: enum { UNSENT, WAITING, RETIRED, TRAPPED, FLUSHED };
  owner_t: enum { OWNER_LIVE, OWNER_FLUSHED, OWNER_STOPPED, OWNER_UNKNOWN };

  instruction_t: record
    kind: kind_t;
    answer: answer_t;
    wrote: boolean;
  end;

  slot_state_t: record
    valid: boolean;
    tag: tag_t;
    is_mem: boolean;
    dispatched: boolean;
    prepass: prepass_t;
    requested: page_count_t;
    cleared: page_count_t;
    moved: page_count_t;
    complete: boolean;
    retired: boolean;
    kill_seen: boolean;
  end;

  entry_t: record
    tag: tag_t;
    slot: slot_ref_t;
  end;

  tlb_request_t: record
    slot: slot_t;
    owner: owner_t;
  end;

var
  -- core
  program: array[tag_t] of instruction_t;
  accepted: count_t;
  core_killing: boolean;
  core_owes_kill: boolean;
  core_trapped: boolean;
  interrupts: interrupt_count_t;

  -- issue
  queue: array[queue_index_t] of tag_t;
  queue_count: queue_count_t;
  retire_table: array[tag_t] of entry_t;
  table_count: count_t;
  resp_valid: boolean;
  resp_tag: tag_t;
  resp_trap: boolean;
  hold: boolean;
  kill_q: boolean;
  killing: boolean;
  running_csr: count_t;
  arch_csr: count_t;

  -- seq
  slots: array[slot_t] of slot_state_t;

  -- lsu_addr and the TLB
  tlb: array[tlb_index_t] of tlb_request_t;
  tlb_count: tlb_count_t;

-- Age and commit

function older_slot(t: slot_t; tag: tag_t): boolean;
begin
  return slots[t].valid & slots[t].tag < tag;
end;

-- A faulted slot that has seen a kill is neither the pointer nor a hold, and it
-- may still be moving the elements below its fault
function open_prepass(s: slot_t): boolean;
begin
  return slots[s].valid & slots[s].is_mem & slots[s].prepass != PP_CLEAR
    & !(slots[s].prepass = PP_FAULT & slots[s].kill_seen);
end;

function commit_pointer(): slot_ref_t;
var
  best: slot_ref_t;
begin
  best := SLOTS;
  for s: slot_t do
    if open_prepass(s) then
      if best = SLOTS then
        best := s;
      elsif slots[s].tag < slots[best].tag then
        best := s;
      end;
    end;
  end;
  return best;
end;

function pointer_committed(p: slot_ref_t): boolean;
begin
  return p != SLOTS & (slots[p].moved > 0 | slots[p].prepass = PP_FAULT);
end;

-- Commit by definition: every older memory instruction has cleared its
-- pre-pass, and a memory instruction has cleared its own or is the committed
-- pointer
function older_mem_clear(tag: tag_t): boolean;
begin
  return forall t: slot_t do
    !(older_slot(t, tag) & open_prepass(t))
  end;
end;

function slot_committed(s: slot_t): boolean;
var
  p: slot_ref_t;
begin
  p := commit_pointer();
  if !older_mem_clear(slots[s].tag) then
    return false;
  end;
  if !open_prepass(s) then
    return true;
  end;
  return p = s & pointer_committed(p);
end;

function faulted_slot(): boolean;
begin
  return exists s: slot_t do open_prepass(s) & slots[s].prepass = PP_FAULT end;
end;

function oldest_waiting(): count_t;
var
  result: count_t;
begin
  result := PROGRAM_LENGTH;
  for i: tag_t do
    if result = PROGRAM_LENGTH & program[i].answer = WAITING then
      result := i;
    end;
  end;
  return result;
end;

function csr_pending(): count_t;
var
  n: count_t;
begin
  n := 0;
  for i: tag_t do
    if i < table_count then
      if program[retire_table[i].tag].kind = CSR then
        n := n + 1;
      end;
    end;
  end;
  if resp_valid then
    if program[resp_tag].kind = CSR then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Slot bookkeeping

procedure clear_slot(s: slot_t);
begin
  undefine slots[s];
  slots[s].valid := false;
end;

procedure free_if_done(s: slot_t);
begin
  if slots[s].valid & slots[s].retired & slots[s].complete then
    if !KEEP_FAULTED_SLOT | slots[s].prepass != PP_FAULT | slots[s].kill_seen then
      clear_slot(s);
    end;
  end;
end;

procedure update_complete(s: slot_t);
begin
  if slots[s].is_mem then
    if slots[s].prepass = PP_CLEAR & slots[s].moved = PAGES then
      slots[s].complete := true;
    elsif slots[s].prepass = PP_FAULT & slots[s].moved = slots[s].cleared then
      slots[s].complete := true;
    end;
  end;
  free_if_done(s);
end;

procedure write_state(tag: tag_t);
begin
  assert older_mem_clear(tag) "state written below an uncleared pre-pass";
  assert program[tag].answer = WAITING | program[tag].answer = RETIRED
    | program[tag].answer = TRAPPED "flushed instruction wrote state";
  program[tag].wrote := true;
end;

procedure tlb_pop();
begin
  for i: tlb_index_t do
    if i + 1 < tlb_count then
      tlb[i] := tlb[i + 1];
    end;
  end;
  tlb_count := tlb_count - 1;
  undefine tlb[tlb_count];
end;

procedure stop_requests(s: slot_t; owner: owner_t);
begin
  for i: tlb_index_t do
    if i < tlb_count then
      if tlb[i].owner = OWNER_LIVE & tlb[i].slot = s then
        tlb[i].owner := owner;
      end;
    end;
  end;
end;

procedure table_pop();
begin
  for i: tag_t do
    if i + 1 < table_count then
      retire_table[i] := retire_table[i + 1];
    end;
  end;
  table_count := table_count - 1;
  undefine retire_table[table_count];
end;

-- Flush: issue and seq act on the registered kill, from the state that the
-- kill_i cycle left
procedure kill_block();
var
  p: slot_ref_t;
  pointer_tag: tag_t;
  pointer_kept: boolean;
  committed: array[slot_t] of boolean;
  flush: boolean;
  keep: count_t;
begin
  p := commit_pointer();
  for s: slot_t do
    committed[s] := slots[s].valid & slot_committed(s);
  end;
  if p != SLOTS then
    pointer_tag := slots[p].tag;
    pointer_kept := pointer_committed(p);
  end;

  -- retire table, truncated at the pointer
  if p != SLOTS then
    keep := 0;
    for i: tag_t do
      if i < table_count then
        if retire_table[i].tag < pointer_tag
           | (retire_table[i].tag = pointer_tag & pointer_kept) then
          keep := i + 1;
        end;
      end;
    end;
    while table_count > keep do
      table_count := table_count - 1;
      undefine retire_table[table_count];
    end;
  end;

  -- slots younger than the pointer, and the pointer unless committed
  for s: slot_t do
    if slots[s].valid then
      flush := false;
      if p != SLOTS then
        flush := slots[s].tag > pointer_tag | (s = p & !pointer_kept);
      end;
      if flush then
        assert !committed[s] "kill flushed a committed instruction";
        assert !program[slots[s].tag].wrote "kill flushed an instruction that moved data";
        stop_requests(s, OWNER_FLUSHED);
        clear_slot(s);
      else
        assert committed[s] "kill kept an uncommitted instruction";
        slots[s].kill_seen := true;
        free_if_done(s);
      end;
    end;
  end;

  for i: queue_index_t do
    undefine queue[i];
  end;
  queue_count := 0;
  killing := true;
end;

-- Core

ruleset kind: kind_t do
  rule "core issues"
    !core_killing & !core_owes_kill & accepted < PROGRAM_LENGTH
    & !killing & queue_count < QUEUE_DEPTH
  ==>
  begin
    program[accepted].kind := kind;
    program[accepted].answer := WAITING;
    program[accepted].wrote := false;
    queue[queue_count] := accepted;
    queue_count := queue_count + 1;
    accepted := accepted + 1;
  end;
end;

ruleset with_issue: boolean do
  rule "core kills"
    !core_killing & (core_owes_kill | interrupts < INTERRUPTS)
    & (!with_issue | (accepted < PROGRAM_LENGTH & !killing & queue_count < QUEUE_DEPTH))
  ==>
  begin
    if !core_owes_kill then
      interrupts := interrupts + 1;
    end;
    core_owes_kill := false;
    core_killing := true;
    kill_q := true;

    -- An issue transfer in the kill cycle is taken and then discarded
    if with_issue then
      program[accepted].kind := ALU;
      program[accepted].answer := WAITING;
      program[accepted].wrote := false;
      accepted := accepted + 1;
    end;
  end;
end;

-- Everything the block does in the kill_i cycle stands, so the block may take
-- any of its steps between kill_i and the flush
rule "flush"
  kill_q
==>
begin
  kill_q := false;
  kill_block();
end;

rule "core takes response"
  resp_valid
==>
var
  s: slot_ref_t;
begin
  assert !core_trapped "response after a trap and before kill done";
  assert oldest_waiting() = resp_tag "response out of order";

  if resp_trap then
    assert program[resp_tag].kind = MEM | program[resp_tag].kind = ILLEGAL
      "trap from an instruction that cannot trap";
    program[resp_tag].answer := TRAPPED;
    core_trapped := true;
    if !core_killing then
      core_owes_kill := true;
    end;
  else
    assert program[resp_tag].kind != ILLEGAL "illegal instruction retired";
    program[resp_tag].answer := RETIRED;
  end;

  -- retire_valid to seq, and the architectural CSR copy
  for t: slot_t do
    if slots[t].valid then
      if slots[t].tag = resp_tag then
        slots[t].retired := true;
        free_if_done(t);
      end;
    end;
  end;
  if program[resp_tag].kind = CSR then
    arch_csr := arch_csr + 1;
  end;

  resp_valid := false;
  undefine resp_tag;
  undefine resp_trap;
end;

-- Issue: decode

rule "decode"
  !hold & !killing & queue_count > 0 & table_count < PROGRAM_LENGTH
  & (program[queue[0]].kind = CSR | program[queue[0]].kind = ILLEGAL
     | exists s: slot_t do !slots[s].valid end)
==>
var
  tag: tag_t;
  slot: slot_ref_t;
begin
  tag := queue[0];
  for i: queue_index_t do
    if i + 1 < queue_count then
      queue[i] := queue[i + 1];
    end;
  end;
  queue_count := queue_count - 1;
  undefine queue[queue_count];

  slot := SLOTS;
  switch program[tag].kind
  case ALU, MEM:
    for s: slot_t do
      if slot = SLOTS & !slots[s].valid then
        slot := s;
      end;
    end;
    undefine slots[slot];
    slots[slot].valid := true;
    slots[slot].tag := tag;
    slots[slot].is_mem := program[tag].kind = MEM;
    slots[slot].dispatched := false;
    slots[slot].prepass := PP_WAIT;
    slots[slot].requested := 0;
    slots[slot].cleared := 0;
    slots[slot].moved := 0;
    slots[slot].complete := false;
    slots[slot].retired := false;
    slots[slot].kill_seen := false;
  case CSR:
    assert running_csr = arch_csr + csr_pending() "running CSR copy out of step";
    running_csr := running_csr + 1;
  case ILLEGAL:
    hold := true;
  end;

  retire_table[table_count].tag := tag;
  retire_table[table_count].slot := slot;
  table_count := table_count + 1;
end;

-- Issue: in-order responses

rule "present response"
  !resp_valid & table_count > 0
==>
var
  entry: entry_t;
  ready: boolean;
  trap: boolean;
begin
  entry := retire_table[0];
  ready := false;
  trap := false;
  if entry.slot = SLOTS then
    ready := true;
    trap := program[entry.tag].kind = ILLEGAL;
  elsif slots[entry.slot].is_mem then
    ready := slots[entry.slot].prepass = PP_CLEAR | slots[entry.slot].prepass = PP_FAULT;
    trap := slots[entry.slot].prepass = PP_FAULT;
  else
    ready := slots[entry.slot].complete;
  end;

  -- Only a committed entry may be presented, since resp_valid_o cannot be
  -- withdrawn once raised
  if RETIRE_NEEDS_COMMIT & !older_mem_clear(entry.tag) then
    ready := false;
  end;

  if ready then
    resp_valid := true;
    resp_tag := entry.tag;
    resp_trap := trap;
    table_pop();
  end;
end;

-- Kill done: last committed response out, dropped TLB responses in

rule "kill done"
  killing & table_count = 0 & !resp_valid
  & forall i: tlb_index_t do
      i >= tlb_count | (!KILL_WAITS_FOR_STOPPED & tlb[i].owner != OWNER_FLUSHED
                        & tlb[i].owner != OWNER_LIVE)
    end
==>
begin
  assert core_killing "kill done without a kill";

  -- lsu_addr starts afresh and forgets requests it no longer owns
  for i: tlb_index_t do
    if i < tlb_count then
      if tlb[i].owner = OWNER_STOPPED then
        tlb[i].owner := OWNER_UNKNOWN;
      end;
    end;
  end;

  killing := false;
  hold := false;
  running_csr := arch_csr;

  for i: tag_t do
    if program[i].answer = WAITING then
      assert !program[i].wrote "instruction without response changed state";
      program[i].answer := FLUSHED;
    end;
  end;
  core_killing := false;
  core_trapped := false;
end;

-- Seq: dispatch in order

ruleset s: slot_t do
  rule "dispatch"
    slots[s].valid & !slots[s].dispatched & !faulted_slot()
    & forall t: slot_t do !(older_slot(t, slots[s].tag) & !slots[t].dispatched) end
    & (slots[s].is_mem | older_mem_clear(slots[s].tag))
  ==>
  begin
    slots[s].dispatched := true;
    if slots[s].is_mem then
      slots[s].prepass := PP_RUNNING;
    end;
  end;

  rule "compute completes"
    slots[s].valid & !slots[s].is_mem & slots[s].dispatched & !slots[s].complete
  ==>
  begin
    write_state(slots[s].tag);
    slots[s].complete := true;
    free_if_done(s);
  end;

-- lsu_addr: translation requests in instruction order

  rule "tlb request"
    slots[s].valid & slots[s].is_mem & slots[s].prepass = PP_RUNNING
    & slots[s].requested < PAGES & tlb_count < TLB_DEPTH
    & forall t: slot_t do
        !(older_slot(t, slots[s].tag) & slots[t].is_mem & slots[t].prepass = PP_RUNNING
          & slots[t].requested < PAGES)
      end
  ==>
  begin
    tlb[tlb_count].slot := s;
    tlb[tlb_count].owner := OWNER_LIVE;
    tlb_count := tlb_count + 1;
    slots[s].requested := slots[s].requested + 1;
  end;

-- lsu_data: the pointer may move pages its pre-pass has cleared

  rule "data phase moves an element"
    slots[s].valid & slots[s].is_mem & slots[s].moved < slots[s].cleared
    & (slot_committed(s) | commit_pointer() = s)
  ==>
  begin
    write_state(slots[s].tag);
    slots[s].moved := slots[s].moved + 1;
    update_complete(s);
  end;
end;

-- TLB answers in request order

ruleset fault: boolean do
  rule "tlb response"
    tlb_count > 0
  ==>
  var
    request: tlb_request_t;
    s: slot_t;
  begin
    request := tlb[0];
    tlb_pop();
    assert request.owner != OWNER_UNKNOWN "TLB response nobody is waiting for";

    if request.owner = OWNER_LIVE then
      s := request.slot;
      assert slots[s].valid & slots[s].prepass = PP_RUNNING "TLB response for no pre-pass";
      if fault then
        slots[s].prepass := PP_FAULT;
        stop_requests(s, OWNER_STOPPED);
        hold := true;
      else
        slots[s].cleared := slots[s].cleared + 1;
        if slots[s].cleared = PAGES then
          slots[s].prepass := PP_CLEAR;
        end;
      end;
      update_complete(s);
    end;
  end;
end;

-- A finished program starts over, so a stuck state is a deadlock

rule "program ends"
  accepted = PROGRAM_LENGTH & !core_killing & !core_owes_kill
  & oldest_waiting() = PROGRAM_LENGTH & !killing & queue_count = 0
  & table_count = 0 & !resp_valid & tlb_count = 0
  & forall s: slot_t do !slots[s].valid end
==>
begin
  assert !hold "trap hold left set";
  assert running_csr = arch_csr "running CSR copy left out of step";
  for i: tag_t do
    undefine program[i];
    program[i].answer := UNSENT;
  end;
  accepted := 0;
  interrupts := 0;
  running_csr := 0;
  arch_csr := 0;
end;

startstate "reset"
begin
  for i: tag_t do
    undefine program[i];
    program[i].answer := UNSENT;
  end;
  accepted := 0;
  core_killing := false;
  core_owes_kill := false;
  core_trapped := false;
  interrupts := 0;

  undefine queue;
  queue_count := 0;
  undefine retire_table;
  table_count := 0;
  resp_valid := false;
  undefine resp_tag;
  undefine resp_trap;
  hold := false;
  kill_q := false;
  killing := false;
  running_csr := 0;
  arch_csr := 0;

  for s: slot_t do
    clear_slot(s);
  end;

  undefine tlb;
  tlb_count := 0;
end;

invariant "at most one pointer is committed by a move"
  forall s: slot_t do
    !(open_prepass(s) & slots[s].moved > 0) | commit_pointer() = s
  end;

liveness "kill done comes" !core_killing;
liveness "program finishes" accepted = 0;
