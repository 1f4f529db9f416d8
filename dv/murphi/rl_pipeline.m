-- Rurutu-LLC tag pipeline

const
  LINE_COUNT : 2;
  WAY_COUNT : 2;
  FILTER_WAY_COUNT : 1;
  QUEUE_ENTRIES : 2;
  BINV_ENTRIES : 1;
  BYPASS_DEPTH : 3;
  MIGRATION_LIMIT : 1;
  FILTER_MODEL : 0;
  WRITEBACKS : 1;
  OTHER_DOMAIN : 0;
  FRAME_SLOTS : 8;
  MIGRATION_SLOT : 7;

type
  Line : scalarset(LINE_COUNT);
  Way : 0..WAY_COUNT - 1;
  FilterWay : 0..FILTER_WAY_COUNT - 1;
  StageIndex : 0..5;
  QueueIndex : 0..QUEUE_ENTRIES - 1;
  LogIndex : 0..1;
  SlotCount : 0..FRAME_SLOTS - 1;
  SetName : enum { SET_A, SET_B };

  -- A copy of line data is current or stale, which is all that the checks compare
  Value : boolean;

  -- A data RAM cell remembers whose line it holds
  Cell : record
    foreign : boolean;
    line : Line;
    fresh : boolean;
  end;

  Pass : enum {
    POP_READ, POP_FILL, POP_WRITEBACK, POP_SF_UPDATE, POP_BINV_DATA, POP_MIGRATION, POP_OTHER
  };
  MigrationStep : enum {
    MIG_IDLE, MIG_CLOSE, MIG_ROW_SOURCE, MIG_ROW_DEST, MIG_MOVE_READ_0,
    MIG_MOVE_WRITE_0, MIG_MOVE_READ_1, MIG_MOVE_WRITE_1, MIG_COMMIT
  };
  DataAccess : enum { DATA_NONE, DATA_READ, DATA_WRITE, DATA_VICTIM_READ, DATA_MOVE_READ };
  Status : enum { RES_DONE, RES_MISS, RES_CLOSED, RES_BINV_WAIT, RES_SF_PENDING };
  TrackerPhase : enum { T_IDLE, T_READY, T_BUSY, T_SLEEP, T_BINV_WAIT, T_QUEUED };
  BinvState : enum { BINV_NONE, BINV_SNOOPING, BINV_READY, BINV_BUSY, BINV_SLEEP };

  -- A foreign line belongs to another logical chunk that shares the physical chunk
  TagEntry : record
    valid : boolean;
    foreign : boolean;
    line : Line;
    dirty : boolean;
  end;

  FilterEntry : record
    valid : boolean;
    line : Line;
  end;

  TagRow : array [Way] of TagEntry;
  FilterRow : array [FilterWay] of FilterEntry;

  -- Writes that a pass makes at P5, decided at P4. The tag row is written whole, so a pass that
  -- writes it also writes the other domain's way from the copy that it carried.
  RowWrite : record
    tag_write : boolean;
    tag_set : SetName;
    tag_way : Way;
    tag_entry : TagEntry;
    whole_row : boolean;
    row_value : TagRow;
    other_write : boolean;
    other_dirty : boolean;
    filter_write : boolean;
    filter_way : FilterWay;
    filter_entry : FilterEntry;
    filter_allocate : boolean;
  end;

  StageRegister : record
    valid : boolean;
    pass : Pass;
    line : Line;
    step : MigrationStep;
    set : SetName;
    closed : boolean;
    row : TagRow;
    other_row : boolean;
    filter_row : FilterRow;
    value : Value;
    status : Status;
    hit : boolean;
    write : RowWrite;
    data : DataAccess;
    data_way : Way;
    queue_push : boolean;
    victim_line : Line;
    binv_push : boolean;
    binv_line : Line;
    corrected : boolean;
    memory_write : boolean;
  end;

  QueueEntry : record
    valid : boolean;
    set : SetName;
    way : Way;
    line : Line;
    value : Value;
  end;

  Tracker : record
    phase : TrackerPhase;
    pass : Pass;
    value : Value;
    first_done : boolean;
    filter_due : boolean;
  end;

  Binv : record
    state : BinvState;
    value : Value;
  end;

  MovedLine : record
    valid : boolean;
    line : Line;
    dirty : boolean;
    value : Value;
  end;

var
  tags : array [SetName] of TagRow;
  data : array [SetName] of array [Way] of Cell;
  filter : FilterRow;
  map : SetName;
  closed : boolean;
  stage : array [StageIndex] of StageRegister;
  write_log : array [LogIndex] of RowWrite;
  queue : array [QueueIndex] of QueueEntry;
  tracker : array [Line] of Tracker;
  binv : array [Line] of Binv;
  slot : SlotCount;
  booked_last : boolean;
  migration_step : MigrationStep;
  migration_count : 0..MIGRATION_LIMIT;
  migration_source : SetName;
  source_row : TagRow;
  dest_free : array [Way] of boolean;
  moved : MovedLine;
  memory : array [Line] of Value;
  held : array [Line] of boolean;
  other_dirty : boolean;
  other_written : boolean;

-- Helpers

function other_set(s : SetName) : SetName;
begin
  if s = SET_A then
    return SET_B;
  else
    return SET_A;
  end;
end;

-- A pass of another domain shares set A with the home passes and owns a way of its own
function home_pass(p : Pass) : boolean;
begin
  return p != POP_MIGRATION & p != POP_OTHER;
end;

