// Protection fault sequence: stop, hiccup wait, hold and release.
module wv_prot_seq
  import wv_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Only the actions, the hiccup wait and the retry limit are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  prot_cfg_t                    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [ProtKinds-1:0] detect_event,
    input  phase_t       [ProtKinds-1:0] detect_event_phase,
    input  logic                         detect_uvlo,
    input  logic                         dpwm_prot_safe,
    input  logic                         regs_prot_clear,
    input  logic                         regs_enable,
    input  logic                         ref_settled,
    output logic                         seq_detect_rearm,
    output logic                         prot_stop,
    output logic                         prot_dpwm_low,
    output logic                         prot_dpwm_block,
    output logic                         prot_telem_fault,
    output logic                         prot_ref_rest,
    output prot_status_t                 seq_status,
    output logic                         seq_irq_hold,
    output logic                         seq_irq_hiccup,
    output logic                         seq_irq_retry_limit
);

  localparam int unsigned TimerW = ProtWaitW + ProtWaitFracW;

  // ACTING EVENTS
  // UVLO has no action, it holds through its own level
  logic [ProtKinds-1:0] acting;
  logic new_latch;
  logic new_shutdown;
  logic new_hiccup;
  logic ovp_acts;

  always_comb begin
    new_latch    = 1'b0;
    new_shutdown = 1'b0;
    new_hiccup   = 1'b0;
    for (int k = 0; k < ProtKinds; k++) begin
      acting[k] = detect_event[k] && (k != int'(FaultUvlo)) && (cfg.action[k] != ActNone);
      new_latch    = new_latch || (acting[k] && (cfg.action[k] == ActLatch));
      new_shutdown = new_shutdown || (acting[k] && (cfg.action[k] == ActShutdown));
      new_hiccup   = new_hiccup || (acting[k] && (cfg.action[k] == ActHiccup));
    end
  end

  assign ovp_acts = acting[FaultOvp];

  // FIRST FAULT OF A SEQUENCE
  logic [ProtKinds-1:0] starting;
  prot_fault_e first_kind;
  phase_t first_phase;

  assign starting = acting | (ProtKinds'(detect_uvlo) << FaultUvlo);

  always_comb begin
    first_kind  = FaultPhaseOc;
    first_phase = '0;
    for (int k = ProtKinds - 1; k >= 0; k--) begin
      if (starting[k]) begin
        first_kind  = prot_fault_e'(k);
        first_phase = detect_event_phase[k];
      end
    end
  end

  // STATE AND REASONS
  prot_state_e state_q;
  prot_state_e state_d;
  logic latch_q;
  logic shutdown_q;
  logic hiccup_q;
  logic latch_d;
  logic shutdown_d;
  logic hiccup_d;
  logic ovp_low_q;
  logic [ProtRetryW-1:0] retries_q;
  logic [ProtRetryW-1:0] retries_d;
  logic [TimerW-1:0] timer_q;
  logic [TimerW-1:0] timer_d;
  logic [TimerW-1:0] timer_end;
  logic held;
  logic release_write;
  logic enable_low;
  logic timer_done;
  logic retry_limit;
  logic hiccup_end;
  logic hold_free;

  assign timer_end = {
    ((cfg.hiccup_wait == '0) ? ProtWaitW'(1) : cfg.hiccup_wait) - ProtWaitW'(1),
    {ProtWaitFracW{1'b1}}
  };
  assign timer_done = timer_q >= timer_end;
  assign held = (state_q == ProtWait) || (state_q == ProtHold);
  assign release_write = regs_prot_clear && held;
  assign enable_low = !regs_enable && held;
  assign hold_free = !latch_q && !shutdown_q && !hiccup_q && !new_latch && !new_shutdown
      && !detect_uvlo;

  always_comb begin
    state_d     = state_q;
    latch_d     = latch_q && !release_write;
    shutdown_d  = shutdown_q && !release_write && !enable_low;
    hiccup_d    = hiccup_q && !release_write;
    retries_d   = (release_write || enable_low) ? '0 : retries_q;
    timer_d     = timer_q;
    retry_limit = 1'b0;
    hiccup_end  = 1'b0;

    // Reasons of new events. A hiccup while held adds none.
    latch_d     = latch_d || new_latch;
    shutdown_d  = shutdown_d || new_shutdown;
    if (!held) begin
      hiccup_d = hiccup_d || new_hiccup;
    end

    unique case (state_q)
      ProtRun: begin
        if (|starting) begin
          state_d = ProtStop;
        end else if (ref_settled) begin
          if (timer_done) begin
            retries_d = '0;
          end else begin
            timer_d = timer_q + TimerW'(1);
          end
        end else begin
          timer_d = '0;
        end
      end

      ProtStop: begin
        if (dpwm_prot_safe) begin
          if (latch_d || shutdown_d) begin
            state_d = ProtHold;
          end else if (hiccup_d && (retries_q >= cfg.retry)) begin
            hiccup_d    = 1'b0;
            latch_d     = 1'b1;
            retry_limit = 1'b1;
            state_d     = ProtHold;
          end else if (hiccup_d) begin
            state_d = ProtWait;
            timer_d = '0;
          end else begin
            state_d = ProtHold;
          end
        end
      end

      // A clear in Wait drops the reasons but the wait still runs out
      ProtWait: begin
        if (latch_d || shutdown_d) begin
          hiccup_d = 1'b0;
          state_d  = ProtHold;
        end else if (timer_done) begin
          hiccup_d   = 1'b0;
          hiccup_end = 1'b1;
          retries_d  = (retries_d == '1) ? retries_d : retries_d + ProtRetryW'(1);
          state_d    = detect_uvlo ? ProtHold : ProtRun;
          timer_d    = '0;
        end else begin
          timer_d = timer_q + TimerW'(1);
        end
      end

      // Decided on the reasons held at the start of the clock, so a clear
      // or ENABLE low releases on the edge after the one that acts on it. A
      // new Latch or Shutdown event on that clock keeps the state.
      ProtHold: begin
        if (hold_free) begin
          state_d = ProtRun;
          timer_d = '0;
        end
      end

      default: state_d = ProtRun;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ProtRun;
      latch_q    <= 1'b0;
      shutdown_q <= 1'b0;
      hiccup_q   <= 1'b0;
      retries_q  <= '0;
      timer_q    <= '0;
    end else begin
      state_q    <= state_d;
      latch_q    <= latch_d;
      shutdown_q <= shutdown_d;
      hiccup_q   <= hiccup_d;
      retries_q  <= retries_d;
      timer_q    <= timer_d;
    end
  end

  // OVP LOW
  // Released only with OVP's own reasons, whatever faults came after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovp_low_q <= 1'b0;
    end else begin
      ovp_low_q <= ovp_acts || (ovp_low_q && (latch_d || shutdown_d || hiccup_d));
    end
  end

  // REST REQUEST
  // Set by the OVP low drive and kept until a soft start has reached
  // regulation, so the restart waits for the inductors to empty first
  logic rest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rest_q <= 1'b0;
    end else if (ovp_low_q) begin
      rest_q <= 1'b1;
    end else if (ref_settled) begin
      rest_q <= 1'b0;
    end
  end

  assign prot_ref_rest = rest_q;

  // FIRST FAULT
  prot_fault_e first_kind_q;
  phase_t first_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_kind_q  <= FaultPhaseOc;
      first_phase_q <= '0;
    end else if ((state_q == ProtRun) && (state_d == ProtStop)) begin
      first_kind_q  <= first_kind;
      first_phase_q <= first_phase;
    end
  end

  // OUTPUTS AND INTERRUPT PULSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_telem_fault    <= 1'b0;
      seq_detect_rearm    <= 1'b0;
      seq_irq_hold        <= 1'b0;
      seq_irq_hiccup      <= 1'b0;
      seq_irq_retry_limit <= 1'b0;
    end else begin
      prot_telem_fault    <= state_d != ProtRun;
      seq_detect_rearm    <= (state_q != ProtRun) && (state_d == ProtRun);
      seq_irq_hold        <= (state_q != ProtHold) && (state_d == ProtHold);
      seq_irq_hiccup      <= hiccup_end;
      seq_irq_retry_limit <= retry_limit;
    end
  end

  assign prot_stop              = state_q != ProtRun;
  assign prot_dpwm_low          = ovp_low_q;
  assign prot_dpwm_block        = held;

  assign seq_status.state       = state_q;
  assign seq_status.ovp_low     = ovp_low_q;
  assign seq_status.block       = held;
  assign seq_status.uvlo        = detect_uvlo;
  assign seq_status.hiccup      = hiccup_q;
  assign seq_status.shutdown    = shutdown_q;
  assign seq_status.latch       = latch_q;
  assign seq_status.retries     = retries_q;
  assign seq_status.first_kind  = first_kind_q;
  assign seq_status.first_phase = first_phase_q;

endmodule
