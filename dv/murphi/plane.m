-- Request and credit plane of one output

const
  NSRC: 2;            -- ingress ports sending to the output
  NCLS: 2;            -- classes
  CAP: 2;             -- credit_cap
  IDLE_LIMIT: 1;      -- half of the cap
  MODV: 8;            -- counter modulus
  START: 6;           -- every counter but idle used starts two steps before the wrap
  IUSE_START: 0;      -- idle used, which also enters the returned range check
  PARK_START: (IUSE_START + START) % MODV;  -- no idle credit is held at the start
  QMAX: 2;            -- cells waiting at one port
  CELL_BUDGET: 2;     -- cells enqueued at port 0
  HOLD_BUDGET: 1;     -- credit-hold returns at port 0
  OTHER_CELLS: 1;     -- cells enqueued at every other port, which never holds a credit back
  PARK_BUDGET: 2;     -- idle credits parked per port
  FLUSH_BUDGET: 1;    -- VOQ flushes in the whole run
  LOSS_BUDGET: 1;     -- messages lost in the whole run
  LANE_CAP: 2;        -- messages in flight per lane
  RESYNC: 2;          -- one absolute message in this many
  FLUSH_IDLE: 0;      -- 1: a flush also drops cells riding an idle credit
  PORT_RESET: 0;      -- 1: port 0 may be reset once
  DISCARD_ERROR: 1;   -- 1: a discarded returned change with no message lost is an error

  -- port counters, as the OM copies them
  P_REQ: 0;           -- P_REQ + class
  P_RET: NCLS;        -- P_RET + class
  P_IUSE: 2 * NCLS;
  P_IRET: 2 * NCLS + 1;
  NPCTR: 2 * NCLS + 2;

  -- OM counters, as the port copies them
  C_GRANT: 0;         -- C_GRANT + class
  C_PARK: NCLS;
  NCCTR: NCLS + 1;

type
  src_t: 0..NSRC-1;
  cls_t: 0..NCLS-1;
  ctr_t: 0..MODV-1;
  cells_t: 0..QMAX;
  pidx_t: 0..NPCTR-1;
  cidx_t: 0..NCCTR-1;
  lane_idx_t: 0..LANE_CAP-1;

  msg_t: record
    absolute: boolean;
    idx: pidx_t;      -- an index into the sender's counters
    val: ctr_t;
  end;

  lane_t: record
    count: 0..LANE_CAP;
    slot: array [lane_idx_t] of msg_t;
  end;

  port_t: record
    uncredited: array [cls_t] of cells_t;
    granted_cells: array [cls_t] of cells_t;
    idle_cells: array [cls_t] of cells_t;
    ctr: array [pidx_t] of ctr_t;
    sent: array [pidx_t] of ctr_t;
    seen: array [cidx_t] of ctr_t;
    since_abs: 0..RESYNC-1;
    abs_ptr: pidx_t;
    cells_left: 0..CELL_BUDGET;
    holds_left: 0..HOLD_BUDGET;
  end;

  om_src_t: record
    ctr: array [cidx_t] of ctr_t;
    sent: array [cidx_t] of ctr_t;
    seen: array [pidx_t] of ctr_t;
    since_abs: 0..RESYNC-1;
    abs_ptr: cidx_t;
    parks_left: 0..PARK_BUDGET;
  end;

var
  port: array [src_t] of port_t;
  om: array [src_t] of om_src_t;
  req_lane: array [src_t] of lane_t;
  crd_lane: array [src_t] of lane_t;
  outstanding: 0..CAP;
  in_fabric: 0..CAP;
  flushes_left: 0..FLUSH_BUDGET;
  losses_left: 0..LOSS_BUDGET;
  resets_left: 0..1;
  discarded: boolean;

-- Modular counter arithmetic
function add(a: ctr_t; b: ctr_t): ctr_t;
begin
  return (a + b) % MODV;
end;

function diff(a: ctr_t; b: ctr_t): ctr_t;
begin
  return (a + MODV - b) % MODV;
end;