function holds_line(e : TagEntry; x : Line) : boolean;
begin
  return e.valid & !e.foreign & e.line = x;
end;

function current(c : Cell; x : Line) : boolean;
begin
  return !c.foreign & c.line = x & c.fresh;
end;

function next_step(m : MigrationStep) : MigrationStep;
begin
  switch m
  case MIG_CLOSE: return MIG_ROW_SOURCE;
  case MIG_ROW_SOURCE: return MIG_ROW_DEST;
  case MIG_ROW_DEST: return MIG_MOVE_READ_0;
  case MIG_MOVE_READ_0: return MIG_MOVE_WRITE_0;
  case MIG_MOVE_WRITE_0: return MIG_MOVE_READ_1;
  case MIG_MOVE_READ_1: return MIG_MOVE_WRITE_1;
  case MIG_MOVE_WRITE_1: return MIG_COMMIT;
  else return MIG_IDLE;
  end;
end;

function binv_in_use() : 0..LINE_COUNT;
var count : 0..LINE_COUNT;
begin
  count := 0;
  for x : Line do
    if binv[x].state != BINV_NONE then
      count := count + 1;
    end;
  end;
  return count;
end;

function queue_in_use() : 0..QUEUE_ENTRIES;
var count : 0..QUEUE_ENTRIES;
begin
  count := 0;
  for i : QueueIndex do
    if queue[i].valid then
      count := count + 1;
    end;
  end;
  return count;
end;

function queue_holds(s : SetName; w : Way) : boolean;
begin
  return exists i : QueueIndex do
    queue[i].valid & queue[i].set = s & queue[i].way = w
  end;
end;

function queue_holds_line(x : Line) : boolean;
begin
  return exists i : QueueIndex do queue[i].valid & queue[i].line = x end;
end;

procedure clear_write(var w : RowWrite);
begin
  undefine w;
  w.tag_write := false;
  w.whole_row := false;
  w.other_write := false;
  w.filter_write := false;
  w.filter_allocate := false;
end;

procedure apply_write(var row : TagRow; var other : boolean; var filter_row : FilterRow; s : SetName;
                      var w : RowWrite);
begin
  if w.whole_row & w.tag_set = s then
    row := w.row_value;
  end;
  if w.tag_write & w.tag_set = s then
    row[w.tag_way] := w.tag_entry;
  end;
  if w.other_write & s = SET_A then
    other := w.other_dirty;
  end;
  if w.filter_write then
    filter_row[w.filter_way] := w.filter_entry;
  end;
end;

-- Remove the queued writes of one way and return the newest
procedure take_queued(s : SetName; w : Way; var found : boolean; var cell : Cell);
var kept : array [QueueIndex] of QueueEntry; n : 0..QUEUE_ENTRIES;
begin
  found := false;
  n := 0;
  undefine kept;
  for i : QueueIndex do
    kept[i].valid := false;
  end;
  for i : QueueIndex do
    if queue[i].valid then
      if queue[i].set = s & queue[i].way = w then
        found := true;
        cell.foreign := false;
        cell.line := queue[i].line;
        cell.fresh := queue[i].value;
      else
        kept[n] := queue[i];
        n := n + 1;
      end;
    end;
  end;
  queue := kept;
end;

function queued_value(s : SetName; w : Way) : Cell;
var c : Cell;
begin
  c := data[s][w];
  for i : QueueIndex do
    if queue[i].valid & queue[i].set = s & queue[i].way = w then
      c.foreign := false;
      c.line := queue[i].line;
      c.fresh := queue[i].value;
    end;
  end;
  return c;
end;

function way_current(s : SetName; w : Way) : boolean;
var c : Cell;
begin
  c := queued_value(s, w);
  return current(c, tags[s][w].line);
end;

-- A new version of a line makes every older copy stale
procedure supersede(x : Line);
begin
  memory[x] := false;
  for i : QueueIndex do
    if queue[i].valid & queue[i].line = x then
      queue[i].value := false;
    end;
  end;
  for s : SetName do
    for w : Way do
      if !isundefined(data[s][w].foreign) then
        if !data[s][w].foreign & data[s][w].line = x then
          data[s][w].fresh := false;
        end;
      end;
    end;
  end;
end;

procedure push_queue(s : SetName; w : Way; x : Line; v : Value);
var found : boolean; old : Cell; placed : boolean;
begin
  take_queued(s, w, found, old);
  placed := false;
  for i : QueueIndex do
    if !placed & !queue[i].valid then
      queue[i].valid := true;
      queue[i].set := s;
      queue[i].way := w;
      queue[i].line := x;
      queue[i].value := v;
      placed := true;
    end;
  end;
  assert placed "write queue overflow";

  -- the queued write hides the cell until it lands
  undefine data[s][w];
end;

procedure drain_queue();
var found : boolean; c : Cell; s : SetName; w : Way; x : Line;
begin
  if queue[0].valid then
    s := queue[0].set;
    w := queue[0].way;
    x := queue[0].line;
    if !holds_line(tags[s][w], x) then
      error "queued write lands on a way that no longer holds its line";
    end;
    take_queued(s, w, found, c);
    data[s][w] := c;
  end;
end;

-- A pass that can place a line over a dirty victim books a write-queue entry at issue
function books_room(p : Pass) : boolean;
begin
  return p = POP_FILL | p = POP_WRITEBACK;
end;

