-- Request and credit plane of one OM

const
  NSRC: 1;            -- ingress ports sending to the OM
  NOUT: 2;            -- outputs of the OM, so a group holds NOUT counters
  NCLS: 1;            -- classes
  CAP: 1;             -- credit_cap per output
  IDLE_LIMIT: 1;      -- parked idle credits per output
  MODV: 8;            -- counter modulus
  START: 6;           -- counters start two steps before the wrap
  IUSE_START: 6;      -- idle used
  PARK_START: (IUSE_START + START) % MODV;  -- no idle credit is held at the start
  CAN_START: 3;       -- cancelled
  GRANT_START: (START + MODV - CAN_START) % MODV;  -- requested less cancelled less granted is 0
  DMAX: 1;            -- largest delta of an increment field
  QMAX: 2;            -- cells waiting at one port
  CELL_BUDGET: 2;     -- cells enqueued at port 0
  OTHER_CELLS: 1;     -- cells enqueued at every other port
  HOLD_BUDGET: 0;     -- credit-hold returns at port 0
  PARK_BUDGET: 2;     -- idle credits parked per port
  FLUSH_BUDGET: 1;    -- VOQ flushes in the whole run
  LOSS_BUDGET: 1;     -- words lost in the whole run
  LOSS_LANE: 0;       -- lane that may lose a word: 0 either, 1 request, 2 credit
  LOSS_DRAIN: 0;      -- 1: a word is lost only while port 0 waits for the absolute rotation
  LANE_CAP: 2;        -- words in flight per lane, one meeting
  RESYNC: 2;          -- at least one absolute meeting in this many
  DISCARD_ERROR: 1;   -- 1: a discarded change with no word lost is an error
  PORT_RESET: 0;      -- restarts of port 0 through the handshake, 0 to 2
  CLEAR_EPOCH: 1;     -- 0: the OM discards a CLEAR word of the toggled epoch
  CLEAR_RECLAIM: 1;   -- 0: the OM keeps the restarted port's open counts outstanding
  FATAL: 0;           -- 1: the restart drops the port's cells without returning their credits
  CANCEL: 1;          -- 0: a flush drops uncredited cells without cancelling their requests
  EXCESS_REREQUEST: 1;  -- 0: a grant with no uncredited cell is only returned, not also requested
  CAN_BOUND: 1;       -- 0: a cancelled value may be sent ahead of the requested value sent
  PENDING_CHECK: 1;   -- 0: REQ is checked against GRANT and CAN against REQ, which grow apart
  OUT_DISABLE: 0;     -- 1: output 0 may be disabled, reset and enabled once
  OUT_RESET_PLANE: 0; -- 1: the output reset clears the OM's plane state for the output
  ALLOC: 0;           -- 1: launches follow allocator grants through a VOMQ
  BANK_DEPTH: 2;      -- VOMQ entries per output, cells and voids
  RESET_ORDER: 1;     -- 0: the port reset may be asserted with a grant still in flight
  RESET_VOID: 1;      -- 0: a grant reaching a port in reset is lost with the port's launch stage
  EPOCH_KEPT: 1;      -- 0: the port reset clears the epoch flop before the toggle
  RESTART_AFTER_RUN: 1;  -- 0: a port may stop again before the OM has answered RUN

  -- port groups as the OM copies them, 0 is none
  G_REQ: 1;           -- G_REQ + class
  G_RET: 1 + NCLS;    -- G_RET + class
  G_IUSE: 1 + 2 * NCLS;
  G_IRET: 2 + 2 * NCLS;
  G_CAN: 3 + 2 * NCLS;  -- G_CAN + class
  NPG: 2 + 3 * NCLS;

  -- OM groups as the port copies them
  G_GRANT: 1;         -- G_GRANT + class
  G_PARK: 1 + NCLS;
  NCG: 1 + NCLS;

  -- link states
  L_RUN: 0;
  L_STOP: 1;          -- STOP from the port, STOPPED from the OM
  L_CLEAR: 2;         -- CLEAR from the port, CLEARED from the OM

type
  src_t: 0..NSRC-1;
  out_t: 0..NOUT-1;
  cls_t: 0..NCLS-1;
  ctr_t: 0..MODV-1;
  cells_t: 0..QMAX;
  grp_t: 0..NPG;
  pg_t: 1..NPG;
  cg_t: 1..NCG;
  field_idx_t: 0..1;
  link_t: 0..2;
  epoch_t: 0..1;
  lane_idx_t: 0..LANE_CAP-1;
  phase_t: enum { P_RUN, P_STOP, P_DRAIN, P_RESET, P_CLEAR };
  discard_t: enum { D_REQ, D_RET, D_IUSE, D_IRET, D_CAN, D_GRANT, D_PARK };
  out_mode_t: enum { O_ON, O_OFF, O_RESET };

  -- One lane word: two increment fields, or one absolute field in field 0
  word_t: record
    absolute: boolean;
    epoch: epoch_t;
    state: link_t;
    grp: array [field_idx_t] of grp_t;
    val: array [field_idx_t] of array [out_t] of ctr_t;
  end;

  lane_t: record
    count: 0..LANE_CAP;
    slot: array [lane_idx_t] of word_t;
  end;

  group_ctr_t: array [out_t] of ctr_t;

  port_t: record
    phase: phase_t;
    epoch: epoch_t;
    om_state: link_t;                       -- link state in the last good credit word
    uncredited: array [cls_t] of array [out_t] of cells_t;
    granted_cells: array [cls_t] of array [out_t] of cells_t;
    idle_cells: array [cls_t] of array [out_t] of cells_t;
    ctr: array [pg_t] of group_ctr_t;
    sent: array [pg_t] of group_ctr_t;
    seen: array [cg_t] of group_ctr_t;
    since_abs: 0..RESYNC-1;
    abs_ptr: pg_t;
    rr_req: cls_t;
    rr_ret: 0..NCLS;                        -- RET classes, then IRET
    rotated: array [pg_t] of boolean;       -- absolute sent since the last change, while draining
    cells_left: 0..CELL_BUDGET;
    holds_left: 0..HOLD_BUDGET;
  end;

  om_src_t: record
    state: link_t;
    epoch: epoch_t;
    ctr: array [cg_t] of group_ctr_t;
    sent: array [cg_t] of group_ctr_t;
    seen: array [pg_t] of group_ctr_t;
    open: array [out_t] of 0..CAP;          -- O(s,d)
    residue: boolean;                       -- CLEAR taken, queued cells not yet gone
    since_abs: 0..RESYNC-1;
    abs_ptr: cg_t;
    rr_grant: 0..NCLS;                      -- GRANT classes, then PARK
    parks_left: 0..PARK_BUDGET;
  end;

  -- Port counters frozen at the epoch toggle, for the conservation check
  frozen_t: record
    ret: array [cls_t] of group_ctr_t;
    iret: group_ctr_t;
    grant: array [cls_t] of group_ctr_t;
    park: group_ctr_t;
  end;

