-- Rurutu-LLC message protocol

const
  CORE_COUNT : 2;
  LINE_COUNT : 1;
  VALUE_COUNT : 2;
  WRITE_BACK_ENTRIES : 1;
  MEMORY_QUEUE_DEPTH : 2;

type
  Core : scalarset(CORE_COUNT);
  Line : scalarset(LINE_COUNT);
  Value : 0..VALUE_COUNT - 1;
  WaitIndex : 0..CORE_COUNT - 1;
  MemoryIndex : 0..MEMORY_QUEUE_DEPTH - 1;

  CacheState : enum { I, S, E, M };
  Opcode : enum { NO_REQUEST, RD_SHARED, RD_UNIQUE, UPGRADE, WRITEBACK };
  Snoop : enum { NO_SNOOP, SNP_SHARED, SNP_INV, BACK_INV };
  Completion : enum { NO_COMPLETION, DATALESS_GRANT, WB_PULL, WB_DONE, CMP_ERROR };
  Response : enum { NO_RESPONSE, NO_COPY, SHARED, DATA };
  Agent : enum { TRACKER, BINV_ENTRY };
  FilterState : enum { FILTER_INVALID, FILTER_SHARED, FILTER_EXCLUSIVE };
  Phase : enum {
    FIRST_PASS, SNOOPING, READ_PASS, MEMORY_READ, FILL_PASS,
    WB_DATA_WAIT, WB_DATA_PASS, GRANTED
  };
  Migration : enum { BLOCKS_OPEN, WINDOW };

  -- One line in one private cache and its write-back buffer
  PrivateLine : record
    state : CacheState;
    value : Value;
    pending : Opcode;
    buffer_value : Value;
    buffer_snooped : boolean;
  end;

  -- Messages in flight between one core and the home for one line
  Links : record
    request : Opcode;
    snoop : array [Agent] of Snoop;
    completion : Completion;
    data_out_valid : boolean;
    data_out_grant : CacheState;
    data_out_value : Value;
    response : array [Agent] of Response;
    keep_shared : array [Agent] of boolean;
    comp_ack : boolean;
    data_in_valid : array [Agent] of boolean;
    data_in_value : array [Agent] of Value;
  end;

  LlcLine : record
    valid : boolean;
    dirty : boolean;
    value : Value;
  end;

  FilterEntry : record
    state : FilterState;
    sharer : array [Core] of boolean;
  end;

  Waiter : record
    valid : boolean;
    core : Core;
    opcode : Opcode;
  end;

  Tracker : record
    active : boolean;
    requester : Core;
    opcode : Opcode;
    phase : Phase;
    first_done : boolean;
    snoop_due : array [Core] of boolean;
    data_due : array [Core] of boolean;
    data_early : array [Core] of boolean;
    has_data : boolean;
    value : Value;
    grant : CacheState;
    write_due : boolean;
    fill_due : boolean;
    filter_due : boolean;
    acked : boolean;
  end;

  BinvEntry : record
    active : boolean;
    reserve : boolean;
    to_send : array [Core] of boolean;
    snoop_due : array [Core] of boolean;
    data_due : array [Core] of boolean;
    data_early : array [Core] of boolean;
    has_data : boolean;
    value : Value;
  end;

  MemoryWrite : record
    valid : boolean;
    eviction : boolean;
  end;

  Home : record
    llc : LlcLine;
    filter : FilterEntry;
    waiting : array [WaitIndex] of Waiter;
    tracker : Tracker;
    binv : BinvEntry;
    memory : Value;
    memory_queue : array [MemoryIndex] of MemoryWrite;
    memory_newest : Value;
  end;

var
  cache : array [Core] of array [Line] of PrivateLine;
  links : array [Core] of array [Line] of Links;
  home : array [Line] of Home;
  migration : Migration;
  window_done : boolean;

-- Helpers

function next_value(v : Value) : Value;
begin
  if v = VALUE_COUNT - 1 then
    return 0;
  else
    return v + 1;
  end;
end;

-- Values count stores back from the newest, which is always 0. A store therefore ages every
-- copy of the line by one, and the two states that differ only in which absolute value is
-- newest become one.
procedure age(var v : Value);
begin
  if !isundefined(v) then
    v := next_value(v);
  end;