-- Entries that the queue owes: the push of the pass at P5 and every booking not yet decided
function queue_owed() : 0..QUEUE_ENTRIES + 6;
var count : 0..QUEUE_ENTRIES + 6;
begin
  count := queue_in_use();
  if stage[5].valid then
    if stage[5].queue_push | stage[5].corrected then
      count := count + 1;
    end;
  end;
  for i : StageIndex do
    if i <= 4 & stage[i].valid then
      if stage[i].pass != POP_MIGRATION & books_room(stage[i].pass) then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

-- The lookup of a home pass at P4 takes no write of a home pass at P5, which the issue hold
-- keeps a cycle away. A slot-7 operation's writes still reach it, and a row read by slot 7
-- takes every write.
function forwarded_from_p5() : boolean;
begin
  return stage[5].valid & (stage[4].pass = POP_MIGRATION | stage[5].pass = POP_MIGRATION);
end;

function filter_way_busy(w : FilterWay) : boolean;
begin
  if forwarded_from_p5() then
    if stage[5].write.filter_allocate & stage[5].write.filter_way = w then
      return true;
    end;
  end;
  for i : LogIndex do
    if write_log[i].filter_allocate & write_log[i].filter_way = w then
      return true;
    end;
  end;
  return false;
end;

-- P4: row bypass, compare, busy-way mask, victim pick, action decode

procedure decide(var op : StageRegister; pick : Way; correct : boolean);
var row : TagRow; frow : FilterRow; hit_way : Way; found : boolean;
    victim_ok : boolean; victim : Way; filter_hit : boolean;
    filter_ok : boolean; filter_victim : FilterWay; binv_free : boolean;
    scrub_room : boolean; pending_binv : 0..1; other : boolean;
    carried : TagRow; carried_other : boolean; carried_filter : FilterRow;
