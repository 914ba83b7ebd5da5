// Multi-flop single-bit synchronizer

`include "qph_assert.svh"

module qph_sync #(
    parameter int unsigned STAGES      = 2,
    parameter bit          RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  if (STAGES < 2) begin : g_param_check
    $error("qph_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0] sync_q;

`ifdef QPH_SIM_CDC_JITTER
  // Simulation only: an input that changed less than QPH_SIM_CDC_JITTER time
  // units before the edge may be taken at its previous value, as a metastable
  // first flop may resolve either way; the change then arrives a cycle late.
  logic d_now = 1'b0, d_before = 1'b0;
  realtime t_change = 0;

  always @(d_i) begin
    d_before = d_now;
    d_now    = d_i;
    t_change = $realtime;
  end

  function automatic logic sample ();
    if ($realtime - t_change < `QPH_SIM_CDC_JITTER && $urandom_range(1) != 0) return d_before;
    return d_i;
  endfunction
`else
  function automatic logic sample ();
    return d_i;
  endfunction
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= {STAGES{RESET_VALUE}};
    else sync_q <= {sync_q[STAGES-2:0], sample ()};
  end

  assign q_o = sync_q[STAGES-1];

endmodule