end;

procedure age_line(l : Line);
begin
  for c : Core do
    age(cache[c][l].value);
    age(cache[c][l].buffer_value);
    age(links[c][l].data_out_value);
    for a : Agent do
      age(links[c][l].data_in_value[a]);
    end;
  end;
  age(home[l].llc.value);
  age(home[l].tracker.value);
  age(home[l].binv.value);
  age(home[l].memory);
  age(home[l].memory_newest);
end;

function blocks_open() : boolean;
begin
  return migration = BLOCKS_OPEN;
end;

function grant_in_flight(c : Core; l : Line) : boolean;
begin
  return links[c][l].data_out_valid | links[c][l].completion = DATALESS_GRANT;
end;

function memory_queue_empty(l : Line) : boolean;
begin
  return !home[l].memory_queue[0].valid;
end;

function memory_queue_has_eviction(l : Line) : boolean;
begin
  return exists i : MemoryIndex do
    home[l].memory_queue[i].valid & home[l].memory_queue[i].eviction
  end;
end;

-- The eviction buffer's extra slot never counts toward a full write-back buffer
function write_back_buffer_full(l : Line) : boolean;
var count : 0..MEMORY_QUEUE_DEPTH;
begin
  count := 0;
  for i : MemoryIndex do
    if home[l].memory_queue[i].valid & !home[l].memory_queue[i].eviction then
      count := count + 1;
    end;
  end;
  return count >= WRITE_BACK_ENTRIES;
end;

-- Memory is read only with its queue empty, when it holds the newest write. The queue
-- therefore keeps only its occupancy and the newest value, which memory takes when the last
-- write drains.
procedure push_memory_write(l : Line; v : Value; eviction : boolean);
var placed : boolean;
begin
  placed := false;
  for i : MemoryIndex do
    if !placed & !home[l].memory_queue[i].valid then
      home[l].memory_queue[i].valid := true;
      home[l].memory_queue[i].eviction := eviction;
      placed := true;
    end;
  end;
  assert placed "memory write queue overflow";
  home[l].memory_newest := v;
end;

procedure send_snoop(c : Core; l : Line; a : Agent; kind : Snoop);
begin
  if links[c][l].snoop[a] != NO_SNOOP then
    error "second snoop from one agent in flight";
  end;
  if grant_in_flight(c, l) then
    error "snoop sent while a grant to the same core is in flight";
  end;
  links[c][l].snoop[a] := kind;
end;

procedure send_completion(c : Core; l : Line; kind : Completion);
begin
  if links[c][l].completion != NO_COMPLETION then
    error "completion link slot already in use";
  end;
  links[c][l].completion := kind;
end;

procedure send_grant(c : Core; l : Line; grant : CacheState; v : Value);
begin
  if links[c][l].data_out_valid then
    error "second data grant in flight";
  end;
  links[c][l].data_out_valid := true;
  links[c][l].data_out_grant := grant;
  links[c][l].data_out_value := v;
end;

procedure send_response(c : Core; l : Line; a : Agent; r : Response; keep : boolean);
begin
  if links[c][l].response[a] != NO_RESPONSE then
    error "second snoop response to one agent in flight";
  end;
  links[c][l].response[a] := r;
  if r = DATA then
    links[c][l].keep_shared[a] := keep;
  end;
end;

procedure send_data_in(c : Core; l : Line; a : Agent; v : Value);
begin
  if links[c][l].data_in_valid[a] then
    error "second inbound data for one agent in flight";
  end;
  links[c][l].data_in_valid[a] := true;
  links[c][l].data_in_value[a] := v;
end;

procedure retire_tracker(l : Line);
begin
  undefine home[l].tracker;
  home[l].tracker.active := false;
end;

procedure retire_binv(l : Line);
begin
  undefine home[l].binv;
  home[l].binv.active := false;
end;

procedure drop_llc(l : Line);
begin
  undefine home[l].llc;
  home[l].llc.valid := false;
end;

procedure drop_filter(l : Line);
begin
  undefine home[l].filter;
  home[l].filter.state := FILTER_INVALID;
end;

procedure write_llc_dirty(l : Line; v : Value);
begin
  home[l].llc.valid := true;
  home[l].llc.dirty := true;
  home[l].llc.value := v;
