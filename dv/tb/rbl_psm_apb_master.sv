`timescale 1ps / 1fs

// APB4 master with protocol checks on the slave's response
module rbl_psm_apb_master
  import rbl_psm_pkg::*;
(
    input  logic              i_clk,
    output logic              o_psel,
    output logic              o_penable,
    output logic              o_pwrite,
    output logic [ADDR_W-1:0] o_paddr,
    output logic [      31:0] o_pwdata,
    output logic [       3:0] o_pstrb,
    output logic [       2:0] o_pprot,
    input  logic [      31:0] i_prdata,
    input  logic              i_pready,
    input  logic              i_pslverr
);

  typedef struct {
    bit write;
    logic [ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } apb_item_t;

  // Result of each transfer by its ticket
  logic [31:0] result_data[int unsigned];
  bit result_error[int unsigned];
  string result_protocol[int unsigned];
  int unsigned accesses = 0;
  int unsigned max_wait = 16;

  // Transfers are driven by one clocked process, so the bus signals get
  // exactly one assignment per edge. The tasks only queue and wait.
  apb_item_t queue[$];
  apb_item_t current;
  int unsigned issued = 0;
  int unsigned completed = 0;
  int unsigned waits = 0;
  bit busy = 1'b0;
  bit in_access = 1'b0;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  function automatic void start_next();
    if (queue.size() == 0) begin
      busy = 1'b0;
      o_psel <= 1'b0;
      o_penable <= 1'b0;
      return;
    end
    current = queue.pop_front();
    busy = 1'b1;
    in_access = 1'b0;
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= current.write;
    o_paddr <= current.addr;
    o_pwdata <= current.write ? current.data : $urandom;
    o_pstrb <= current.write ? current.strb : 4'h0;
    o_pprot <= 3'($urandom);
  endfunction

  always @(posedge i_clk) begin
    if (!busy) begin
      start_next();
    end else if (!in_access) begin
      in_access = 1'b1;
      waits = 0;
      o_penable <= 1'b1;
    end else if (i_pready === 1'b1 || waits >= max_wait) begin
      int unsigned done;
      string protocol;
      // The result is stored before the count moves on, so a caller woken
      // by the count never reads an empty slot
      done = completed + 1;
      protocol = "";
      if (i_pready !== 1'b1) protocol = $sformatf("no PREADY within %0d cycles at 0x%03h", max_wait, current.addr);
      else if (current.write && waits != 0)
        protocol = $sformatf("write to 0x%03h took %0d wait states", current.addr, waits);
      else if (!current.write && waits != 1)
        protocol = $sformatf("read of 0x%03h took %0d wait states", current.addr, waits);
      // Every register bit reads as a defined value, unmapped addresses as 0
      else if ($isunknown(i_pslverr))
        protocol = $sformatf("PSLVERR %b on %s 0x%03h", i_pslverr, current.write ? "write to" : "read of",
                             current.addr);
      else if (!current.write && $isunknown(i_prdata))
        protocol = $sformatf("read of 0x%03h returned 0x%08h with unknown bits", current.addr, i_prdata);
      result_data[done] = i_prdata;
      result_error[done] = i_pslverr;
      result_protocol[done] = protocol;
      completed = done;
      accesses++;
      start_next();
    end else begin
      waits++;
    end
  end

  // One transfer: setup cycle, then access cycles until ready. A write must
  // complete in its first access cycle and a read in its second. The task
  // returns at the edge that completes the transfer.
  task automatic access(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                        input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                        output string protocol);
    apb_item_t item;
    int unsigned ticket;
    item.write = write;
    item.addr = addr;
    item.data = data;
    item.strb = strb;
    queue.push_back(item);
    issued++;
    ticket = issued;
    // Wait on the count alone, not on a condition with the local ticket. The
    // open simulator builds one trigger for each such condition and each
    // call site, and evaluates all of them at every time step.
    while (completed < ticket) @(completed);
    rdata = result_data[ticket];
    error = result_error[ticket];
    protocol = result_protocol[ticket];
    result_data.delete(ticket);
    result_error.delete(ticket);
    result_protocol.delete(ticket);
  endtask

endmodule
