// Receive chain testbench

module tb_rxchain;

  logic run_short;
  logic run_full;

  initial begin
    int cw_per_sb;
    if (!$value$plusargs("cw=%d", cw_per_sb)) cw_per_sb = 1;
    run_short = cw_per_sb == 1;
    run_full  = cw_per_sb == 8;
    if (!run_short && !run_full) begin
      $display("ERROR: +cw must be 1 or 8");
      $display("TEST FAILED");
      $finish;
    end
  end

  tb_rxchain_bench #(
      .CW_PER_SB(1)
  ) u_short (
      .enable(run_short)
  );

  tb_rxchain_bench #(
      .CW_PER_SB(8)
  ) u_full (
      .enable(run_full)
  );

endmodule
