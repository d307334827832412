-- =============================================================================
-- cplmem.m : completion ring memory and phase across a ring reset
-- =============================================================================

-- =============================================================================
-- Size and options
-- =============================================================================

const
  RING_SIZE      : 4;
  INDEX_MOD      : 8;      -- twice the ring size, so the phase bit is visible
  CPL_DEPTH      : 2;
  CLEAR_ON_RESET : true;   -- software zeroes the completion ring after a ring reset

type
  index_t : 0..INDEX_MOD-1;
  entry_t : 0..RING_SIZE-1;
  dist_t  : 0..INDEX_MOD-1;

  -- a record in memory: the index it was written for
  record_t : record
    written : boolean;
    index   : index_t;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  prod      : index_t;
  cons      : index_t;
  issued    : index_t;
  cpl_prod  : index_t;
  cpl_cons  : index_t;
  resetting : boolean;
  in_flight : 0..CPL_DEPTH;
  memory    : array [entry_t] of record_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function dist(a : index_t; b : index_t) : dist_t;
begin
  return (a + INDEX_MOD - b) % INDEX_MOD;
end;

function inc(a : index_t) : index_t;
begin
  return (a + 1) % INDEX_MOD;
end;

-- first pass around the ring writes phase 1
function phase(i : index_t) : boolean;
begin
  return (i / RING_SIZE) = 0;
end;

function entry_phase(e : entry_t) : boolean;
begin
  return memory[e].written & phase(memory[e].index) = phase(cpl_cons);
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate "reset"
begin
  prod := 0;
  cons := 0;
  issued := 0;
  cpl_prod := 0;
  cpl_cons := 0;
  resetting := false;
  in_flight := 0;
  for e : entry_t do
    memory[e].written := false;
    undefine memory[e].index;
  endfor;
end;

-- =============================================================================
-- Software
-- =============================================================================

rule "sw doorbell"
  !resetting & dist(prod, cpl_cons) < RING_SIZE
==>
begin
  prod := inc(prod);
end;

rule "sw consume completion"
  !resetting & entry_phase(cpl_cons % RING_SIZE)
==>
begin
  assert dist(issued, cpl_cons) >= 1 & dist(issued, cpl_cons) <= RING_SIZE
    "software took a record the engine did not write since the ring reset";
  assert memory[cpl_cons % RING_SIZE].index = cpl_cons "completion seen out of ring order";
  cpl_cons := inc(cpl_cons);
end;

rule "sw ring reset"
  !resetting
==>
begin
  resetting := true;
end;

-- =============================================================================
-- Engine
-- =============================================================================

rule "fetch descriptor"
  !resetting & cons != prod & dist(cons, cpl_cons) < RING_SIZE
==>
begin
  cons := inc(cons);
end;

rule "write completion"
  !resetting & issued != cons & in_flight < CPL_DEPTH
==>
begin
  assert dist(issued, cpl_cons) < RING_SIZE "completion entry overwritten before software consumed it";
  memory[issued % RING_SIZE].written := true;
  memory[issued % RING_SIZE].index := issued;
  issued := inc(issued);
  in_flight := in_flight + 1;
end;

rule "completion response"
  in_flight > 0
==>
begin
  in_flight := in_flight - 1;
  if !resetting then
    cpl_prod := inc(cpl_prod);
  endif;
end;

rule "ring reset done"
  resetting & in_flight = 0
==>
begin
  prod := 0;
  cons := 0;
  issued := 0;
  cpl_prod := 0;
  cpl_cons := 0;
  resetting := false;
  if CLEAR_ON_RESET then
    for e : entry_t do
      memory[e].written := false;
      undefine memory[e].index;
    endfor;
  endif;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "completion producer behind issue"
  dist(issued, cpl_prod) <= CPL_DEPTH;

liveness "software sees every completion"
  resetting | cpl_cons = issued;