end;

-- Grant the line without data, after which the request's fields go idle
procedure grant_dataless(l : Line);
begin
  alias t : home[l].tracker do
    send_completion(t.requester, l, DATALESS_GRANT);
    undefine t.opcode;
    undefine t.grant;
    undefine t.has_data;
    undefine t.value;
    t.phase := GRANTED;
  end;
end;

-- Grant the line, after which its data and state go idle in the tracker
procedure grant_data(l : Line; v : Value);
begin
  alias t : home[l].tracker do
    send_grant(t.requester, l, t.grant, v);
    undefine t.opcode;
    undefine t.grant;
    undefine t.has_data;
    undefine t.value;
    t.phase := GRANTED;
  end;
end;

-- Read from the LLC or memory once the snoops, if any, are done
procedure read_llc_or_memory(l : Line);
begin
  if home[l].llc.valid then
    grant_data(l, home[l].llc.value);
  else
    undefine home[l].tracker.opcode;
    home[l].tracker.phase := MEMORY_READ;
  end;
end;

procedure push_binv(l : Line; reserve : boolean);
begin
  if home[l].binv.active then
    error "second back-invalidation entry for one line";
  end;
  undefine home[l].binv;
  home[l].binv.active := true;
  home[l].binv.reserve := reserve;
  home[l].binv.has_data := false;
  for c : Core do
    home[l].binv.to_send[c] := home[l].filter.sharer[c];
    home[l].binv.snoop_due[c] := false;
    home[l].binv.data_due[c] := false;
    home[l].binv.data_early[c] := false;
  end;
  drop_filter(l);
end;

-- Start

startstate
begin
  for c : Core do
    for l : Line do
      undefine cache[c][l];
      cache[c][l].state := I;
      cache[c][l].pending := NO_REQUEST;
      undefine links[c][l];
      links[c][l].request := NO_REQUEST;
      links[c][l].completion := NO_COMPLETION;
      links[c][l].data_out_valid := false;
      links[c][l].comp_ack := false;
      for a : Agent do
        links[c][l].snoop[a] := NO_SNOOP;
        links[c][l].response[a] := NO_RESPONSE;
        links[c][l].data_in_valid[a] := false;
      end;
    end;
  end;
  for l : Line do
    undefine home[l];
    drop_llc(l);
    drop_filter(l);
    for i : WaitIndex do
      home[l].waiting[i].valid := false;
    end;
    retire_tracker(l);
    retire_binv(l);
    home[l].memory := 0;
    for i : MemoryIndex do
      home[l].memory_queue[i].valid := false;
    end;
  end;
  migration := BLOCKS_OPEN;
  window_done := false;
end;

-- Cores

