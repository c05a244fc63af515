// Register window of the active balance unit.
module wv_regs_bal
  import wv_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 switching,
    input  regbus_t                              regs_bal_bus,
    output regrsp_t                              bal_regs_rsp,
    output bal_cfg_t                             bal_cfg,          // in force
    input  logic     [NumPhases-1:0]             bal_at_clip,
    input  trim_t    [NumPhases-1:0]             bal_trim,
    input  logic     [NumPhases-1:0][BalClipW:0] bal_correction,   // signed
    input  logic     [NumPhases-1:0][      15:0] bal_limit_events
);

  // WORDS OF THE WINDOW
  typedef logic [ExtWordW-1:0] word_t;

  localparam word_t WordCtrl = 6'h00;
  localparam word_t WordGain = 6'h01;
  localparam word_t WordClip = 6'h02;
  localparam word_t WordLimit = 6'h03;
  localparam word_t WordStatus = 6'h04;
  localparam word_t WordProp = 6'h05;
  localparam word_t WordTrim = 6'h08;  // eight words
  localparam word_t WordCorrection = 6'h10;  // eight words
  localparam word_t WordEvents = 6'h18;  // eight words

  localparam int unsigned SlopeLsb = 16;

  function automatic bal_cfg_t cfg_default();
    bal_cfg_t cfg;
    cfg       = '0;
    cfg.clip  = BalClipW'(1024);
    cfg.limit = '1;
    return cfg;
  endfunction

  // STAGING AND IN FORCE
  bal_cfg_t staging_q;
  bal_cfg_t force_q;
  logic     write_hit;
  word_t    write_word;

  assign write_hit  = regs_bal_bus.write && ext_hit(regs_bal_bus.addr, SlotBal);
  assign write_word = regs_bal_bus.addr[ExtWordW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= cfg_default();
    end else if (write_hit) begin
      unique case (write_word)
        WordCtrl: begin
          staging_q.enable       <= regs_bal_bus.wdata[0];
          staging_q.limit_enable <= regs_bal_bus.wdata[1];
        end
        WordGain: staging_q.gain <= regs_bal_bus.wdata[BalGainW-1:0];
        WordProp: staging_q.prop <= regs_bal_bus.wdata[BalPropW-1:0];
        WordClip: staging_q.clip <= regs_bal_bus.wdata[BalClipW-1:0];
        WordLimit: begin
          staging_q.limit <= regs_bal_bus.wdata[BalLimitW-1:0];
          staging_q.slope <= regs_bal_bus.wdata[SlopeLsb+:BalSlopeW];
        end
        default:  ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_q <= cfg_default();
    end else if (regs_bal_bus.apply_done || !switching) begin
      force_q <= staging_q;
    end
  end

  assign bal_cfg = force_q;

  // WAIT-STATE DECODE AND READ
  logic  hit;
  word_t word;

  assign hit  = regs_bal_bus.setup_hit[SlotBal];
  assign word = regs_bal_bus.setup_word[SlotBal];

  always_comb begin
    bal_regs_rsp = '0;
    if (hit) begin
      unique case (word) inside
        WordCtrl, WordGain, WordProp, WordClip, WordLimit: begin
          bal_regs_rsp.mapped  = 1'b1;
          bal_regs_rsp.staging = 1'b1;
        end
        WordStatus, [WordTrim : WordTrim + 7], [WordCorrection : WordCorrection + 7],
        [WordEvents : WordEvents + 7]: begin
          bal_regs_rsp.mapped    = 1'b1;
          bal_regs_rsp.read_only = 1'b1;
        end
        default: ;
      endcase

      unique case (word) inside
        WordCtrl: bal_regs_rsp.rdata[1:0] = {staging_q.limit_enable, staging_q.enable};
        WordGain: bal_regs_rsp.rdata[BalGainW-1:0] = staging_q.gain;
        WordProp: bal_regs_rsp.rdata[BalPropW-1:0] = staging_q.prop;
        WordClip: bal_regs_rsp.rdata[BalClipW-1:0] = staging_q.clip;
        WordLimit: begin
          bal_regs_rsp.rdata[BalLimitW-1:0]       = staging_q.limit;
          bal_regs_rsp.rdata[SlopeLsb+:BalSlopeW] = staging_q.slope;
        end
        WordStatus: bal_regs_rsp.rdata[NumPhases-1:0] = bal_at_clip;
        [WordTrim : WordTrim + 7]: bal_regs_rsp.rdata = 32'($signed(bal_trim[word[2:0]]));
        [WordCorrection : WordCorrection + 7]:
        bal_regs_rsp.rdata = 32'($signed(bal_correction[word[2:0]]));
        [WordEvents : WordEvents + 7]: bal_regs_rsp.rdata[15:0] = bal_limit_events[word[2:0]];
        default: ;
      endcase
    end
  end

endmodule
