// PCS transmit 64B/65B encoder

`include "qph_assert.svh"

module qph_pcs_tx_enc
  import qph_pkg::*;
  import qph_pcs_tx_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         group_valid_i,
    output logic         group_ready_o,
    input  client_word_t group_i,
    output logic         block_valid_o,
    input  logic         block_ready_i,
    output blk65_t       block_o
);

  localparam int unsigned LANE_W = $clog2(LANES);

  logic       [ LANES-1:0]      en;
  logic       [ LANES-1:0]      er;
  logic       [ LANES-1:0]      change;
  logic       [ LANES-1:0]      after;
  logic       [LANE_W-1:0]      edge_lane;
  logic                         has_edge;
  logic                         late_start;
  logic                         bad;
  logic                         in_frame_q;
  logic                         in_frame_d;
  logic                         carry_q;
  logic                         carry_d;
  ctrl_type_t                   type_byte;
  logic       [       7:0][7:0] data;
  logic       [       6:0][7:0] payload;
  blk65_t                       block_d;
  blk65_t                       block_q;
  logic                         block_valid_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      en[lane]   = group_i.lane[lane].en;
      er[lane]   = group_i.lane[lane].er;
      data[lane] = group_i.lane[lane].data;
    end
  end

  // Find the first lane where the frame starts or ends
  assign change = en ^ {en[LANES-2:0], in_frame_q};

  always_comb begin
    edge_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (change[lane]) begin
        edge_lane = LANE_W'(lane);
      end
    end
  end

  assign has_edge = |change;

  // Lanes after the edge, where only a runt may end its frame
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      after[lane] = has_edge && LANE_W'(lane) > edge_lane;
    end
  end

  assign late_start = |(after & en & ~{en[LANES-2:0], 1'b1});

  // Mark the frame bad on an error byte in it, on an abort mark at its end and
  // on a frame too short to leave its start block
  always_comb begin
    if (!in_frame_q) begin
      bad = |(er & en) || |(after & ~en);
    end else begin
      bad = |(er & en & ~after) || er[edge_lane] || carry_q;
    end
  end

  // Pack the control payload behind the edge
  always_comb begin
    payload = '0;
    for (int slot = 0; slot < LANES - 1; slot++) begin
      if (!in_frame_q) begin
        for (int lane = 1; lane < LANES; lane++) begin
          if (lane == int'(edge_lane) + slot + 1 && en[lane]) begin
            payload[slot] = data[lane];
          end
        end
      end else if (LANE_W'(slot) < edge_lane) begin
        payload[slot] = data[slot];
      end
    end
  end

  // Build the block
  always_comb begin
    type_byte = '0;
    in_frame_d = in_frame_q;
    carry_d = 1'b0;
    block_d = '0;
    if (in_frame_q && !has_edge) begin
      // Send the data as it is and mark the terminate of the frame bad, so
      // an error byte never takes the SFD or the head of the frame with it
      carry_d = carry_q || |er;
      block_d.payload = data;
    end else begin
      block_d.ctrl = 1'b1;
      if (!has_edge) begin
        type_byte.kind = CK_IDLE;
      end else if (in_frame_q) begin
        type_byte.kind = CK_TERM;
        type_byte.lane = edge_lane;
        type_byte.bad = bad;
        in_frame_d = 1'b0;
      end else begin
        // Carry an error byte or an abort mark of the start group on to the
        // terminate, but not the runt condition, which marks the start only
        type_byte.kind = CK_START;
        type_byte.lane = edge_lane;
        type_byte.bad = bad;
        in_frame_d = 1'b1;
        carry_d = |(er & en) || |(after & ~en & er);
      end
    end
    type_byte.parity = ^{type_byte.bad, type_byte.kind, type_byte.lane};
    if (block_d.ctrl) begin
      block_d.payload = {payload, type_byte};
    end
  end

  assign group_ready_o = !block_valid_q || block_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q    <= 1'b0;
      carry_q       <= 1'b0;
      block_valid_q <= 1'b0;
    end else begin
      if (group_valid_i && group_ready_o) begin
        in_frame_q <= in_frame_d;
        carry_q    <= carry_d;
      end
      if (group_ready_o) begin
        block_valid_q <= group_valid_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid_i && group_ready_o) begin
      block_q <= block_d;
    end
  end

  assign block_valid_o = block_valid_q;
  assign block_o = block_q;

  // Handshakes and the stream rules the adapter guarantees
  `QPH_ASSERT(a_block_hold, clk_i, rst_ni,
              block_valid_o && !block_ready_i |=> block_valid_o && $stable(block_o))
  `QPH_ASSERT_NEVER(a_one_start, clk_i, rst_ni, group_valid_i && late_start)
  `QPH_ASSERT_KNOWN(a_block_known, clk_i, rst_ni, block_valid_o ? block_o : '0)

endmodule
