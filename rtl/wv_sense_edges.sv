// Map of the switching edges around the present tick, used for blanking.
module wv_sense_edges
  import wv_pkg::*;
#(
    parameter int unsigned Past  = 7,
    parameter int unsigned Ahead = 23
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input tick_t period,
    input tick_t tb_tick,
    input phase_t tb_subcycle,
    input logic tb_sub_start,
    input count_t tb_count_next,
    input phase_t tb_row_next,  // tb_count_next less one
    input tick_t [NumPhases-1:0][NumPhases-1:0] tb_starts,
    input edge_t [NumPhases-1:0] dpwm_sense_pending,
    input edge_t [NumPhases-1:0] dpwm_sense_active,
    output logic [Past+Ahead:0] edge_map  // bit Past is the present tick
);

  localparam int unsigned PosW = TickW + 3;
  localparam int unsigned StartsAhead = 3;

  typedef logic signed [PosW-1:0] pos_t;

  // Distance from now to the tick base + offset. The three operands meet in
  // one carry-save row ahead of a single add, because the table lookup, an
  // add and a subtract in series miss the clock.
  function automatic pos_t distance(input tick_t base, input tick_t offset, input tick_t now);
    pos_t a;
    pos_t b;
    pos_t c;
    pos_t carry;
    a = pos_t'(base);
    b = pos_t'(offset);
    c = ~pos_t'(now);
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    carry[0] = 1'b1;  // the +1 of the negation
    distance = (a ^ b ^ c) + carry;
  endfunction

  // COUNT COPIES
  // The present start and each upcoming start read N and their table row
  // from a copy of their own, registered from the timebase's next count and
  // row, so every copy equals the timebase's count on every clock. A single
  // copy drives a few hundred table selects, which costs about 10 ns before
  // placement, and a copy taken across the unit boundary leaves the table
  // select too little of the clock. The timebase subtracts the one for the
  // row, because a gate in front of these flops would make its count path a
  // feedthrough past the unit port budget.
  typedef struct packed {
    count_t count;
    phase_t row;
  } count_copy_t;

  count_copy_t [StartsAhead:0] count_copy_q;

  for (genvar m = 0; m <= StartsAhead; m++) begin : g_count_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_copy_q[m].count <= count_t'(1);
        count_copy_q[m].row   <= '0;
      end else begin
        count_copy_q[m].count <= tb_count_next;
        count_copy_q[m].row   <= tb_row_next;
      end
    end
  end

  // ROW OF THE START TABLE
  tick_t present_start;
  tick_t next_start;

  assign present_start = tb_starts[count_copy_q[0].row][tb_subcycle];

  // UPCOMING SUBCYCLE STARTS
  logic [StartsAhead:1] start_seen;
  pos_t [StartsAhead:1] start_pos;

  always_comb begin
    for (int m = 1; m <= StartsAhead; m++) begin
      logic [CountW:0] index;
      logic [CountW:0] count_wide;
      phase_t copy_row;
      index = (CountW + 1)'(tb_subcycle) + (CountW + 1)'(m);
      count_wide = (CountW + 1)'(count_copy_q[m].count);
      copy_row = count_copy_q[m].row;
      start_seen[m] = 1'b1;
      if (index < count_wide) begin
        start_pos[m] = distance(tb_starts[copy_row][index[PhaseW-1:0]], '0, tb_tick);
      end else if (index < (count_wide << 1)) begin
        start_pos[m] = distance(period, tb_starts[copy_row][PhaseW'(index-count_wide)], tb_tick);
      end else begin
        start_pos[m]  = '0;
        start_seen[m] = 1'b0;
      end
    end
  end

  assign next_start = (CountW'(tb_subcycle) + CountW'(1) < count_copy_q[0].count)
                    ? tb_starts[count_copy_q[0].row][tb_subcycle+phase_t'(1)]
                    : period;

  // OFF EDGES OF THE PRESENT AND NEXT PLANS
  edge_t [NumPhases-1:0] present_plan;
  pos_t  [NumPhases-1:0] present_off_pos;
  pos_t  [NumPhases-1:0] next_off_pos;

  assign present_plan = tb_sub_start ? dpwm_sense_pending : dpwm_sense_active;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      present_off_pos[n] = distance(present_start, present_plan[n].off_tick, tb_tick);
      next_off_pos[n] = distance(next_start, dpwm_sense_pending[n].off_tick, tb_tick);
    end
  end

  // AHEAD MAP
  logic [Ahead+1:0] ahead_map;  // seen from this clock

  always_comb begin
    ahead_map = '0;
    ahead_map[0] = tb_sub_start;
    for (int m = 1; m <= StartsAhead; m++) begin
      for (int j = 0; j <= Ahead + 1; j++) begin
        if (start_seen[m] && start_pos[m] == pos_t'(j)) begin
          ahead_map[j] = 1'b1;
        end
      end
    end
    for (int n = 0; n < NumPhases; n++) begin
      for (int j = 0; j <= Ahead + 1; j++) begin
        if (present_plan[n].state == PhMod && present_off_pos[n] == pos_t'(j)) begin
          ahead_map[j] = 1'b1;
        end
        if (!tb_sub_start && dpwm_sense_pending[n].state == PhMod
            && next_off_pos[n] == pos_t'(j)) begin
          ahead_map[j] = 1'b1;
        end
      end
    end
    if (!run) begin
      ahead_map = '0;
    end
  end

  // REGISTERED MAP
  // The map is registered to keep the start table and plan arithmetic out of
  // the request decision, so future edges are those known one clock earlier.
  logic [ Ahead:0] future_q;  // bit j is tick j from the next clock
  logic [Past-1:0] history_q;  // bit i is the edge i+1 ticks before the next clock

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      future_q  <= '0;
      history_q <= '0;
    end else if (!run) begin
      future_q  <= '0;
      history_q <= '0;
    end else begin
      future_q  <= ahead_map[Ahead+1:1];
      history_q <= {history_q[Past-2:0], ahead_map[0]};
    end
  end

  always_comb begin
    edge_map = '0;
    edge_map[Past+Ahead:Past] = future_q;
    for (int i = 0; i < Past; i++) begin
      edge_map[Past-1-i] = history_q[i];
    end
  end

endmodule