-- Idle credit held at the port, by its own counters
function port_idle(s: src_t): ctr_t;
begin
  return diff(diff(port[s].seen[C_PARK], port[s].ctr[P_IUSE]), port[s].ctr[P_IRET]);
end;

-- Idle credit held at the port, as the OM sees it
function om_idle(s: src_t): ctr_t;
begin
  return diff(diff(om[s].ctr[C_PARK], om[s].seen[P_IUSE]), om[s].seen[P_IRET]);
end;

function pending(s: src_t; c: cls_t): ctr_t;
begin
  return diff(om[s].seen[P_REQ + c], om[s].ctr[C_GRANT + c]);
end;

function port_cells(s: src_t): 0..NCLS * 3 * QMAX;
var n: 0..NCLS * 3 * QMAX;
begin
  n := 0;
  for c: cls_t do
    n := n + port[s].uncredited[c] + port[s].granted_cells[c] + port[s].idle_cells[c];
  endfor;
  return n;
end;

function parked_total(): 0..NSRC * MODV;
var n: 0..NSRC * MODV;
begin
  n := 0;
  for s: src_t do
    n := n + om_idle(s);
  endfor;
  return n;
end;

-- Credits that exist between issue and release, counted where they are
function credits_in_system(): 0..255;
var n: 0..255;
begin
  n := in_fabric;
  for s: src_t do
    for c: cls_t do
      n := n + port[s].granted_cells[c] + port[s].idle_cells[c];
      n := n + diff(om[s].ctr[C_GRANT + c], port[s].seen[C_GRANT + c]);
      n := n + diff(port[s].ctr[P_RET + c], om[s].seen[P_RET + c]);
    endfor;
    n := n + port_idle(s);
    n := n + diff(om[s].ctr[C_PARK], port[s].seen[C_PARK]);
    n := n + diff(port[s].ctr[P_IRET], om[s].seen[P_IRET]);
  endfor;
  return n;
end;

-- Lane operations
procedure lane_push(var l: lane_t; absolute: boolean; idx: pidx_t; val: ctr_t);
begin
  assert l.count < LANE_CAP "push into a full lane";
  l.slot[l.count].absolute := absolute;
  l.slot[l.count].idx := idx;
  l.slot[l.count].val := val;
  l.count := l.count + 1;
end;

procedure lane_pop(var l: lane_t);
begin
  for i: lane_idx_t do
    if i + 1 < l.count then
      l.slot[i] := l.slot[i + 1];
    endif;
  endfor;
  l.count := l.count - 1;
  undefine l.slot[l.count];
end;

-- Received value and the change it makes
function received(m: msg_t; copy: ctr_t): ctr_t;
begin
  if m.absolute then
    return m.val;
  else
    return add(copy, m.val);
  endif;
end;

-- OM applies one request-lane message
procedure om_receive(s: src_t; m: msg_t);
var new_val: ctr_t;
var change: ctr_t;
var c: cls_t;
begin
  new_val := received(m, om[s].seen[m.idx]);
  change := diff(new_val, om[s].seen[m.idx]);

  if m.idx >= P_RET & m.idx < P_RET + NCLS then
    c := m.idx - P_RET;

    -- Check the change against granted plus idle used less returned
    if change > diff(add(om[s].ctr[C_GRANT + c], om[s].seen[P_IUSE]), om[s].seen[m.idx]) then
      if DISCARD_ERROR = 1 & losses_left = LOSS_BUDGET then
        if om[s].seen[P_IUSE] != port[s].ctr[P_IUSE] then
          error "OM: returned change ahead of its idle used";
        else
          error "OM: returned credits beyond granted and idle used";
        endif;
      endif;

      -- Discard it like the RTL and leave the copy for the next absolute value
      discarded := true;
      new_val := om[s].seen[m.idx];
      change := 0;
    endif;

    if change > outstanding then
      error "OM: returned credits beyond outstanding";
    endif;
    outstanding := outstanding - change;
  elsif m.idx = P_IRET then
    if change > om_idle(s) then
      error "OM: idle credit returned but not held";
    endif;
    if change > outstanding then
      error "OM: idle return beyond outstanding";
    endif;
    outstanding := outstanding - change;
  elsif m.idx = P_IUSE then
    if change > om_idle(s) then
      error "OM: idle credit used but not held";
    endif;
  else
    if change > MODV / 2 then
      error "OM: requested count moved backwards";
    endif;
  endif;

  om[s].seen[m.idx] := new_val;