var
  port: array [src_t] of port_t;
  om: array [src_t] of om_src_t;
  frozen: array [src_t] of frozen_t;
  req_lane: array [src_t] of lane_t;
  crd_lane: array [src_t] of lane_t;
  outstanding: array [out_t] of 0..CAP;
  in_central: array [src_t] of array [out_t] of 0..CAP;
  in_om: array [src_t] of array [out_t] of 0..CAP;
  left_behind: array [src_t] of array [out_t] of 0..CAP;   -- check only, credits orphaned at CLEAR
  stranded: array [src_t] of array [out_t] of 0..CAP;      -- check only, credits of cells a fatal restart dropped
  out_mode: array [out_t] of out_mode_t;
  rpt: array [src_t] of array [out_t] of 0..CAP;           -- launchable cells as the allocator last saw them
  inflight: array [src_t] of array [out_t] of 0..BANK_DEPTH;  -- grants on their way to the launch stage
  alloc_q: array [out_t] of 0..BANK_DEPTH;                 -- VOMQ occupancy counted by the allocator
  bank_q: array [out_t] of 0..BANK_DEPTH;                  -- cells and voids in the VOMQ
  flushes_left: 0..FLUSH_BUDGET;
  losses_left: 0..LOSS_BUDGET;
  resets_left: 0..2;
  out_disables_left: 0..1;
  excess_returned: boolean;     -- a grant found no uncredited cell
  reset_void: boolean;          -- a grant reached the port in reset
  discarded: boolean;
  epoch_discards: boolean;
  lost_drain_return: boolean;   -- an absolute word of returns lost during the rotation wait
  residue_waited: boolean;      -- CLEAR taken with cells of the port still in the OM
  residue_freed: boolean;       -- a non-zero residue freed

-- Modular counter arithmetic
function add(a: ctr_t; b: ctr_t): ctr_t;
begin
  return (a + b) % MODV;
end;

function diff(a: ctr_t; b: ctr_t): ctr_t;
begin
  return (a + MODV - b) % MODV;
end;

function min(a: ctr_t; b: ctr_t): ctr_t;
begin
  if a < b then return a; else return b; endif;
end;

-- Idle credit held at the port, by its own counters
function port_idle(s: src_t; d: out_t): ctr_t;
begin
  return diff(diff(port[s].seen[G_PARK][d], port[s].ctr[G_IUSE][d]), port[s].ctr[G_IRET][d]);
end;

-- Idle credit held at the port, as the OM sees it
function om_idle(s: src_t; d: out_t): ctr_t;
begin
  return diff(diff(om[s].ctr[G_PARK][d], om[s].seen[G_IUSE][d]), om[s].seen[G_IRET][d]);
end;

-- Requested less cancelled less granted, above MODV / 2 when a grant crossed a cancel
function pending(s: src_t; c: cls_t; d: out_t): ctr_t;
begin
  return diff(diff(om[s].seen[G_REQ + c][d], om[s].seen[G_CAN + c][d]), om[s].ctr[G_GRANT + c][d]);
end;

-- A pending count in its range: below half the modulus, or a crossing of at most CAP grants
function pending_ok(p: ctr_t): boolean;
begin
  return p < MODV / 2 | p >= MODV - CAP;
end;

function waiting(s: src_t; c: cls_t; d: out_t): boolean;
begin
  return pending(s, c, d) > 0 & pending(s, c, d) < MODV / 2;
end;

-- Report of launchable cells, none from a port that is not running
function report_value(s: src_t; d: out_t): 0..CAP;
var n: 0..255;
begin
  n := 0;
  if port[s].phase = P_RUN then
    for c: cls_t do
      n := n + port[s].granted_cells[c][d] + port[s].idle_cells[c][d];
    endfor;
  endif;
  if n > CAP then
    return CAP;
  endif;
  return n;
end;

-- The allocator holds a report of no cells and no grant is left in flight, so the port has made its last launch
function last_launch_made(s: src_t): boolean;
begin
  return forall d: out_t do rpt[s][d] = 0 & inflight[s][d] = 0 endforall;
end;

function port_cells(s: src_t): 0..255;
var n: 0..255;
begin
  n := 0;
  for c: cls_t do
    for d: out_t do
      n := n + port[s].uncredited[c][d] + port[s].granted_cells[c][d] + port[s].idle_cells[c][d];
    endfor;
  endfor;
  return n;
end;

function parked_total(d: out_t): 0..255;
var n: 0..255;
begin
  n := 0;
  for s: src_t do
    n := n + om_idle(s, d);
  endfor;
  return n;
end;

function inflight_total(d: out_t): 0..255;
var n: 0..255;
begin
  n := 0;
  for s: src_t do
    n := n + inflight[s][d];
  endfor;
  return n;
end;

function central_cells(d: out_t): 0..255;
var n: 0..255;
begin
  n := 0;
  for s: src_t do
    n := n + in_central[s][d];
  endfor;
  return n;
end;

-- Credits the port owns but the OM no longer has in step, while the epochs differ
function orphaned(s: src_t; d: out_t): 0..255;
var n: 0..255;
begin
  n := 0;
  for c: cls_t do
    n := n + diff(om[s].ctr[G_GRANT + c][d], frozen[s].grant[c][d]);
    n := n + diff(frozen[s].ret[c][d], om[s].seen[G_RET + c][d]);
  endfor;
  n := n + diff(om[s].ctr[G_PARK][d], frozen[s].park[d]);
  n := n + diff(frozen[s].iret[d], om[s].seen[G_IRET][d]);
  return n;
end;

-- Credits of one source and output counted where they are
function source_credits(s: src_t; d: out_t): 0..255;
var n: 0..255;
begin
  n := in_om[s][d] + in_central[s][d] + stranded[s][d];
  for c: cls_t do
    n := n + port[s].granted_cells[c][d] + port[s].idle_cells[c][d];
  endfor;
  if om[s].epoch = port[s].epoch then
    n := n + port_idle(s, d);
    for c: cls_t do
      n := n + diff(om[s].ctr[G_GRANT + c][d], port[s].seen[G_GRANT + c][d]);
      n := n + diff(port[s].ctr[G_RET + c][d], om[s].seen[G_RET + c][d]);
    endfor;
    n := n + diff(om[s].ctr[G_PARK][d], port[s].seen[G_PARK][d]);
    n := n + diff(port[s].ctr[G_IRET][d], om[s].seen[G_IRET][d]);
    if om[s].residue then
      n := n + left_behind[s][d];
    endif;
  else
    n := n + orphaned(s, d);
  endif;
  return n;
end;

function credits_held(d: out_t): 0..255;
var n: 0..255;
begin
  n := 0;
  for s: src_t do
    n := n + source_credits(s, d);
  endfor;
  return n;
end;

-- Lane operations
procedure lane_push(var l: lane_t; w: word_t);
begin
  assert l.count < LANE_CAP "push into a full lane";
  l.slot[l.count] := w;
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

-- Record a discarded change, an error unless a word was lost
procedure discard(why: discard_t);
begin
  if DISCARD_ERROR = 1 & losses_left = LOSS_BUDGET then
    switch why
    case D_REQ: error "OM: requested count below the allowance";
    case D_RET: error "OM: returned change beyond outstanding";
    case D_IUSE: error "OM: idle credit used but not held";
    case D_IRET: error "OM: idle credit returned but not held";
    case D_CAN: error "OM: cancelled count above requested";
    case D_GRANT: error "port: granted credits beyond requested";
    case D_PARK: error "port: more than one idle credit held";
    endswitch;
  endif;
  discarded := true;
