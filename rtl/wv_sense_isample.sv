// Phase current requests at the on-time midpoint, trim and total current.
module wv_sense_isample
  import wv_pkg::*;
#(
    parameter int unsigned Past  = 7,
    parameter int unsigned Ahead = 23
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       run,
    input  logic                       cfg_copy,
    input  logic       [          2:0] cfg_i_blank,
    input  ioffset_t   [NumPhases-1:0] cfg_i_offset,
    input  gain_t      [NumPhases-1:0] cfg_i_gain,
    input  logic                       tb_sub_start,
    input  count_t                     tb_count,
    input  edge_t      [NumPhases-1:0] dpwm_sense_pending,
    input  edge_t      [NumPhases-1:0] dpwm_sense_active,
    input  tick_t      [NumPhases-1:0] dpwm_sense_last_ontime,
    input  logic       [ Past+Ahead:0] edge_map,
    output logic                       iadc_req,
    output phase_t                     iadc_req_phase,
    input  logic                       iadc_strobe,
    input  logic                       iadc_valid,
    input  phase_t                     iadc_phase,
    input  logic       [    IAdcW-1:0] iadc_data,
    output cur_t       [NumPhases-1:0] sense_phase_current,
    output cur_total_t                 sense_total_current,
    output logic                       sense_current_update,
    output logic       [         15:0] i_unblanked,
    output logic       [NumPhases-1:0] request_due,             // for the checker
    output logic       [NumPhases-1:0] request_waiting          // for the checker
);

  localparam int unsigned DiffW = IAdcW + 6;
  localparam int unsigned ProductW = DiffW + GainW + 1;
  localparam int Round = 1 << (GainFracW - 1);
  localparam int unsigned QuadW = CurW + 2;

  typedef logic signed [DiffW-1:0] diff_t;

  // CURRENT FIELDS
  logic [2:0] blank_q;
  ioffset_t [NumPhases-1:0] offset_q;
  gain_t [NumPhases-1:0] gain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_q  <= '0;
      offset_q <= '0;
      gain_q   <= '0;
    end else if (cfg_copy) begin
      blank_q  <= cfg_i_blank;
      offset_q <= cfg_i_offset;
      gain_q   <= cfg_i_gain;
    end
  end

  // MIDPOINT TIMERS
  // The on edge reaches the pin two clocks after the subcycle start, and the
  // ADC samples on the edge that ends the request clock. A timer loaded with m
  // at the start falls due m clocks later, and the request register adds one.
  logic  [NumPhases-1:0] pulse_start;
  tick_t [NumPhases-1:0] midpoint;
  tick_t [NumPhases-1:0] timer_q;
  logic  [NumPhases-1:0] armed_q;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      logic [TickW:0] half;
      pulse_start[n] = run && tb_sub_start && (CountW'(n) < tb_count)
                     && (dpwm_sense_pending[n].state inside {PhOn, PhMod})
                     && (dpwm_sense_active[n].state != PhOn);
      if (dpwm_sense_pending[n].state == PhMod) begin
        half = ({1'b0, dpwm_sense_pending[n].off_tick} + (TickW + 1)'(1)) >> 1;
      end else begin
        half = ({1'b0, dpwm_sense_last_ontime[n]} + (TickW + 1)'(1)) >> 1;
      end
      midpoint[n] = (half == '0) ? tick_t'(1) : tick_t'(half);
      request_due[n] = armed_q[n] && (timer_q[n] == tick_t'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
      armed_q <= '0;
    end else begin
      for (int n = 0; n < NumPhases; n++) begin
        if (!run) begin
          armed_q[n] <= 1'b0;
        end else if (pulse_start[n]) begin
          armed_q[n] <= 1'b1;
          timer_q[n] <= midpoint[n];
        end else if (armed_q[n]) begin
          armed_q[n] <= timer_q[n] != tick_t'(1);
          timer_q[n] <= timer_q[n] - tick_t'(1);
        end
      end
    end
  end

  // PENDING SET
  // Requests due in the same clock wait here and leave one per clock, lowest
  // phase first. Results carry their phase, so the order is free.
  logic [NumPhases-1:0] want;
  logic [NumPhases-1:0] pick;
  phase_t pick_phase;

  assign want = request_waiting | request_due;

  always_comb begin
    pick = '0;
    pick_phase = '0;
    for (int n = NumPhases - 1; n >= 0; n--) begin
      if (want[n]) begin
        pick = '0;
        pick[n] = 1'b1;
        pick_phase = phase_t'(n);
      end
    end
  end

  // Blanking of the request tick, one clock after this one
  logic blanked;

  always_comb begin
    blanked = 1'b0;
    for (int x = -7; x <= 7; x++) begin
      if ((x < 0 ? -x : x) <= int'(blank_q)) begin
        blanked = blanked | edge_map[Past+1+x];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_waiting <= '0;
      iadc_req        <= 1'b0;
      iadc_req_phase  <= '0;
      i_unblanked     <= '0;
    end else begin
      request_waiting <= run ? (want & ~pick) : '0;
      iadc_req        <= run && (want != '0);
      if (run && want != '0) begin
        iadc_req_phase <= pick_phase;
        if (blanked && i_unblanked != '1) begin
          i_unblanked <= i_unblanked + 16'd1;
        end
      end
    end
  end

  // TRIM
  logic s1_valid_q;
  phase_t s1_phase_q;
  diff_t s1_diff_q;
  logic signed [ProductW-1:0] product;
  logic signed [ProductW-1:0] rounded;
  cur_t current;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_phase_q <= '0;
      s1_diff_q  <= '0;
    end else begin
      s1_valid_q <= iadc_strobe && iadc_valid;
      if (iadc_strobe && iadc_valid) begin
        s1_phase_q <= iadc_phase;
        s1_diff_q  <= diff_t'({2'b00, iadc_data, 4'b0000}) - diff_t'(offset_q[iadc_phase]);
      end
    end
  end

  assign product = ProductW'(s1_diff_q) * ProductW'($signed({1'b0, gain_q[s1_phase_q]}));
  assign rounded = (product + ProductW'(Round)) >>> GainFracW;
  assign current = (rounded > ProductW'(2 ** (CurW - 1) - 1)) ? cur_t'(2 ** (CurW - 1) - 1)
                 : (rounded < -ProductW'(2 ** (CurW - 1))) ? cur_t'(-(2 ** (CurW - 1)))
                 : cur_t'(rounded);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_phase_current <= '0;
    end else if (s1_valid_q) begin
      sense_phase_current[s1_phase_q] <= current;
    end
  end

  // TOTAL
  cur_t [NumPhases-1:0] active_current;
  logic signed [QuadW-1:0] quad_q[2];
  cur_total_t total;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      active_current[n] = (CountW'(n) < tb_count) ? sense_phase_current[n] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_q[0] <= '0;
      quad_q[1] <= '0;
    end else begin
      for (int q = 0; q < 2; q++) begin
        quad_q[q] <= (QuadW'(active_current[4*q]) + QuadW'(active_current[4*q+1]))
                   + (QuadW'(active_current[4*q+2]) + QuadW'(active_current[4*q+3]));
      end
    end
  end

  assign total = cur_total_t'(quad_q[0]) + cur_total_t'(quad_q[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_total_current  <= '0;
      sense_current_update <= 1'b0;
    end else begin
      sense_total_current  <= total;
      sense_current_update <= total != sense_total_current;
    end
  end

endmodule
