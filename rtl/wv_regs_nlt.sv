// Register window of the transient path.
module wv_regs_nlt
  import wv_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  regbus_t                  regs_ext_bus,
    input  logic                     nlt_under_active,
    input  logic                     nlt_over_active,
    input  logic                     nlt_lockout,
    input  logic     [NltCountW-1:0] nlt_under_events,
    input  logic     [NltCountW-1:0] nlt_over_events,
    input  logic     [NltCountW-1:0] nlt_timeouts,
    output nlt_cfg_t                 regs_nlt_cfg,
    output regrsp_t                  regs_nlt_rsp
);

  // WORDS OF THE WINDOW
  typedef logic [ExtWordW-1:0] word_t;

  localparam word_t WordCtrl = 6'h00;
  localparam word_t WordUnder = 6'h01;
  localparam word_t WordOver = 6'h02;
  localparam word_t WordTime = 6'h03;
  localparam word_t WordLockout = 6'h04;
  localparam word_t WordStatus = 6'h10;
  localparam word_t WordUnderEvents = 6'h11;
  localparam word_t WordOverEvents = 6'h12;
  localparam word_t WordTimeouts = 6'h13;

  function automatic nlt_cfg_t cfg_default();
    nlt_cfg_t cfg;
    cfg                     = '0;
    cfg.under.threshold     = NltLevelW'(40);
    cfg.under.release_level = NltLevelW'(10);
    cfg.over.threshold      = NltLevelW'(40);
    cfg.over.release_level  = NltLevelW'(10);
    cfg.under.max_ticks     = NltTimeW'(16);
    cfg.over.max_ticks      = NltTimeW'(256);
    cfg.lockout             = NltTimeW'(256);
    return cfg;
  endfunction

  // STAGING AND ACTIVE COPIES
  nlt_cfg_t        staged_q;
  nlt_cfg_t        active_q;
  logic            write_hit;
  word_t           write_word;
  logic     [31:0] wdata;

  assign write_hit = regs_ext_bus.write && ext_hit(regs_ext_bus.addr, SlotNlt);
  assign write_word = regs_ext_bus.addr[ExtWordW-1:0];
  assign wdata = regs_ext_bus.wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q <= cfg_default();
    end else if (write_hit) begin
      unique case (write_word)
        WordCtrl: begin
          staged_q.under.enable <= wdata[0];
          staged_q.over.enable  <= wdata[1];
          staged_q.under.count  <= wdata[5:4];
          staged_q.over.count   <= wdata[9:8];
        end
        WordUnder: begin
          staged_q.under.threshold     <= wdata[NltLevelW-1:0];
          staged_q.under.release_level <= wdata[16+:NltLevelW];
        end
        WordOver: begin
          staged_q.over.threshold     <= wdata[NltLevelW-1:0];
          staged_q.over.release_level <= wdata[16+:NltLevelW];
        end
        WordTime: begin
          staged_q.under.max_ticks <= wdata[NltTimeW-1:0];
          staged_q.over.max_ticks  <= wdata[16+:NltTimeW];
        end
        WordLockout: staged_q.lockout <= wdata[NltTimeW-1:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= cfg_default();
    end else if (regs_ext_bus.apply_done) begin
      active_q <= staged_q;
    end
  end

  assign regs_nlt_cfg = active_q;

  // WAIT-STATE READ
  logic  setup_hit;
  word_t setup_word;

  assign setup_hit  = regs_ext_bus.setup_hit[SlotNlt];
  assign setup_word = regs_ext_bus.setup_word[SlotNlt];

  always_comb begin
    regs_nlt_rsp = '0;
    if (setup_hit) begin
      unique case (setup_word)
        WordCtrl: begin
          regs_nlt_rsp.mapped    = 1'b1;
          regs_nlt_rsp.staging   = 1'b1;
          regs_nlt_rsp.rdata[0]  = staged_q.under.enable;
          regs_nlt_rsp.rdata[1]  = staged_q.over.enable;
          regs_nlt_rsp.rdata[5:4] = staged_q.under.count;
          regs_nlt_rsp.rdata[9:8] = staged_q.over.count;
        end
        WordUnder: begin
          regs_nlt_rsp.mapped = 1'b1;
          regs_nlt_rsp.staging = 1'b1;
          regs_nlt_rsp.rdata[NltLevelW-1:0] = staged_q.under.threshold;
          regs_nlt_rsp.rdata[16+:NltLevelW] = staged_q.under.release_level;
        end
        WordOver: begin
          regs_nlt_rsp.mapped = 1'b1;
          regs_nlt_rsp.staging = 1'b1;
          regs_nlt_rsp.rdata[NltLevelW-1:0] = staged_q.over.threshold;
          regs_nlt_rsp.rdata[16+:NltLevelW] = staged_q.over.release_level;
        end
        WordTime: begin
          regs_nlt_rsp.mapped = 1'b1;
          regs_nlt_rsp.staging = 1'b1;
          regs_nlt_rsp.rdata[NltTimeW-1:0] = staged_q.under.max_ticks;
          regs_nlt_rsp.rdata[16+:NltTimeW] = staged_q.over.max_ticks;
        end
        WordLockout: begin
          regs_nlt_rsp.mapped = 1'b1;
          regs_nlt_rsp.staging = 1'b1;
          regs_nlt_rsp.rdata[NltTimeW-1:0] = staged_q.lockout;
        end
        WordStatus: begin
          regs_nlt_rsp.mapped = 1'b1;
          regs_nlt_rsp.read_only = 1'b1;
          regs_nlt_rsp.rdata[2:0] = {nlt_lockout, nlt_over_active, nlt_under_active};
        end
        WordUnderEvents: begin
          regs_nlt_rsp.mapped = 1'b1;
          regs_nlt_rsp.read_only = 1'b1;
          regs_nlt_rsp.rdata[NltCountW-1:0] = nlt_under_events;
        end
        WordOverEvents: begin
          regs_nlt_rsp.mapped = 1'b1;
          regs_nlt_rsp.read_only = 1'b1;
          regs_nlt_rsp.rdata[NltCountW-1:0] = nlt_over_events;
        end
        WordTimeouts: begin
          regs_nlt_rsp.mapped = 1'b1;
          regs_nlt_rsp.read_only = 1'b1;
          regs_nlt_rsp.rdata[NltCountW-1:0] = nlt_timeouts;
        end
        default: ;
      endcase
    end
  end

  // The window has no field in these bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wdata;
  assign unused_wdata = ^{wdata[31:28], wdata[15:12]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
