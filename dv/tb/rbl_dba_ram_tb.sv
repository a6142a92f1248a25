// Unit bench of the RAM wrappers: flop and macro builds of both wrappers
module rbl_dba_ram_tb;

  localparam int CHECKS = 8;

  logic clk = 1'b0;
  always #804 clk = ~clk;

  logic [CHECKS-1:0] done;
  int errors[CHECKS];

  // Flops, one macro, tiles in width, tiles in depth, both, and the 1R1W kinds
  rbl_dba_ram_check #(
      .DEPTH(64),
      .WIDTH(49)
  ) u_flops (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  rbl_dba_ram_check #(
      .DEPTH(64),
      .WIDTH(120)
  ) u_width (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  rbl_dba_ram_check #(
      .DEPTH(1024),
      .WIDTH(128)
  ) u_tiles (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  rbl_dba_ram_check #(
      .DEPTH(8192),
      .WIDTH(33)
  ) u_deep (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  rbl_dba_ram_check #(
      .DEPTH(320),
      .WIDTH(49)
  ) u_odd (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );
  rbl_dba_ram_check #(
      .DEPTH(40),
      .WIDTH(42),
      .TWO_PORT(1'b1)
  ) u_rf_flops (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );
  rbl_dba_ram_check #(
      .DEPTH(576),
      .WIDTH(42),
      .TWO_PORT(1'b1)
  ) u_rf_deep (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );
  rbl_dba_ram_check #(
      .DEPTH(128),
      .WIDTH(100),
      .TWO_PORT(1'b1)
  ) u_rf_wide (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
  );

  string test_name;
  int seed;

  initial begin
    int total;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_ram_random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $display("RESULT FAIL %s: %0d read mismatches", test_name, total);
      $fatal(1, "read mismatches");
    end
    $display("RESULT PASS %s", test_name);
    $finish;
  end

  initial begin
    #100ms;
    $display("RESULT FAIL %s: timeout", test_name);
    $fatal(1, "timeout");
  end

endmodule
