`ifdef TOP_GROUP_TELEM
// PLANT OBSERVATION WINDOW
import "DPI-C" function void wvp_window_clear();
import "DPI-C" function real wvp_window_ticks();
import "DPI-C" function real wvp_window_vout();
import "DPI-C" function real wvp_window_iout();
import "DPI-C" function real wvp_window_pout();
import "DPI-C" function real wvp_window_energy();
import "DPI-C" function real wvp_window_vout_min();
import "DPI-C" function real wvp_window_vout_max();
import "DPI-C" function real wvp_window_iout_min();
import "DPI-C" function real wvp_window_iout_max();

// APB HELPERS
// Reads and writes that expect a given completion instead of failing on
// PSLVERR.
task automatic telem_read(input logic [11:0] address, output logic [31:0] data,
                          output bit error);
  apb.read(address, data, error);
endtask

task automatic telem_expect_read(input logic [11:0] address, input logic [31:0] mask,
                                 input logic [31:0] expected, input string what);
  logic [31:0] value;
  bit error;
  apb.read(address, value, error);
  checks++;
  if (error || (value & mask) != (expected & mask))
    fail($sformatf("%s: 0x%03h reads 0x%08h (err %0d), expected 0x%08h under mask 0x%08h", what,
                   address, value, error, expected, mask));
endtask

task automatic irq_clear(input logic [31:0] bits);
  reg_write(AddrIrqStatus, bits);
endtask

// CLEAR-EDGE AND IRQ MONITOR
// Every clock edge that ends a write access to IRQ_STATUS is recorded with
// its data, and every rise of irq with the edge before it. A set that
// lands on a clearing edge must survive it.
bit irq_watch = 0;
logic [31:0] irq_clear_data_at_edge;  // W1C data of the write ending at this edge, else 0
longint irq_last_clear_edge;
int irq_rises;
int irq_rises_on_clear;  // rises whose set edge also ended a clearing write
logic irq_seen;

always @(posedge clk) begin
  logic [31:0] clearing;
  clearing = '0;
  if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && pready === 1'b1 &&
      pslverr !== 1'b1 && paddr == AddrIrqStatus)
    clearing = pwdata;
  irq_clear_data_at_edge <= clearing;
end

// irq is sampled half a clock after each edge, where it shows the status
// that edge wrote.
always @(negedge clk) begin
  if (irq_watch) begin
    if (irq === 1'b1 && irq_seen !== 1'b1) begin
      irq_rises++;
      if (irq_clear_data_at_edge != 0) irq_rises_on_clear++;
    end
  end
  irq_seen = irq;
end

function automatic void irq_watch_clear();
  irq_rises = 0;
  irq_rises_on_clear = 0;
endfunction

// STATUS PIN MONITOR
// Edges of power_good, fault and alert_n, and the end of soft start, in
// clock cycles.
bit pin_watch = 0;
longint pg_rise_cycle;
longint pg_fall_cycle;
longint fault_rise_cycle;
longint fault_fall_cycle;
longint alert_fall_cycle;
longint alert_rise_cycle;
longint soft_start_end_cycle;
longint switching_fall_cycle;
int pg_rises;
int pg_falls;
logic pg_seen;
logic fault_seen;
logic alert_seen;
logic soft_start_seen;
logic switching_seen;

always @(posedge clk) begin
  if (pin_watch) begin
    if (power_good === 1'b1 && pg_seen !== 1'b1) begin
      pg_rise_cycle = cycles;
      pg_rises++;
    end
    if (power_good !== 1'b1 && pg_seen === 1'b1) begin
      pg_fall_cycle = cycles;
      pg_falls++;
    end
    if (fault === 1'b1 && fault_seen !== 1'b1) fault_rise_cycle = cycles;
    if (fault !== 1'b1 && fault_seen === 1'b1) fault_fall_cycle = cycles;
    if (alert_n === 1'b0 && alert_seen !== 1'b0) alert_fall_cycle = cycles;
    if (alert_n !== 1'b0 && alert_seen === 1'b0) alert_rise_cycle = cycles;
    if (dut.ref_soft_start !== 1'b1 && soft_start_seen === 1'b1 && dut.ref_switching === 1'b1)
      soft_start_end_cycle = cycles;
    if (dut.ref_switching !== 1'b1 && switching_seen === 1'b1) switching_fall_cycle = cycles;
  end
  pg_seen = power_good;
  fault_seen = fault;
  alert_seen = alert_n;
  soft_start_seen = dut.ref_soft_start;
  switching_seen = dut.ref_switching;
end

function automatic void pin_watch_clear();
  pg_rise_cycle = -1;
  pg_fall_cycle = -1;
  fault_rise_cycle = -1;
  fault_fall_cycle = -1;
  alert_fall_cycle = -1;
  alert_rise_cycle = -1;
  soft_start_end_cycle = -1;
  switching_fall_cycle = -1;
  pg_rises = 0;
  pg_falls = 0;
endfunction

// INTERRUPT SOURCES
typedef enum int {
  SourceApplyDone     = 0,
  SourceApplyRefused  = 1,
  SourceSenseFault    = 2,
  SourceTargetClamped = 4,
  SourceNltUnder      = 10,
  SourceNltOver       = 11
} irq_source_e;

int irq_clamp_commands;  // clamped fast commands sent, each one rise of TARGET_CLAMPED

// One event of the source. A target clamp is a clamped fast command after
// an unclamped one, and a transient event is a load step with the path on.
task automatic irq_provoke(input int source);
  case (source)
    SourceApplyDone: apply_and_wait();
    SourceApplyRefused: begin
      bit error;
      apb.write(AddrPeriod, 32'(staged.period + 4), error);
      write_ctrl(ctrl_enable, 1'b1);
      apb.write(AddrPeriod, 32'(staged.period), error);
    end
    SourceTargetClamped: begin
      send_command(1023, 0);
      irq_clamp_commands++;
      ticks(40);
      send_command(int'(staged.target) / 40, 0);
      ticks(40);
    end
    SourceNltUnder: begin
      power.wvp_set_load(4.0);
      ticks(12000);
      power.wvp_set_load(60.0);
      ticks(12000);
    end
    SourceNltOver: begin
      power.wvp_set_load(60.0);
      ticks(12000);
      power.wvp_set_load(4.0);
      ticks(12000);
    end
    SourceSenseFault: begin
      // Protection may stop switching once the sense fault is up, so the
      // wait for each request is bounded.
      for (int k = 0; k <= int'(staged.v_miss_limit) + 2; k++) begin
        int waited;
        adc.fault_next = FaultMissing;
        waited = 0;
        while (vadc_req !== 1'b1 && waited < 1000) begin
          ticks(1);
          waited++;
        end
        ticks(2);
      end
      adc.fault_next = 0;
      ticks(200);
    end
    default: fail($sformatf("no way to provoke interrupt source %0d", source));
  endcase
endtask

// Set, masked, enabled, held against a clear of the other bits, cleared and
// set again, for one IRQ_STATUS bit.
task automatic irq_source_case(input int source, input string name);
  logic [31:0] value;
  logic [31:0] bit_mask;
  bit_mask = 32'h1 << source;
  reg_write(AddrIrqEnable, 32'h0);
  irq_clear(32'hffff_ffff);
  telem_expect_read(AddrIrqStatus, bit_mask, 32'h0, {name, " clear before the event"});

  // set while masked
  irq_provoke(source);
  telem_expect_read(AddrIrqStatus, bit_mask, bit_mask, {name, " set by its event"});
  expect_true(irq === 1'b0, {name, ": irq high while the bit is masked"});

  // enabled, then a clear of every other bit leaves it set
  reg_write(AddrIrqEnable, bit_mask);
  ticks(2);
  expect_true(irq === 1'b1, {name, ": irq low with the bit set and enabled"});
  irq_clear(~bit_mask);
  telem_expect_read(AddrIrqStatus, bit_mask, bit_mask, {name, " kept by a clear of other bits"});
  expect_true(irq === 1'b1, {name, ": irq fell on a clear of other bits"});

  // cleared
  irq_clear(bit_mask);
  telem_expect_read(AddrIrqStatus, bit_mask, 32'h0, {name, " cleared by W1C"});
  ticks(2);
  expect_true(irq === 1'b0, {name, ": irq high after the clear"});

  // set again and masked again
  if (source != SourceSenseFault) begin
    irq_provoke(source);
    telem_expect_read(AddrIrqStatus, bit_mask, bit_mask, {name, " set again"});
    ticks(2);
    expect_true(irq === 1'b1, {name, ": irq low after the second event"});
    reg_write(AddrIrqEnable, 32'h0);
    ticks(2);
    expect_true(irq === 1'b0, {name, ": irq high after the enable was cleared"});
    irq_clear(bit_mask);
  end
  reg_read(AddrIrqStatus, value);
  $display("INFO irq %s done, IRQ_STATUS 0x%08h", name, value);
endtask

// SET IN THE CLEARING CYCLE
// A stream of clearing writes runs while the source fires at many offsets.
// Every event must give one rise of irq, and at least one of them must have
// landed on an edge that also ended a clearing write.
task automatic irq_clear_race(input int source, input string name, input int events);
  logic [31:0] bit_mask;
  int stream_errors;
  int expected;
  logic [31:0] events_before;
  logic [31:0] events_after;
  stream_errors = 0;
  bit_mask = 32'h1 << source;
  reg_write(AddrIrqEnable, 32'h0);
  irq_clear(32'hffff_ffff);
  reg_write(AddrIrqEnable, bit_mask);
  irq_watch_clear();
  irq_watch = 1;
  expected = 0;
  case (source)
    SourceTargetClamped: begin
      fork
        apb.write_stream(AddrIrqStatus, bit_mask, events * 70, stream_errors);
        for (int k = 0; k < events; k++) begin
          ticks(3 + k % 5);
          send_command(1023, 0);
          ticks(40);
          send_command(int'(staged.target) / 40, 0);
          expected++;
        end
      join
    end
    SourceNltUnder, SourceNltOver: begin
      // Events start on samples, which sit on the even subcycle grid, so
      // half the events run with the stream started one clock later.
      reg_read(source == SourceNltUnder ? AddrNltUnderEvents : AddrNltOverEvents, events_before);
      for (int half = 0; half < 2; half++) begin
        @(posedge clk iff dut.tb_period_start === 1'b1);
        ticks(half);
        fork
          begin
            int half_errors;
            apb.write_stream(AddrIrqStatus, bit_mask, events / 2 * 5500 + 750, half_errors);
            stream_errors += half_errors;
          end
          for (int k = 0; k < events / 2; k++) begin
            ticks(1000);
            power.wvp_set_load(60.0);
            ticks(5000);
            power.wvp_set_load(4.0);
            ticks(5000);
          end
        join
      end
      reg_read(source == SourceNltUnder ? AddrNltUnderEvents : AddrNltOverEvents, events_after);
      expected = int'(events_after - events_before);
    end
    default: fail($sformatf("no clear race for interrupt source %0d", source));
  endcase
  ticks(4);
  irq_watch = 0;
  expect_true(stream_errors == 0, $sformatf("%s: %0d clearing writes with PSLVERR", name,
                                            stream_errors));
  $display("INFO irq clear race %s: %0d events, %0d rises of irq, %0d on a clearing edge", name,
           expected, irq_rises, irq_rises_on_clear);
  expect_true(expected > 0, {name, ": no event during the clear stream"});
  expect_true(irq_rises == expected, $sformatf("%s: %0d events gave %0d rises of irq", name,
                                               expected, irq_rises));
  expect_true(irq_rises_on_clear > 0, {name, ": no event landed on a clearing edge"});
  reg_write(AddrIrqEnable, 32'h0);
  irq_clear(32'hffff_ffff);
endtask

task automatic test_telem_irq();
  start_case(4, 64, 12.0, 25600, 0);
  sb.plan_model_checks = 0;
  power.wvp_set_load(4.0);
  ticks(20000);
  irq_clamp_commands = 0;
  irq_source_case(SourceApplyDone, "APPLY_DONE");
  irq_source_case(SourceApplyRefused, "APPLY_REFUSED");
  irq_source_case(SourceTargetClamped, "TARGET_CLAMPED");
  nlt_setup(1);
  irq_source_case(SourceNltUnder, "NLT_UNDER");
  irq_source_case(SourceNltOver, "NLT_OVER");
  irq_source_case(SourceSenseFault, "SENSE_FAULT");
endtask

task automatic test_telem_irq_clear();
  start_case(4, 64, 12.0, 25600, 0);
  sb.plan_model_checks = 0;
  power.wvp_set_load(4.0);
  ticks(20000);
  irq_clear_race(SourceTargetClamped, "TARGET_CLAMPED", 24);
  nlt_setup(1);
  irq_clear_race(SourceNltUnder, "NLT_UNDER", 8);
  irq_clear_race(SourceNltOver, "NLT_OVER", 8);
endtask

// TEST PROCESSES
initial begin
  wait (started);
  if (test_name == "top_telem_irq") begin
    test_telem_irq();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_telem_irq_clear") begin
    test_telem_irq_clear();
    finish_test();
  end
end
`endif
