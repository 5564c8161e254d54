// Hold-down rule of the ingress scheduler

// Slots for which a flow stays held after a cell granted with occupancy q,
// counted from the cell's logical slot. A later rule that compares exact
// departures replaces this function and the eligibility test that uses it.
function automatic int unsigned fv_hold_slots(input int unsigned q, input int unsigned k);
  return 1 + k * q;
endfunction