begin
  -- overlay the writes that the P2 read missed, oldest first
  row := op.row;
  other := op.other_row;
  if home_pass(op.pass) then
    frow := op.filter_row;
  else
    frow := filter;
  end;
  if BYPASS_DEPTH >= 3 then
    apply_write(row, other, frow, op.set, write_log[1]);
  end;
  if BYPASS_DEPTH >= 2 then
    apply_write(row, other, frow, op.set, write_log[0]);
  end;

  -- the row carried to P5 takes every write at P5, the lookup only that of slot 7
  carried := row;
  carried_other := other;
  carried_filter := frow;
  if BYPASS_DEPTH >= 1 & stage[5].valid then
    apply_write(carried, carried_other, carried_filter, op.set, stage[5].write);
  end;
  if BYPASS_DEPTH >= 1 & forwarded_from_p5() then
    apply_write(row, other, frow, op.set, stage[5].write);
  end;
  op.other_row := carried_other;

  -- another domain's pass writes back its own way and carries the rest of the row
  if op.pass = POP_OTHER then
    undefine op.row;
    undefine op.filter_row;
    clear_write(op.write);
    op.write.whole_row := true;
    op.write.tag_set := SET_A;
    op.write.row_value := carried;
    op.write.other_write := true;
    op.write.other_dirty := op.value;
    op.data := DATA_NONE;
    op.queue_push := false;
    op.binv_push := false;
    op.corrected := false;
    op.memory_write := false;
    op.status := RES_DONE;
    return;
  end;

  -- the rows go idle once decoded
  undefine op.row;
  undefine op.filter_row;
  undefine op.hit;
  undefine op.data_way;
  undefine op.victim_line;
  undefine op.binv_line;
  clear_write(op.write);
  op.data := DATA_NONE;
  op.queue_push := false;
  op.binv_push := false;
  op.corrected := false;
  op.memory_write := false;
  op.status := RES_DONE;

  -- migration slot
  if op.pass = POP_MIGRATION then
    switch op.step
    case MIG_ROW_SOURCE:
      source_row := row;
    case MIG_ROW_DEST:
      for w : Way do
        dest_free[w] := !row[w].valid;
      end;
    case MIG_MOVE_READ_0, MIG_MOVE_READ_1:
      if op.step = MIG_MOVE_READ_0 then op.data_way := 0; else op.data_way := 1; end;
      if source_row[op.data_way].valid & !source_row[op.data_way].foreign then
        op.data := DATA_MOVE_READ;
        op.victim_line := source_row[op.data_way].line;
        op.write.tag_write := true;
        op.write.tag_set := op.set;
        op.write.tag_way := op.data_way;
        op.write.tag_entry.valid := false;
      end;
    case MIG_MOVE_WRITE_0, MIG_MOVE_WRITE_1:
      if moved.valid then
        found := false;
        for w : Way do
          if !found & dest_free[w] then
            found := true;
            op.data_way := w;
          end;
        end;
        if found then
          dest_free[op.data_way] := false;
          op.data := DATA_WRITE;
          op.value := moved.value;
          op.write.tag_write := true;
          op.write.tag_set := op.set;
          op.write.tag_way := op.data_way;
          op.write.tag_entry.valid := true;
          op.write.tag_entry.foreign := false;
          op.write.tag_entry.line := moved.line;
          op.write.tag_entry.dirty := moved.dirty;
        else
          op.memory_write := true;
        end;
      end;
    end;
    return;
  end;

  -- turned back by a closed block; a fill has already sent its data to the requester
  if op.closed then
    op.status := RES_CLOSED;
    return;
  end;
  undefine op.closed;

  -- A first pass whose line an older pass pushed for back-invalidation after issue waits
  -- for that entry, because the filter no longer shows the copies it must snoop
  if (op.pass = POP_READ | op.pass = POP_WRITEBACK) & !tracker[op.line].first_done then
    if binv[op.line].state != BINV_NONE then
      op.status := RES_BINV_WAIT;
      return;
    end;
    if forwarded_from_p5() then
      if stage[5].binv_push & stage[5].binv_line = op.line then
        op.status := RES_BINV_WAIT;
        return;
      end;
    end;
  end;

  found := false;
  for w : Way do
    if holds_line(row[w], op.line) then
      found := true;
      hit_way := w;
    end;
  end;
  op.hit := found;

  -- without the filter model every lookup finds its entry, so no entry is ever written
  filter_hit := FILTER_MODEL = 0
                | exists w : FilterWay do frow[w].valid & frow[w].line = op.line end;

  pending_binv := 0;
  if stage[5].valid then
    if stage[5].binv_push then pending_binv := 1; end;
  end;
  binv_free := binv_in_use() + pending_binv < BINV_ENTRIES;

  -- A corrected write-back leaves one entry for a booking made in the same cycle
  scrub_room := queue_owed() + 2 <= QUEUE_ENTRIES;

  -- LLC victim: lowest free way, else the picked way, whatever the write queue holds
  victim_ok := false;
  for w : Way do
    if !victim_ok & !row[w].valid then
      victim_ok := true;
      victim := w;
    end;
  end;
  if !victim_ok then
    victim_ok := true;
    victim := pick;
  end;

  -- filter victim, chosen the same way
  filter_ok := false;
  for w : FilterWay do
    if !filter_ok & !frow[w].valid & !filter_way_busy(w) then
      filter_ok := true;
      filter_victim := w;
    end;
  end;
  if !filter_ok then
    for w : FilterWay do
      if !filter_ok & w = pick & !filter_way_busy(w) then
        filter_ok := true;
        filter_victim := w;
      end;
    end;
  end;
  if !filter_ok then
    for w : FilterWay do
      if !filter_ok & !filter_way_busy(w) then
        filter_ok := true;
        filter_victim := w;
      end;
    end;
  end;

  switch op.pass
  case POP_READ, POP_SF_UPDATE:
    if op.pass = POP_READ then
      if found then
        op.data := DATA_READ;
        op.data_way := hit_way;
        op.corrected := correct & scrub_room;
      else
        op.status := RES_MISS;
      end;
    end;
    if !filter_hit then
      if !filter_ok then
        op.status := RES_SF_PENDING;
      elsif frow[filter_victim].valid & !binv_free then
        op.status := RES_SF_PENDING;
      else
        if frow[filter_victim].valid then
          op.binv_push := true;
          op.binv_line := frow[filter_victim].line;
        end;
        op.write.filter_write := true;
        op.write.filter_allocate := true;
        op.write.filter_way := filter_victim;
        op.write.filter_entry.valid := true;
        op.write.filter_entry.line := op.line;
      end;
    end;

  case POP_FILL, POP_WRITEBACK:
    if op.pass = POP_FILL & found then
      error "fill finds its line already in the LLC";
    end;
    if found then
      op.data := DATA_WRITE;
      op.data_way := hit_way;
      op.write.tag_write := true;
      op.write.tag_set := op.set;
      op.write.tag_way := hit_way;
      op.write.tag_entry := row[hit_way];
      op.write.tag_entry.dirty := true;
    else
      if row[victim].valid & row[victim].dirty then
        op.data := DATA_VICTIM_READ;
        op.victim_line := row[victim].line;
        op.queue_push := true;
      else
        op.data := DATA_WRITE;
      end;
      op.data_way := victim;
      op.write.tag_write := true;
      op.write.tag_set := op.set;
      op.write.tag_way := victim;
      op.write.tag_entry.valid := true;
      op.write.tag_entry.foreign := false;
      op.write.tag_entry.line := op.line;
      op.write.tag_entry.dirty := op.pass = POP_WRITEBACK;
    end;
    if op.pass = POP_WRITEBACK & op.status = RES_DONE then
      for w : FilterWay do
        if frow[w].valid & frow[w].line = op.line then
          op.write.filter_write := true;
          op.write.filter_way := w;
          undefine op.write.filter_entry;
          op.write.filter_entry.valid := false;
        end;
      end;
    end;

  case POP_BINV_DATA:
    if found then
      op.data := DATA_WRITE;
      op.data_way := hit_way;
      op.write.tag_write := true;
      op.write.tag_set := op.set;
      op.write.tag_way := hit_way;
      op.write.tag_entry := row[hit_way];
      op.write.tag_entry.dirty := true;
    else
      op.memory_write := true;
    end;
  end;
end;

-- Result of a pass at P5, back to its tracker

procedure finish_tracker(x : Line);
begin
  undefine tracker[x].value;
  if tracker[x].filter_due then
    tracker[x].phase := T_READY;
    tracker[x].pass := POP_SF_UPDATE;
  elsif queue_holds_line(x) then
    tracker[x].phase := T_QUEUED;
    undefine tracker[x].pass;
  else
    undefine tracker[x];
    tracker[x].phase := T_IDLE;
  end;
end;

-- Memory answers at once, because a fill may issue any number of cycles later
procedure read_memory(x : Line);
begin
  if !memory[x] then
    error "memory read returns a stale value";
  end;
  tracker[x].value := memory[x];
  tracker[x].phase := T_READY;
  tracker[x].pass := POP_FILL;
end;

