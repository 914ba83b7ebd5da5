// qph_reset_sync environment

module tb_rsync_env (
    input  bit   en,
    output logic done
);
  import tb_common_pkg::*;

  localparam int P = 3077;
  localparam int N = 4;
  localparam int STAGES[N] = '{2, 3, 2, 3};
  localparam bit SYNC[N] = '{1'b0, 1'b0, 1'b1, 1'b1};

  logic clk = 1'b0, rst_n = 1'b1, arst_n = 1'b1, sw_rst = 1'b0;
  logic [N-1:0] rst_out;
  logic main_done = 1'b0;

  assign done = main_done;

  for (genvar i = 0; i < N; i++) begin : g_dut
    qph_reset_sync #(
        .STAGES     (STAGES[i]),
        .SYNC_ASSERT(SYNC[i])
    ) u_dut (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .arst_ni (arst_n),
        .sw_rst_i(sw_rst),
        .rst_no  (rst_out[i])
    );
  end

  // Cycle model: one shift register per instance
  logic [2:0] model[N];
  bit model_ok = 1'b0;  // model valid once every instance has seen a reset
  time last_edge = 0;
  time last_clear = 0;

  function automatic logic [N-1:0] model_out();
    logic [N-1:0] o;
    for (int i = 0; i < N; i++) o[i] = model[i][STAGES[i]-1];
    return o;
  endfunction

  always @(posedge clk) begin
    if (en) begin
      last_edge = $time;
      for (int i = 0; i < N; i++) begin
        if (!arst_n || (!SYNC[i] && !rst_n)) model[i] <= '0;
        else if (sw_rst) model[i] <= '0;
        else if (SYNC[i]) model[i] <= {model[i][1:0], rst_n};
        else model[i] <= {model[i][1:0], 1'b1};
      end
    end
  end

  always @(negedge rst_n) begin
    for (int i = 0; i < N; i++) if (!SYNC[i]) model[i] <= '0;
  end

  always @(negedge arst_n) begin
    last_clear = $time;
    for (int i = 0; i < N; i++) model[i] <= '0;
  end

  // Compare a little after every edge and in mid-cycle
  always @(posedge clk) begin
    if (en) begin
      #1;
      if (model_ok)
        check(rst_out == model_out(), $sformatf("after edge: out %b model %b", rst_out, model_out()
              ));
      #(P / 2);
      if (model_ok)
        check(rst_out == model_out(), $sformatf("mid-cycle: out %b model %b", rst_out, model_out()
              ));
    end
  end

  // Check that synchronous outputs move only at clock edges or on arst_ni
  always @(rst_out[2] or rst_out[3]) begin
    if (en && model_ok)
      check($time == last_edge || $time == last_clear,
            "synchronous reset output moved between clock edges");
  end

  task automatic at_mid_cycle();
    @(posedge clk);
    #(P / 3);
  endtask

  task automatic expect_out(logic [N-1:0] exp, string what);
    check(rst_out == exp, $sformatf("%s: out %b expected %b", what, rst_out, exp));
  endtask

  initial begin
    wait (en);

    // Power up: both inputs fall before the clock runs, so the outputs must
    // be low without any edge, whatever the flops started at
    #1;
    rst_n  = 1'b0;
    arst_n = 1'b0;
    #1;
    $display("[rsync] power-up, no clock edge yet: out %b", rst_out);
    expect_out('0, "power-up reset before the first edge");
    fork
      forever #(P / 2) clk = ~clk;
    join_none
    repeat (4) @(posedge clk);
    #1;
    expect_out('0, "power-up reset");
    model_ok = 1'b1;
    for (int i = 0; i < N; i++) model[i] = '0;
    at_mid_cycle();
    arst_n = 1'b1;
    repeat (3) @(posedge clk);
    #1 expect_out('0, "power-up clear released, rst_ni still low");

    // Release in mid-cycle: STAGES edges later, in both modes
    at_mid_cycle();
    rst_n = 1'b1;
    #1;
    expect_out(4'b0000, "release, no edge yet");
    @(posedge clk) #1 expect_out(4'b0000, "release, 1 edge");
    @(posedge clk) #1 expect_out(4'b0101, "release, 2 edges");
    @(posedge clk) #1 expect_out(4'b1111, "release, 3 edges");

    // Assertion in mid-cycle: at once when asynchronous, at edges when not
    at_mid_cycle();
    rst_n = 1'b0;
    #1;
    expect_out(4'b1100, "assertion, no edge yet");
    @(posedge clk) #1 expect_out(4'b1100, "assertion, 1 edge");
    @(posedge clk) #1 expect_out(4'b1000, "assertion, 2 edges");
    @(posedge clk) #1 expect_out(4'b0000, "assertion, 3 edges");
    at_mid_cycle();
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Software reset: asserted at the next edge, released STAGES edges after
    sw_rst <= 1'b1;
    @(posedge clk) #1 expect_out(4'b0000, "software reset");
    sw_rst <= 1'b0;
    @(posedge clk) #1 expect_out(4'b0000, "software reset released, 1 edge");
    @(posedge clk) #1 expect_out(4'b0101, "software reset released, 2 edges");
    @(posedge clk) #1 expect_out(4'b1111, "software reset released, 3 edges");

    // A glitch shorter than a cycle, between edges: the asynchronous
    // instances reset, the synchronous ones do not see it
    at_mid_cycle();
    rst_n = 1'b0;
    #(P / 4) rst_n = 1'b1;
    #1 expect_out(4'b1100, "glitch");
    repeat (4) @(posedge clk);
    #1 expect_out(4'b1111, "after glitch");

    // Asynchronous clear in mid-cycle: every instance at once, released
    // STAGES edges after it ends
    $display("[rsync] asynchronous clear");
    at_mid_cycle();
    arst_n = 1'b0;
    #1 expect_out(4'b0000, "clear, no edge yet");
    at_mid_cycle();
    arst_n = 1'b1;
    #1 expect_out(4'b0000, "clear released, no edge yet");
    @(posedge clk) #1 expect_out(4'b0000, "clear released, 1 edge");
    @(posedge clk) #1 expect_out(4'b0101, "clear released, 2 edges");
    @(posedge clk) #1 expect_out(4'b1111, "clear released, 3 edges");
    $display("[rsync] random stimulus");

    // Random stimulus against the model
    repeat (3000) begin
      @(posedge clk);
      sw_rst <= ($urandom_range(30) == 0);
      if ($urandom_range(6) == 0) begin
        // away from the edges and from the mid-cycle compare
        #($urandom_range(P / 2 - 100, 100) + ($urandom_range(1) ? P / 2 : 0));
        if ($urandom_range(5) == 0) arst_n = !arst_n;
        else rst_n = !rst_n;
      end
    end
    main_done = 1'b1;
  end

endmodule
