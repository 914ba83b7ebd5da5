// Client byte to AXI4-Stream adapter

`include "qph_assert.svh"

module qph_axis_rx_adapter
  import qph_pkg::*;
  import qph_axis_pkg::*;
#(
    parameter int unsigned BEATS = 64  // power of two, at least 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,

    // Client bytes from the core
    input logic [7:0] gmii_rxd_i,
    input logic       gmii_rx_dv_i,
    input logic       gmii_rx_er_i,

    // AXI4-Stream source
    output logic       [AXIS_DATA_W-1:0] m_axis_tdata_o,
    output axis_keep_t                   m_axis_tkeep_o,
    output logic                         m_axis_tlast_o,
    output logic                         m_axis_tuser_o,
    output logic                         m_axis_tvalid_o,
    input  logic                         m_axis_tready_i,

    // Status
    output logic packet_cut_o,
    output logic packet_drop_o,
    output logic frame_empty_o
);

  localparam int unsigned PTR_W = $clog2(BEATS);
  localparam int unsigned BEAT_W = $bits(axis_beat_t);
  localparam axis_count_t FULL_COUNT = axis_count_t'(AXIS_LANES);
  localparam gmii_byte_t IDLE_BYTE = '{data: 8'h00, en: 1'b0, er: 1'b0};

  typedef logic [PTR_W:0] ptr_t;

  if (BEATS < 4 || BEATS != 2 ** PTR_W) begin : g_param_check
    $error("qph_axis_rx_adapter: BEATS must be a power of two, at least 4");
  end

  // Frame parser and packer
  gmii_byte_t                        in_q;
  rx_state_e                         state_q;
  rx_state_e                         state_d;
  logic                              bad_q;
  logic                              bad_d;
  logic                              open_q;
  logic                              open_d;
  logic        [AXIS_LANES-1:0][7:0] pack_q;
  axis_count_t                       count_q;
  axis_count_t                       count_d;
  axis_lane_t                        pack_lane;
  logic                              emit;
  logic                              emit_last;
  logic                              write;
  axis_beat_t                        wr_beat;
  logic                              cut_d;
  logic                              drop_d;
  logic                              empty_d;
  logic                              cut_q;
  logic                              drop_q;
  logic                              empty_q;

  // Buffer
  ptr_t                              wr_ptr_q;
  ptr_t                              rd_ptr_q;
  ptr_t                              used;
  logic                              room_two;
  logic                              room_one;
  logic                              issue;
  logic                              inflight_q;
  logic        [    BEAT_W-1:0]      rd_data;

  // Output stage
  axis_beat_t                        out_q;
  axis_beat_t                        out_d;
  logic                              out_valid_q;
  logic                              out_valid_d;
  axis_beat_t                        spare_q;
  axis_beat_t                        spare_d;
  logic                              spare_valid_q;
  logic                              spare_valid_d;
  logic                              pop;
  logic        [           1:0]      held;

  // Register the bytes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= IDLE_BYTE;
    end else begin
      in_q <= '{data: gmii_rxd_i, en: gmii_rx_dv_i, er: gmii_rx_er_i};
    end
  end

  assign used = wr_ptr_q - rd_ptr_q;
  assign room_two = used <= ptr_t'(BEATS - 2);
  assign room_one = used != ptr_t'(BEATS);

  // Strip the preamble, pack the bytes and find the beats to write
  always_comb begin
    state_d   = state_q;
    bad_d     = bad_q;
    count_d   = count_q;
    emit      = 1'b0;
    emit_last = 1'b0;
    empty_d   = 1'b0;

    case (state_q)
      RX_SKIP: begin
        if (!in_q.en) begin
          state_d = RX_IDLE;
        end
      end

      RX_IDLE, RX_PREAMBLE: begin
        if (in_q.en) begin
          state_d = in_q.data == GMII_SFD ? RX_DATA : RX_PREAMBLE;
          bad_d = (state_q == RX_PREAMBLE && bad_q) || in_q.er ||
              (in_q.data != GMII_PREAMBLE && in_q.data != GMII_SFD);
          count_d = '0;
        end else if (state_q == RX_PREAMBLE) begin
          state_d = RX_IDLE;
          empty_d = 1'b1;
        end
      end

      default: begin
        if (in_q.en) begin
          bad_d   = bad_q || in_q.er;
          emit    = count_q == FULL_COUNT;
          count_d = emit ? axis_count_t'(1) : count_q + 1'b1;
        end else begin
          state_d   = RX_IDLE;
          emit      = count_q != '0;
          emit_last = count_q != '0;
          empty_d   = count_q == '0;
        end
      end
    endcase
  end

  // A beat that does not end the frame needs two free entries, so that the
  // last one is always left to close the packet. Without that room the beat is
  // written as a cut last beat, and a frame that finds no room at all is dropped.
  always_comb begin
    open_d  = open_q;
    write   = 1'b0;
    cut_d   = 1'b0;
    drop_d  = 1'b0;
    wr_beat = '{data: pack_q, keep: keep_mask(count_q), last: emit_last, user: emit_last && bad_q};

    if (emit) begin
      if (emit_last ? room_one : room_two) begin
        write  = 1'b1;
        open_d = !emit_last;
      end else if (room_one) begin
        write        = 1'b1;
        wr_beat.last = 1'b1;
        wr_beat.user = 1'b1;
        open_d       = 1'b0;
        cut_d        = 1'b1;
      end else begin
        drop_d = 1'b1;
      end
    end
  end

  // Advance the parser and discard the rest of a cut or dropped frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= RX_SKIP;
      bad_q    <= 1'b0;
      open_q   <= 1'b0;
      count_q  <= '0;
      wr_ptr_q <= '0;
      cut_q    <= 1'b0;
      drop_q   <= 1'b0;
      empty_q  <= 1'b0;
    end else begin
      state_q <= (cut_d || drop_d) && !emit_last ? RX_SKIP : state_d;
      bad_q   <= bad_d;
      open_q  <= open_d;
      count_q <= count_d;
      cut_q   <= cut_d;
      drop_q  <= drop_d;
      empty_q <= empty_d;
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
    end
  end

  // Put each packet byte into its lane, lane 0 after a full beat
  assign pack_lane = emit ? '0 : count_q[AXIS_LANE_W-1:0];

  always_ff @(posedge clk_i) begin
    if (state_q == RX_DATA && in_q.en) begin
      pack_q[pack_lane] <= in_q.data;
    end
  end

  qph_ram_1r1w #(
      .DEPTH(BEATS),
      .WIDTH(BEAT_W)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (issue),
      .rd_addr_i(rd_ptr_q[PTR_W-1:0]),
      .rd_data_o(rd_data),
      .wr_en_i  (write),
      .wr_addr_i(wr_ptr_q[PTR_W-1:0]),
      .wr_data_i(wr_beat)
  );

  // Read ahead while the output stage and the read in flight leave a place
  assign pop   = m_axis_tvalid_o && m_axis_tready_i;
  assign held  = 2'(out_valid_q) + 2'(spare_valid_q) + 2'(inflight_q);
  assign issue = used != '0 && (held < 2'd2 || (held == 2'd2 && pop));

  // Move the output stage
  always_comb begin
    out_d         = out_q;
    out_valid_d   = out_valid_q;
    spare_d       = spare_q;
    spare_valid_d = spare_valid_q;
    if (pop) begin
      out_d         = spare_q;
      out_valid_d   = spare_valid_q;
      spare_valid_d = 1'b0;
    end
    if (inflight_q) begin
      if (!out_valid_d) begin
        out_d       = axis_beat_t'(rd_data);
        out_valid_d = 1'b1;
      end else begin
        spare_d       = axis_beat_t'(rd_data);
        spare_valid_d = 1'b1;
      end
    end
  end

  // Clear the output beat in reset, so that every port is known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q      <= '0;
      inflight_q    <= 1'b0;
      out_q         <= '0;
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      inflight_q    <= issue;
      out_q         <= out_d;
      out_valid_q   <= out_valid_d;
      spare_valid_q <= spare_valid_d;
      if (issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    spare_q <= spare_d;
  end

  assign m_axis_tdata_o  = out_q.data;
  assign m_axis_tkeep_o  = out_q.keep;
  assign m_axis_tlast_o  = out_q.last;
  assign m_axis_tuser_o  = out_q.user;
  assign m_axis_tvalid_o = out_valid_q && port_rst_ni;
  assign packet_cut_o    = cut_q;
  assign packet_drop_o   = drop_q;
  assign frame_empty_o   = empty_q;

  // Source protocol
  `QPH_ASSERT(a_m_valid_hold, clk_i, rst_ni && port_rst_ni,
              m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o)
  `QPH_ASSERT(a_m_payload_stable, clk_i, rst_ni && port_rst_ni,
              m_axis_tvalid_o && !m_axis_tready_i |=> $stable({m_axis_tdata_o, m_axis_tkeep_o,
                                                               m_axis_tlast_o, m_axis_tuser_o}))
  `QPH_ASSERT(a_m_keep_legal, clk_i, rst_ni, m_axis_tvalid_o |-> keep_legal(m_axis_tkeep_o))
  `QPH_ASSERT(a_m_keep_full, clk_i, rst_ni,
              m_axis_tvalid_o && !m_axis_tlast_o |-> m_axis_tkeep_o == '1)
  `QPH_ASSERT(a_m_user_last, clk_i, rst_ni, m_axis_tvalid_o && m_axis_tuser_o |-> m_axis_tlast_o)
  `QPH_ASSERT(a_m_no_reset_transfer, clk_i, 1'b1, !(rst_ni && port_rst_ni) |-> !m_axis_tvalid_o)
  `QPH_ASSERT_KNOWN(a_m_valid_known, clk_i, rst_ni, m_axis_tvalid_o)
  `QPH_ASSERT_KNOWN(a_m_payload_known, clk_i, rst_ni, m_axis_tvalid_o ? out_q : '0)

  // Buffer
  `QPH_ASSERT_NEVER(a_open_full, clk_i, rst_ni, open_q && !room_one)
  `QPH_ASSERT_NEVER(a_write_full, clk_i, rst_ni, write && !room_one)
  `QPH_ASSERT_NEVER(a_read_empty, clk_i, rst_ni, issue && used == '0)
  `QPH_ASSERT_NEVER(a_used_range, clk_i, rst_ni, used > ptr_t'(BEATS))
  `QPH_ASSERT_NEVER(a_stage_overrun, clk_i, rst_ni, inflight_q && out_valid_q && spare_valid_q)
  `QPH_ASSERT_NEVER(a_drop_open, clk_i, rst_ni, drop_d && open_q)

endmodule