procedure tracker_result(var op : StageRegister);
var x : Line;
begin
  x := op.line;
  switch op.status
  case RES_CLOSED:
    -- a fill keeps its line and waits like any pass; a commit between the P2 check and P5
    -- has already passed, so replay at once
    if closed then
      tracker[x].phase := T_SLEEP;
    else
      tracker[x].phase := T_READY;
    end;
  case RES_BINV_WAIT:
    tracker[x].phase := T_BINV_WAIT;
  case RES_SF_PENDING:
    tracker[x].filter_due := true;
    if op.pass = POP_READ & !op.hit then
      read_memory(x);
    else
      tracker[x].phase := T_READY;
      tracker[x].pass := POP_SF_UPDATE;
    end;
  case RES_MISS:
    read_memory(x);
  case RES_DONE:
    if op.pass = POP_SF_UPDATE then
      tracker[x].filter_due := false;
    end;
    finish_tracker(x);
  end;
  if op.status != RES_CLOSED & op.status != RES_BINV_WAIT & tracker[x].phase != T_IDLE then
    tracker[x].first_done := true;
  end;
end;

-- P5: tag, filter and data RAM writes, write queue, back-invalidation push

procedure perform(var op : StageRegister; var logged : RowWrite; drain : boolean);
var c : Cell; found : boolean; x : Line;
begin
  clear_write(logged);
  if !op.valid then
    if drain then
      drain_queue();
    end;
    return;
  end;
  logged := op.write;
  if op.pass = POP_OTHER then
    tags[SET_A] := op.write.row_value;
    other_dirty := op.write.other_dirty;
    other_written := op.write.other_dirty;
    return;
  end;
  if (op.pass = POP_WRITEBACK & op.status = RES_DONE)
     | (op.pass = POP_BINV_DATA & op.status != RES_CLOSED) then
    supersede(op.line);
  end;

  -- data RAM, at most one access
  switch op.data
  case DATA_NONE:
    if drain then
      drain_queue();
    end;
  case DATA_READ:
    c := queued_value(op.set, op.data_way);
    if !current(c, op.line) then
      error "read hit returns a stale value";
    end;
    if op.corrected then
      push_queue(op.set, op.data_way, op.line, c.fresh);
    end;
  case DATA_MOVE_READ:
    take_queued(op.set, op.data_way, found, c);
    if !found then
      c := data[op.set][op.data_way];
    end;
    x := op.victim_line;
    if !current(c, x) then
      error "window moves a stale value";
    end;
    moved.valid := true;
    moved.line := x;
    moved.dirty := source_row[op.data_way].dirty;
    moved.value := c.fresh;
  case DATA_VICTIM_READ:
    -- the victim comes through the write queue, and the pass's own push cancels its write
    x := op.victim_line;
    c := queued_value(op.set, op.data_way);
    if !current(c, x) then
      error "dirty victim written back with a stale value";
    end;
    memory[x] := true;
    push_queue(op.set, op.data_way, op.line, op.value);
  case DATA_WRITE:
    take_queued(op.set, op.data_way, found, c);
    data[op.set][op.data_way].foreign := false;
    data[op.set][op.data_way].line := op.write.tag_entry.line;
    data[op.set][op.data_way].fresh := op.value;
  end;

  -- the window drops a displaced line, writing it to memory if dirty
  if op.memory_write then
    if op.pass = POP_MIGRATION then
      if moved.dirty then
        memory[moved.line] := moved.value;
      elsif !memory[moved.line] then
        error "clean displaced line differs from memory";
      end;
    else
      memory[op.line] := op.value;
    end;
  end;
  if op.pass = POP_MIGRATION & (op.step = MIG_MOVE_WRITE_0 | op.step = MIG_MOVE_WRITE_1) then
    undefine moved;
    moved.valid := false;
  end;

  -- tag and filter RAMs, and the data cell of an emptied way goes idle
  if op.write.tag_write then
    tags[op.write.tag_set][op.write.tag_way] := op.write.tag_entry;
    if !op.write.tag_entry.valid then
      undefine data[op.write.tag_set][op.write.tag_way];
    end;
  end;
  if op.write.other_write then
    other_dirty := op.write.other_dirty;
  end;
  if op.write.filter_write then
    filter[op.write.filter_way] := op.write.filter_entry;
  end;
  if op.binv_push then
    if binv[op.binv_line].state != BINV_NONE then
      error "second back-invalidation entry for one line";
    end;
    binv[op.binv_line].state := BINV_SNOOPING;
  end;

  -- coherence bookkeeping and the tracker
  switch op.pass
  case POP_READ:
    if op.status != RES_CLOSED & op.status != RES_BINV_WAIT then
      if binv[op.line].state != BINV_NONE & !tracker[op.line].first_done then
        error "first pass completes while its line waits for back-invalidation";
      end;
      held[op.line] := true;
    end;
    tracker_result(op);
  case POP_SF_UPDATE, POP_FILL:
    tracker_result(op);
  case POP_WRITEBACK:
    if op.status = RES_DONE & binv[op.line].state != BINV_NONE & !tracker[op.line].first_done then
      error "write-back completes while its line waits for back-invalidation";
    end;
    if op.status = RES_DONE then
      held[op.line] := false;
    end;
    tracker_result(op);
  case POP_BINV_DATA:
    if op.status = RES_CLOSED then
      if closed then
        binv[op.line].state := BINV_SLEEP;
      else
        binv[op.line].state := BINV_READY;
      end;
    else
      undefine binv[op.line];
      binv[op.line].state := BINV_NONE;
    end;
  end;
end;

-- One clock cycle of the whole pipeline

