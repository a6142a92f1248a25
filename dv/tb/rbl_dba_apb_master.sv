`timescale 1ps / 1fs

// APB4 master that checks the slave's response timing
module rbl_dba_apb_master
  import rbl_dba_pkg::*;
(
    input logic i_clk,

    // Requests: a new request is taken whenever i_request_count moves ahead
    // of o_done_count, one at a time
    input  int unsigned              i_request_count,
    input  logic                     i_request_write,
    input  logic        [ADDR_W-1:0] i_request_addr,
    input  logic        [      31:0] i_request_wdata,
    input  logic        [       3:0] i_request_strb,
    output int unsigned              o_done_count,
    output logic        [      31:0] o_done_rdata,
    output logic                     o_done_error,
    output logic                     o_done_late,

    // Bus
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

  // The slave answers in its first access cycle. A few more cycles are
  // allowed before the access is given up, so a missing PREADY is reported
  // rather than hanging the test.
  localparam int MAX_WAIT = 8;

  typedef enum logic [1:0] {
    IDLE,
    SETUP,
    ACCESS
  } phase_e;

  phase_e phase;
  int unsigned taken;
  int waits;

  initial begin
    phase = IDLE;
    taken = 0;
    waits = 0;
    o_done_count = 0;
    o_done_rdata = '0;
    o_done_error = 1'b0;
    o_done_late = 1'b0;
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  always @(posedge i_clk) begin
    case (phase)
      IDLE: begin
        if (i_request_count != taken) begin
          taken = taken + 1;
          phase = SETUP;
          o_psel <= 1'b1;
          o_penable <= 1'b0;
          o_pwrite <= i_request_write;
          o_paddr <= i_request_addr;
          o_pwdata <= i_request_write ? i_request_wdata : $urandom;
          o_pstrb <= i_request_write ? i_request_strb : 4'h0;
          o_pprot <= 3'($urandom);
        end
      end
      SETUP: begin
        phase = ACCESS;
        waits = 0;
        o_penable <= 1'b1;
      end
      default: begin
        if (i_pready === 1'b1 || waits >= MAX_WAIT) begin
          o_done_rdata <= i_prdata;
          o_done_error <= i_pslverr;
          o_done_late <= i_pready !== 1'b1 || waits != 0;
          o_done_count <= taken;
          o_psel <= 1'b0;
          o_penable <= 1'b0;
          phase = IDLE;
        end else begin
          waits++;
        end
      end
    endcase
  end

endmodule
