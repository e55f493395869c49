// READOUT PROGRESS BOUND
// Cycles from the port sample of an L1A to the transfer of its last beat, with
// ro_tready high from the next cycle on and no window above w. The event waits
// at most 2w + 15 cycles for its copy, the issue then needs at most 11 cycles
// per 11 - 2w beats for its own beats and those of the seven events ahead, and
// the output stage adds one cycle.
function automatic int l1_bound(input int w, input int rb);
  return 2 * w + 16 + (88 * (1 + w * rb) + 10 - 2 * w) / (11 - 2 * w);
endfunction