procedure clock(issue : boolean; var x : Line; start_migration : boolean; pick : Way; correct : boolean;
                drain : boolean; other_issue : boolean; other_value : boolean);
var logged : RowWrite; entering : StageRegister; s : SetName;
begin
  -- P2: RAM rows read before this cycle's P5 write, closed blocks checked
  if stage[2].valid then
    s := stage[2].set;
    stage[2].other_row := other_dirty;
    if stage[2].pass = POP_OTHER then
      stage[2].row := tags[s];
    elsif stage[2].pass != POP_MIGRATION then
      stage[2].closed := closed;
      -- a pass that will be turned back never looks at its rows
      if !closed then
        stage[2].row := tags[s];
        stage[2].filter_row := filter;
      end;
    elsif stage[2].step = MIG_ROW_SOURCE | stage[2].step = MIG_ROW_DEST then
      stage[2].row := tags[s];
    end;
  end;

  -- P1: chunk map read
  if stage[1].valid & home_pass(stage[1].pass) then
    stage[1].set := map;
  end;

  -- P4 and P5
  if stage[4].valid then
    decide(stage[4], pick, correct);
    if OTHER_DOMAIN = 1 & stage[4].write.tag_write then
      if stage[4].write.tag_set = SET_A then
        stage[4].write.other_write := true;
        stage[4].write.other_dirty := stage[4].other_row;
      end;
    end;
    undefine stage[4].other_row;
  end;
  perform(stage[5], logged, drain);

  -- slot 7 changes the tables at P1, seen from the next cycle
  if stage[1].valid & stage[1].pass = POP_MIGRATION then
    switch stage[1].step
    case MIG_CLOSE:
      closed := true;
    case MIG_COMMIT:
      map := other_set(migration_source);
      closed := false;
      undefine migration_source;
      undefine source_row;
      undefine dest_free;
      for y : Line do
        if tracker[y].phase = T_SLEEP then
          tracker[y].phase := T_READY;
        end;
        if binv[y].state = BINV_SLEEP then
          binv[y].state := BINV_READY;
        end;
      end;
    end;
  end;

  -- wake passes waiting for a back-invalidation entry, release trackers whose queued writes have landed
  for y : Line do
    if tracker[y].phase = T_BINV_WAIT & binv[y].state = BINV_NONE then
      tracker[y].phase := T_READY;
    end;
    if tracker[y].phase = T_QUEUED & !queue_holds_line(y) then
      undefine tracker[y];
      tracker[y].phase := T_IDLE;
    end;
  end;

  -- P0: a home pass in slots 0 to 6, the migration engine in slot 7
  undefine entering;
  entering.valid := false;
  if slot = MIGRATION_SLOT then
    if migration_step = MIG_IDLE & start_migration then
      migration_step := MIG_CLOSE;
      migration_source := map;
      migration_count := migration_count + 1;
    elsif migration_step != MIG_IDLE then
      migration_step := next_step(migration_step);
    end;
    if migration_step != MIG_IDLE then
      entering.valid := true;
      entering.pass := POP_MIGRATION;
      entering.step := migration_step;
      switch migration_step
      case MIG_ROW_DEST, MIG_MOVE_WRITE_0, MIG_MOVE_WRITE_1:
        entering.set := other_set(migration_source);
      else
        entering.set := migration_source;
      end;
      if migration_step = MIG_COMMIT then
        migration_step := MIG_IDLE;
      end;
    end;
    booked_last := false;
  elsif issue then
    entering.valid := true;
    entering.line := x;
    if binv[x].state = BINV_READY then
      entering.pass := POP_BINV_DATA;
      entering.value := binv[x].value;
      binv[x].state := BINV_BUSY;
    else
      entering.pass := tracker[x].pass;
      if entering.pass = POP_FILL | entering.pass = POP_WRITEBACK then
        entering.value := tracker[x].value;
      end;
      tracker[x].phase := T_BUSY;
    end;
    booked_last := entering.pass = POP_READ;
  elsif other_issue then
    entering.valid := true;
    entering.pass := POP_OTHER;
    entering.set := SET_A;
    entering.value := other_value;
    booked_last := false;
  else
    booked_last := false;
  end;

  -- advance the stages
  for i : StageIndex do
    if 5 - i > 0 then
      stage[5 - i] := stage[4 - i];
    end;
  end;
  stage[0] := entering;
  write_log[1] := write_log[0];
  write_log[0] := logged;

  -- a logged write that no pass in P3 or P4 will bypass goes idle
  if !stage[4].valid then
    clear_write(write_log[1]);
    if !stage[3].valid then
      clear_write(write_log[0]);
    end;
  end;
  if slot = FRAME_SLOTS - 1 then
    slot := 0;
  else
    slot := slot + 1;
  end;

  -- slot 7 never issues a home pass, so the booking of the cycle before it is forgotten
  if slot = MIGRATION_SLOT then
    booked_last := false;
  end;
end;

-- The victim pick and the corrected write-back matter only to a pass in P4 that is not turned
-- back, the drain choice only while a write is queued
function choice_matters(pick : Way; correct : boolean; drain : boolean) : boolean;
begin
  if pick != 0 | correct then
    if !stage[4].valid then
      return false;
    end;
    if !home_pass(stage[4].pass) then
      return false;
    end;
    if stage[4].closed then
      return false;
    end;
    if correct & stage[4].pass != POP_READ then
      return false;
    end;
  end;
  return drain | queue[0].valid;
end;