end;

-- Link state the port puts in its words
function port_link(s: src_t): link_t;
begin
  switch port[s].phase
  case P_RUN: return L_RUN;
  case P_STOP, P_DRAIN, P_RESET: return L_STOP;
  else return L_CLEAR;
  endswitch;
end;

-- Port counter changes
procedure port_count(s: src_t; g: pg_t; d: out_t; v: ctr_t);
begin
  port[s].ctr[g][d] := add(port[s].ctr[g][d], v);
  if port[s].phase = P_DRAIN & v > 0 then
    port[s].rotated[g] := false;
  endif;
end;

-- OM clears what it keeps for a restarted port
procedure om_clear(s: src_t; new_epoch: epoch_t);
var n: 0..255;
begin
  for d: out_t do
    if in_central[s][d] > 0 then
      error "OM: port cleared with its cells in the central stage";
    endif;

    -- Credits that the port left behind, which no counter of either end records any more
    n := orphaned(s, d) + stranded[s][d];
    stranded[s][d] := 0;
    left_behind[s][d] := n;
    if in_om[s][d] > 0 then
      residue_waited := true;
    endif;
    if CLEAR_RECLAIM = 0 & n > 0 & lost_drain_return then
      error "OM: restarted port leaves the credits of a lost absolute return outstanding";
    elsif CLEAR_RECLAIM = 0 & n > 0 then
      error "OM: restarted port leaves credits outstanding";
    endif;
  endfor;

  for g: cg_t do
    for d: out_t do
      om[s].ctr[g][d] := 0;
      om[s].sent[g][d] := 0;
    endfor;
  endfor;
  for g: pg_t do
    for d: out_t do
      om[s].seen[g][d] := 0;
    endfor;
  endfor;
  om[s].since_abs := 0;
  om[s].abs_ptr := 1;
  om[s].rr_grant := 0;
  om[s].epoch := new_epoch;
  om[s].state := L_CLEAR;
  -- CLEARED waits for the port's queued cells in any case, and only CLEAR_RECLAIM frees the residue
  om[s].residue := true;
  undefine frozen[s];
end;

-- Link state the OM puts in its words; CLEARED waits for the residue
function om_link(s: src_t): link_t;
begin
  if om[s].residue then
    return L_STOP;
  else
    return om[s].state;
  endif;
end;

-- OM applies one counter of a good field
procedure om_apply(s: src_t; g: pg_t; d: out_t; absolute: boolean; v: ctr_t; returns_fit: boolean);
var new_val: ctr_t;
var change: ctr_t;
var c: cls_t;
begin
  if absolute then
    new_val := v;
  else
    new_val := add(om[s].seen[g][d], v);
  endif;
  change := diff(new_val, om[s].seen[g][d]);
  if change = 0 then
    return;
  endif;

  if g >= G_REQ & g < G_REQ + NCLS then
    c := g - G_REQ;
    if PENDING_CHECK = 1 then
      if !pending_ok(diff(diff(new_val, om[s].seen[G_CAN + c][d]), om[s].ctr[G_GRANT + c][d])) then
        discard(D_REQ);
        return;
      endif;
    elsif diff(new_val, om[s].ctr[G_GRANT + c][d]) > MODV / 2 then
      discard(D_REQ);
      return;
    endif;
  elsif g >= G_RET & g < G_RET + NCLS then
    if !returns_fit then
      discard(D_RET);
      return;
    endif;
    if change > outstanding[d] then
      error "OM: return beyond outstanding";
    endif;
    outstanding[d] := outstanding[d] - change;
    om[s].open[d] := om[s].open[d] - change;
  elsif g = G_IUSE then
    if change > om_idle(s, d) then
      discard(D_IUSE);
      return;
    endif;
  elsif g >= G_CAN then
    c := g - G_CAN;
    if PENDING_CHECK = 1 then
      if !pending_ok(diff(diff(om[s].seen[G_REQ + c][d], new_val), om[s].ctr[G_GRANT + c][d])) then
        discard(D_CAN);
        return;
      endif;
    elsif diff(om[s].seen[G_REQ + c][d], new_val) > MODV / 2 then
      discard(D_CAN);
      return;
    endif;
  else
    if !returns_fit then
      discard(D_RET);
      return;
    endif;
    if change > om_idle(s, d) then
      discard(D_IRET);
      return;
    endif;
    if change > outstanding[d] then
      error "OM: idle return beyond outstanding";
    endif;
    outstanding[d] := outstanding[d] - change;
    om[s].open[d] := om[s].open[d] - change;
  endif;
  om[s].seen[g][d] := new_val;
end;

-- Returns of one output that a word carries, RET and IRET summed
function is_return(g: grp_t): boolean;
begin
  return (g >= G_RET & g < G_RET + NCLS) | g = G_IRET;
end;

function word_returns(s: src_t; w: word_t; d: out_t): 0..255;
var n: 0..255;
begin
  n := 0;
  if w.absolute then
    if is_return(w.grp[0]) then
      n := diff(w.val[0][d], om[s].seen[w.grp[0]][d]);
    endif;
  else
    for f: field_idx_t do
      if is_return(w.grp[f]) then
        n := n + w.val[f][d];
      endif;
    endfor;
  endif;
  return n;
end;

-- OM takes one request word
procedure om_receive(s: src_t; w: word_t);
var fits: array [out_t] of boolean;
begin
  -- Check the epoch
  if w.epoch != om[s].epoch then
    if CLEAR_EPOCH = 1 & om[s].state = L_STOP & w.state = L_CLEAR then
      om_clear(s, w.epoch);
    elsif om[s].state != L_RUN then
      epoch_discards := true;
      return;
    else
      error "OM: word of a foreign epoch from a running port";
    endif;
  endif;

  -- Follow the link state
  switch w.state
  case L_RUN:
    if om[s].state = L_STOP then
      error "OM: RUN from a stopped port";
    endif;
    if om[s].residue then
      error "OM: RUN before CLEARED";
    endif;
    om[s].state := L_RUN;
  case L_STOP:
    if om[s].state = L_CLEAR then
      error "OM: STOP from a cleared port";
    endif;
    om[s].state := L_STOP;
  case L_CLEAR:
    if om[s].state != L_CLEAR then
      error "OM: CLEAR in the epoch it ends";
    endif;
  endswitch;

  -- Bound the returns of the word by the open count
  for d: out_t do
    fits[d] := word_returns(s, w, d) <= om[s].open[d];
  endfor;

  -- Apply the fields in order
  if w.absolute then
    for d: out_t do
      om_apply(s, w.grp[0], d, true, w.val[0][d], fits[d]);
    endfor;
  else
    for f: field_idx_t do
      if w.grp[f] != 0 then
        for d: out_t do
          om_apply(s, w.grp[f], d, false, w.val[f][d], fits[d]);
        endfor;
      endif;
    endfor;
  endif;
end;

