// Coarse sampling phase of a correlation peak

`include "qph_assert.svh"

module qph_acq_phase
  import qph_pkg::*;
  import qph_acq_pkg::*;
#(
    parameter int unsigned KIND_W = 2
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic   [KIND_W-1:0] kind_i,
    input  corr_t               corr_i,
    input  corr_t               corr_early_i,
    input  corr_t               corr_late_i,
    output logic                valid_o,
    output logic   [KIND_W-1:0] kind_o,
    output phase_t              phase_o
);

  // Remove the S1 sidelobe at lag 1 that every neighbour carries from the peak
  localparam int SIDELOBE = s1_acf(1);
  localparam int unsigned SIDELOBE_SHIFT = $clog2(PILOT_LEN);

  localparam int unsigned STAGES = PHASE_F + 2;
  localparam int unsigned REM_W = CORR_W + 1;
  localparam int unsigned FIXED_W = CORR_W + 1;

  typedef logic [REM_W-1:0] rem_t;
  typedef logic [PHASE_F-1:0] quotient_t;
  typedef logic signed [FIXED_W-1:0] fixed_t;

  logic valid_q[STAGES];
  logic [KIND_W-1:0] kind_q[STAGES];
  corr_t peak_q;
  fixed_t sidelobe;
  fixed_t early_q;
  fixed_t late_q;
  logic late_side_q[STAGES];
  rem_t rem_q[STAGES];
  rem_t den_q[STAGES];
  quotient_t quotient_q[STAGES];
  fixed_t neighbour;
  logic late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= valid_i;
      for (int s = 1; s < STAGES; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  // Correct both neighbours for the sidelobe
  assign sidelobe = (fixed_t'(corr_i) * fixed_t'(SIDELOBE)) >>> SIDELOBE_SHIFT;

  always_ff @(posedge clk_i) begin
    kind_q[0] <= kind_i;
    peak_q    <= corr_i;
    early_q   <= fixed_t'(corr_early_i) - sidelobe;
    late_q    <= fixed_t'(corr_late_i) - sidelobe;
  end

  // Pick the larger neighbour, a negative one counts as zero, and clip it to the peak
  assign late = late_q > early_q;
  always_comb begin
    neighbour = late ? late_q : early_q;
    if (neighbour < 0) neighbour = '0;
    if (neighbour > fixed_t'(peak_q)) neighbour = fixed_t'(peak_q);
  end

  always_ff @(posedge clk_i) begin
    kind_q[1]      <= kind_q[0];
    late_side_q[1] <= late;
    rem_q[1]       <= REM_W'(neighbour);
    den_q[1]       <= REM_W'(peak_q) + REM_W'(neighbour);
    quotient_q[1]  <= '0;
  end

  // Form one bit of neighbour / (peak + neighbour) per stage by a compare
  for (genvar s = 2; s < STAGES; s++) begin : g_stage
    rem_t doubled;
    logic take;

    assign doubled = rem_q[s-1] << 1;
    assign take = doubled >= den_q[s-1];

    always_ff @(posedge clk_i) begin
      kind_q[s]      <= kind_q[s-1];
      late_side_q[s] <= late_side_q[s-1];
      den_q[s]       <= den_q[s-1];
      rem_q[s]       <= take ? doubled - den_q[s-1] : doubled;
      quotient_q[s]  <= {quotient_q[s-1][PHASE_F-2:0], take};
    end
  end

  assign valid_o = valid_q[STAGES-1];
  assign kind_o = kind_q[STAGES-1];
  assign phase_o = late_side_q[STAGES-1] ? PHASE_W'(quotient_q[STAGES-1]) :
      -PHASE_W'(quotient_q[STAGES-1]);

  `QPH_ASSERT_NEVER(a_phase_range, clk_i, rst_ni,
                    valid_o && quotient_q[STAGES-1] > quotient_t'(1 << (PHASE_F - 1)))

endmodule