end;

-- Port applies one credit-lane message
procedure port_receive(s: src_t; m: msg_t);
var new_val: ctr_t;
var change: ctr_t;
var c: cls_t;
var take: 0..MODV;
begin
  new_val := received(m, port[s].seen[m.idx]);
  change := diff(new_val, port[s].seen[m.idx]);

  if m.idx = C_PARK then
    port[s].seen[C_PARK] := new_val;
    if port_idle(s) > 1 then
      error "port: more than one idle credit held";
    endif;
  else
    c := m.idx - C_GRANT;
    if change > diff(port[s].ctr[P_REQ + c], port[s].seen[m.idx]) then
      error "port: granted credits beyond requested";
    endif;
    port[s].seen[m.idx] := new_val;

    -- Credit the oldest waiting cells and return the rest at once
    take := change;
    if take > port[s].uncredited[c] then
      take := port[s].uncredited[c];
    endif;
    port[s].uncredited[c] := port[s].uncredited[c] - take;
    port[s].granted_cells[c] := port[s].granted_cells[c] + take;
    port[s].ctr[P_RET + c] := add(port[s].ctr[P_RET + c], change - take);
  endif;
end;

procedure reset_port(s: src_t);
begin
  for c: cls_t do
    port[s].uncredited[c] := 0;
    port[s].granted_cells[c] := 0;
    port[s].idle_cells[c] := 0;
  endfor;
  for i: pidx_t do
    port[s].ctr[i] := START;
    port[s].sent[i] := START;
  endfor;
  port[s].ctr[P_IUSE] := IUSE_START;
  port[s].sent[P_IUSE] := IUSE_START;
  for i: cidx_t do
    port[s].seen[i] := START;
  endfor;
  port[s].seen[C_PARK] := PARK_START;
  port[s].since_abs := 0;
  port[s].abs_ptr := 0;
end;

startstate
begin
  for s: src_t do
    reset_port(s);
    if s = 0 then
      port[s].cells_left := CELL_BUDGET;
      port[s].holds_left := HOLD_BUDGET;
    else
      port[s].cells_left := OTHER_CELLS;
      port[s].holds_left := 0;
    endif;
    for i: cidx_t do
      om[s].ctr[i] := START;
      om[s].sent[i] := START;
    endfor;
    om[s].ctr[C_PARK] := PARK_START;
    om[s].sent[C_PARK] := PARK_START;
    for i: pidx_t do
      om[s].seen[i] := START;
    endfor;
    om[s].seen[P_IUSE] := IUSE_START;
    om[s].since_abs := 0;
    om[s].abs_ptr := 0;
    om[s].parks_left := PARK_BUDGET;
    req_lane[s].count := 0;
    crd_lane[s].count := 0;
    undefine req_lane[s].slot;
    undefine crd_lane[s].slot;
  endfor;
  outstanding := 0;
  in_fabric := 0;
  flushes_left := FLUSH_BUDGET;
  losses_left := LOSS_BUDGET;
  resets_left := PORT_RESET;
  discarded := false;
end;