-- Port applies one counter of a good field
procedure port_apply(s: src_t; g: cg_t; d: out_t; absolute: boolean; v: ctr_t);
var new_val: ctr_t;
var change: ctr_t;
var take: ctr_t;
var c: cls_t;
begin
  if absolute then
    new_val := v;
  else
    new_val := add(port[s].seen[g][d], v);
  endif;
  change := diff(new_val, port[s].seen[g][d]);
  if change = 0 then
    return;
  endif;

  if g = G_PARK then
    if change + port_idle(s, d) > 1 then
      discard(D_PARK);
      return;
    endif;
    port[s].seen[g][d] := new_val;
  else
    -- Requested less granted grows with every cancel, so the cap bounds a grant
    c := g - G_GRANT;
    if PENDING_CHECK = 1 & change > CAP then
      discard(D_GRANT);
      return;
    elsif PENDING_CHECK = 0 & change > diff(port[s].ctr[G_REQ + c][d], port[s].seen[g][d]) then
      discard(D_GRANT);
      return;
    endif;
    port[s].seen[g][d] := new_val;

    -- Credit the oldest waiting cells and return the rest at once
    take := min(change, port[s].uncredited[c][d]);
    port[s].uncredited[c][d] := port[s].uncredited[c][d] - take;
    port[s].granted_cells[c][d] := port[s].granted_cells[c][d] + take;
    if change > take then
      excess_returned := true;
      port_count(s, G_RET + c, d, change - take);

      -- Count the request again, because its cancel already took it off the pending count
      if EXCESS_REREQUEST = 1 then
        port_count(s, G_REQ + c, d, change - take);
      endif;
    endif;
  endif;
end;

-- Port takes one credit word
procedure port_receive(s: src_t; w: word_t);
begin
  -- Drop a word that reaches the port's plane logic in reset
  if port[s].phase = P_RESET then
    return;
  endif;

  -- Check the epoch
  if w.epoch != port[s].epoch then
    if port[s].phase != P_RUN then
      epoch_discards := true;
      return;
    else
      error "port: credit word of a foreign epoch while running";
    endif;
  endif;

  -- Follow the link state
  switch w.state
  case L_RUN:
    if port[s].phase = P_DRAIN | port[s].phase = P_CLEAR then
      error "port: RUN from an OM that had stopped";
    endif;
  case L_STOP:
    if port[s].phase = P_RUN | port[s].phase = P_CLEAR then
      error "port: STOPPED that the port did not ask for";
    endif;
  case L_CLEAR:
    if port[s].phase = P_STOP | port[s].phase = P_DRAIN then
      error "port: CLEARED before the port cleared";
    endif;
  endswitch;
  port[s].om_state := w.state;

  -- Apply the fields in order
  if w.absolute then
    for d: out_t do
      port_apply(s, w.grp[0], d, true, w.val[0][d]);
    endfor;
  else
    for f: field_idx_t do
      if w.grp[f] != 0 then
        for d: out_t do
          port_apply(s, w.grp[f], d, false, w.val[f][d]);
        endfor;
      endif;
    endfor;
  endif;
end;

-- Change of a cancelled counter that may be sent: never so far that the requested value sent, less
-- the cancelled value sent, less the grants seen, falls below zero
function can_delta(s: src_t; g: pg_t; d: out_t): ctr_t;
var v: ctr_t;
var room: ctr_t;
begin
  v := diff(port[s].ctr[g][d], port[s].sent[g][d]);
  if CAN_BOUND = 1 then
    room := diff(diff(port[s].sent[G_REQ + g - G_CAN][d], port[s].seen[G_GRANT + g - G_CAN][d]),
                 port[s].sent[g][d]);
    if room > MODV / 2 then
      room := 0;
    endif;
    v := min(v, room);
  endif;
  return v;
end;

-- Pending change of a port group
function port_pending(s: src_t; g: pg_t): boolean;
begin
  if g >= G_CAN then
    return exists d: out_t do can_delta(s, g, d) > 0 endexists;
  endif;
  return exists d: out_t do port[s].ctr[g][d] != port[s].sent[g][d] endexists;
end;

function om_pending(s: src_t; g: cg_t): boolean;
begin
  return exists d: out_t do om[s].ctr[g][d] != om[s].sent[g][d] endexists;
end;

-- Next pending REQ class round-robin, 0 if none
function next_req(s: src_t): grp_t;
var c: cls_t;
begin
  for i: cls_t do
    c := (port[s].rr_req + i) % NCLS;
    if port_pending(s, G_REQ + c) then
      return G_REQ + c;
    endif;
  endfor;
  return 0;
end;

-- Next pending RET class or IRET round-robin, 0 if none
function next_ret(s: src_t): grp_t;
var k: 0..NCLS;
begin
  for i: 0..NCLS do
    k := (port[s].rr_ret + i) % (NCLS + 1);
    if k < NCLS then
      if port_pending(s, G_RET + k) then
        return G_RET + k;
      endif;
    elsif port_pending(s, G_IRET) then
      return G_IRET;
    endif;
  endfor;
  return 0;
end;

-- Lowest pending CAN class, 0 if none
function next_can(s: src_t): grp_t;
begin
  for c: cls_t do
    if port_pending(s, G_CAN + c) then
      return G_CAN + c;
    endif;
  endfor;
  return 0;
end;

-- Fill one increment field from the pending changes, cancels last
procedure port_field(s: src_t; var w: word_t; f: field_idx_t; last: boolean);
var g: grp_t;
var v: ctr_t;
begin
  if port_pending(s, G_IUSE) then
    g := G_IUSE;
  elsif last then
    g := next_ret(s);
    if g = 0 then g := next_req(s); endif;
  else
    g := next_req(s);
    if g = 0 then g := next_ret(s); endif;
  endif;
  if g = 0 then
    g := next_can(s);
  endif;

  w.grp[f] := g;
  if g = 0 then
    for d: out_t do w.val[f][d] := 0; endfor;
    return;
  endif;

  for d: out_t do
    if g >= G_CAN then
      v := min(can_delta(s, g, d), DMAX);
    else
      v := min(diff(port[s].ctr[g][d], port[s].sent[g][d]), DMAX);
    endif;
    w.val[f][d] := v;
    port[s].sent[g][d] := add(port[s].sent[g][d], v);
  endfor;

  -- Move the round-robin past the group sent
  if g >= G_REQ & g < G_REQ + NCLS then
    port[s].rr_req := (g - G_REQ + 1) % NCLS;
  elsif g >= G_RET & g < G_RET + NCLS then
    port[s].rr_ret := (g - G_RET + 1) % (NCLS + 1);
  elsif g = G_IRET then
    port[s].rr_ret := 0;
  endif;
end;

procedure om_field(s: src_t; var w: word_t; f: field_idx_t);
var g: grp_t;
var k: 0..NCLS;
var v: ctr_t;
begin
  g := 0;
  for i: 0..NCLS do
    k := (om[s].rr_grant + i) % (NCLS + 1);
    if g = 0 & om_pending(s, G_GRANT + k) then
      g := G_GRANT + k;
    endif;
  endfor;

  w.grp[f] := g;
  if g = 0 then
    for d: out_t do w.val[f][d] := 0; endfor;
    return;
  endif;

  for d: out_t do
    v := min(diff(om[s].ctr[g][d], om[s].sent[g][d]), DMAX);
    w.val[f][d] := v;
    om[s].sent[g][d] := add(om[s].sent[g][d], v);
  endfor;
  om[s].rr_grant := (g - G_GRANT + 1) % (NCLS + 1);
