// APB4 requester of the top-level testbench.
module wv_tb_apb (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  timeunit 1ps; timeprecision 1ps;

  localparam int WaitLimit = 16;

  int transfers;
  int errors;  // protocol errors seen by the requester
  bit sample_at_edge = 1'b0;  // take the response 1 ps before the rising edge that ends the clock
  realtime rise_time;

  always @(posedge clk) rise_time = $realtime;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    transfers = 0;
    errors = 0;
  end

  // TRANSFER SERVICE
  // Transfers run in one process and callers wait for their turn. Verilator
  // inlines every task call, so a task with clock waits called from many
  // places would multiply the timing code of the testbench. A caller waits
  // on a change of served and tests its ticket after it: a wait on an
  // expression of the caller's own ticket would give every call site its
  // own trigger, and the simulator evaluates each trigger in every pass of
  // its scheduler.
  int requested;
  int served;
  bit request_write;
  logic [11:0] request_address;
  logic [31:0] request_data;
  logic [3:0] request_strobe;
  logic [31:0] response_data;
  bit response_error;
  int request_repeat;
  int stream_errors;  // transfers of the latest request that ended with PSLVERR

  // The setup phase starts just after the next rising edge. The response is
  // sampled in the middle of the access phase, because the completer may
  // clear prdata on the edge that ends it.
  initial begin
    int waits;
    requested = 0;
    served = 0;
    forever begin
      wait (requested > served);
      @(posedge clk);
      #1;
      stream_errors = 0;
      for (int repeat_index = 0; repeat_index < request_repeat; repeat_index++) begin
        psel = 1;
        penable = 0;
        pwrite = request_write;
        paddr = request_address;
        pwdata = request_write ? request_data : $urandom;
        pstrb = request_write ? request_strobe : 4'h0;
        pprot = 3'($urandom);
        @(posedge clk);
        #1;
        penable = 1;
        waits   = 0;
        forever begin
          @(negedge clk);
          if (sample_at_edge) #(rise_time + 15625.0 - $realtime - 1.0);
          if (pready === 1'b1) break;
          waits++;
          if (waits > WaitLimit) begin
            errors++;
            $display("ERROR %0t apb: no pready after %0d clocks", $time, WaitLimit);
            break;
          end
        end
        response_data  = prdata;
        response_error = pslverr === 1'b1;
        if (response_error) stream_errors++;
        if (pslverr === 1'bx || (!request_write && !response_error && $isunknown(prdata))) begin
          errors++;
          $display("ERROR %0t apb: unknown response at 0x%03h", $time, request_address);
        end
        transfers++;
        @(posedge clk);
        #1;
      end
      psel = 0;
      penable = 0;
      served++;
    end
  end

  task automatic transfer(input bit write, input logic [11:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] read_data,
                          output bit error);
    int ticket;
    request_write = write;
    request_address = address;
    request_data = data;
    request_strobe = strobe;
    request_repeat = 1;
    requested++;
    ticket = requested;
    while (served < ticket) @(served);
    read_data = response_data;
    error = response_error;
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data, output bit error);
    logic [31:0] unused;
    transfer(1, address, data, 4'hf, unused, error);
  endtask

  task automatic write_strobe(input logic [11:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, output bit error);
    logic [31:0] unused;
    transfer(1, address, data, strobe, unused, error);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output bit error);
    transfer(0, address, 32'h0, 4'h0, data, error);
  endtask

  // Back-to-back writes of one word, a setup phase in the clock after every
  // access phase, so with one wait state the writes end on every third clock
  // edge.
  task automatic write_stream(input logic [11:0] address, input logic [31:0] data,
                              input int count, output int error_count);
    int ticket;
    request_write = 1;
    request_address = address;
    request_data = data;
    request_strobe = 4'hf;
    request_repeat = count;
    requested++;
    ticket = requested;
    while (served < ticket) @(served);
    error_count = stream_errors;
  endtask

endmodule
