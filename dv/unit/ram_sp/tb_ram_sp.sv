// RAM wrapper testbench

module tb_ram_sp;

  localparam int Cycles = 20000;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // One shape per branch of the wrapper
  ram_sp_check #(
      .Name ("flop"),
      .Depth(64),
      .Width(32)
  ) u_flop (
      .clk_i(clk)
  );

  ram_sp_check #(
      .Name ("wide"),
      .Depth(64),
      .Width(256)
  ) u_wide (
      .clk_i(clk)
  );

  ram_sp_check #(
      .Name ("slice"),
      .Depth(32),
      .Width(128)
  ) u_slice (
      .clk_i(clk)
  );

  // Report one shape and require a read checked in at least every fourth cycle
  function automatic bit shape_passed(string name, int checks, int errors);
    $display("tb_ram_sp: %s %0d reads checked, %0d errors", name, checks, errors);
    return errors == 0 && checks >= Cycles / 4;
  endfunction

  initial begin
    int seed;
    int checks;
    int errors;
    bit passed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ram_sp: seed %0d, %0d cycles of random single-port accesses", seed, Cycles);

    // Draw every shape in the same order each cycle, so that a seed keeps its stimulus
    repeat (Cycles) begin
      u_flop.step();
      u_wide.step();
      u_slice.step();
      @(posedge clk);
      #1;
      u_flop.check();
      u_wide.check();
      u_slice.check();
    end

    passed = shape_passed("flop", u_flop.checks, u_flop.errors);
    passed &= shape_passed("wide", u_wide.checks, u_wide.errors);
    passed &= shape_passed("slice", u_slice.checks, u_slice.errors);
    checks = u_flop.checks + u_wide.checks + u_slice.checks;
    errors = u_flop.errors + u_wide.errors + u_slice.errors;
    $display("tb_ram_sp: %0d reads checked, %0d errors", checks, errors);
    if (passed && errors == 0 && checks > 10000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