end;

-- The OM needs the port's link state or epoch
function port_news(s: src_t): boolean;
begin
  return om[s].epoch != port[s].epoch | om[s].state != port_link(s);
end;

function om_news(s: src_t): boolean;
begin
  return port[s].epoch != om[s].epoch | port[s].om_state != om_link(s);
end;

-- A group whose far copy is not in step with its value
function port_behind(s: src_t): boolean;
begin
  return exists g: pg_t do exists d: out_t do
           port[s].ctr[g][d] != port[s].sent[g][d] | om[s].seen[g][d] != port[s].sent[g][d]
         endexists endexists;
end;

function om_behind(s: src_t): boolean;
begin
  return exists g: cg_t do exists d: out_t do
           om[s].ctr[g][d] != om[s].sent[g][d] | port[s].seen[g][d] != om[s].sent[g][d]
         endexists endexists;
end;

function port_has_pending(s: src_t): boolean;
begin
  return exists g: pg_t do port_pending(s, g) endexists;
end;

function om_has_pending(s: src_t): boolean;
begin
  return exists g: cg_t do om_pending(s, g) endexists;
end;

-- Build and send one meeting from the port
procedure port_meeting(s: src_t; absolute: boolean);
var w: word_t;
var g: pg_t;
begin
  w.absolute := false;
  w.epoch := port[s].epoch;
  w.state := port_link(s);
  port_field(s, w, 0, false);
  port_field(s, w, 1, false);
  lane_push(req_lane[s], w);

  if absolute then
    g := port[s].abs_ptr;
    w.absolute := true;
    w.grp[0] := g;
    for d: out_t do
      if g >= G_CAN then
          w.val[0][d] := add(port[s].sent[g][d], can_delta(s, g, d));
      else
        w.val[0][d] := port[s].ctr[g][d];
      endif;
      port[s].sent[g][d] := w.val[0][d];
    endfor;
    undefine w.grp[1];
    undefine w.val[1];
    if port[s].phase = P_DRAIN then
      port[s].rotated[g] := forall d: out_t do port[s].sent[g][d] = port[s].ctr[g][d] endforall;
    endif;
    port[s].abs_ptr := g % NPG + 1;
    port[s].since_abs := 0;
  else
    port_field(s, w, 0, false);
    port_field(s, w, 1, true);
    port[s].since_abs := port[s].since_abs + 1;
  endif;
  lane_push(req_lane[s], w);
end;

procedure om_meeting(s: src_t; absolute: boolean);
var w: word_t;
var g: cg_t;
begin
  w.absolute := false;
  w.epoch := om[s].epoch;
  w.state := om_link(s);
  om_field(s, w, 0);
  om_field(s, w, 1);
  lane_push(crd_lane[s], w);

  if absolute then
    g := om[s].abs_ptr;
    w.absolute := true;
    w.grp[0] := g;
    for d: out_t do
      w.val[0][d] := om[s].ctr[g][d];
      om[s].sent[g][d] := om[s].ctr[g][d];
    endfor;
    undefine w.grp[1];
    undefine w.val[1];
    om[s].abs_ptr := g % NCG + 1;
    om[s].since_abs := 0;
  else
    om_field(s, w, 0);
    om_field(s, w, 1);
    om[s].since_abs := om[s].since_abs + 1;
  endif;
  lane_push(crd_lane[s], w);
end;

-- Restart the port's counters in the toggled epoch
procedure port_restart(s: src_t);
begin
  for c: cls_t do
    frozen[s].ret[c] := port[s].ctr[G_RET + c];
    frozen[s].grant[c] := port[s].seen[G_GRANT + c];
  endfor;
  frozen[s].iret := port[s].ctr[G_IRET];
  -- Count an idle credit still held as one the port leaves behind
  for d: out_t do
    frozen[s].park[d] := diff(port[s].seen[G_PARK][d], port_idle(s, d));
  endfor;

  for g: pg_t do
    for d: out_t do
      port[s].ctr[g][d] := 0;
      port[s].sent[g][d] := 0;
    endfor;
  endfor;
  for g: cg_t do
    for d: out_t do
      port[s].seen[g][d] := 0;
    endfor;
  endfor;
  port[s].since_abs := 0;
  port[s].abs_ptr := 1;
  port[s].rr_req := 0;
  port[s].rr_ret := 0;
  for d: out_t do
    rpt[s][d] := 0;
  endfor;

  -- The epoch flop is outside the port reset, unless EPOCH_KEPT is 0
  if EPOCH_KEPT = 1 then
    port[s].epoch := 1 - port[s].epoch;
  else
    port[s].epoch := 1;
  endif;
  port[s].phase := P_RESET;
  undefine port[s].rotated;
end;

startstate
begin
  for s: src_t do
    port[s].phase := P_RUN;
    port[s].epoch := 0;
    port[s].om_state := L_RUN;
    for c: cls_t do
      for d: out_t do
        port[s].uncredited[c][d] := 0;
        port[s].granted_cells[c][d] := 0;
        port[s].idle_cells[c][d] := 0;
      endfor;
    endfor;
    for g: pg_t do
      for d: out_t do
        if g = G_IUSE then
          port[s].ctr[g][d] := IUSE_START;
        elsif g >= G_CAN then
          port[s].ctr[g][d] := CAN_START;
        else
          port[s].ctr[g][d] := START;
        endif;
        port[s].sent[g][d] := port[s].ctr[g][d];
        om[s].seen[g][d] := port[s].ctr[g][d];
      endfor;
    endfor;
    for g: cg_t do
      for d: out_t do
        if g = G_PARK then
          om[s].ctr[g][d] := PARK_START;
        else
          om[s].ctr[g][d] := GRANT_START;
        endif;
        om[s].sent[g][d] := om[s].ctr[g][d];
        port[s].seen[g][d] := om[s].ctr[g][d];
      endfor;
    endfor;
    port[s].since_abs := 0;
    port[s].abs_ptr := 1;
    port[s].rr_req := 0;
    port[s].rr_ret := 0;
      undefine port[s].rotated;
    if s = 0 then
      port[s].cells_left := CELL_BUDGET;
      port[s].holds_left := HOLD_BUDGET;
    else
      port[s].cells_left := OTHER_CELLS;
      port[s].holds_left := 0;
    endif;

    om[s].state := L_RUN;
    om[s].epoch := 0;
    om[s].residue := false;
    for d: out_t do
      om[s].open[d] := 0;
      in_central[s][d] := 0;
      in_om[s][d] := 0;
      stranded[s][d] := 0;
      rpt[s][d] := 0;
      inflight[s][d] := 0;
    endfor;
    undefine left_behind[s];
    om[s].since_abs := 0;
    om[s].abs_ptr := 1;
    om[s].rr_grant := 0;
    om[s].parks_left := PARK_BUDGET;

    undefine frozen[s];
    req_lane[s].count := 0;
    crd_lane[s].count := 0;
    undefine req_lane[s].slot;
    undefine crd_lane[s].slot;
  endfor;
  for d: out_t do
    outstanding[d] := 0;
    out_mode[d] := O_ON;
    alloc_q[d] := 0;
    bank_q[d] := 0;
  endfor;
  flushes_left := FLUSH_BUDGET;
  losses_left := LOSS_BUDGET;
  resets_left := PORT_RESET;
  out_disables_left := OUT_DISABLE;
  excess_returned := false;
  reset_void := false;
  discarded := false;
  epoch_discards := false;
  lost_drain_return := false;
  residue_waited := false;
  residue_freed := false;