ruleset c : Core; l : Line do
  alias p : cache[c][l]; k : links[c][l] do

  rule "core stores"
    p.state = E | p.state = M
  ==>
  begin
    p.state := M;
    age_line(l);
    p.value := 0;
  end;

  rule "core drops a clean line"
    (p.state = S | p.state = E) & p.pending = NO_REQUEST
  ==>
  begin
    p.state := I;
    undefine p.value;
  end;

  rule "core writes back a dirty line"
    p.state = M & p.pending = NO_REQUEST
  ==>
  begin
    p.pending := WRITEBACK;
    p.buffer_value := p.value;
    p.buffer_snooped := false;
    p.state := I;
    undefine p.value;
    k.request := WRITEBACK;
  end;

  rule "core sends RD_SHARED"
    p.state = I & p.pending = NO_REQUEST
  ==>
  begin
    p.pending := RD_SHARED;
    k.request := RD_SHARED;
  end;

  rule "core sends RD_UNIQUE"
    p.state = I & p.pending = NO_REQUEST
  ==>
  begin
    p.pending := RD_UNIQUE;
    k.request := RD_UNIQUE;
  end;

  rule "core sends UPGRADE"
    p.state = S & p.pending = NO_REQUEST
  ==>
  begin
    p.pending := UPGRADE;
    k.request := UPGRADE;
  end;

  -- A core may keep or drop its copy on SNP_SHARED; the second choice exists only there
  ruleset a : Agent; keep : boolean do
    rule "core answers a snoop"
      k.snoop[a] != NO_SNOOP
      & (keep | (k.snoop[a] = SNP_SHARED & p.pending != WRITEBACK & p.state != I))
    ==>
    var kind : Snoop;
    begin
      kind := k.snoop[a];
      k.snoop[a] := NO_SNOOP;
      if a = BINV_ENTRY & kind != BACK_INV then
        error "back-invalidation entry sent a request snoop";
      end;
      if a = TRACKER & kind = BACK_INV then
        error "tracker sent BACK_INV";
      end;

      -- answer from the write-back buffer, which then holds no copy
      if p.pending = WRITEBACK then
        if p.buffer_snooped then
          send_response(c, l, a, NO_COPY, false);
        else
          p.buffer_snooped := true;
          send_response(c, l, a, DATA, false);
          send_data_in(c, l, a, p.buffer_value);
        end;
      else
        switch p.state
        case I:
          send_response(c, l, a, NO_COPY, false);
        case S, E:
          if kind = SNP_SHARED & keep then
            p.state := S;
            send_response(c, l, a, SHARED, false);
          else
            p.state := I;
            undefine p.value;
            send_response(c, l, a, NO_COPY, false);
          end;
        case M:
          send_data_in(c, l, a, p.value);
          if kind = SNP_SHARED & keep then
            p.state := S;
            send_response(c, l, a, DATA, true);
          else
            p.state := I;
            undefine p.value;
            send_response(c, l, a, DATA, false);
          end;
        end;
      end;
    end;
  end;

  rule "core receives a data grant"
    k.data_out_valid
  ==>
  begin
    switch p.pending
    case RD_SHARED:
      if k.data_out_grant != S & k.data_out_grant != E then
        error "RD_SHARED granted neither S nor E";
      end;
    case RD_UNIQUE, UPGRADE:
      if k.data_out_grant != M then
        error "RD_UNIQUE or UPGRADE granted without M";
      end;
    else
      error "data grant without a read pending";
    end;
    p.state := k.data_out_grant;
    p.value := k.data_out_value;
    p.pending := NO_REQUEST;
    k.data_out_valid := false;
    undefine k.data_out_grant;
    undefine k.data_out_value;
    if k.comp_ack then
      error "second CompAck in flight";
    end;
    k.comp_ack := true;
  end;

  rule "core receives a completion"
    k.completion != NO_COMPLETION
  ==>
  var kind : Completion;
  begin
    kind := k.completion;
    k.completion := NO_COMPLETION;
    switch kind
    case DATALESS_GRANT:
      if p.pending != UPGRADE then
        error "dataless grant without an UPGRADE pending";
      end;
      if p.state != S then
        error "dataless grant to a core that holds no copy";
      end;
      p.state := M;
      p.pending := NO_REQUEST;
      if k.comp_ack then
        error "second CompAck in flight";
      end;
      k.comp_ack := true;
    case WB_PULL:
      if p.pending != WRITEBACK then
        error "WB_PULL without a write-back pending";
      end;
      send_data_in(c, l, TRACKER, p.buffer_value);
    case WB_DONE:
      if p.pending != WRITEBACK then
        error "WB_DONE without a write-back pending";
      end;
      p.pending := NO_REQUEST;
      undefine p.buffer_value;
      undefine p.buffer_snooped;
    case CMP_ERROR:
      if p.pending != RD_SHARED & p.pending != RD_UNIQUE then
        error "error completion without a read pending";
      end;
      p.pending := NO_REQUEST;
    end;
  end;

  end;
end;

-- Home: arrival and per-address order

ruleset c : Core; l : Line do
  rule "home accepts a request"
    links[c][l].request != NO_REQUEST
  ==>
  var placed : boolean;
  begin
    placed := false;
    for i : WaitIndex do
      if !placed & !home[l].waiting[i].valid then
        home[l].waiting[i].valid := true;
        home[l].waiting[i].core := c;
        home[l].waiting[i].opcode := links[c][l].request;
        placed := true;
      end;
    end;
    assert placed "request queue overflow";
    links[c][l].request := NO_REQUEST;
  end;
end;

