// SUBCYCLE GRID
// Subcycle j of N starts at floor(j*P/N).
function automatic tick_t subcycle_start(input int unsigned period, input int unsigned count,
                                         input int unsigned index);
  return tick_t'((index * period) / count);
endfunction

// Length of subcycle j of N, the last one ending at P
function automatic tick_t subcycle_length(input int unsigned period, input int unsigned count,
                                          input int unsigned index);
  return subcycle_start(period, count, index + 1) - subcycle_start(period, count, index);
endfunction

// Shortest subcycle of every N from low to high
function automatic tick_t shortest_subcycle(input int unsigned period, input int unsigned low,
                                            input int unsigned high);
  shortest_subcycle = tick_t'(period);
  for (int unsigned n = low; n <= high; n++) begin
    for (int unsigned j = 0; j < n; j++) begin
      if (subcycle_length(period, n, j) < shortest_subcycle) begin
        shortest_subcycle = subcycle_length(period, n, j);
      end
    end
  end
endfunction

// Shortest V request spacing D_min: the closest nominal instants of two
// requests in a row over every subcycle k and offset index o, never below
// 5 ticks
function automatic int request_spacing_min(input int unsigned period, input int unsigned count,
                                           input int unsigned steps);
  int unsigned offsets;
  int length;
  int next_length;
  int spacing;
  offsets = 1 << steps;
  request_spacing_min = int'(period);
  for (int unsigned k = 0; k < count; k++) begin
    length = int'(subcycle_length(period, count, k));
    next_length = int'(subcycle_length(period, count, (k + 1) % count));
    for (int unsigned o = 0; o < offsets; o++) begin
      spacing = length + ((int'(o) * length) >> steps)
              - ((int'((o + 1) % offsets) * next_length) >> steps);
      if (spacing < request_spacing_min) request_spacing_min = spacing;
    end
  end
  if (request_spacing_min < 5) request_spacing_min = 5;
endfunction

// Spacing bound D_bound of the time-out limit, formed from the shortest
// subcycle alone and never above D_min
function automatic int request_spacing_bound(input int shortest, input int steps);
  request_spacing_bound = shortest;
  if (steps != 0) request_spacing_bound = shortest - ((shortest + (1 << steps) - 1) >> steps) - 1;
  if (request_spacing_bound < 5) request_spacing_bound = 5;
endfunction

// Subcycle of N that starts at this tick, or NumPhases where none does
function automatic int unsigned subcycle_at(input int unsigned period, input int unsigned count,
                                            input tick_t tick);
  subcycle_at = NumPhases;
  for (int unsigned j = 0; j < NumPhases; j++) begin
    if (j < count && tick == subcycle_start(period, count, j)) subcycle_at = j;
  end
endfunction

// The start table holds the grid of every N from 2 up
function automatic logic start_table_exact(input int unsigned period,
                                           input tick_t [NumPhases-1:0][NumPhases-1:0] starts);
  start_table_exact = 1'b1;
  for (int unsigned n = 2; n <= NumPhases; n++) begin
    for (int unsigned j = 1; j < n; j++) begin
      if (starts[n-1][j] != subcycle_start(period, n, j)) start_table_exact = 1'b0;
    end
  end
endfunction