ruleset s: src_t do

  -- Port: traffic
  ruleset c: cls_t do
    rule "enqueue"
      port[s].cells_left > 0 & port_cells(s) < QMAX
    ==>
    begin
      port[s].cells_left := port[s].cells_left - 1;
      if port[s].uncredited[c] = 0 & port_idle(s) = 1 then
        port[s].ctr[P_IUSE] := add(port[s].ctr[P_IUSE], 1);
        port[s].idle_cells[c] := port[s].idle_cells[c] + 1;
      else
        port[s].ctr[P_REQ + c] := add(port[s].ctr[P_REQ + c], 1);
        port[s].uncredited[c] := port[s].uncredited[c] + 1;
      endif;
    end;

    rule "launch on granted credit"
      port[s].granted_cells[c] > 0
    ==>
    begin
      port[s].granted_cells[c] := port[s].granted_cells[c] - 1;
      in_fabric := in_fabric + 1;
    end;

    rule "launch on idle credit"
      port[s].idle_cells[c] > 0
    ==>
    begin
      port[s].idle_cells[c] := port[s].idle_cells[c] - 1;
      in_fabric := in_fabric + 1;
    end;

    rule "credit-hold return and re-request"
      port[s].granted_cells[c] > 0 & port[s].holds_left > 0
    ==>
    var n: cells_t;
    begin
      n := port[s].granted_cells[c];
      port[s].holds_left := port[s].holds_left - 1;
      port[s].ctr[P_RET + c] := add(port[s].ctr[P_RET + c], n);
      port[s].ctr[P_REQ + c] := add(port[s].ctr[P_REQ + c], n);
      port[s].uncredited[c] := port[s].uncredited[c] + n;
      port[s].granted_cells[c] := 0;
    end;

    rule "flush VOQ"
      flushes_left > 0 & (FLUSH_IDLE = 1 | port[s].idle_cells[c] = 0)
      & port_cells(s) > 0
    ==>
    begin
      flushes_left := flushes_left - 1;
      port[s].uncredited[c] := 0;
      port[s].ctr[P_RET + c] := add(port[s].ctr[P_RET + c],
                                    port[s].granted_cells[c] + port[s].idle_cells[c]);
      port[s].granted_cells[c] := 0;
      port[s].idle_cells[c] := 0;
    end;
  endruleset;

  rule "return idle credit"
    port_idle(s) = 1
  ==>
  begin
    port[s].ctr[P_IRET] := add(port[s].ctr[P_IRET], 1);
  end;

  rule "port reset"
    resets_left > 0 & s = 0
  ==>
  begin
    resets_left := 0;
    reset_port(s);
  end;

  -- Port: request lane
  ruleset i: pidx_t do
    rule "port sends increment"
      req_lane[s].count < LANE_CAP & port[s].since_abs < RESYNC - 1
      & port[s].ctr[i] != port[s].sent[i]
    ==>
    begin
      lane_push(req_lane[s], false, i, diff(port[s].ctr[i], port[s].sent[i]));
      port[s].sent[i] := port[s].ctr[i];
      port[s].since_abs := port[s].since_abs + 1;
    end;
  endruleset;

  -- Absolutes to a receiver already in step change nothing, so they are left out
  rule "port sends absolute"
    req_lane[s].count < LANE_CAP
    & exists i: pidx_t do
        port[s].ctr[i] != port[s].sent[i] | om[s].seen[i] != port[s].sent[i]
      endexists
  ==>
  var i: pidx_t;
  begin
    i := port[s].abs_ptr;
    lane_push(req_lane[s], true, i, port[s].ctr[i]);
    port[s].sent[i] := port[s].ctr[i];
    port[s].since_abs := 0;
    port[s].abs_ptr := (i + 1) % NPCTR;
  end;

  rule "request lane delivers"
    req_lane[s].count > 0
  ==>
  var m: msg_t;
  begin
    m := req_lane[s].slot[0];
    lane_pop(req_lane[s]);
    om_receive(s, m);
  end;

  rule "request lane loses a message"
    req_lane[s].count > 0 & losses_left > 0
  ==>
  begin
    losses_left := losses_left - 1;
    lane_pop(req_lane[s]);
  end;

  -- OM: credit scheduler
  ruleset c: cls_t do
    rule "OM grants a credit"
      pending(s, c) > 0 & pending(s, c) <= MODV / 2 & outstanding < CAP
    ==>
    begin
      om[s].ctr[C_GRANT + c] := add(om[s].ctr[C_GRANT + c], 1);
      outstanding := outstanding + 1;
    end;
  endruleset;

  rule "OM parks an idle credit"
    om[s].parks_left > 0 & outstanding < CAP & om_idle(s) = 0
    & parked_total() < IDLE_LIMIT
    & forall t: src_t do forall c: cls_t do pending(t, c) = 0 endforall endforall
  ==>
  begin
    om[s].parks_left := om[s].parks_left - 1;
    om[s].ctr[C_PARK] := add(om[s].ctr[C_PARK], 1);
    outstanding := outstanding + 1;
  end;

  -- OM: credit lane
  ruleset i: cidx_t do
    rule "OM sends increment"
      crd_lane[s].count < LANE_CAP & om[s].since_abs < RESYNC - 1
      & om[s].ctr[i] != om[s].sent[i]
    ==>
    begin
      lane_push(crd_lane[s], false, i, diff(om[s].ctr[i], om[s].sent[i]));
      om[s].sent[i] := om[s].ctr[i];
      om[s].since_abs := om[s].since_abs + 1;
    end;
  endruleset;

  rule "OM sends absolute"
    crd_lane[s].count < LANE_CAP
    & exists i: cidx_t do
        om[s].ctr[i] != om[s].sent[i] | port[s].seen[i] != om[s].sent[i]
      endexists
  ==>
  var i: cidx_t;
  begin
    i := om[s].abs_ptr;
    lane_push(crd_lane[s], true, i, om[s].ctr[i]);
    om[s].sent[i] := om[s].ctr[i];
    om[s].since_abs := 0;
    om[s].abs_ptr := (i + 1) % NCCTR;
  end;

  rule "credit lane delivers"
    crd_lane[s].count > 0
  ==>
  var m: msg_t;
  begin
    m := crd_lane[s].slot[0];
    lane_pop(crd_lane[s]);
    port_receive(s, m);
  end;

  rule "credit lane loses a message"
    crd_lane[s].count > 0 & losses_left > 0
  ==>
  begin
    losses_left := losses_left - 1;
    lane_pop(crd_lane[s]);
  end;