end;

ruleset s: src_t do

  -- Port: traffic
  ruleset c: cls_t; d: out_t do
    rule "enqueue"
      port[s].phase = P_RUN & port[s].cells_left > 0 & port_cells(s) < QMAX & out_mode[d] = O_ON
    ==>
    begin
      port[s].cells_left := port[s].cells_left - 1;
      if port[s].uncredited[c][d] = 0 & port_idle(s, d) = 1 then
        port_count(s, G_IUSE, d, 1);
        port[s].idle_cells[c][d] := port[s].idle_cells[c][d] + 1;
      else
        port_count(s, G_REQ + c, d, 1);
        port[s].uncredited[c][d] := port[s].uncredited[c][d] + 1;
      endif;
    end;

    rule "launch on granted credit"
      ALLOC = 0 & port[s].phase = P_RUN & port[s].granted_cells[c][d] > 0
    ==>
    begin
      port[s].granted_cells[c][d] := port[s].granted_cells[c][d] - 1;
      in_central[s][d] := in_central[s][d] + 1;
    end;

    rule "launch on idle credit"
      ALLOC = 0 & port[s].phase = P_RUN & port[s].idle_cells[c][d] > 0
    ==>
    begin
      port[s].idle_cells[c][d] := port[s].idle_cells[c][d] - 1;
      in_central[s][d] := in_central[s][d] + 1;
    end;

    -- A grant in flight reaches the launch stage, which picks a credited cell of the class or launches a void
    rule "grant reaches the launch stage"
      ALLOC = 1 & inflight[s][d] > 0
    ==>
    begin
      inflight[s][d] := inflight[s][d] - 1;
      if port[s].phase = P_RESET then
        if RESET_ORDER = 1 then
          error "grant reached a port in reset after its last launch";
        endif;
        reset_void := true;
        if RESET_VOID = 1 then
          bank_q[d] := bank_q[d] + 1;
        endif;
      elsif (port[s].phase = P_RUN | port[s].phase = P_STOP)
            & port[s].granted_cells[c][d] + port[s].idle_cells[c][d] > 0 then
        if port[s].granted_cells[c][d] > 0 then
          port[s].granted_cells[c][d] := port[s].granted_cells[c][d] - 1;
        else
          port[s].idle_cells[c][d] := port[s].idle_cells[c][d] - 1;
        endif;
        in_central[s][d] := in_central[s][d] + 1;
        bank_q[d] := bank_q[d] + 1;
      else
        bank_q[d] := bank_q[d] + 1;
      endif;
    end;

    rule "credit-hold return and re-request"
      port[s].phase = P_RUN & port[s].granted_cells[c][d] > 0 & port[s].holds_left > 0
    ==>
    var n: cells_t;
    begin
      n := port[s].granted_cells[c][d];
      port[s].holds_left := port[s].holds_left - 1;
      port_count(s, G_RET + c, d, n);
      port_count(s, G_REQ + c, d, n);
      port[s].uncredited[c][d] := port[s].uncredited[c][d] + n;
      port[s].granted_cells[c][d] := 0;
    end;

    rule "flush VOQ"
      port[s].phase = P_RUN & flushes_left > 0
      & port[s].uncredited[c][d] + port[s].granted_cells[c][d] + port[s].idle_cells[c][d] > 0
    ==>
    begin
      flushes_left := flushes_left - 1;
      if CANCEL = 1 then
        port_count(s, G_CAN + c, d, port[s].uncredited[c][d]);
      endif;
      port[s].uncredited[c][d] := 0;
      port_count(s, G_RET + c, d, port[s].granted_cells[c][d] + port[s].idle_cells[c][d]);
      port[s].granted_cells[c][d] := 0;
      port[s].idle_cells[c][d] := 0;
    end;

    -- Credited cells of a disabled output still go out, because nothing after the VOMQs may stall
    rule "port discards the uncredited cells of a disabled output"
      port[s].phase = P_RUN & out_mode[d] != O_ON & port[s].uncredited[c][d] > 0
    ==>
    begin
      if CANCEL = 1 then
        port_count(s, G_CAN + c, d, port[s].uncredited[c][d]);
      endif;
      port[s].uncredited[c][d] := 0;
    end;
  endruleset;

  ruleset d: out_t do
    rule "return idle credit"
      port[s].phase = P_RUN & port_idle(s, d) = 1
    ==>
    begin
      port_count(s, G_IRET, d, 1);
    end;

    -- The OM's stop lets no further cell launch, so the central stage only empties
    rule "cell reaches the OM"
      ALLOC = 0 & in_central[s][d] > 0
    ==>
    begin
      in_central[s][d] := in_central[s][d] - 1;
      in_om[s][d] := in_om[s][d] + 1;
    end;

    -- Allocator: report, grant and VOMQ service
    rule "port reports its launchable cells"
      ALLOC = 1 & port[s].phase != P_RESET & rpt[s][d] != report_value(s, d)
    ==>
    begin
      rpt[s][d] := report_value(s, d);
    end;

    rule "allocator grants"
      ALLOC = 1 & rpt[s][d] > inflight[s][d] & alloc_q[d] < BANK_DEPTH
    ==>
    begin
      inflight[s][d] := inflight[s][d] + 1;
      alloc_q[d] := alloc_q[d] + 1;
    end;

    rule "VOMQ serves a cell"
      ALLOC = 1 & in_central[s][d] > 0
    ==>
    begin
      if alloc_q[d] = 0 then
        error "allocator and VOMQ bank disagree on occupancy";
      endif;
      alloc_q[d] := alloc_q[d] - 1;
      bank_q[d] := bank_q[d] - 1;
      in_central[s][d] := in_central[s][d] - 1;
      in_om[s][d] := in_om[s][d] + 1;
    end;
  endruleset;

  -- Port: restart handshake
  -- A CLEARED word still on the lane would reach a port that has stopped again
  rule "port stops"
    resets_left > 0 & s = 0 & port[s].phase = P_RUN
    & (RESTART_AFTER_RUN = 0 | port[s].om_state = L_RUN)
  ==>
  begin
    resets_left := resets_left - 1;
    port[s].phase := P_STOP;
  end;

  rule "port drops its cells and returns its credits"
    port[s].phase = P_STOP & port[s].om_state = L_STOP
    & forall d: out_t do in_central[s][d] = 0 endforall
    & (RESET_ORDER = 0 | last_launch_made(s))
  ==>
  begin
    port[s].phase := P_DRAIN;
    for g: pg_t do
      port[s].rotated[g] := false;
    endfor;
    for d: out_t do
      for c: cls_t do
        if FATAL = 1 then
          stranded[s][d] := stranded[s][d] + port[s].granted_cells[c][d] + port[s].idle_cells[c][d];
        else
          port_count(s, G_RET + c, d, port[s].granted_cells[c][d] + port[s].idle_cells[c][d]);
          if CANCEL = 1 then
            port_count(s, G_CAN + c, d, port[s].uncredited[c][d]);
          endif;
        endif;
        port[s].uncredited[c][d] := 0;
        port[s].granted_cells[c][d] := 0;
        port[s].idle_cells[c][d] := 0;
      endfor;
      if FATAL = 0 then
        port_count(s, G_IRET, d, port_idle(s, d));
      endif;
    endfor;
  end;

  -- A group already in step at the OM is as good as rotated, since its absolute changes nothing.
  -- The rotation outlasts any word in flight, so no credit word is left on the lane.
  rule "port reset asserted"
    port[s].phase = P_DRAIN & crd_lane[s].count = 0
    & (RESET_ORDER = 0 | last_launch_made(s))
    & forall g: pg_t do
        port[s].rotated[g]
        | forall d: out_t do
            port[s].ctr[g][d] = port[s].sent[g][d] & om[s].seen[g][d] = port[s].ctr[g][d]
          endforall
      endforall
  ==>
  begin
    port_restart(s);
  end;

  -- The free list is rebuilt before the port leaves its reset
  rule "port reset released"
    port[s].phase = P_RESET
  ==>
  begin
    port[s].phase := P_CLEAR;
  end;

  rule "port runs again"
    port[s].phase = P_CLEAR & port[s].om_state = L_CLEAR
  ==>
  begin
    if exists d: out_t do in_central[s][d] + in_om[s][d] > 0 endexists then
      error "port: runs again with cells of the closed epoch in flight";
    endif;
    port[s].phase := P_RUN;
  end;

  -- Port: request lane
  rule "port sends an increment meeting"
    port[s].phase != P_RESET & req_lane[s].count = 0 & port[s].since_abs < RESYNC - 1
    & (port_has_pending(s) | port_news(s))
  ==>
  begin
    port_meeting(s, false);
  end;

  rule "port sends a meeting with an absolute word"
    port[s].phase != P_RESET & req_lane[s].count = 0 & (port_behind(s) | port_news(s))
  ==>
  begin
    port_meeting(s, true);
  end;

  rule "request lane delivers"
    req_lane[s].count > 0
  ==>
  var w: word_t;
  begin
    w := req_lane[s].slot[0];
    lane_pop(req_lane[s]);
    om_receive(s, w);
  end;

  rule "request lane loses a word"
    req_lane[s].count > 0 & losses_left > 0 & LOSS_LANE != 2
    & (LOSS_DRAIN = 0 | port[0].phase = P_DRAIN)
  ==>
  begin
    if port[s].phase = P_DRAIN & req_lane[s].slot[0].absolute
       & exists d: out_t do word_returns(s, req_lane[s].slot[0], d) > 0 endexists then
      lost_drain_return := true;
    endif;
    losses_left := losses_left - 1;
    lane_pop(req_lane[s]);
  end;

  -- OM: credit scheduler
  ruleset c: cls_t; d: out_t do
    rule "OM grants a credit"
      om[s].state = L_RUN & out_mode[d] = O_ON & waiting(s, c, d) & outstanding[d] < CAP
    ==>
    begin
      om[s].ctr[G_GRANT + c][d] := add(om[s].ctr[G_GRANT + c][d], 1);
      outstanding[d] := outstanding[d] + 1;
      om[s].open[d] := om[s].open[d] + 1;
    end;
  endruleset;

  ruleset d: out_t do
    rule "OM parks an idle credit"
      om[s].state = L_RUN & out_mode[d] = O_ON & om[s].parks_left > 0 & outstanding[d] < CAP
      & om_idle(s, d) = 0 & parked_total(d) < IDLE_LIMIT
      & forall t: src_t do forall c: cls_t do !waiting(t, c, d) endforall endforall
    ==>
    begin
      om[s].parks_left := om[s].parks_left - 1;
      om[s].ctr[G_PARK][d] := add(om[s].ctr[G_PARK][d], 1);
      outstanding[d] := outstanding[d] + 1;
      om[s].open[d] := om[s].open[d] + 1;
    end;
  endruleset;

  -- OM: credit lane
  rule "OM sends an increment meeting"
    crd_lane[s].count = 0 & om[s].since_abs < RESYNC - 1
    & (om_has_pending(s) | om_news(s))
  ==>
  begin
    om_meeting(s, false);
  end;

  rule "OM sends a meeting with an absolute word"
    crd_lane[s].count = 0 & (om_behind(s) | om_news(s))
  ==>
  begin
    om_meeting(s, true);
  end;

  rule "credit lane delivers"
    crd_lane[s].count > 0
  ==>
  var w: word_t;
  begin
    w := crd_lane[s].slot[0];
    lane_pop(crd_lane[s]);
    port_receive(s, w);
  end;

  rule "credit lane loses a word"
    crd_lane[s].count > 0 & losses_left > 0 & LOSS_LANE != 1
    & (LOSS_DRAIN = 0 | port[0].phase = P_DRAIN)
  ==>
  begin
    losses_left := losses_left - 1;
    lane_pop(crd_lane[s]);
  end;