ruleset l : Line do
  -- A write-back is pulled once it has its tracker
  rule "home allocates a tracker"
    home[l].waiting[0].valid & !home[l].tracker.active & !home[l].binv.active
  ==>
  begin
    alias t : home[l].tracker do
      undefine t;
      t.active := true;
      t.requester := home[l].waiting[0].core;
      t.opcode := home[l].waiting[0].opcode;
      if t.opcode = WRITEBACK then
        send_completion(t.requester, l, WB_PULL);
        t.phase := WB_DATA_WAIT;
      else
        t.phase := FIRST_PASS;
      end;
      t.first_done := false;
      t.has_data := false;
      t.write_due := false;
      t.fill_due := false;
      t.filter_due := false;
      t.acked := false;
      for c : Core do
        t.snoop_due[c] := false;
        t.data_due[c] := false;
        t.data_early[c] := false;
      end;
    end;
    for i : WaitIndex do
      if i < CORE_COUNT - 1 then
        home[l].waiting[i] := home[l].waiting[i + 1];
      end;
    end;
    undefine home[l].waiting[CORE_COUNT - 1];
    home[l].waiting[CORE_COUNT - 1].valid := false;
  end;
end;

-- Home: first pass

ruleset l : Line do
  alias t : home[l].tracker; f : home[l].filter do

  rule "first pass answers a read with ERROR"
    t.active & t.phase = FIRST_PASS & blocks_open() & !home[l].binv.active
    & (t.opcode = RD_SHARED | t.opcode = RD_UNIQUE)
  ==>
  begin
    send_completion(t.requester, l, CMP_ERROR);
    retire_tracker(l);
  end;

  ruleset defer : boolean do
    rule "first pass"
      t.active & t.phase = FIRST_PASS & blocks_open() & !home[l].binv.active
      & t.opcode != WRITEBACK
      & (defer -> f.state = FILTER_INVALID)
    ==>
    var r : Core; others : boolean; owner_other : boolean;
    begin
      r := t.requester;
      t.first_done := true;

      -- count the other holders, ignoring the requester's own stale bit
      others := false;
      owner_other := false;
      if f.state != FILTER_INVALID then
        for c : Core do
          if c != r & f.sharer[c] then
            others := true;
            if f.state = FILTER_EXCLUSIVE then
              owner_other := true;
            end;
          end;
        end;
      end;

      -- an UPGRADE from a core the filter no longer lists is a RD_UNIQUE
      if t.opcode = UPGRADE then
        if f.state = FILTER_INVALID | !f.sharer[r] then
          t.opcode := RD_UNIQUE;
        end;
      end;

      switch t.opcode
      case RD_SHARED:
        if owner_other then
          for c : Core do
            if c != r & f.sharer[c] then
              send_snoop(c, l, TRACKER, SNP_SHARED);
              t.snoop_due[c] := true;
            end;
          end;
          f.state := FILTER_SHARED;
          f.sharer[r] := true;
          t.grant := S;
          t.phase := SNOOPING;
        else
          if others then
            t.grant := S;
            f.state := FILTER_SHARED;
            f.sharer[r] := true;
          elsif defer then
            t.grant := E;
            t.filter_due := true;
          else
            t.grant := E;
            f.state := FILTER_EXCLUSIVE;
            for c : Core do
              f.sharer[c] := (c = r);
            end;
          end;
          read_llc_or_memory(l);
        end;

      case RD_UNIQUE, UPGRADE:
        for c : Core do
          if c != r & f.state != FILTER_INVALID then
            if f.sharer[c] then
              send_snoop(c, l, TRACKER, SNP_INV);
              t.snoop_due[c] := true;
            end;
          end;
        end;
        if defer then
          t.filter_due := true;
        else
          f.state := FILTER_EXCLUSIVE;
          for c : Core do
            f.sharer[c] := (c = r);
          end;
        end;
        t.grant := M;
        if others then
          t.phase := SNOOPING;
        elsif t.opcode = UPGRADE then
          grant_dataless(l);
        else
          read_llc_or_memory(l);
        end;
      end;
    end;
  end;

  -- Home: continuation passes and steps that need no pass

  rule "snoops complete"
    t.active & t.phase = SNOOPING
    & !(exists c : Core do t.snoop_due[c] | t.data_due[c] end)
  ==>
  begin
    if t.has_data then
      switch t.opcode
      case RD_SHARED:
        -- the snoop data stays in the tracker until its LLC write
        t.write_due := true;
        send_grant(t.requester, l, S, t.value);
        undefine t.opcode;
        undefine t.grant;
        t.phase := GRANTED;
      case RD_UNIQUE:
        grant_data(l, t.value);
      else
        error "snoop data for a dataless UPGRADE";
      end;
    elsif t.opcode = UPGRADE then
      grant_dataless(l);
    else
      undefine t.opcode;
      t.phase := READ_PASS;
    end;
  end;

  rule "read pass"
    t.active & t.phase = READ_PASS & blocks_open()
  ==>
  begin
    read_llc_or_memory(l);
  end;

  rule "memory read"
    t.active & t.phase = MEMORY_READ & memory_queue_empty(l)
  ==>
  begin
    t.has_data := true;
    t.value := home[l].memory;
    t.phase := FILL_PASS;
  end;

  -- The requester gets the line at once. With the blocks closed the tracker keeps the line
  -- and places it once they reopen.
  rule "fill pass"
    t.active & t.phase = FILL_PASS
  ==>
  var v : Value;
  begin
    v := t.value;
    grant_data(l, v);
    if blocks_open() then
      if !home[l].llc.valid then
        home[l].llc.valid := true;
        home[l].llc.dirty := false;
        home[l].llc.value := v;
      end;
    else
      t.fill_due := true;
      t.value := v;
    end;
  end;

  rule "held fill pass"
    t.active & t.fill_due & blocks_open()
  ==>
  begin
    if !home[l].llc.valid then
      home[l].llc.valid := true;
      home[l].llc.dirty := false;
      home[l].llc.value := t.value;
    end;
    t.fill_due := false;
    undefine t.value;
  end;

  rule "snoop data pass"
    t.active & t.write_due & blocks_open()
  ==>
  begin
    write_llc_dirty(l, t.value);
    t.write_due := false;
    undefine t.has_data;
    undefine t.value;
  end;

  rule "filter update pass"
    t.active & t.filter_due & blocks_open()
  ==>
  begin
    if f.state != FILTER_INVALID then
      error "deferred filter update finds an entry";
    end;
    f.state := FILTER_EXCLUSIVE;
    for c : Core do
      f.sharer[c] := (c = t.requester);
    end;
    t.filter_due := false;
  end;

  -- The one pass of a write-back: the owner's data is written, a stale one dropped
  rule "write-back pass"
    t.active & t.phase = WB_DATA_PASS & blocks_open() & !home[l].binv.active
  ==>
  begin
    if f.state = FILTER_EXCLUSIVE & f.sharer[t.requester] then
      drop_filter(l);
      write_llc_dirty(l, t.value);
    end;
    send_completion(t.requester, l, WB_DONE);
    retire_tracker(l);
  end;

  rule "tracker retires"
    t.active & t.phase = GRANTED & t.acked & !t.write_due & !t.fill_due & !t.filter_due
  ==>
  begin
    retire_tracker(l);
  end;

  end;
