// qph_sync environment: reset values and latency of two- and three-stage
// synchronizers fed from an unrelated clock. With QPH_SIM_CDC_JITTER each
// input change may arrive one cycle late.

module tb_sync_env (
    input  bit   en,
    output logic done
);
  import tb_common_pkg::*;

  localparam int P = 3077;
  localparam int PD = 4909;

  logic clk = 1'b0, clk_d = 1'b0, rst_n = 1'b0, d = 1'b0;
  logic q2, q3;
  logic main_done = 1'b0;

  assign done = main_done;

  qph_sync #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_s2 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q2)
  );

  qph_sync #(
      .STAGES     (3),
      .RESET_VALUE(1'b1)
  ) u_s3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q3)
  );

  // d as sampled at each edge since the reset ended
  bit dh[$];
  int unsigned changes2 = 0;

  function automatic bit ok(logic q, int s);
    int k = dh.size();
    if (k < s + 1) return 1'b1;
    return q == dh[k-s] || q == dh[k-s-1];
  endfunction

  bit seen_edge = 1'b0;

  always @(posedge clk) begin
    if (en && !rst_n) begin
      // the first edge applies a reset that was low from time zero
      if (seen_edge) check(q2 == 1'b0 && q3 == 1'b1, "synchronizer output not at its reset value");
      seen_edge = 1'b1;
      dh.delete();
    end else if (en) begin
      check(ok(q2, 2), "two-stage synchronizer latency");
      check(ok(q3, 3), "three-stage synchronizer latency");
      dh.push_back(d);
    end
  end

  always @(posedge clk_d) if (en && rst_n) d <= ($urandom_range(3) == 0) ? !d : d;

  initial begin
    wait (en);
    fork
      forever #(P / 2) clk = ~clk;
      forever #(PD / 2) clk_d = ~clk_d;
    join_none
    d = 1'b1;
    repeat (5) @(posedge clk);
    #(P / 3) rst_n = 1'b1;
    repeat (5000) @(posedge clk);
    #(P / 3) rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #(P / 3) rst_n = 1'b1;
    repeat (2000) @(posedge clk);
    main_done = 1'b1;
  end

endmodule