-- The home passes share one domain, so the issue hold reads as no home pass in the cycle
-- after a home pass
function home_pass_issued_last() : boolean;
begin
  return stage[0].valid & home_pass(stage[0].pass);
end;

function other_in_flight() : boolean;
begin
  return exists i : StageIndex do stage[i].valid & stage[i].pass = POP_OTHER end;
end;

function can_issue(x : Line) : boolean;
begin
  if home_pass_issued_last() then
    return false;
  end;
  if binv[x].state = BINV_READY then
    return true;
  end;
  if tracker[x].phase != T_READY then
    return false;
  end;
  -- a pass that has not yet taken the filter state waits behind the entry
  if !tracker[x].first_done & binv[x].state != BINV_NONE then
    return false;
  end;
  -- two passes that book data-out cycles never issue back to back
  if tracker[x].pass = POP_READ & booked_last then
    return false;
  end;
  -- a filter update that needs an entry waits until one is free
  if tracker[x].pass = POP_SF_UPDATE & binv_in_use() >= BINV_ENTRIES then
    return false;
  end;
  -- a pass that can place a line issues only with a write-queue entry booked for it
  if books_room(tracker[x].pass) & queue_owed() + 1 > QUEUE_ENTRIES then
    return false;
  end;
  return true;
end;

-- Start: lines of the chunk nowhere, a clean foreign line in way 0 of both sets

startstate
begin
  undefine tags;
  undefine data;
  for s : SetName do
    for w : Way do
      tags[s][w].valid := false;
    end;
  end;
  for s : SetName do
    tags[s][0].valid := true;
    tags[s][0].foreign := true;
    tags[s][0].dirty := false;
    data[s][0].foreign := true;
    data[s][0].fresh := true;
  end;
  undefine filter;
  for w : FilterWay do
    filter[w].valid := false;
  end;
  map := SET_A;
  closed := false;
  undefine stage;
  for i : StageIndex do
    stage[i].valid := false;
  end;
  for i : LogIndex do
    clear_write(write_log[i]);
  end;
  undefine queue;
  for i : QueueIndex do
    queue[i].valid := false;
  end;
  undefine tracker;
  undefine binv;
  for y : Line do
    tracker[y].phase := T_IDLE;
    binv[y].state := BINV_NONE;
    memory[y] := true;
    held[y] := false;
  end;
  slot := 0;
  booked_last := false;
  migration_step := MIG_IDLE;
  migration_count := 0;
  undefine migration_source;
  undefine source_row;
  undefine dest_free;
  undefine moved;
  moved.valid := false;
  other_dirty := false;
  other_written := false;
end;

-- Clock

-- Another domain's passes may hold the data port in any cycle, so an idle P5 of this model
-- need not drain the write queue
ruleset pick : Way; correct : boolean; drain : boolean do
  rule "cycle"
    choice_matters(pick, correct, drain)
  ==>
  var x : Line;
  begin
    clock(false, x, false, pick, correct, drain, false, false);
  end;

  rule "cycle, migration starts"
    slot = MIGRATION_SLOT & migration_step = MIG_IDLE & migration_count < MIGRATION_LIMIT
    & choice_matters(pick, correct, drain)
  ==>
  var x : Line;
  begin
    clock(false, x, true, pick, correct, drain, false, false);
  end;

  ruleset x : Line do
    rule "cycle, pass issued"
      slot != MIGRATION_SLOT & can_issue(x) & choice_matters(pick, correct, drain)
    ==>
    var y : Line;
    begin
      y := x;
      clock(true, y, false, pick, correct, drain, false, false);
    end;
  end;

  -- Another domain's pass is not held by a home pass, and its write-back hit may set or clear
  -- the dirty bit of its way
  ruleset dirty : boolean do
    rule "cycle, another domain's pass issued"
      OTHER_DOMAIN = 1 & slot != MIGRATION_SLOT & !other_in_flight()
      & choice_matters(pick, correct, drain)
    ==>
    var x : Line;
    begin
      clock(false, x, false, pick, correct, drain, true, dirty);
    end;
  end;
end;

-- Requests and answers from outside the pipeline

ruleset x : Line do
  rule "core reads the line"
    tracker[x].phase = T_IDLE & binv[x].state = BINV_NONE
  ==>
  begin
    tracker[x].phase := T_READY;
    tracker[x].pass := POP_READ;
    tracker[x].first_done := false;
    tracker[x].filter_due := false;
  end;

  rule "core writes the line back"
    WRITEBACKS = 1 & tracker[x].phase = T_IDLE & binv[x].state = BINV_NONE & held[x]
  ==>
  begin
    tracker[x].phase := T_READY;
    tracker[x].pass := POP_WRITEBACK;
    tracker[x].value := true;
    tracker[x].first_done := false;
    tracker[x].filter_due := false;
  end;

  -- An entry waits for a tracker that has already taken the filter state
  ruleset dirty : boolean do
    rule "core answers BACK_INV"
      binv[x].state = BINV_SNOOPING
      & (tracker[x].phase = T_IDLE
         | ((tracker[x].phase = T_READY | tracker[x].phase = T_SLEEP
             | tracker[x].phase = T_BINV_WAIT) & !tracker[x].first_done))
    ==>
    begin
      held[x] := false;
      if tracker[x].phase != T_IDLE & tracker[x].pass = POP_WRITEBACK then
        -- the write-back buffer answers, and its own write-back turns stale
        binv[x].state := BINV_READY;
        binv[x].value := tracker[x].value;
        undefine tracker[x];
        tracker[x].phase := T_IDLE;
      elsif dirty then
        binv[x].state := BINV_READY;
        binv[x].value := true;
      else
        undefine binv[x];
        binv[x].state := BINV_NONE;
      end;
    end;
  end;