end;

-- Home: messages from the cores

ruleset c : Core; l : Line do
  alias t : home[l].tracker; b : home[l].binv; k : links[c][l] do

  rule "home receives a tracker snoop response"
    k.response[TRACKER] != NO_RESPONSE
  ==>
  begin
    if !t.active then
      error "snoop response with no tracker";
    elsif !t.snoop_due[c] then
      error "snoop response the tracker does not expect";
    end;
    if k.response[TRACKER] != DATA & t.data_early[c] then
      error "snoop data without a DATA response";
    end;
    switch k.response[TRACKER]
    case SHARED:
      if t.opcode != RD_SHARED then
        error "SHARED response to SNP_INV";
      end;
    case DATA:
      if t.opcode != RD_SHARED & k.keep_shared[TRACKER] then
        error "core kept a copy after SNP_INV";
      end;
      t.data_due[c] := !t.data_early[c];
      t.data_early[c] := false;
    end;
    t.snoop_due[c] := false;
    k.response[TRACKER] := NO_RESPONSE;
    undefine k.keep_shared[TRACKER];
  end;

  rule "home receives tracker data"
    k.data_in_valid[TRACKER]
  ==>
  begin
    if !t.active then
      error "inbound data with no tracker";
    elsif t.phase = WB_DATA_WAIT & t.requester = c then
      t.has_data := true;
      t.value := k.data_in_value[TRACKER];
      t.phase := WB_DATA_PASS;
    elsif t.data_due[c] | t.snoop_due[c] then
      if t.has_data then
        error "snoop data from two cores";
      end;
      t.has_data := true;
      t.value := k.data_in_value[TRACKER];
      t.data_early[c] := !t.data_due[c];
      t.data_due[c] := false;
    else
      error "inbound data the tracker does not expect";
    end;
    k.data_in_valid[TRACKER] := false;
    undefine k.data_in_value[TRACKER];
  end;

  rule "home receives CompAck"
    k.comp_ack
  ==>
  begin
    if !t.active then
      error "CompAck with no tracker";
    elsif t.requester != c | t.phase != GRANTED | t.acked then
      error "CompAck the tracker does not expect";
    end;
    t.acked := true;
    k.comp_ack := false;
  end;

  rule "home receives a back-invalidation response"
    k.response[BINV_ENTRY] != NO_RESPONSE
  ==>
  begin
    if !b.active then
      error "BACK_INV response with no entry";
    elsif !b.snoop_due[c] then
      error "BACK_INV response the entry does not expect";
    end;
    if k.response[BINV_ENTRY] != DATA & b.data_early[c] then
      error "back-invalidation data without a DATA response";
    end;
    switch k.response[BINV_ENTRY]
    case SHARED:
      error "SHARED response to BACK_INV";
    case DATA:
      if k.keep_shared[BINV_ENTRY] then
        error "core kept a copy after BACK_INV";
      end;
      b.data_due[c] := !b.data_early[c];
      b.data_early[c] := false;
    end;
    b.snoop_due[c] := false;
    k.response[BINV_ENTRY] := NO_RESPONSE;
    undefine k.keep_shared[BINV_ENTRY];
  end;

  rule "home receives back-invalidation data"
    k.data_in_valid[BINV_ENTRY]
  ==>
  begin
    if !b.active then
      error "back-invalidation data with no entry";
    elsif !b.data_due[c] & !b.snoop_due[c] then
      error "back-invalidation data the entry does not expect";
    end;
    if b.has_data then
      error "back-invalidation data from two cores";
    end;
    b.has_data := true;
    b.value := k.data_in_value[BINV_ENTRY];
    b.data_early[c] := !b.data_due[c];
    b.data_due[c] := false;
    k.data_in_valid[BINV_ENTRY] := false;
    undefine k.data_in_value[BINV_ENTRY];
  end;

  -- An entry queues behind a tracker that has taken the filter state before it
  rule "back-invalidation entry sends BACK_INV"
    b.active & b.to_send[c] & !(t.active & t.first_done)
  ==>
  begin
    send_snoop(c, l, BINV_ENTRY, BACK_INV);
    b.to_send[c] := false;
    b.snoop_due[c] := true;
  end;

  end;
