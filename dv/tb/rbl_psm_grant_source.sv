`timescale 1ps / 1fs

// Upstream allocation source: offers queued records in order on valid/ready
module rbl_psm_grant_source
  import rbl_psm_pkg::*;
(
    input  logic              i_clk,
    output logic              o_valid,
    input  logic              i_ready,
    output logic [TIME_W-1:0] o_start,
    output logic [SIZE_W-1:0] o_size,
    output logic              o_forced,
    output logic [ TAG_W-1:0] o_tag
);

  // Random idle cycles before a record is offered, as a percentage of
  // records and an upper bound
  int unsigned gap_percent = 0;
  int unsigned gap_max = 8;
  int unsigned gap_left = 0;

  grant_t queue[$];
  grant_t accepted[$];
  longint accepted_cycle[$];
  longint cycle = 0;
  bit offering = 1'b0;
  event record_accepted;

  initial begin
    o_valid = 1'b0;
    o_start = '0;
    o_size = '0;
    o_forced = 1'b0;
    o_tag = '0;
  end

  task automatic send(input logic [TIME_W-1:0] start, input logic [SIZE_W-1:0] size, input logic forced,
                      input logic [TAG_W-1:0] tag);
    grant_t record;
    record.start = start;
    record.size = size;
    record.forced = forced;
    record.tag = tag;
    queue.push_back(record);
  endtask

  function automatic bit quiet();
    return queue.size() == 0 && !offering;
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (o_valid && i_ready) begin
      accepted.push_back('{o_start, o_size, o_forced, o_tag});
      accepted_cycle.push_back(cycle);
      offering = 1'b0;
      ->record_accepted;
      if (gap_percent > 0 && $urandom % 100 < gap_percent) gap_left = 1 + $urandom % gap_max;
    end
    if (!offering) begin
      if (queue.size() > 0 && gap_left == 0) begin
        grant_t record;
        record = queue.pop_front();
        o_valid <= 1'b1;
        o_start <= record.start;
        o_size <= record.size;
        o_forced <= record.forced;
        o_tag <= record.tag;
        offering = 1'b1;
      end else begin
        o_valid <= 1'b0;
        o_forced <= 1'b0;
        if (gap_left > 0) gap_left--;
      end
    end
  end

endmodule