endruleset;

-- OM: credited cell leaves the buffer
ruleset s: src_t; d: out_t do
  rule "cell leaves the OM"
    in_om[s][d] > 0
  ==>
  begin
    if outstanding[d] = 0 | om[s].open[d] = 0 then
      error "OM: cell freed with nothing outstanding";
    endif;
    in_om[s][d] := in_om[s][d] - 1;
    outstanding[d] := outstanding[d] - 1;
    om[s].open[d] := om[s].open[d] - 1;
  end;
endruleset;

-- VOMQ: a void is served like a cell and discarded at the OM
ruleset d: out_t do
  rule "VOMQ serves a void"
    ALLOC = 1 & bank_q[d] > central_cells(d)
  ==>
  begin
    if alloc_q[d] = 0 then
      error "allocator and VOMQ bank disagree on occupancy";
    endif;
    alloc_q[d] := alloc_q[d] - 1;
    bank_q[d] := bank_q[d] - 1;
  end;
endruleset;

-- Output disable, reset and enable
ruleset d: out_t do
  rule "output disabled"
    d = 0 & out_disables_left > 0 & out_mode[d] = O_ON
  ==>
  begin
    out_disables_left := 0;
    out_mode[d] := O_OFF;
  end;

  -- The flush has ended: no queued cell and nothing outstanding
  rule "output reset asserted"
    out_mode[d] = O_OFF & outstanding[d] = 0 & central_cells(d) = 0
    & forall s: src_t do in_om[s][d] = 0 endforall
  ==>
  begin
    out_mode[d] := O_RESET;
    if OUT_RESET_PLANE = 1 then
      for s: src_t do
        for g: cg_t do
          om[s].ctr[g][d] := 0;
          om[s].sent[g][d] := 0;
        endfor;
        for g: pg_t do
          om[s].seen[g][d] := 0;
        endfor;
        om[s].open[d] := 0;
      endfor;
    endif;
  end;

  rule "output reset released and enabled"
    out_mode[d] = O_RESET
  ==>
  begin
    out_mode[d] := O_ON;
  end;