end;

-- Properties

function copies(x : Line) : 0..2 * WAY_COUNT;
var count : 0..2 * WAY_COUNT;
begin
  count := 0;
  for s : SetName do
    for w : Way do
      if tags[s][w].valid then
        if !tags[s][w].foreign & tags[s][w].line = x then
          count := count + 1;
        end;
      end;
    end;
  end;
  return count;
end;

invariant "a line sits in at most one way"
  forall x : Line do
    copies(x) <= 1
  end;

invariant "outside a window every line sits in its mapped set"
  (migration_step = MIG_IDLE & !closed)
  -> forall w : Way do
       !tags[other_set(map)][w].valid | tags[other_set(map)][w].foreign
     end;

invariant "every LLC line holds the latest value"
  forall s : SetName do
    forall w : Way do
      (tags[s][w].valid & !tags[s][w].foreign)
      -> way_current(s, w)
    end
  end;

invariant "a clean LLC line matches memory"
  forall s : SetName do
    forall w : Way do
      (tags[s][w].valid & !tags[s][w].foreign & !tags[s][w].dirty)
      -> memory[tags[s][w].line]
    end
  end;

invariant "another domain's way keeps its last write"
  other_dirty = other_written;

invariant "a filter entry is never duplicated"
  forall u : FilterWay do
    forall v : FilterWay do
      (u != v & filter[u].valid & filter[v].valid) -> filter[u].line != filter[v].line
    end
  end;

invariant "filter covers every private copy"
  FILTER_MODEL = 1
  -> forall x : Line do
       held[x]
       -> ((exists w : FilterWay do filter[w].valid & filter[w].line = x end)
           | binv[x].state != BINV_NONE
           | (tracker[x].phase != T_IDLE & tracker[x].filter_due))
     end;

-- A sleeping pass is woken only by a commit, so one must still be on its way
function commit_coming() : boolean;
begin
  if migration_step != MIG_IDLE then
    return true;
  end;
  for i : StageIndex do
    if i <= 1 & stage[i].valid then
      if stage[i].pass = POP_MIGRATION & stage[i].step = MIG_COMMIT then
        return true;
      end;
    end;
  end;
  return false;
end;

invariant "a pass turned back by a closed block has a commit coming"
  forall x : Line do
    (tracker[x].phase = T_SLEEP | binv[x].state = BINV_SLEEP) -> commit_coming()
  end;

-- Situations that each run must reach, so that a cut cannot leave an invariant true by default.
-- A run without the feature counts the cover as reached at once.

cover "three home passes in flight"
  LINE_COUNT < 3
  | exists i : StageIndex do
      exists j : StageIndex do
        exists k : StageIndex do
          i < j & j < k
          & stage[i].valid & home_pass(stage[i].pass)
          & stage[j].valid & home_pass(stage[j].pass)
          & stage[k].valid & home_pass(stage[k].pass)
        end
      end
    end;

cover "a tracker sleeps on a closed block"
  MIGRATION_LIMIT = 0
  | exists x : Line do tracker[x].phase = T_SLEEP end;

cover "the window's move read takes a queued write"
  MIGRATION_LIMIT = 0
  | (stage[5].valid & stage[5].pass = POP_MIGRATION & stage[5].data = DATA_MOVE_READ
     & queue_holds(stage[5].set, stage[5].data_way));

-- Without write-backs the only dirty lines are back-invalidation data written on a hit. With
-- one entry a booked pass issues only into an empty queue and no corrected write-back is
-- queued, so the queue is still empty when the victim is read.
cover "a victim read takes a queued write"
  WRITEBACKS = 0 | QUEUE_ENTRIES < 2
  | stage[5].valid & home_pass(stage[5].pass) & stage[5].data = DATA_VICTIM_READ
  & queue_holds(stage[5].set, stage[5].data_way);

cover "a fill sleeps on a closed block"
  MIGRATION_LIMIT = 0
  | exists x : Line do tracker[x].phase = T_SLEEP & tracker[x].pass = POP_FILL end;

-- Two lines cannot fill the two-entry queue and still have a booked pass waiting
cover "a pass waits for a write-queue booking"
  LINE_COUNT < 3
  | exists x : Line do
    tracker[x].phase = T_READY & books_room(tracker[x].pass) & queue_owed() + 1 > QUEUE_ENTRIES
  end;

cover "a home pass that may write the tag row meets another domain's pass at P5"
  OTHER_DOMAIN = 0
  | stage[4].valid & (stage[4].pass = POP_FILL | stage[4].pass = POP_WRITEBACK) & !stage[4].closed
  & stage[5].valid & stage[5].pass = POP_OTHER;

cover "another domain's pass meets a home tag write at P5"
  OTHER_DOMAIN = 0
  | stage[4].valid & stage[4].pass = POP_OTHER
  & stage[5].valid & home_pass(stage[5].pass) & stage[5].write.tag_write;

cover "a first pass waits for a back-invalidation entry"
  FILTER_MODEL = 0
  | exists x : Line do tracker[x].phase = T_BINV_WAIT end;

cover "a back-invalidation data pass sleeps on a closed block"
  FILTER_MODEL = 0 | MIGRATION_LIMIT = 0
  | exists x : Line do binv[x].state = BINV_SLEEP end;