end;

-- Home: back-invalidation buffer, LLC victims and memory

ruleset l : Line do
  alias b : home[l].binv do

  -- A filter victim chosen by another line's allocation, whatever its tracker does
  rule "filter evicts the entry"
    home[l].filter.state != FILTER_INVALID & !b.active & blocks_open()
  ==>
  begin
    push_binv(l, false);
  end;

  rule "back-invalidation data pass"
    b.active & b.has_data & blocks_open()
    & (home[l].llc.valid | !write_back_buffer_full(l))
    & !(exists c : Core do b.to_send[c] | b.snoop_due[c] | b.data_due[c] end)
  ==>
  begin
    if home[l].llc.valid then
      write_llc_dirty(l, b.value);
    else
      push_memory_write(l, b.value, false);
    end;
    retire_binv(l);
  end;

  rule "back-invalidation entry retires"
    b.active & !b.has_data
    & !(exists c : Core do b.to_send[c] | b.snoop_due[c] | b.data_due[c] end)
  ==>
  begin
    retire_binv(l);
  end;

  -- An LLC victim chosen by another line's allocation
  rule "LLC evicts the line"
    home[l].llc.valid & blocks_open()
    & (!home[l].llc.dirty | !write_back_buffer_full(l))
  ==>
  begin
    if home[l].llc.dirty then
      push_memory_write(l, home[l].llc.value, false);
    end;
    drop_llc(l);
  end;

  rule "memory takes a write"
    home[l].memory_queue[0].valid
  ==>
  begin
    for i : MemoryIndex do
      if i < MEMORY_QUEUE_DEPTH - 1 then
        home[l].memory_queue[i] := home[l].memory_queue[i + 1];
      end;
    end;
    undefine home[l].memory_queue[MEMORY_QUEUE_DEPTH - 1];
    home[l].memory_queue[MEMORY_QUEUE_DEPTH - 1].valid := false;
    if memory_queue_empty(l) then
      home[l].memory := home[l].memory_newest;
      undefine home[l].memory_newest;
    end;
  end;

  end;