endruleset;

-- OM: credited cell leaves the buffer
rule "cell leaves the OM"
  in_fabric > 0
==>
begin
  if outstanding = 0 then
    error "OM: cell freed with nothing outstanding";
  endif;
  in_fabric := in_fabric - 1;
  outstanding := outstanding - 1;
end;

rule "quiet"
  in_fabric = 0 & outstanding <= IDLE_LIMIT
  & forall s: src_t do port_cells(s) = 0 endforall
==>
begin
end;

-- A port reset drops the credits the port holds, so conservation is checked only before one
invariant "credit conservation"
  resets_left = PORT_RESET -> credits_in_system() = outstanding;

invariant "port holds at most one idle credit"
  forall s: src_t do port_idle(s) <= 1 endforall;

invariant "OM sees at most one idle credit per port"
  forall s: src_t do om_idle(s) <= 1 endforall;

liveness "every cell drains and the credits come home"
  in_fabric = 0 & outstanding <= IDLE_LIMIT
  & forall s: src_t do port_cells(s) = 0 endforall;

-- Reached at least once where the configuration allows it, so the checks above are not vacuous
cover "output at its cap"
  outstanding = CAP;

cover "cell rides an idle credit"
  exists s: src_t do exists c: cls_t do port[s].idle_cells[c] > 0 endexists endexists;

cover "idle credit returned"
  exists s: src_t do port[s].ctr[P_IRET] != START endexists;

cover "message lost"
  LOSS_BUDGET = 0 | losses_left < LOSS_BUDGET;

cover "returned change discarded"
  DISCARD_ERROR = 1 | FLUSH_IDLE = 0 | discarded;

cover "VOQ flushed"
  FLUSH_BUDGET = 0 | flushes_left < FLUSH_BUDGET;

cover "credit-hold return"
  port[0].holds_left = 0;

cover "two sources hold credits"
  NSRC = 1
  | forall s: src_t do
      port_idle(s) + port[s].granted_cells[0] + port[s].idle_cells[0] > 0
    endforall;
