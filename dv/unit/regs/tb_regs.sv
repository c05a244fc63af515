// Unit testbench of the register file and the reset controller.
`timescale 1ns / 100ps

import wv_pkg::*;
import wv_tb_regs_pkg::*;

import "DPI-C" function int wvr_map_count();
import "DPI-C" function void wvr_map_entry(
  input  int index,
  output int addr,
  output int reset_value,
  output int mask,
  output int access
);

interface wv_regs_tb_if (
    input logic clk
);
  logic rst_n;
  logic presetn;
  logic dpwm_rst_safe;
  logic rst_req;
  logic core_rst_n;
  logic apb_rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t regs_cfg;
  logic regs_apply_req;
  logic tb_regs_apply_done;
  logic switching;
  status_t status;
  observe_t observe;
  logic regs_irq;
  logic [ExtIrqW-1:0] ext_irq;
endinterface

class regs_env;
  // ACCESS CLASSES OF THE HEADER TABLE
  localparam int AccessStaging = 0;
  localparam int AccessDirect = 1;
  localparam int AccessRo = 2;
  localparam int AccessW1c = 3;
  localparam int AccessCtrl = 4;
  localparam int AccessRoSigned = 5;

  localparam logic [31:0] OwnIrqBits = irq_word(
      .apply_done(1), .apply_refused(1), .sense_fault(1), .residue_error(1), .target_clamped(1));
  localparam int HoldBound = 66;  // edges from the fall of rst_n to core reset
  localparam int WatchdogCycles = 400000;
  localparam int WaitLimit = 16;  // clocks a requester waits for pready
  localparam real ClockPeriod = 10.0;  // ns, as tb_regs drives clk


  virtual wv_regs_tb_if vif;

  // DRIVEN INPUTS
  logic rst_n = 1'b0;
  logic presetn = 1'b0;
  logic dpwm_rst_safe = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic tb_regs_apply_done = 1'b0;
  logic switching = 1'b0;
  status_t status = '0;
  observe_t observe = '0;
  logic [ExtIrqW-1:0] ext_irq = '0;  // pulses of the unit blocks

  function new(virtual wv_regs_tb_if bus);
    vif = bus;
  endfunction

  function void drive();
    vif.rst_n = rst_n;
    vif.presetn = presetn;
    vif.dpwm_rst_safe = dpwm_rst_safe;
    vif.psel = psel;
    vif.penable = penable;
    vif.pwrite = pwrite;
    vif.paddr = paddr;
    vif.pwdata = pwdata;
    vif.pstrb = pstrb;
    vif.pprot = pprot;
    vif.tb_regs_apply_done = tb_regs_apply_done;
    vif.switching = switching;
    vif.status = status;
    vif.observe = observe;
    vif.ext_irq = ext_irq;
  endfunction

  // RESULT BOOKKEEPING
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  bit checking = 1'b0;

  function void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function void finish_test(input string reason);
    $display("%0d checks in %0d cycles, %0d transfers with pslverr", checks, cycle, errors_seen);
    if (reason != "") $display("RESULT FAIL %s", reason);
    else if (errors != 0) $display("RESULT FAIL %0d of %0d checks failed", errors, checks);
    else if (checks == 0) $display("RESULT FAIL no check ran");
    else $display("RESULT PASS");
    $finish;
  endfunction

  // HEADER TABLE
  int unsigned map_reset[int];
  int unsigned map_mask[int];
  int map_access[int];
  int map_addrs[$];

  function void load_map();
    int n;
    int addr;
    int reset_value;
    int mask;
    int access;
    n = wvr_map_count();
    for (int i = 0; i < n; i++) begin
      wvr_map_entry(i, addr, reset_value, mask, access);
      map_reset[addr]  = reset_value;
      map_mask[addr]   = mask;
      map_access[addr] = access;
      map_addrs.push_back(addr);
    end
  endfunction

  // REFERENCE MODEL
  // Register state
  bit [31:0] m_word[int];  // staging and direct RW registers
  bit m_enable;
  bit m_pending;
  bit m_refused;
  int m_period_active;
  bit [31:0] m_irq;
  bit m_target_written;
  bit [2:0] m_level;

  // APB port state
  bit m_setup_seen;
  bit m_waited;  // wait state of the open transfer done
  bit m_cap_write;
  int m_cap_addr;
  bit [31:0] m_cap_rdata;

  // Reset state, as seen in the present cycle
  bit m_core_reset;
  bit m_rst_req;
  bit m_apb_reset;
  bit m_rst_sync;  // first synchronizer stage of rst_n
  bit m_seen;  // second synchronizer stage, rst_n seen low
  bit m_latched;  // request seen and not yet served by the core reset
  bit m_hold_done;  // output stage hold over, core reset follows rst_n
  int m_req_clocks;  // consecutive clocks with the request high
  int m_high_edges;
  bit m_apb_pins_first;  // presetn and rst_n high at the latest edge
  bit m_apb_pins_second;  // and at the edge before
  bit m_apb_by_request;  // APB port held from the request to the core release

  // pready of the access phase that ended on the latest edge
  bit bus_ready = 1'b0;

  // Drives of the asynchronous resets, applied 1 ns into a cycle
  logic rst_n_drive = 1'b0;
  logic presetn_drive = 1'b0;

  function void model_core_reset();
    foreach (map_addrs[i]) begin
      int a = map_addrs[i];
      if (map_access[a] == AccessStaging || map_access[a] == AccessDirect) m_word[a] = map_reset[a];
    end
    m_enable = map_reset[AddrCtrl][0];
    m_pending = 1'b0;
    m_refused = 1'b0;
    m_period_active = int'(map_reset[AddrPeriod]);
    m_irq = '0;
    m_target_written = 1'b0;
    m_level = '0;
  endfunction

  function bit mapped(input int addr);
    return map_access.exists(addr);
  endfunction

  function bit [31:0] model_read(input int addr);
    bit [31:0] word;
    word = '0;
    if (!mapped(addr)) return '0;
    case (map_access[addr])
      AccessStaging, AccessDirect: word = m_word[addr];
      AccessW1c: word = m_irq;
      AccessCtrl: word = ctrl_word(.apply(m_pending), .enable(m_enable));
      default: begin
        if (addr == AddrId) word = map_reset[addr];
        else if (addr == AddrStatus)
          word = status_word(
              .target_written(m_target_written),
              .residue_error(status.residue_error),
              .target_clamped(status.target_clamped),
              .sense_fault(status.sense_fault),
              .switching(switching),
              .apply_refused(m_refused),
              .apply_pending(m_pending)
          );
        else if (addr == AddrVUnblanked) word = 32'(status.v_unblanked);
        else if (addr == AddrVUnexpected) word = 32'(status.v_unexpected);
        else if (addr == AddrVMissed) word = 32'(status.v_missed);
        else if (addr == AddrIUnblanked) word = 32'(status.i_unblanked);
        else if (addr == AddrResidueErrors) word = 32'(status.residue_errors);
        else if (addr == AddrGuardCorrections) word = 32'(status.guard_corrections);
        else if (addr == AddrLatePlans) word = 32'(status.late_plans);
        else if (addr == AddrVolt) word = 32'(signed'(observe.volt));
        else if (addr == AddrReference) word = 32'(observe.ref_value);
        else if (addr == AddrOntime) word = 32'(observe.ontime);
        else if (addr == AddrResidue) word = 32'(signed'(observe.residue));
        else if (addr == AddrCurrent) word = 32'(signed'(observe.current));
        else if (addr == AddrVin) word = 32'(observe.vin);
        else if (addr == AddrTemp) word = 32'(observe.temp);
        word &= map_mask[addr];
      end
    endcase
    return word;
  endfunction

  function bit model_error(input int addr, input bit write);
    bit read_only;
    if (!m_setup_seen || m_core_reset || m_apb_reset || !mapped(addr)) return 1'b1;
    read_only = map_access[addr] == AccessRo || map_access[addr] == AccessRoSigned;
    if (write && read_only) return 1'b1;
    if (write && map_access[addr] == AccessStaging && m_pending) return 1'b1;
    return 1'b0;
  endfunction

  // Configuration the register file must present, assembled from the map
  function cfg_t model_cfg();
    cfg_t c;
    c = '0;
    c.enable = m_enable;
    c.populated = m_word[AddrPhase][3:0];
    c.count = m_word[AddrPhase][11:8];
    c.period = m_word[AddrPeriod][8:0];
    c.min_on = m_word[AddrMinTime][4:0];
    c.min_off = m_word[AddrMinTime][12:8];
    c.v_lead = m_word[AddrVTiming][6:0];
    c.v_blank = m_word[AddrVTiming][10:8];
    c.v_timeout = m_word[AddrVTiming][14:12];
    c.v_miss_limit = m_word[AddrVTiming][23:16];
    c.v_latency = m_word[AddrVTiming][26:24];
    c.v_offset = m_word[AddrVOffset][15:0];
    c.v_gain = m_word[AddrVGain][15:0];
    c.ripple_steps = m_word[AddrRipple][1:0];
    c.ripple_shift = m_word[AddrRipple][7:4];
    c.ripple_enable = m_word[AddrRipple][8];
    c.i_blank = m_word[AddrIBlank][2:0];
    for (int n = 0; n < NumPhases; n++) begin
      c.i_offset[n]  = m_word[addr_i_trim(n)][13:0];
      c.i_gain[n]    = m_word[addr_i_trim(n)][31:16];
      c.slew_rate[n] = m_word[addr_slew_rate(n)][15:0];
    end
    c.slow_avg_log2 = m_word[AddrSlowAvg][3:0];
    c.i_slope = m_word[AddrISlope][15:0];
    c.target = m_word[AddrTarget][15:0];
    c.target_written = m_target_written;
    c.target_min = m_word[AddrTargetLimit][15:0];
    c.target_max = m_word[AddrTargetLimit][31:16];
    c.soft_start_slew = m_word[AddrSoftStart][2:0];
    c.load_line = m_word[AddrLoadLine][15:0];
    for (int b = 0; b < NumPhases; b++) begin
      c.bank[b].kp = m_word[addr_kp(b)][17:0];
      c.bank[b].ki = m_word[addr_ki(b)][17:0];
      c.bank[b].kd = m_word[addr_kd(b)][17:0];
      c.bank[b].shift = m_word[addr_shift(b)][4:0];
      c.bank[b].int_min = m_word[addr_int_min(b)][19:0];
      c.bank[b].int_max = m_word[addr_int_max(b)][19:0];
    end
    c.ontime_max = m_word[AddrOntimeMax][17:0];
    c.scale = m_word[AddrScale][15:0];
    c.high_time = m_word[AddrHighTime][8:0];
    return c;
  endfunction

  // Scenario counts of the random test
  int seen_set_clear = 0;
  int seen_refuse = 0;
  int seen_done = 0;
  int seen_partial = 0;
  int seen_pending_error = 0;
  int seen_no_setup = 0;

  // Outcome of the latest completed access phase, for directed checks
  bit last_error;
  bit [31:0] last_rdata;
  int errors_seen = 0;

  // Compare every output with the model in the present cycle
  // A transfer taken in its setup phase completes after one wait state, any
  // other access phase at once
  function bit model_ready();
    return psel && penable && (m_waited || !m_setup_seen);
  endfunction

  function void check_outputs();
    bit ready;
    bit error;
    bit [31:0] rdata;
    ready = model_ready();
    error = ready && model_error(m_cap_addr, pwrite);
    rdata = (ready && !pwrite && !error) ? m_cap_rdata : '0;
    check(vif.rst_req === m_rst_req, $sformatf("rst_req %b, expected %b", vif.rst_req, m_rst_req));
    check(vif.core_rst_n === !m_core_reset, $sformatf(
          "core_rst_n %b, expected %b", vif.core_rst_n, !m_core_reset));
    check(vif.apb_rst_n === !m_apb_reset, $sformatf(
          "apb_rst_n %b, expected %b", vif.apb_rst_n, !m_apb_reset));
    check(vif.pready === ready, $sformatf("pready %b, expected %b", vif.pready, ready));
    check(vif.pslverr === error, $sformatf(
          "pslverr %b, expected %b at 0x%03x write %b", vif.pslverr, error, m_cap_addr, pwrite));
    check(vif.prdata === rdata, $sformatf(
          "prdata 0x%08x, expected 0x%08x at 0x%03x", vif.prdata, rdata, m_cap_addr));
    if (!m_core_reset) begin
      check(vif.regs_apply_req === m_pending, $sformatf(
            "regs_apply_req %b, expected %b", vif.regs_apply_req, m_pending));
      check(vif.regs_irq === |(m_irq & m_word[AddrIrqEnable]), $sformatf(
            "regs_irq %b, status %h enable %h", vif.regs_irq, m_irq, m_word[AddrIrqEnable]));
      check(vif.regs_cfg === model_cfg(), "regs_cfg differs from the register map");
    end
    if (psel && penable && vif.pready === 1'b1) begin
      last_error = vif.pslverr;
      last_rdata = vif.prdata;
      if (vif.pslverr) errors_seen++;
    end
  endfunction

  // Apply the effects of one rising clock edge to the model
  function void model_edge();
    bit access;
    bit error;
    bit write_ok;
    bit [31:0] byte_mask;
    bit [31:0] old_value;
    bit apply_write;
    bit apply_refuse;
    bit apply_accept;
    bit apply_done;
    bit [31:0] irq_set;
    bit [31:0] irq_clear;
    bit [2:0] level_now;
    bit hold_done;
    bit latched;
    int staged_period;
    bit [31:0] read_value;

    access = model_ready();
    error = access && model_error(m_cap_addr, pwrite);
    write_ok = access && pwrite && !error;
    read_value = model_read(m_cap_addr);
    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{pstrb[b]}};

    // Register state
    if (!m_core_reset) begin
      staged_period = int'(m_word[AddrPeriod]);
      apply_write = 1'b0;
      irq_clear = '0;
      if (write_ok) begin
        case (map_access[m_cap_addr])
          AccessStaging, AccessDirect: begin
            old_value = m_word[m_cap_addr];
            m_word[m_cap_addr] = ((old_value & ~byte_mask) | (pwdata & byte_mask))
                & map_mask[m_cap_addr];
            if (m_cap_addr == AddrTarget && (pstrb[0] || pstrb[1])) m_target_written = 1'b1;
          end
          AccessW1c: irq_clear = pwdata & byte_mask;
          AccessCtrl: begin
            apply_write = pstrb[0] && pwdata[1];
          end
          default:   ;
        endcase
      end
      apply_refuse = apply_write && !m_pending && switching && (staged_period != m_period_active);
      apply_accept = apply_write && !m_pending && !apply_refuse;
      apply_done   = tb_regs_apply_done && m_pending;

      if (apply_done || (!switching && !m_enable)) m_period_active = staged_period;
      if (write_ok && map_access[m_cap_addr] == AccessCtrl && pstrb[0]) m_enable = pwdata[0];
      if (apply_done) begin
        m_pending = 1'b0;
        m_target_written = 1'b0;
      end
      if (apply_accept) begin
        m_pending = 1'b1;
        m_refused = 1'b0;
      end
      if (apply_refuse) m_refused = 1'b1;

      level_now = {status.target_clamped, status.residue_error, status.sense_fault};
      irq_set = {
        vif.ext_irq & map_mask[AddrIrqStatus][31:8],
        3'b000,
        level_now & ~m_level,
        apply_refuse,
        apply_done
      };
      if (|(irq_set & irq_clear)) seen_set_clear++;
      if (apply_refuse) seen_refuse++;
      if (apply_done) seen_done++;
      if (write_ok && map_access[m_cap_addr] == AccessStaging && !pstrb[0]) seen_partial++;
      if (access && error && m_pending && pwrite && map_access[m_cap_addr] == AccessStaging)
        seen_pending_error++;
      m_irq   = (m_irq & ~irq_clear) | irq_set;
      m_level = level_now;
    end

    // APB port state
    if (!m_apb_reset) begin
      if (psel && !penable) begin
        m_setup_seen = 1'b1;
        m_waited     = 1'b0;
        m_cap_write  = pwrite;
        m_cap_addr   = int'(paddr[11:2]) * 4;
      end else if (access) begin
        m_setup_seen = 1'b0;
        m_waited     = 1'b0;
      end else if (psel && penable) begin
        m_waited    = 1'b1;
        m_cap_rdata = read_value;
      end
    end

    // Core reset sequence
    if (m_rst_req) m_req_clocks++;
    else m_req_clocks = 0;
    hold_done = (m_hold_done && m_core_reset)
        || (m_rst_req && (dpwm_rst_safe || m_req_clocks >= HoldBound - 2));
    latched = !m_core_reset && (m_latched || m_seen);
    // The release counts edges with rst_n high and no request waiting
    if (rst_n == 1'b0 || m_latched) begin
      m_high_edges = 0;
    end else begin
      m_high_edges++;
      if (m_high_edges == 2) m_core_reset = 1'b0;
    end
    m_hold_done = hold_done;
    m_latched   = latched;
    m_seen      = !m_rst_sync;
    m_rst_req   = m_seen || m_latched;
    m_rst_sync  = rst_n;
    if (m_hold_done && (!rst_n || m_latched) && !m_core_reset) begin
      m_core_reset = 1'b1;
      model_core_reset();
    end

    // APB reset sequence. Each pin acts on the second edge after it moves,
    // and the request holds the port until the core reset is released.
    m_apb_pins_second = m_apb_pins_first;
    m_apb_pins_first = presetn && rst_n;
    m_apb_by_request = m_rst_req || (m_apb_by_request && m_core_reset);
    m_apb_reset = !m_apb_pins_second || m_apb_by_request;
    if (m_apb_reset) m_setup_seen = 1'b0;
  endfunction

  // One clock cycle, entered just after a falling edge with the synchronous
  // inputs already driven
  task tick();
    drive();
    #1;
    rst_n       = rst_n_drive;
    presetn     = presetn_drive;
    vif.rst_n   = rst_n;
    vif.presetn = presetn;
    if (!rst_n && m_hold_done && !m_core_reset) begin
      m_core_reset = 1'b1;
      m_apb_reset = 1'b1;
      m_apb_by_request = 1'b1;
      m_setup_seen = 1'b0;
      model_core_reset();
    end
    #1;
    bus_ready = psel && penable && vif.pready === 1'b1;
    if (checking) begin
      check_outputs();
      model_edge();
    end
    @(negedge vif.clk);
    tb_regs_apply_done = 1'b0;
    cycle++;
    if (cycle > WatchdogCycles) finish_test("watchdog expired");
  endtask

  // APB DRIVER
  task apb_setup(input bit write, input int addr, input bit [31:0] data, input bit [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(addr);
    pwdata  = data;
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom_range(0, 7));
  endtask

  task apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'($urandom_range(0, 1));
    paddr   = 12'($urandom);
    pwdata  = $urandom;
    pstrb   = 4'($urandom);
  endtask

  // Access phase until the edge that ends it
  task apb_access();
    int waits;
    penable = 1'b1;
    waits   = 0;
    do begin
      tick();
      waits++;
    end while (!bus_ready && waits <= WaitLimit);
    check(bus_ready, $sformatf("no pready within %0d clocks", WaitLimit));
  endtask

  // Access phase up to the start of its last clock, for an event that must
  // meet the completing edge. pready is looked at before the clock's edge.
  task apb_wait();
    int waits;
    penable = 1'b1;
    waits   = 0;
    forever begin
      drive();
      #0.1;
      if (vif.pready === 1'b1 || waits > WaitLimit) break;
      tick();
      waits++;
    end
    check(vif.pready === 1'b1, $sformatf("no pready within %0d clocks", WaitLimit));
  endtask

  task apb_xfer(input bit write, input int addr, input bit [31:0] data, input bit [3:0] strb);
    apb_setup(write, addr, data, strb);
    tick();
    apb_access();
    apb_idle();
  endtask

  task apb_write(input int addr, input bit [31:0] data);
    apb_xfer(1'b1, addr, data, 4'hf);
  endtask

  task apb_read(input int addr);
    apb_xfer(1'b0, addr, '0, 4'h0);
  endtask

  task idle(input int cycles);
    apb_idle();
    repeat (cycles) tick();
  endtask

  // RESETS
  // rst_n low long enough for the hold to end, with the safe report given
  task hold_rst_n(input int low_cycles, input int safe_after);
    rst_n_drive = 1'b0;
    for (int i = 0; i < low_cycles; i++) begin
      dpwm_rst_safe = (safe_after >= 0) && (i >= safe_after);
      tick();
    end
    dpwm_rst_safe = 1'b0;
  endtask

  task pulse_rst_n(input int low_cycles, input int safe_after);
    hold_rst_n(low_cycles, safe_after);
    rst_n_drive = 1'b1;
  endtask

  task start();
    drive();
    load_map();
    model_core_reset();
    apb_idle();
    @(negedge vif.clk);
    // Power-up from an unknown state with both resets low
    repeat (HoldBound + 2) tick();
    check(vif.core_rst_n === 1'b0, "core reset not asserted within the bound at power-up");
    check(vif.apb_rst_n === 1'b0, "APB reset not asserted at power-up");
    m_core_reset = 1'b1;
    m_rst_req = 1'b1;
    m_apb_reset = 1'b1;
    m_rst_sync = 1'b0;
    m_seen = 1'b1;
    m_latched = 1'b0;
    m_hold_done = 1'b1;
    m_req_clocks = HoldBound;
    m_apb_pins_first = 1'b0;
    m_apb_pins_second = 1'b0;
    m_apb_by_request = 1'b1;
    m_setup_seen = 1'b0;
    checking = 1'b1;
    repeat (5) tick();
    rst_n_drive   = 1'b1;
    presetn_drive = 1'b1;
    repeat (4) tick();
  endtask

  // Power-up from an unknown state with rst_n and presetn low for a few
  // clocks only
  task start_pulse(input int width);
    int edges;
    bit seen;
    drive();
    load_map();
    model_core_reset();
    apb_idle();
    @(negedge vif.clk);
    rst_n_drive = 1'b0;
    presetn_drive = 1'b0;
    seen = 1'b0;
    for (edges = 0; edges < width; edges++) begin
      tick();
      seen |= vif.core_rst_n === 1'b0;
    end
    rst_n_drive   = 1'b1;
    presetn_drive = 1'b1;

    // A core reset left over from power-up may serve the request, otherwise
    // it comes within the bound
    while (!seen && edges < HoldBound + 4) begin
      tick();
      edges++;
      seen = vif.core_rst_n === 1'b0;
    end
    check(seen, $sformatf("no core reset after a %0d-clock pulse at power-up", width));
    while (vif.core_rst_n !== 1'b1 && edges < 2 * HoldBound) begin
      tick();
      edges++;
    end
    check(vif.core_rst_n === 1'b1, "core reset not released after a short pulse");
    repeat (4) tick();
    check(vif.apb_rst_n === 1'b1 && vif.rst_req === 1'b0, "APB reset or request left high");
    m_core_reset = 1'b0;
    m_rst_req = 1'b0;
    m_apb_reset = 1'b0;
    m_rst_sync = 1'b1;
    m_seen = 1'b0;
    m_latched = 1'b0;
    m_hold_done = 1'b0;
    m_req_clocks = 0;
    m_high_edges = 4;
    m_apb_pins_first = 1'b1;
    m_apb_pins_second = 1'b1;
    m_apb_by_request = 1'b0;
    m_setup_seen = 1'b0;
    checking = 1'b1;
  endtask

  // HEADER AND MAP CHECK
  task test_map();
    int addr;
    bit [31:0] pattern;
    // Reset value of every register
    foreach (map_addrs[i]) begin
      apb_read(map_addrs[i]);
      check(
          !last_error && last_rdata == map_reset[map_addrs[i]] && map_reset[map_addrs[i]] ==
            (map_reset[map_addrs[i]] & map_mask[map_addrs[i]]),
          $sformatf("reset value at 0x%03x: 0x%08x", map_addrs[i], last_rdata));
    end
    // Every word address: mapped exactly where the header says
    for (int w = 0; w < 1024; w++) begin
      apb_read(w * 4);
      check(last_error == !mapped(w * 4), $sformatf("read of 0x%03x error %b", w * 4, last_error));
    end
    // Access type of every register
    foreach (map_addrs[i]) begin
      addr = map_addrs[i];
      if (addr == AddrCtrl) continue;
      pattern = $urandom;
      apb_write(addr, pattern);
      check(last_error == (map_access[addr] == AccessRo || map_access[addr] == AccessRoSigned),
            $sformatf("write error %b at 0x%03x", last_error, addr));
      apb_read(addr);
      if (map_access[addr] == AccessStaging || map_access[addr] == AccessDirect)
        check(last_rdata == (pattern & map_mask[addr]), $sformatf(
              "write-read 0x%03x: 0x%08x", addr, last_rdata));
      apb_write(addr, '1);
      apb_read(addr);
      if (map_access[addr] == AccessStaging || map_access[addr] == AccessDirect)
        check(last_rdata == map_mask[addr], $sformatf("ones at 0x%03x: 0x%08x", addr, last_rdata));
      apb_write(addr, '0);
    end
    // Unmapped writes change nothing anywhere
    for (int w = 0; w < 1024; w++) begin
      if (!mapped(w * 4)) begin
        apb_write(w * 4, $urandom);
        check(last_error, $sformatf("write to unmapped 0x%03x accepted", w * 4));
      end
    end
    foreach (map_addrs[i]) apb_read(map_addrs[i]);
  endtask

  // DIRECTED CASES
  task test_strobes();
    bit [31:0] expect_value;
    expect_value = map_reset[AddrTargetLimit];
    for (int b = 0; b < 4; b++) begin
      apb_xfer(1'b1, AddrTargetLimit, 32'hA5C3_5A3C ^ (b * 32'h0101_0101), 4'(1 << b));
      expect_value[8*b+:8] = 8'(32'hA5C3_5A3C >> (8 * b)) ^ 8'(b);
      apb_read(AddrTargetLimit);
      check(last_rdata == expect_value, $sformatf(
            "byte %0d write: 0x%08x, expected 0x%08x", b, last_rdata, expect_value));
    end
    apb_xfer(1'b1, AddrTargetLimit, 32'hffff_ffff, 4'b0000);
    check(!last_error, "write with no strobe refused");
    apb_read(AddrTargetLimit);
    check(last_rdata == expect_value, "write with no strobe changed the register");
  endtask

  task test_errors();
    int errors_before;
    errors_before = errors_seen;
    apb_read('h014);
    check(last_error, "unmapped read in a gap accepted");
    apb_write('h218, 1);
    check(last_error, "write to bank spare word accepted");
    apb_write('hffc, 1);
    check(last_error, "write to top word accepted");
    apb_write(AddrId, 0);
    check(last_error, "write to ID accepted");
    apb_xfer(1'b1, AddrStatus, '1, 4'b0000);
    check(last_error, "write to STATUS with no strobe accepted");
    apb_write(AddrVolt, 0);
    check(last_error, "write to VOLT accepted");
    apb_write(AddrCtrl, ctrl_word(.apply(1)));
    apb_write(AddrVGain, 32'h1234);
    check(last_error, "staging write while pending accepted");
    apb_write(AddrIrqEnable, OwnIrqBits);
    check(!last_error, "direct write while pending refused");
    apb_write(AddrCtrl, ctrl_word(.apply(1)));
    check(!last_error, "CTRL write while pending refused");
    tb_regs_apply_done = 1'b1;
    tick();
    tb_regs_apply_done = 1'b0;
    apb_write(AddrVGain, 32'h1234);
    check(!last_error, "staging write after apply refused");
    // An access phase with no setup phase before it
    psel = 1'b1;
    penable = 1'b1;
    pwrite = 1'b1;
    paddr = 12'(AddrVGain);
    pwdata = 32'h4321;
    pstrb = 4'hf;
    tick();
    apb_idle();
    check(last_error, "access phase without setup accepted");
    check(errors_seen - errors_before == 8, $sformatf(
          "%0d errors, expected 8", errors_seen - errors_before));
  endtask

  task test_apply();
    // Done, then refused while switching with a new period
    apb_write(AddrIrqStatus, '1);
    apb_write(AddrTarget, 32'h7000);
    apb_read(AddrStatus);
    check(last_rdata[6], "TARGET write did not set target_written");
    apb_write(AddrCtrl, ctrl_word(.apply(1), .enable(1)));
    apb_read(AddrCtrl);
    check(last_rdata == 32'h3, "apply not pending");
    idle(7);
    // The done pulse and a write to the same register on one clock
    apb_setup(1'b1, AddrTarget, 32'h7100, 4'hf);
    tick();
    apb_wait();
    tb_regs_apply_done = 1'b1;
    tick();
    tb_regs_apply_done = 1'b0;
    check(last_error, "staging write on the apply clock accepted");
    apb_idle();
    apb_read(AddrStatus);
    check(last_rdata[1:0] == 2'b00 && !last_rdata[6], "apply did not complete cleanly");
    apb_read(AddrIrqStatus);
    check(last_rdata[0], "APPLY_DONE not set");

    // Refusal
    switching = 1'b1;
    idle(2);
    apb_write(AddrPeriod, 100);
    apb_write(AddrCtrl, ctrl_word(.apply(1), .enable(1)));
    apb_read(AddrStatus);
    check(last_rdata[1:0] == 2'b10, "period change while switching not refused");
    apb_read(AddrIrqStatus);
    check(last_rdata[1], "APPLY_REFUSED not set");
    apb_write(AddrPeriod, 64);
    apb_write(AddrCtrl, ctrl_word(.apply(1), .enable(1)));
    apb_read(AddrStatus);
    check(last_rdata[1:0] == 2'b01, "apply with the period in force not accepted");
    idle(3);
    tb_regs_apply_done = 1'b1;
    tick();
    tb_regs_apply_done = 1'b0;

    // Period in force follows the staged one only while stopped
    apb_write(AddrCtrl, 32'h0);
    switching = 1'b0;
    apb_write(AddrPeriod, 128);
    idle(2);
    switching = 1'b1;
    apb_write(AddrCtrl, ctrl_word(.apply(1), .enable(1)));
    apb_read(AddrStatus);
    check(last_rdata[1:0] == 2'b01, "apply of a period loaded while stopped refused");
    tb_regs_apply_done = 1'b1;
    tick();
    tb_regs_apply_done = 1'b0;

    // Enabled but not yet switching: a new period is not refused
    switching = 1'b0;
    apb_write(AddrPeriod, 200);
    apb_write(AddrCtrl, ctrl_word(.apply(1), .enable(1)));
    apb_read(AddrStatus);
    check(last_rdata[1:0] == 2'b01, "apply refused while not switching");
    tb_regs_apply_done = 1'b1;
    tick();
    tb_regs_apply_done = 1'b0;
    switching = 1'b1;

    // An apply without a target write leaves target_written low
    apb_write(AddrCtrl, ctrl_word(.apply(1), .enable(1)));
    apb_read(AddrStatus);
    check(!last_rdata[6], "target_written set without a write");
    tb_regs_apply_done = 1'b1;
    tick();
    tb_regs_apply_done = 1'b0;
    apb_xfer(1'b1, AddrTarget, 32'h1234_5678, 4'b1100);
    apb_read(AddrStatus);
    check(!last_rdata[6], "target_written set by a write to the reserved bytes");
    apb_xfer(1'b1, AddrTarget, 32'h0000_5678, 4'b0010);
    apb_read(AddrStatus);
    check(last_rdata[6], "target_written not set by an upper-byte write");
    switching = 1'b0;
    apb_write(AddrCtrl, 32'h0);
  endtask

  task test_w1c();
    apb_write(AddrIrqEnable, OwnIrqBits);
    apb_write(AddrIrqStatus, '1);
    // Level rise on the clock of the clear
    apb_setup(1'b1, AddrIrqStatus, OwnIrqBits, 4'hf);
    tick();
    apb_wait();
    status.sense_fault = 1'b1;
    tick();
    apb_idle();
    apb_read(AddrIrqStatus);
    check(last_rdata == irq_word(.sense_fault(1)), $sformatf("set against clear: 0x%08x",
                                                             last_rdata));
    check(vif.regs_irq === 1'b1, "irq low with an enabled status bit");
    apb_write(AddrIrqStatus, irq_word(.sense_fault(1)));
    apb_read(AddrIrqStatus);
    check(last_rdata == 32'h0, "level held high set the bit again");
    status.sense_fault = 1'b0;
    // Apply done on the clock of the clear
    apb_write(AddrCtrl, ctrl_word(.apply(1)));
    apb_setup(1'b1, AddrIrqStatus, irq_word(.apply_done(1)), 4'hf);
    tick();
    apb_wait();
    tb_regs_apply_done = 1'b1;
    tick();
    tb_regs_apply_done = 1'b0;
    apb_idle();
    apb_read(AddrIrqStatus);
    check(last_rdata == irq_word(.apply_done(1)), "apply done against clear lost");
    apb_write(AddrIrqStatus, '1);
    check(vif.regs_irq === 1'b0, "irq high with no status bit");
    apb_write(AddrIrqEnable, 0);
  endtask

  // A transfer with rst_n or presetn rising, started so that it would end on
  // the given edge after the rise without a wait state. A transfer refused in
  // reset ends there, a taken one a wait state later.
  task rise_transfer(input bit use_rst_n, input bit write, input int edge_index, output bit error);
    int lead;
    if (use_rst_n) hold_rst_n(40, 5);
    else begin
      presetn_drive = 1'b0;
      idle(3);
    end
    // edge_index 1 is the edge that ends the cycle of the rise
    lead = edge_index - 2;
    if (lead < 0) begin
      apb_setup(write, AddrLoadLine, 32'h0000_00a5 + edge_index, 4'hf);
      tick();
      rst_n_drive   = 1'b1;
      presetn_drive = 1'b1;
      apb_access();
    end else begin
      rst_n_drive   = 1'b1;
      presetn_drive = 1'b1;
      repeat (lead) tick();
      apb_setup(write, AddrLoadLine, 32'h0000_00a5 + edge_index, 4'hf);
      tick();
      apb_access();
    end
    error = last_error;
    apb_idle();
    idle(4);
  endtask

  task test_reset_edges();
    bit error;
    for (int k = 1; k <= 4; k++) begin
      for (int w = 0; w < 2; w++) begin
        rise_transfer(1'b1, w[0], k, error);
        check(error == (k <= 3), $sformatf("rst_n rise, edge %0d write %0d: error %b", k, w, error
              ));
        rise_transfer(1'b0, w[0], k, error);
        check(error == (k <= 3), $sformatf("presetn rise, edge %0d write %0d: error %b", k, w, error
              ));
      end
    end
  endtask

  task test_mid_transfer();
    // presetn falling in the setup phase of a write leaves the regulator alone
    apb_write(AddrScale, 32'h1111);
    apb_write(AddrCtrl, ctrl_word(.apply(1), .enable(1)));
    apb_setup(1'b1, AddrIrqEnable, OwnIrqBits, 4'hf);
    presetn_drive = 1'b0;
    tick();
    apb_access();
    check(last_error, "write with presetn low accepted");
    apb_idle();
    tick();
    presetn_drive = 1'b1;
    idle(3);
    apb_read(AddrScale);
    check(last_rdata == 32'h1111 && vif.regs_apply_req, "presetn disturbed the regulator");
    apb_read(AddrIrqEnable);
    check(last_rdata == 0, "aborted write took effect");
    tb_regs_apply_done = 1'b1;
    tick();
    tb_regs_apply_done = 1'b0;

    // rst_n in the middle of traffic, access during the hold and the reset
    apb_write(AddrScale, 32'h2222);
    rst_n_drive = 1'b0;
    for (int i = 0; i < 45; i++) begin
      apb_setup(i[0], AddrScale, 32'h3333, 4'hf);
      tick();
      apb_access();
      check(last_error, $sformatf("transfer %0d accepted while rst_n is low", i));
      if (i == 2) check(vif.core_rst_n === 1'b1, "core reset asserted before the hold ended");
    end
    apb_idle();
    rst_n_drive = 1'b1;
    idle(4);
    apb_read(AddrScale);
    check(last_rdata == map_reset[AddrScale], "rst_n did not reset the registers");
  endtask

  // A write whose completing edge meets a fall of presetn at the given
  // offset, off the 1 ns grid of tick, so the model is set from the outcome
  // the notes give. The port reset is asserted on the second edge after the
  // fall, and a write whose last access clock ends on or before that edge
  // completes and takes effect. Any later access clock completes at once
  // with pslverr and no effect.
  task presetn_cut_write(input int addr, input real offset, input bit [31:0] old_value,
                         input bit [31:0] new_value);
    realtime end_time;
    realtime fall_time;
    realtime first_edge;
    realtime assert_time;
    bit expect_error;
    int expect_clock;
    bit done;
    bit error;
    int done_clock;
    bit [31:0] expect_value;

    apb_write(addr, old_value);
    idle(2);
    checking = 1'b0;

    // Two idle clocks, the setup phase, the wait state and the last access
    // clock, from this falling edge
    end_time  = $realtime + 4.5 * ClockPeriod;
    fall_time = end_time + offset;
    fork
      begin
        #(fall_time - $realtime);
        presetn = 1'b0;
        presetn_drive = 1'b0;
        vif.presetn = 1'b0;
      end
    join_none
    apb_idle();
    drive();
    repeat (2) @(negedge vif.clk);
    apb_setup(1'b1, addr, new_value, 4'hf);
    drive();
    @(negedge vif.clk);
    penable = 1'b1;
    drive();
    done = 1'b0;
    error = 1'b0;
    done_clock = 0;
    for (int i = 0; i < 2 && !done; i++) begin
      #(ClockPeriod / 2 - 0.1);
      done = vif.pready === 1'b1;
      error = vif.pslverr === 1'b1;
      done_clock = i;
      @(negedge vif.clk);
    end
    apb_idle();
    drive();

    // Outcome from the edge that asserts the port reset
    first_edge = end_time - 4.0 * ClockPeriod;
    while (first_edge <= fall_time) first_edge += ClockPeriod;
    assert_time  = first_edge + ClockPeriod;
    expect_error = assert_time < end_time - 0.5 * ClockPeriod;
    expect_clock = (expect_error && assert_time < end_time - 1.5 * ClockPeriod) ? 0 : 1;
    check(done && error == expect_error && done_clock == expect_clock, $sformatf(
          "presetn at %0.2f ns from the completing edge: done %b error %b in access clock %0d",
          offset, done, error, done_clock));

    // Release, then read back through the model
    repeat (2) @(negedge vif.clk);
    presetn_drive = 1'b1;
    idle(4);
    expect_value = (expect_error ? old_value : new_value) & map_mask[addr];
    m_word[addr] = expect_value;
    m_apb_pins_first = 1'b1;
    m_apb_pins_second = 1'b1;
    m_apb_by_request = 1'b0;
    m_apb_reset = 1'b0;
    m_setup_seen = 1'b0;
    m_waited = 1'b0;
    checking = 1'b1;
    apb_read(addr);
    check(((last_rdata ^ old_value) & (last_rdata ^ new_value) & map_mask[addr]) == 0, $sformatf(
          "presetn at %0.2f ns: 0x%08x mixes 0x%08x and 0x%08x", offset, last_rdata, old_value,
          new_value));
    check(last_rdata == expect_value, $sformatf(
          "presetn at %0.2f ns: 0x%08x, expected 0x%08x", offset, last_rdata, expect_value));
  endtask

  // presetn falling at every offset in steps of half a nanosecond from four
  // clocks before to one clock after the completing edge of a write
  task test_presetn_cut();
    for (int i = 0; i < 100; i++) begin
      presetn_cut_write(i[0] ? AddrIrqEnable : AddrScale, -4.0 * ClockPeriod + 0.25 + 0.5 * i,
                        32'h0000_5a3c, 32'h0000_a53f);
    end
  endtask

  task test_hold();
    int edges;
    // Safe never reported: bound
    rst_n_drive = 1'b0;
    dpwm_rst_safe = 1'b0;
    edges = 0;
    while (vif.core_rst_n === 1'b1 && edges < 2 * HoldBound) begin
      tick();
      edges++;
    end
    check(edges == HoldBound, $sformatf("core reset after %0d edges without safe", edges));
    idle(10);
    rst_n_drive = 1'b1;
    idle(6);
    // Safe already high
    dpwm_rst_safe = 1'b1;
    rst_n_drive = 1'b0;
    edges = 0;
    while (vif.core_rst_n === 1'b1 && edges < 2 * HoldBound) begin
      tick();
      edges++;
    end
    check(edges == 3, $sformatf("core reset after %0d edges with safe high", edges));
    idle(40);
    rst_n_drive   = 1'b1;
    dpwm_rst_safe = 1'b0;
    idle(6);
    // Safe reported late
    rst_n_drive = 1'b0;
    edges = 0;
    while (vif.core_rst_n === 1'b1 && edges < 2 * HoldBound) begin
      dpwm_rst_safe = edges >= 11;
      tick();
      edges++;
    end
    check(edges == 12, $sformatf("core reset after %0d edges with safe from edge 12", edges));
    idle(30);
    rst_n_drive = 1'b1;
    idle(6);
    // A one-clock high glitch on rst_n keeps the core in reset
    hold_rst_n(40, 0);
    rst_n_drive = 1'b1;
    tick();
    rst_n_drive = 1'b0;
    for (int i = 0; i < 40; i++) begin
      tick();
      check(vif.core_rst_n === 1'b0, $sformatf("core reset released %0d clocks after a glitch", i));
    end
    rst_n_drive = 1'b1;
    idle(6);
  endtask

  // One-clock and three-clock rst_n pulses in the middle of traffic, with
  // and without a safe report. Each must end in a full core reset.
  task test_short_pulse();
    int widths[2] = '{1, 3};
    int edges;
    bit seen;
    foreach (widths[w]) begin
      for (int safe = 0; safe < 2; safe++) begin
        apb_write(AddrScale, 32'h4444 + w);
        apb_write(AddrIrqEnable, OwnIrqBits);
        apb_read(AddrScale);
        check(last_rdata == 32'h4444 + w, "scale write before the pulse lost");
        rst_n_drive = 1'b0;
        seen = 1'b0;
        edges = 0;
        while (!seen && edges < HoldBound + 8) begin
          if (edges == widths[w]) rst_n_drive = 1'b1;
          dpwm_rst_safe = safe != 0 && edges >= 9;
          if (!psel || bus_ready) begin
            apb_setup(1'(edges % 4 == 0), AddrScale, 32'h5555, 4'hf);
          end else begin
            penable = 1'b1;
          end
          tick();
          edges++;
          seen = vif.core_rst_n === 1'b0;
        end
        dpwm_rst_safe = 1'b0;
        apb_idle();
        check(seen, $sformatf("no core reset after a %0d-clock pulse, safe %0d", widths[w], safe));
        check(edges <= (safe != 0 ? 12 : HoldBound + 1), $sformatf(
              "core reset %0d edges after a %0d-clock pulse, safe %0d", edges, widths[w], safe));
        idle(6);
        check(vif.core_rst_n === 1'b1 && vif.apb_rst_n === 1'b1, "reset not released");
        apb_read(AddrScale);
        check(last_rdata == map_reset[AddrScale], $sformatf(
              "a %0d-clock pulse did not reset the registers", widths[w]));
        apb_read(AddrIrqEnable);
        check(last_rdata == map_reset[AddrIrqEnable], "IRQ_ENABLE not reset by a short pulse");
      end
    end
  endtask

  // RANDOM TRAFFIC
  // Apply and level events in a clock of an access phase
  function void access_events();
    tb_regs_apply_done = m_pending && $urandom_range(0, 49) == 0;
    if ($urandom_range(0, 19) == 0) status.sense_fault = !status.sense_fault;
    if ($urandom_range(0, 19) == 0) status.residue_error = !status.residue_error;
    if ($urandom_range(0, 19) == 0) status.target_clamped = !status.target_clamped;
  endfunction

  task test_random(input int cycles_total);
    int done_delay;
    int low_cycles;
    int addr;
    bit write;
    logic [127:0] observe_bits;
    done_delay = -1;
    while (cycle < cycles_total) begin
      // Hardware inputs
      if ($urandom_range(0, 99) < 3) switching = !switching;
      if ($urandom_range(0, 99) < 2) status.sense_fault = !status.sense_fault;
      if ($urandom_range(0, 99) < 2) status.residue_error = !status.residue_error;
      if ($urandom_range(0, 99) < 2) status.target_clamped = !status.target_clamped;
      ext_irq = ($urandom_range(0, 99) < 5) ? ExtIrqW'($urandom) : '0;
      if ($urandom_range(0, 99) < 10) begin
        status.v_unblanked = 16'($urandom);
        status.v_missed = status.v_missed + 1;
        status.guard_corrections = 16'($urandom);
        status.late_plans = 16'($urandom);
        status.residue_errors = 16'($urandom);
        status.v_unexpected = 16'($urandom);
        status.i_unblanked = 16'($urandom);
        observe_bits = {$urandom, $urandom, $urandom, $urandom};
        observe = observe_bits[$bits(observe_t)-1:0];
      end
      if (m_pending && done_delay < 0) done_delay = $urandom_range(0, 12);
      tb_regs_apply_done = m_pending && done_delay == 0;
      if (done_delay >= 0) done_delay--;

      // Resets in the middle of traffic
      if ($urandom_range(0, 999) < 2) begin
        low_cycles = $urandom_range(0, 2) != 0 ? 40 + $urandom_range(0, 20) :
            1 + 2 * $urandom_range(0, 1);
        pulse_rst_n(low_cycles, $urandom_range(0, 1) ? $urandom_range(0, 30) : -1);
        done_delay = -1;
      end
      if ($urandom_range(0, 999) < 3) presetn_drive = 1'b0;
      if (!presetn_drive && $urandom_range(0, 3) == 0) presetn_drive = 1'b1;

      // APB transfer or idle
      if ($urandom_range(0, 3) != 0) begin
        if ($urandom_range(0, 9) == 0) addr = $urandom_range(0, 1023) * 4;
        else addr = map_addrs[$urandom_range(0, map_addrs.size()-1)];
        write = 1'($urandom_range(0, 1));
        if ($urandom_range(0, 9) == 0) begin
          addr  = AddrIrqStatus;
          write = 1'b1;
        end
        if (addr == AddrCtrl && $urandom_range(0, 1)) begin
          apb_xfer(1'b1, addr, ctrl_word(.apply(1), .enable($urandom_range(0, 3) != 0)), 4'hf);
        end else begin
          apb_setup(write, addr, $urandom, 4'($urandom));
          tick();
          penable = 1'b1;
          access_events();
          apb_wait();
          access_events();
          tick();
          // Now and then a second access phase with no setup phase before it
          if ($urandom_range(0, 49) == 0) begin
            pwrite = 1'b1;
            paddr  = 12'(map_addrs[$urandom_range(0, map_addrs.size()-1)]);
            pwdata = $urandom;
            pstrb  = 4'hf;
            tick();
            seen_no_setup++;
          end
          apb_idle();
        end
      end else begin
        tick();
      end
    end

    // Every scenario the test is meant to reach must have been reached
    $display("set against clear %0d, refused %0d, done %0d, partial writes %0d", seen_set_clear,
             seen_refuse, seen_done, seen_partial);
    $display("pending errors %0d, access without setup %0d", seen_pending_error, seen_no_setup);
    check(seen_set_clear > 0, "no W1C clear met a hardware set");
    check(seen_refuse > 0, "no apply was refused");
    check(seen_done > 0, "no apply completed");
    check(seen_partial > 0, "no partial-strobe staging write");
    check(seen_pending_error > 0, "no staging write met a pending apply");
    check(seen_no_setup > 0, "no access phase without setup");
  endtask


  task run();
    string name;
    int seed;
    int pulse_width;
    if (!$value$plusargs("test=%s", name)) name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (name == "pulse") begin
      if (!$value$plusargs("pulse=%d", pulse_width)) pulse_width = 1;
      start_pulse(pulse_width);
    end else begin
      start();
    end
    $display("test %s, seed %0d", name, seed);
    case (name)
      "map": test_map();
      "directed": begin
        $display("cycle %0d: test_strobes", cycle);
        test_strobes();
        $display("cycle %0d: test_errors", cycle);
        test_errors();
        $display("cycle %0d: test_apply", cycle);
        test_apply();
        $display("cycle %0d: test_w1c", cycle);
        test_w1c();
        $display("cycle %0d: test_mid_transfer", cycle);
        test_mid_transfer();
        $display("cycle %0d: test_reset_edges", cycle);
        test_reset_edges();
        $display("cycle %0d: test_hold", cycle);
        test_hold();
        $display("cycle %0d: test_short_pulse", cycle);
        test_short_pulse();
        $display("cycle %0d: test_presetn_cut", cycle);
        test_presetn_cut();
      end
      "resets": begin
        test_mid_transfer();
        test_reset_edges();
        test_hold();
        test_short_pulse();
        test_presetn_cut();
      end
      "pulse": begin
        test_map();
        test_short_pulse();
      end
      "random": test_random(200000);
      default: finish_test({"unknown test ", name});
    endcase
    idle(4);
    finish_test("");
  endtask

endclass

module tb_regs;
  logic clk = 1'b0;

  always #5 clk = ~clk;

  wv_regs_tb_if bus (.clk(clk));

  wv_reset_ctrl u_reset_ctrl (
      .clk          (clk),
      .rst_n        (bus.rst_n),
      .presetn      (bus.presetn),
      .dpwm_rst_safe(bus.dpwm_rst_safe),
      .rst_req      (bus.rst_req),
      .core_rst_n   (bus.core_rst_n),
      .apb_rst_n    (bus.apb_rst_n)
  );

  // No unit register blocks in this bench, so every window is unmapped
  regbus_t regs_ext_bus;

  wv_regs u_regs (
      .clk               (clk),
      .apb_rst_n         (bus.apb_rst_n),
      .core_rst_n        (bus.core_rst_n),
      .psel              (bus.psel),
      .penable           (bus.penable),
      .pwrite            (bus.pwrite),
      .paddr             (bus.paddr),
      .pwdata            (bus.pwdata),
      .pstrb             (bus.pstrb),
      .pprot             (bus.pprot),
      .prdata            (bus.prdata),
      .pready            (bus.pready),
      .pslverr           (bus.pslverr),
      .regs_cfg          (bus.regs_cfg),
      .regs_apply_req    (bus.regs_apply_req),
      .tb_regs_apply_done(bus.tb_regs_apply_done),
      .switching         (bus.switching),
      .status            (bus.status),
      .observe           (bus.observe),
      .regs_irq          (bus.regs_irq),
      .regs_ext_bus      (regs_ext_bus),
      .regs_ext_rsp      ('0),
      .ext_regs_irq_set  (bus.ext_irq)
  );

  initial begin
    regs_env env;
    env = new(bus);
    env.run();
  end

endmodule
