// Proof harness of qph_cdc_handshake

module cdc_handshake_prove #(
    parameter int unsigned WIDTH     = 2,
    parameter bit          AUTO_SEND = 1'b1,
    parameter int unsigned STAGES    = 2
) (
    (* gclk *) input logic             gclk,
               input logic             src_tick,
               input logic             dst_tick,
               input logic             src_rst_req,
               input logic             dst_rst_req,
               input logic [WIDTH-1:0] src_data,
               input logic             src_send
);

  localparam logic [WIDTH-1:0] RESET_VALUE = '1;

  logic clk_src, clk_dst, src_edge, dst_edge, rst_src_n, rst_dst_n, init;

  two_clocks u_clocks (
      .gclk_i     (gclk),
      .tick_a_i   (src_tick),
      .tick_b_i   (dst_tick),
      .rst_a_req_i(src_rst_req),
      .rst_b_req_i(dst_rst_req),
      .clk_a_o    (clk_src),
      .clk_b_o    (clk_dst),
      .edge_a_o   (src_edge),
      .edge_b_o   (dst_edge),
      .rst_a_no   (rst_src_n),
      .rst_b_no   (rst_dst_n),
      .init_o     (init)
  );

  logic             src_busy;
  logic [WIDTH-1:0] dst_data;
  logic             dst_updated;

  qph_cdc_handshake #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE),
      .AUTO_SEND  (AUTO_SEND),
      .STAGES     (STAGES)
  ) dut (
      .clk_src_i    (clk_src),
      .rst_src_ni   (rst_src_n),
      .src_data_i   (src_data),
      .src_send_i   (src_send),
      .src_busy_o   (src_busy),
      .clk_dst_i    (clk_dst),
      .rst_dst_ni   (rst_dst_n),
      .dst_data_o   (dst_data),
      .dst_updated_o(dst_updated)
  );

  // Take the start of a transfer and the load at the far end from the design
  logic sent, loaded;

  assign sent   = src_edge && dut.go;
  assign loaded = dst_edge && dut.load;

  // Follow the request in flight and the word that it carries
  // A destination reset drops the request, and so does a source clear, which
  // comes only once the destination is known to be down. A destination clear
  // does not, because the source may already be up and sending.
  logic             flight_q;
  logic [WIDTH-1:0] flight_data_q;
  logic [WIDTH-1:0] shown_q;
  logic             dropped;

  assign dropped = src_edge && dut.src_clr || !rst_dst_n;

  always @(posedge gclk) begin
    if (init || dropped) flight_q <= 1'b0;
    else if (sent) flight_q <= 1'b1;
    else if (loaded) flight_q <= 1'b0;
    if (sent) flight_data_q <= src_data;
  end

  always @(posedge gclk) begin
    if (init) shown_q <= RESET_VALUE;
    else if (!rst_dst_n) shown_q <= RESET_VALUE;
    else if (loaded) shown_q <= flight_data_q;
  end

  // Owe the destination the current word after a reset of either side
  // Only a transfer started after the reset pays it back.
  logic owed_q, resent_q;

  always @(posedge gclk) begin
    if (init || !rst_src_n || !rst_dst_n) begin
      owed_q   <= 1'b1;
      resent_q <= 1'b0;
    end else begin
      if (sent) resent_q <= owed_q;
      else if (dropped) resent_q <= 1'b0;
      if (loaded && resent_q) owed_q <= 1'b0;
    end
  end

  // Count source edges since the destination was last in reset
  logic [1:0] since_q;

  always @(posedge gclk) begin
    if (init || !rst_dst_n) since_q <= '0;
    else if (src_edge && since_q != '1) since_q <= since_q + 1'b1;
  end

  // Properties
  always @* begin
    if (!init) begin
      // one load for every transfer, and no transfer while one is in flight
      if (loaded) assert (flight_q);
      if (sent) assert (!flight_q);

      // the word loaded is the word sent, and the port shows it
      if (loaded) assert (dut.data_q == flight_data_q);
      if (rst_dst_n) assert (dst_data == shown_q);

      // once it has seen a reset, the source stays busy until the word has
      // been sent again and loaded
      if (!src_busy && since_q >= 2'(STAGES + 1)) assert (!owed_q);

      // a word sent again after a reset, and the source idle after it
      cover (loaded && resent_q && owed_q);
      cover (!src_busy && since_q == '1 && !owed_q && dst_data != RESET_VALUE);
    end
  end

endmodule
