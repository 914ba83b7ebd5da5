// Multi-bit word crossing

`include "qph_assert.svh"

module qph_cdc_handshake #(
    parameter int unsigned             WIDTH       = 32,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0,    // destination word in reset
    parameter bit                      AUTO_SEND   = 1'b1,  // send whenever the word changes
    parameter int unsigned             STAGES      = 2
) (
    // Source domain
    input  logic             clk_src_i,
    input  logic             rst_src_ni,
    input  logic [WIDTH-1:0] src_data_i,
    input  logic             src_send_i,
    output logic             src_busy_o,
    // Destination domain
    input  logic             clk_dst_i,
    input  logic             rst_dst_ni,
    output logic [WIDTH-1:0] dst_data_o,
    output logic             dst_updated_o
);

  qph_pkg::cdc_state_t src_state, src_seen, dst_state, dst_seen;
  logic src_up, src_clr, dst_up, dst_clr;

  // Crossing registers: no asynchronous reset (see qph_cdc_link)
  logic req_q, ack_q;
  logic [WIDTH-1:0] data_q;

  // ---------------------------------------------------------------------------
  // Source

  logic ack_sync, pend_q, idle, go;

  qph_cdc_link #(
      .STAGES(STAGES)
  ) u_src_link (
      .clk_i       (clk_src_i),
      .rst_ni      (rst_src_ni),
      .peer_state_i(dst_state),
      .peer_seen_i (dst_seen),
      .state_o     (src_state),
      .seen_o      (src_seen),
      .up_o        (src_up),
      .clr_o       (src_clr)
  );

  qph_sync #(
      .STAGES(STAGES)
  ) u_ack_sync (
      .clk_i (clk_src_i),
      .rst_ni(rst_src_ni),
      .d_i   (ack_q),
      .q_o   (ack_sync)
  );

  assign idle = src_up && req_q == ack_sync;
  assign go   = idle && (pend_q || src_send_i || (AUTO_SEND && src_data_i != data_q));

  // A send is pending after any rendezvous and for a request made while busy
  always_ff @(posedge clk_src_i or negedge rst_src_ni) begin
    if (!rst_src_ni) pend_q <= 1'b1;
    else pend_q <= !src_up || ((pend_q || src_send_i) && !go);
  end

  always_ff @(posedge clk_src_i) begin
    if (src_clr) req_q <= 1'b0;
    else if (go) req_q <= !req_q;
  end

  always_ff @(posedge clk_src_i) begin
    if (go) data_q <= src_data_i;
  end

  assign src_busy_o = !idle || pend_q;

  // ---------------------------------------------------------------------------
  // Destination

  logic req_sync, load, updated_q;
  logic [WIDTH-1:0] dst_q;

  qph_cdc_link #(
      .STAGES(STAGES)
  ) u_dst_link (
      .clk_i       (clk_dst_i),
      .rst_ni      (rst_dst_ni),
      .peer_state_i(src_state),
      .peer_seen_i (src_seen),
      .state_o     (dst_state),
      .seen_o      (dst_seen),
      .up_o        (dst_up),
      .clr_o       (dst_clr)
  );

  qph_sync #(
      .STAGES(STAGES)
  ) u_req_sync (
      .clk_i (clk_dst_i),
      .rst_ni(rst_dst_ni),
      .d_i   (req_q),
      .q_o   (req_sync)
  );

  assign load = dst_up && req_sync != ack_q;

  always_ff @(posedge clk_dst_i) begin
    if (dst_clr) ack_q <= 1'b0;
    else if (load) ack_q <= req_sync;
  end

  always_ff @(posedge clk_dst_i or negedge rst_dst_ni) begin
    if (!rst_dst_ni) begin
      dst_q     <= RESET_VALUE;
      updated_q <= 1'b0;
    end else begin
      updated_q <= load;
      if (load) dst_q <= data_q;
    end
  end

  assign dst_data_o    = dst_q;
  assign dst_updated_o = updated_q;

  // The word must not move while a request is in flight, and a request
  // toggle must not be seen twice in a row
  `QPH_ASSERT(a_src_data_stable, clk_src_i, rst_src_ni, $past(req_q == ack_sync) || $stable(data_q))
  `QPH_ASSERT_NEVER(a_dst_load_burst, clk_dst_i, rst_dst_ni, load && updated_q)

endmodule