endruleset;

-- OM: free the open counts of a restarted port once its queued cells have left
ruleset s: src_t do
  rule "OM frees the residue and answers CLEARED"
    om[s].residue & forall d: out_t do in_om[s][d] = 0 endforall
  ==>
  begin
    for d: out_t do
      if om[s].open[d] != left_behind[s][d] then
        error "OM: residue differs from the credits the port left";
      endif;
      if om[s].open[d] > outstanding[d] then
        error "OM: residue beyond outstanding";
      endif;
      if om[s].open[d] > 0 then
        residue_freed := true;
      endif;
      outstanding[d] := outstanding[d] - om[s].open[d];
      om[s].open[d] := 0;
    endfor;
    om[s].residue := false;
    undefine left_behind[s];
  end;
endruleset;

rule "quiet"
  forall d: out_t do
    outstanding[d] <= IDLE_LIMIT & out_mode[d] = O_ON & alloc_q[d] = 0 & bank_q[d] = 0
  endforall
  & forall s: src_t do
      forall d: out_t do in_om[s][d] = 0 endforall
      &
      port_cells(s) = 0 & port[s].phase = P_RUN & om[s].state = L_RUN
      & forall d: out_t do in_central[s][d] = 0 endforall
    endforall
==>
begin
end;

invariant "credit conservation"
  forall d: out_t do credits_held(d) = outstanding[d] endforall;

invariant "open count per source"
  forall s: src_t do forall d: out_t do source_credits(s, d) = om[s].open[d] endforall endforall;

-- Both ends agree on every counter of (source, output, class) and are running
function in_step(s: src_t; c: cls_t; d: out_t): boolean;
begin
  return port[s].epoch = om[s].epoch & port[s].phase = P_RUN & om[s].state = L_RUN & !om[s].residue
         & om[s].seen[G_REQ + c][d] = port[s].ctr[G_REQ + c][d]
         & om[s].seen[G_CAN + c][d] = port[s].ctr[G_CAN + c][d]
         & port[s].seen[G_GRANT + c][d] = om[s].ctr[G_GRANT + c][d];
end;

invariant "no phantom request"
  forall s: src_t do forall c: cls_t do forall d: out_t do
    !in_step(s, c, d) | !(pending(s, c, d) < MODV / 2 & pending(s, c, d) > port[s].uncredited[c][d])
  endforall endforall endforall;

invariant "no request lost"
  forall s: src_t do forall c: cls_t do forall d: out_t do
    !in_step(s, c, d)
    | (pending(s, c, d) < MODV / 2 & pending(s, c, d) >= port[s].uncredited[c][d])
  endforall endforall endforall;

invariant "every grant lands in the VOMQ bank"
  forall d: out_t do alloc_q[d] = bank_q[d] + inflight_total(d) endforall;

invariant "port holds at most one idle credit"
  forall s: src_t do forall d: out_t do
    port[s].epoch != om[s].epoch | port_idle(s, d) <= 1
  endforall endforall;

invariant "OM sees at most one idle credit per port"
  forall s: src_t do forall d: out_t do om_idle(s, d) <= 1 endforall endforall;

liveness "every restart completes, every cell drains and the credits come home"
  forall d: out_t do
    outstanding[d] <= IDLE_LIMIT & out_mode[d] = O_ON & alloc_q[d] = 0 & bank_q[d] = 0
  endforall
  & forall s: src_t do
      forall d: out_t do in_om[s][d] = 0 endforall
      &
      port_cells(s) = 0 & port[s].phase = P_RUN & om[s].state = L_RUN
      & forall d: out_t do in_central[s][d] = 0 endforall
    endforall;

-- Reached at least once where the configuration allows it, so the checks above are not vacuous
cover "output at its cap"
  exists d: out_t do outstanding[d] = CAP endexists;

cover "both outputs hold credits"
  NOUT = 1 | forall d: out_t do outstanding[d] > 0 endforall;

cover "cell rides an idle credit"
  PARK_BUDGET = 0
  | exists s: src_t do exists c: cls_t do exists d: out_t do
    port[s].idle_cells[c][d] > 0
  endexists endexists endexists;

cover "idle credit returned"
  PARK_BUDGET = 0
  | exists s: src_t do exists d: out_t do
    port[s].epoch = 0 & port[s].ctr[G_IRET][d] != START
  endexists endexists;

cover "word lost"
  LOSS_BUDGET = 0 | losses_left < LOSS_BUDGET;

cover "VOQ flushed"
  FLUSH_BUDGET = 0 | flushes_left < FLUSH_BUDGET;

cover "credit-hold return"
  HOLD_BUDGET = 0 | port[0].holds_left = 0;

cover "counter past the wrap"
  exists s: src_t do exists d: out_t do
    port[s].epoch = 0 & port[s].ctr[G_REQ][d] < START
  endexists endexists;

-- One cell never makes a change of two
cover "change held back by the delta limit"
  (CELL_BUDGET < 2 & OTHER_CELLS < 2)
  | exists s: src_t do exists g: pg_t do exists d: out_t do
    diff(port[s].ctr[g][d], port[s].sent[g][d]) > DMAX
  endexists endexists endexists;

cover "two sources hold credits"
  NSRC = 1
  | forall s: src_t do
      exists d: out_t do
        port_idle(s, d) + port[s].granted_cells[0][d] + port[s].idle_cells[0][d] > 0
      endexists
    endforall;

-- The restart cannot complete without CLEAR_EPOCH, which the liveness check then shows
cover "restart completed"
  PORT_RESET = 0 | CLEAR_EPOCH = 0 | (resets_left = 0 & port[0].phase = P_RUN & om[0].state = L_RUN);

cover "word of a closed epoch discarded"
  PORT_RESET = 0 | epoch_discards;

cover "returned change discarded after a loss"
  DISCARD_ERROR = 1 | LOSS_BUDGET = 0 | discarded;

cover "CLEARED waits for the port's cells in the OM"
  PORT_RESET = 0 | CLEAR_EPOCH = 0 | CLEAR_RECLAIM = 0 | residue_waited;

cover "restart frees a residue"
  PORT_RESET = 0 | CLEAR_EPOCH = 0 | CLEAR_RECLAIM = 0 | LOSS_BUDGET = 0 | residue_freed;

cover "absolute return lost during the rotation wait"
  LOSS_DRAIN = 0 | lost_drain_return;

cover "grant finds no uncredited cell"
  CANCEL = 0 | (FLUSH_BUDGET = 0 & OUT_DISABLE = 0) | excess_returned;

cover "grant reaches a port in reset"
  ALLOC = 0 | PORT_RESET = 0 | RESET_ORDER = 1 | reset_void;

cover "output reset"
  OUT_DISABLE = 0 | out_mode[0] = O_RESET;

cover "void in the VOMQ"
  ALLOC = 0 | exists d: out_t do bank_q[d] > central_cells(d) endexists;

cover "cell launched after STOP"
  ALLOC = 0 | PORT_RESET = 0 | (port[0].phase = P_STOP & in_central[0][0] > 0);
