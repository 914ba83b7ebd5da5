// Acquisition and timing unit testbench

module tb_acq;

  logic clk = 1'b0;
  int   cw_per_sb;

  always #5 clk = ~clk;

  initial begin
    cw_per_sb = 1;
    void'($value$plusargs("cw=%d", cw_per_sb));
    if (cw_per_sb != 1 && cw_per_sb != 8) begin
      $display("TEST FAILED");
      $fatal(1, "+cw must be 1 or 8");
    end
  end

  tb_acq_bench #(
      .CW_PER_SB(1)
  ) u_cw1 (
      .clk   (clk),
      .enable(cw_per_sb == 1)
  );

  tb_acq_bench #(
      .CW_PER_SB(8)
  ) u_cw8 (
      .clk   (clk),
      .enable(cw_per_sb == 8)
  );

endmodule