end;

-- Migration of the line's blocks

rule "migration closes the blocks"
  migration = BLOCKS_OPEN
  & !(exists l : Line do
        (home[l].binv.active & home[l].binv.reserve) | memory_queue_has_eviction(l)
      end)
==>
begin
  migration := WINDOW;
  window_done := false;
end;

ruleset l : Line; displace : boolean do
  rule "LLC window moves the line"
    migration = WINDOW & !window_done
  ==>
  begin
    if displace & home[l].llc.valid then
      if home[l].llc.dirty then
        push_memory_write(l, home[l].llc.value, true);
      end;
      drop_llc(l);
    end;
    window_done := true;
  end;

  rule "filter window moves the entry"
    migration = WINDOW & !window_done
  ==>
  begin
    if displace & home[l].filter.state != FILTER_INVALID then
      push_binv(l, true);
    end;
    window_done := true;
  end;
end;

rule "migration commits"
  migration = WINDOW & window_done
==>
begin
  migration := BLOCKS_OPEN;
  window_done := false;
end;

-- Properties

invariant "single writer, multiple readers"
  forall l : Line do
    forall c : Core do
      forall d : Core do
        (c != d & (cache[c][l].state = E | cache[c][l].state = M))
        -> cache[d][l].state = I
      end
    end
  end;

invariant "filter covers every private copy"
  forall l : Line do
    forall c : Core do
      cache[c][l].state != I
      -> ((home[l].filter.state != FILTER_INVALID & home[l].filter.sharer[c])
          | (home[l].binv.active
             & (home[l].binv.to_send[c] | home[l].binv.snoop_due[c]))
          | (home[l].tracker.active
             & (home[l].tracker.snoop_due[c]
                | (home[l].tracker.filter_due & home[l].tracker.requester = c))))
    end
  end;

invariant "every private copy holds the latest value"
  forall l : Line do
    forall c : Core do
      cache[c][l].state != I -> cache[c][l].value = 0
    end
  end;

liveness "every request completes"
  forall l : Line do
    home[l].waiting[0].valid = false & !home[l].tracker.active & !home[l].binv.active
    & forall c : Core do cache[c][l].pending = NO_REQUEST end
  end;

-- Situations that the model must reach, so that a cut cannot leave a property true by default

cover "a write-back and an eviction wait for memory together"
  exists l : Line do
    home[l].memory_queue[0].valid & home[l].memory_queue[MEMORY_QUEUE_DEPTH - 1].valid
  end;

cover "a memory read waits for a queued write"
  exists l : Line do
    home[l].tracker.active & home[l].tracker.phase = MEMORY_READ & !memory_queue_empty(l)
  end;

cover "snoop data arrives before its response"
  exists l : Line do
    home[l].tracker.active & exists c : Core do home[l].tracker.data_early[c] end
  end;

cover "a write-back buffer answers BACK_INV with data"
  exists c : Core do
    exists l : Line do
      cache[c][l].pending = WRITEBACK & links[c][l].response[BINV_ENTRY] = DATA
    end
  end;

cover "a fill waits for the blocks to reopen"
  exists l : Line do
    home[l].tracker.active & home[l].tracker.fill_due
  end;

cover "a first pass waits while the blocks are closed"
  exists l : Line do
    migration = WINDOW & home[l].tracker.active & home[l].tracker.phase = FIRST_PASS
  end;
