-- Output flush and reset behind a stalled egress

const
  CELLS: 3;           -- credits the output issues in the whole run
  CAP: 2;             -- credit_cap
  FIFO_CELLS: 2;      -- egress FIFO
  AUTO_FLUSH: 1;      -- 1: the egress stall watchdog flushes the output
  COMMANDS: 1;        -- flushes commanded through the register
  READ_ANY: 1;        -- 0: a flushing output's reads wait for room in the egress FIFO
  FIFO_COUNT: 1;      -- 0: the output reset clears the egress FIFO without counting its cells
  BEAT_WAIT: 1;       -- 0: the output reset may be asserted with a beat offered

type
  mode_t: enum { M_ON, M_FLUSH, M_FLUSHED, M_RESET };
  cells_t: 0..CELLS;
  beat_t: 0..2;       -- beat of the head cell on offer, 0 for none

var
  mode: mode_t;
  to_credit: cells_t;           -- credits still to issue
  in_flight: 0..CAP;            -- credited cells not yet at the OM
  queue: 0..CAP;                -- cells in the output's arrival-order queue
  on_plan: boolean;
  fifo: 0..FIFO_CELLS;          -- cells in the egress FIFO, the one on offer included
  beat: beat_t;
  sink_dead: boolean;           -- tready stays low from here on
  delivered: cells_t;
  discarded: cells_t;           -- counted at the OM, or in the FIFO at the reset
  commands_left: 0..COMMANDS;
  fifo_counted: boolean;        -- the reset found cells in the FIFO
  beat_held: boolean;           -- a flushed output waited for a beat on offer

function outstanding(): 0..255;
begin
  return in_flight + queue;
end;

-- Read the head cell into the egress FIFO, or discard it while the output is flushing
procedure read_head();
begin
  queue := queue - 1;
  if mode = M_ON then
    fifo := fifo + 1;
  else
    discarded := discarded + 1;
  endif;
end;

-- A read needs room in the FIFO only for a cell that goes to the egress
function may_read(): boolean;
begin
  if mode = M_ON | READ_ANY = 0 then
    return fifo < FIFO_CELLS;
  endif;
  return true;
end;

startstate
begin
  mode := M_ON;
  to_credit := CELLS;
  in_flight := 0;
  queue := 0;
  on_plan := true;
  fifo := 0;
  beat := 0;
  sink_dead := false;
  delivered := 0;
  discarded := 0;
  commands_left := COMMANDS;
  fifo_counted := false;
  beat_held := false;
end;

-- Credit scheduler: nothing while the output is off the plan with cells, or not running
rule "output issues a credit"
  mode = M_ON & to_credit > 0 & outstanding() < CAP & (on_plan | queue = 0)
==>
begin
  to_credit := to_credit - 1;
  in_flight := in_flight + 1;
end;

-- Credited cells always arrive, because nothing after the VOMQs may stall
rule "cell reaches the OM"
  in_flight > 0
==>
begin
  in_flight := in_flight - 1;
  queue := queue + 1;
end;

-- OM reads
rule "planned read"
  on_plan & queue > 0 & mode != M_RESET
==>
begin
  if may_read() then
    read_head();
  else
    on_plan := false;
  endif;
end;

rule "read in a spare bank cycle"
  !on_plan & queue > 0 & mode != M_RESET & may_read()
==>
begin
  read_head();
end;

rule "output returns to the plan"
  !on_plan & queue = 0
==>
begin
  on_plan := true;
end;

-- Egress: a running output starts cells, a stopped one only finishes the cell on offer
rule "egress offers a first beat"
  mode = M_ON & beat = 0 & fifo > 0
==>
begin
  beat := 1;
end;

rule "sink takes a beat"
  beat > 0 & !sink_dead
==>
begin
  if beat = 1 then
    beat := 2;
  else
    beat := 0;
    fifo := fifo - 1;
    delivered := delivered + 1;
  endif;
end;

rule "sink stalls for good"
  !sink_dead
==>
begin
  sink_dead := true;
end;

-- Health: watchdog and commanded flush, flush end, reset
rule "egress stall watchdog flushes the output"
  AUTO_FLUSH = 1 & mode = M_ON & sink_dead & fifo + queue > 0
==>
begin
  mode := M_FLUSH;
end;

rule "flush commanded"
  mode = M_ON & commands_left > 0
==>
begin
  commands_left := commands_left - 1;
  mode := M_FLUSH;
end;

rule "flush ends"
  mode = M_FLUSH & outstanding() = 0
==>
begin
  mode := M_FLUSHED;
  if beat > 0 then
    beat_held := true;
  endif;
end;

rule "output reset asserted"
  mode = M_FLUSHED & (BEAT_WAIT = 0 | beat = 0)
==>
begin
  if beat > 0 then
    error "egress: offered beat withdrawn by the output reset";
  endif;
  if fifo > 0 then
    fifo_counted := true;
    if FIFO_COUNT = 1 then
      discarded := discarded + fifo;
    endif;
  endif;
  fifo := 0;
  on_plan := true;
  mode := M_RESET;
end;

rule "output reset released"
  mode = M_RESET
==>
begin
  mode := M_ON;
end;

-- Enabled only where the run is over, or where the sink holds a beat for good
rule "quiet"
  (mode = M_ON & to_credit = 0 & outstanding() = 0 & fifo = 0)
  | (sink_dead & beat > 0 & mode = M_FLUSHED)
  | (sink_dead & mode = M_ON & to_credit = 0 & outstanding() = 0 & fifo > 0 & AUTO_FLUSH = 0)
==>
begin
end;

invariant "every cell delivered once or counted"
  delivered + discarded + in_flight + queue + fifo = CELLS - to_credit;

invariant "never more than the cap outstanding"
  outstanding() <= CAP;

liveness "a flush ends without the egress"
  mode != M_FLUSH;

liveness "every reset completes unless the sink holds a beat"
  mode = M_ON | (sink_dead & beat > 0);

cover "flush with the sink stalled, the output off the plan and the FIFO full"
  mode = M_FLUSH & sink_dead & !on_plan & fifo = FIFO_CELLS & queue > 0;

cover "FIFO cells counted at the reset"
  fifo_counted;

cover "flushed output waits for a beat on offer"
  beat_held;

cover "reset completed"
  mode = M_RESET;
