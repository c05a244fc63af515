// V conversion request timing, blanking and request tags.
module wv_sense_vsched
  import wv_pkg::*;
#(
    parameter int unsigned Past  = 7,
    parameter int unsigned Ahead = 23
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic regs_apply_req,
    input count_t cfg_count,
    input logic phase_follow,  // N follows cfg_count without an apply
    input logic phase_restart,  // grid restart
    input tick_t cfg_period,
    input logic [LeadW-1:0] cfg_v_lead,
    input logic [2:0] cfg_v_blank,
    input logic [RippleStepsW-1:0] cfg_ripple_steps,
    input logic [2:0] cfg_v_latency,
    input logic tb_period_start,
    input count_t tb_count,
    input tick_t [NumPhases-1:0][NumPhases-1:0] tb_starts,
    input logic [Past+Ahead:0] edge_map,
    input logic pair_idle_next,  // pairing allows a request next clock
    output logic sched_copy,  // take the scheduling fields this clock
    output logic vadc_req,
    output tag_t sched_tag,  // tag of the request on vadc_req
    output logic [LeadW-1:0] sched_lead,  // lead the request on vadc_req was placed with
    output logic [3:0] sched_close_limit,  // latest time-out age of the request on vadc_req
    output logic sense_tb_apply_arm,
    output count_t sense_tb_apply_count,
    output logic sense_tb_apply_full,  // the arm is an apply, not only an N change
    output logic sense_epoch,
    output logic [15:0] v_unblanked
);

  localparam int unsigned DistW = TickW + 1;
  localparam int unsigned Window = 16;  // latest tick looked at for an early request
  localparam int unsigned AdvanceLimit = 15;
  localparam int unsigned RequestGap = 5;
  localparam int unsigned LatencyMax = 6;

  typedef logic [DistW-1:0] dist_t;
  typedef logic signed [DistW:0] early_t;

  function automatic count_t legal_count(input count_t value);
    if (value == '0) begin
      legal_count = count_t'(1);
    end else if (value > count_t'(NumPhases)) begin
      legal_count = count_t'(NumPhases);
    end else begin
      legal_count = value;
    end
  endfunction

  // SCHEDULING FIELDS
  logic [LeadW-1:0] lead_q;
  logic [2:0] blank_q;
  logic [RippleStepsW-1:0] steps_q;
  logic [2:0] hold_q;  // least clocks from a request to the next decision
  logic [2:0] latency;

  assign latency = (cfg_v_latency == 3'd0 || cfg_v_latency > 3'(LatencyMax))
                 ? 3'(LatencyMax) : cfg_v_latency;

  // TARGET SUBCYCLE
  logic locked_q;
  logic started_q;
  phase_t target_sub_q;
  count_t target_count_q;
  dist_t target_dist_q;  // ticks from this clock to the target start
  logic [2:0] offset_index_q;
  logic [2:0] since_request_q;
  logic apply_taken_q;
  logic loaded_q;

  period_id_t period_q;  // period of the clock after a period start
  period_id_t target_period_q;
  logic target_marked_q;  // target is subcycle 0 of a marked period
  logic target_apply_q;  // the mark carries an apply
  logic arm_pending_q;
  dist_t arm_dist_q;

  // TARGET VALUES
  // The length of a new target is registered, then its offset and nominal
  // lead, so the two clocks after every move of the target take no decision.
  phase_t row;
  logic last_sub;
  tick_t sublen;
  tick_t shortest;
  logic [2:0] offset_index;
  logic [TickW+2:0] offset_product;
  tick_t offset_ticks;
  tick_t sublen_q;

  assign row = phase_t'(target_count_q - count_t'(1));
  assign last_sub = (CountW'(target_sub_q) + CountW'(1)) >= target_count_q;
  assign sublen = last_sub ? cfg_period - tb_starts[row][target_sub_q]
                           : tb_starts[row][target_sub_q+phase_t'(1)] - tb_starts[row][target_sub_q];
  assign shortest = (target_count_q == count_t'(1)) ? cfg_period : tb_starts[row][1];
  // The marked request starts the offsets again at 0. A new N can stretch the
  // subcycle, and a large offset would then fall before the previous request.
  assign offset_index = target_marked_q ? '0 : offset_index_q & 3'((4'd1 << steps_q) - 4'd1);
  assign offset_product = (TickW + 3)'(offset_index) * (TickW + 3)'(sublen_q);
  assign offset_ticks = tick_t'(offset_product >> steps_q);

  logic [1:0] settle_q;
  logic settled;
  logic last_sub_q;
  dist_t nominal_q;
  logic [4:0] advance_max_q;
  logic [3:0] close_limit_q;
  logic [3:0] marked_limit_q;  // the same after an apply that raises the lead

  // CLOSING LIMIT
  // A miss must close two clocks before the next request can come, so that a
  // late strobe taken by that request never waits more than one clock. The
  // bound S_min - ceil(S_min / M) - 1 (at least 5, S_min at M = 1) never
  // exceeds the shortest spacing. The request after an apply that raises the
  // lead comes earlier by the raise, so the marked request closes earlier too.
  localparam int unsigned SpacingFloor = 5;
  localparam int unsigned CloseMargin = 2;

  logic [3:0] step_mask;
  logic [TickW:0] offset_round;
  tick_t offset_step;  // ceil(S_min / M)
  tick_t spacing_min;
  tick_t close_limit;
  logic [LeadW-1:0] lead_raise;
  logic [LeadW:0] marked_limit;

  assign step_mask = (4'd1 << steps_q) - 4'd1;
  assign offset_round = {1'b0, shortest} + (TickW + 1)'(step_mask);
  assign offset_step = tick_t'(offset_round >> steps_q);
  always_comb begin
    if (steps_q == '0) begin
      spacing_min = shortest;
    end else if (shortest < offset_step + tick_t'(SpacingFloor + 1)) begin
      spacing_min = tick_t'(SpacingFloor);
    end else begin
      spacing_min = shortest - offset_step - tick_t'(1);
    end
  end
  assign close_limit  = spacing_min - tick_t'(CloseMargin);
  assign lead_raise   = (cfg_v_lead > lead_q) ? cfg_v_lead - lead_q : '0;
  assign marked_limit = (LeadW + 1)'(close_limit_q) - (LeadW + 1)'(lead_raise);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_sub_q     <= 1'b0;
      sublen_q       <= '0;
      nominal_q      <= '0;
      advance_max_q  <= '0;
      close_limit_q  <= '1;
      marked_limit_q <= '1;
    end else begin
      last_sub_q <= last_sub;
      sublen_q <= sublen;
      nominal_q <= dist_t'(lead_q) + dist_t'(offset_ticks);
      advance_max_q <= (shortest - tick_t'(RequestGap) > tick_t'(AdvanceLimit))
                     ? 5'(AdvanceLimit) : 5'(shortest - tick_t'(RequestGap));
      close_limit_q <= (close_limit > tick_t'(15)) ? 4'd15 : 4'(close_limit);
      marked_limit_q <= marked_limit[LeadW] ? '0 : 4'(marked_limit);
    end
  end

  assign settled = settle_q[1];

  early_t early;
  dist_t  moved_dist;  // distance to the next target, ready before the decision

  assign moved_dist = target_dist_q + dist_t'(sublen_q) - dist_t'(1);

  assign early = early_t'({1'b0, target_dist_q}) - early_t'(1) - early_t'({1'b0, nominal_q});

  // BLANKING
  // blanked[j] is set when tick j after this clock lies within v_blank of an
  // edge.
  logic [Window:1] blanked;
  logic [Window:1] blocked_through;  // ticks 2 to j all blanked

  always_comb begin
    for (int j = 1; j <= Window; j++) begin
      blanked[j] = 1'b0;
      for (int x = -7; x <= 7; x++) begin
        if ((x < 0 ? -x : x) <= int'(blank_q)) begin
          blanked[j] = blanked[j] | edge_map[Past+j+x];
        end
      end
    end
  end

  always_comb begin
    logic run_blocked;
    run_blocked = 1'b1;
    blocked_through = '0;
    blocked_through[1] = 1'b1;
    for (int j = 2; j <= Window; j++) begin
      run_blocked = run_blocked & blanked[j];
      blocked_through[j] = run_blocked;
    end
  end

  // ISSUE DECISION
  logic early_ok;
  logic spaced;
  logic nominal_now;
  logic skip;
  logic issue;
  logic advance;
  logic mark_now;
  logic unblanked_now;
  logic [4:0] early_index;

  assign early_index = 5'(early + early_t'(1));
  assign early_ok = (early >= early_t'(1)) && (early <= early_t'(advance_max_q))
                  && !blanked[1] && blocked_through[early_index]
                  && pair_idle_next && spaced;
  // A request follows the previous one by v_latency + 1 ticks or more, and
  // never by less than five, so the previous strobe has come before it. The
  // pairing would otherwise close that request as a miss at the issue.
  assign spaced = since_request_q >= hold_q;
  assign nominal_now = spaced && (started_q ? (early <= early_t'(0)) : (early == early_t'(0)));
  assign skip = !started_q && (early < early_t'(0));
  assign issue = locked_q && settled && run && (nominal_now || early_ok);
  assign advance = issue || (locked_q && settled && run && skip);
  assign mark_now = issue && target_marked_q;
  assign unblanked_now = issue && !early_ok && blanked[1];
  assign sched_copy = !run || !loaded_q || (mark_now && target_apply_q);

  // Next target, and the mark of a subcycle 0 entered while an apply waits
  logic wrap;
  logic mark_next;

  assign wrap = last_sub_q;
  assign mark_next = wrap && started_q && regs_apply_req && !apply_taken_q && !target_marked_q
                   && !arm_pending_q;

  // N CHANGE WITHOUT AN APPLY
  logic count_next;

  assign count_next = wrap && started_q && phase_follow && !mark_next && !target_marked_q
                    && !arm_pending_q && (legal_count(
      cfg_count
  ) != target_count_q);

  // The fields are loaded in the first clock after reset, even under run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q  <= '0;
      blank_q <= '0;
      steps_q <= '0;
      hold_q  <= 3'(LatencyMax);
    end else if (sched_copy) begin
      lead_q  <= cfg_v_lead;
      blank_q <= cfg_v_blank;
      steps_q <= cfg_ripple_steps;
      hold_q  <= (latency > 3'(RequestGap - 1)) ? latency : 3'(RequestGap - 1);
    end
  end

  // RESTART
  logic epoch_q;

  assign sense_epoch = epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
    end else if (run && phase_restart) begin
      epoch_q <= !epoch_q;
    end
  end

  // PERIOD NUMBER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q <= '0;
    end else if (tb_period_start) begin
      period_q <= period_q + period_id_t'(1);
    end
  end

  // TARGET STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q        <= 1'b0;
      started_q       <= 1'b0;
      settle_q        <= '0;
      target_sub_q    <= '0;
      target_count_q  <= count_t'(1);
      target_period_q <= '0;
      target_dist_q   <= '0;
      target_marked_q <= 1'b0;
      target_apply_q  <= 1'b0;
      offset_index_q  <= '0;
    end else if (!run) begin
      locked_q        <= 1'b0;
      started_q       <= 1'b0;
      settle_q        <= '0;
      target_sub_q    <= '0;
      target_dist_q   <= '0;
      target_marked_q <= 1'b0;
      target_apply_q  <= 1'b0;
      offset_index_q  <= '0;
    end else if (phase_restart) begin
      // The restart's own period start locks the new grid, so the first
      // request is for subcycle 0 of its second period.
      locked_q        <= 1'b0;
      started_q       <= 1'b0;
      settle_q        <= '0;
      target_sub_q    <= '0;
      target_marked_q <= 1'b0;
      target_apply_q  <= 1'b0;
      offset_index_q  <= '0;
    end else if (!locked_q) begin
      if (tb_period_start) begin
        locked_q        <= 1'b1;
        settle_q        <= '0;
        target_sub_q    <= '0;
        target_count_q  <= tb_count;
        target_period_q <= period_q + period_id_t'(2);
        target_dist_q   <= dist_t'(cfg_period) - dist_t'(1);
      end
    end else begin
      target_dist_q <= advance ? moved_dist : target_dist_q - dist_t'(1);
      settle_q      <= advance ? 2'b00 : {settle_q[0], 1'b1};
      if (advance) begin
        target_sub_q <= wrap ? '0 : target_sub_q + phase_t'(1);
        if (wrap) begin
          target_period_q <= target_period_q + period_id_t'(1);
        end
        target_marked_q <= mark_next || count_next;
        target_apply_q  <= mark_next;
        if (mark_next || count_next) begin
          target_count_q <= legal_count(cfg_count);
        end
      end
      if (issue) begin
        started_q      <= 1'b1;
        offset_index_q <= offset_index + 3'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_request_q <= '1;
    end else if (issue) begin
      since_request_q <= '0;
    end else if (since_request_q != '1) begin
      since_request_q <= since_request_q + 3'd1;
    end
  end

  // REQUEST AND TAG
  // A request that the spacing rule held goes with less than its lead, and
  // after a large lead raise by several ticks. Its miss then closes by 14
  // ticks before its own subcycle start as well, so that its plan is in time.
  localparam int unsigned DeadlineLead = 15;  // 14, and the request clock

  logic [3:0] own_limit;
  logic [3:0] request_limit;

  always_comb begin
    if (target_dist_q <= dist_t'(DeadlineLead)) begin
      own_limit = '0;
    end else if (target_dist_q - dist_t'(DeadlineLead) > dist_t'(15)) begin
      own_limit = 4'd15;
    end else begin
      own_limit = 4'(target_dist_q - dist_t'(DeadlineLead));
    end
    request_limit = (mark_now && target_apply_q) ? marked_limit_q : close_limit_q;
    if (own_limit < request_limit) begin
      request_limit = own_limit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vadc_req          <= 1'b0;
      sched_tag         <= '0;
      sched_lead        <= '0;
      sched_close_limit <= '1;
    end else begin
      vadc_req <= issue;
      if (issue) begin
        sched_lead              <= lead_q;
        sched_close_limit       <= request_limit;
        sched_tag.sample_ok     <= 1'b0;
        sched_tag.apply         <= mark_now && target_apply_q;
        sched_tag.hold          <= 1'b0;
        sched_tag.count         <= target_count_q;
        sched_tag.bank          <= row;
        sched_tag.subcycle      <= target_sub_q;
        sched_tag.sublen        <= sublen_q;
        sched_tag.ripple_offset <= offset_index;
        sched_tag.epoch         <= epoch_q;
        sched_tag.period        <= target_period_q;
      end
    end
  end

  // TIMEBASE ARM
  // The arm must land inside the period that ends at the marked boundary,
  // so a mark made more than a period ahead waits until P - 1 ticks remain.
  logic arm_fits;
  logic arm_full_q;

  assign arm_fits = (target_dist_q - dist_t'(1)) <= (dist_t'(cfg_period) - dist_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_taken_q        <= 1'b0;
      arm_pending_q        <= 1'b0;
      arm_dist_q           <= '0;
      sense_tb_apply_arm   <= 1'b0;
      sense_tb_apply_count <= count_t'(1);
      sense_tb_apply_full  <= 1'b1;
      arm_full_q           <= 1'b1;
    end else begin
      sense_tb_apply_arm <= 1'b0;
      if (!regs_apply_req) begin
        apply_taken_q <= 1'b0;
      end
      if (!run) begin
        // A stopped timebase applies an arm in the next clock
        arm_pending_q <= 1'b0;
        if (regs_apply_req && !apply_taken_q) begin
          sense_tb_apply_arm   <= 1'b1;
          sense_tb_apply_count <= legal_count(cfg_count);
          sense_tb_apply_full  <= 1'b1;
          apply_taken_q        <= 1'b1;
        end
      end else if (mark_now) begin
        sense_tb_apply_count <= target_count_q;
        arm_dist_q           <= target_dist_q - dist_t'(1);
        arm_full_q           <= target_apply_q;
        if (arm_fits) begin
          sense_tb_apply_arm  <= 1'b1;
          sense_tb_apply_full <= target_apply_q;
          apply_taken_q       <= apply_taken_q || target_apply_q;
        end else begin
          arm_pending_q <= 1'b1;
        end
      end else if (arm_pending_q) begin
        arm_dist_q <= arm_dist_q - dist_t'(1);
        if (arm_dist_q == dist_t'(cfg_period)) begin
          sense_tb_apply_arm  <= 1'b1;
          sense_tb_apply_full <= arm_full_q;
          apply_taken_q       <= apply_taken_q || arm_full_q;
          arm_pending_q       <= 1'b0;
        end
      end
      // Marks issued before a restart are dropped, and an apply among them is
      // marked again on the new grid.
      if (run && phase_restart) begin
        sense_tb_apply_arm <= 1'b0;
        arm_pending_q      <= 1'b0;
        apply_taken_q      <= 1'b0;
      end
    end
  end

  // UNBLANKED COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_unblanked <= '0;
    end else if (unblanked_now && v_unblanked != '1) begin
      v_unblanked <= v_unblanked + 16'd1;
    end
  end

endmodule
