// Two free-running clocks with their resets

module two_clocks #(
    parameter bit START_IN_RESET = 1'b1
) (
    input  logic gclk_i,
    input  logic tick_a_i,
    input  logic tick_b_i,
    input  logic rst_a_req_i,
    input  logic rst_b_req_i,
    output logic clk_a_o,
    output logic clk_b_o,
    output logic edge_a_o,
    output logic edge_b_o,
    output logic rst_a_no,
    output logic rst_b_no,
    output logic init_o
);

  // Toggle each clock at any step of the global clock, so that both run at
  // any ratio. An edge flag is high in the step before the clock rises, where
  // the flops of its domain sample.
  logic clk_a_q = 1'b0, clk_b_q = 1'b0, init_q = 1'b1;

  always @(posedge gclk_i) begin
    clk_a_q <= clk_a_q ^ tick_a_i;
    clk_b_q <= clk_b_q ^ tick_b_i;
    init_q  <= 1'b0;
  end

  assign clk_a_o  = clk_a_q;
  assign clk_b_o  = clk_b_q;
  assign edge_a_o = !clk_a_q && tick_a_i;
  assign edge_b_o = !clk_b_q && tick_b_i;
  assign init_o   = init_q;

  // Start both sides in reset unless asked not to. A reset falls at any step
  // and rises only where its own clock does not rise, as after a reset
  // synchronizer.
  logic rst_a_nq, rst_b_nq;

  always @(posedge gclk_i) begin
    if (init_q) begin
      rst_a_nq <= !START_IN_RESET;
      rst_b_nq <= !START_IN_RESET;
    end else begin
      rst_a_nq <= !rst_a_req_i && (rst_a_nq || !edge_a_o);
      rst_b_nq <= !rst_b_req_i && (rst_b_nq || !edge_b_o);
    end
  end

  assign rst_a_no = init_q ? !START_IN_RESET : rst_a_nq;
  assign rst_b_no = init_q ? !START_IN_RESET : rst_b_nq;

endmodule
