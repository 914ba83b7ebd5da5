// Framer testbench

module tb_framer;

  logic clk = 1'b0;
  logic run_small;
  logic run_full;

  always #1 clk = ~clk;

  initial begin
    int cw_per_sb;
    if (!$value$plusargs("cw=%d", cw_per_sb)) cw_per_sb = 1;
    run_small = cw_per_sb == 1;
    run_full  = cw_per_sb == 8;
    if (!run_small && !run_full) begin
      $display("ERROR: +cw must be 1 or 8");
      $display("TEST FAILED");
      $fatal(1, "bad +cw");
    end
  end

  tb_framer_bench #(
      .CW_PER_SB(1)
  ) u_small (
      .clk   (clk),
      .enable(run_small)
  );

  tb_framer_bench #(
      .CW_PER_SB(8)
  ) u_full (
      .clk   (clk),
      .enable(run_full)
  );

endmodule
