// Clause 22 MDIO frame engine

`include "qph_assert.svh"

module qph_mdio_slave
  import qph_mgmt_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  phy_addr_t phy_addr_i,
    input  logic      mdc_i,
    input  logic      mdio_i,
    output logic      mdio_o,
    output logic      mdio_oe_o,
    output mdio_req_t req_o,
    input  logic      rsp_valid_i,
    input  reg_word_t rsp_data_i
);

  localparam int unsigned PREAMBLE_LEN = 32;
  localparam int unsigned PREAMBLE_W = $clog2(PREAMBLE_LEN + 1);
  localparam int unsigned ADDR_BITS = 10;
  localparam int unsigned DATA_BITS = REG_WORD_W;
  localparam int unsigned BIT_W = $clog2(DATA_BITS);

  logic mdc_sync;
  logic mdio_sync;
  logic mdc_q;
  logic rise;

  mdio_state_e state_q;
  logic [PREAMBLE_W-1:0] preamble_q;
  logic [BIT_W-1:0] bit_q;
  logic op_first_q;
  logic [ADDR_BITS-2:0] addr_q;
  logic [DATA_BITS-2:0] data_q;
  logic read_q;
  logic match_q;
  logic rsp_ready_q;
  logic [DATA_BITS-1:0] rsp_q;
  logic oe_q;
  logic out_q;
  mdio_req_t req_q;

  logic [ADDR_BITS-1:0] addr_next;
  logic [DATA_BITS-1:0] data_next;
  logic addr_match;

  // Sample MDC and MDIO in the clk_i domain. MDC resets low, so that a rising
  // edge just after the reset is seen. An MDC that is high at the release
  // gives one extra edge, which takes the idle line as a preamble bit.
  qph_sync u_mdc_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (mdc_i),
      .q_o   (mdc_sync)
  );

  qph_sync #(
      .RESET_VALUE(1'b1)
  ) u_mdio_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (mdio_i),
      .q_o   (mdio_sync)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mdc_q <= 1'b0;
    else mdc_q <= mdc_sync;
  end

  // Both synchronizers have the same delay, so MDIO is taken at the sample
  // that first shows MDC high, inside the 10 ns hold time of the station
  assign rise = mdc_sync && !mdc_q;

  assign addr_next = {addr_q, mdio_sync};
  assign data_next = {data_q, mdio_sync};
  assign addr_match = addr_next[ADDR_BITS-1:C22_ADDR_W] == phy_addr_i;

  // Follow the frame, one bit per MDC rising edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= MDIO_IDLE;
      preamble_q <= '0;
      bit_q      <= '0;
      op_first_q <= 1'b0;
      addr_q     <= '0;
      data_q     <= '0;
      read_q     <= 1'b0;
      match_q    <= 1'b0;
    end else if (rise) begin
      case (state_q)
        MDIO_IDLE: begin
          if (mdio_sync) begin
            if (preamble_q != PREAMBLE_W'(PREAMBLE_LEN)) preamble_q <= preamble_q + 1'b1;
          end else begin
            preamble_q <= '0;
            if (preamble_q == PREAMBLE_W'(PREAMBLE_LEN)) state_q <= MDIO_START;
          end
        end
        MDIO_START: begin
          bit_q   <= '0;
          state_q <= mdio_sync ? MDIO_OP : MDIO_IDLE;
        end
        MDIO_OP: begin
          op_first_q <= mdio_sync;
          bit_q      <= bit_q + 1'b1;
          if (bit_q == BIT_W'(1)) begin
            bit_q <= '0;
            case ({
              op_first_q, mdio_sync
            })
              2'b10: begin
                read_q  <= 1'b1;
                state_q <= MDIO_ADDR;
              end
              2'b01: begin
                read_q  <= 1'b0;
                state_q <= MDIO_ADDR;
              end
              default: state_q <= MDIO_IDLE;
            endcase
          end
        end
        MDIO_ADDR: begin
          addr_q <= addr_next[ADDR_BITS-2:0];
          bit_q  <= bit_q + 1'b1;
          if (bit_q == BIT_W'(ADDR_BITS - 1)) begin
            bit_q   <= '0;
            match_q <= addr_match;
            state_q <= MDIO_TURN;
          end
        end
        MDIO_TURN: begin
          bit_q <= bit_q + 1'b1;
          if (bit_q == BIT_W'(1)) begin
            bit_q   <= '0;
            state_q <= MDIO_DATA;
          end
        end
        MDIO_DATA: begin
          data_q <= data_next[DATA_BITS-2:0];
          bit_q  <= bit_q + 1'b1;
          if (bit_q == BIT_W'(DATA_BITS - 1)) begin
            bit_q   <= '0;
            state_q <= MDIO_IDLE;
          end
        end
        default: state_q <= MDIO_IDLE;
      endcase
    end
  end

  // Request a read after the register address and a write after the data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q.rd <= rise && state_q == MDIO_ADDR && bit_q == BIT_W'(ADDR_BITS - 1) && read_q && addr_match;
      req_q.wr <= rise && state_q == MDIO_DATA && bit_q == BIT_W'(DATA_BITS - 1) && !read_q && match_q;
      if (rise && state_q == MDIO_ADDR && bit_q == BIT_W'(ADDR_BITS - 1))
        req_q.addr <= addr_next[C22_ADDR_W-1:0];
      if (rise && state_q == MDIO_DATA && bit_q == BIT_W'(DATA_BITS - 1)) req_q.wdata <= data_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready_q <= 1'b0;
      rsp_q       <= '0;
    end else if (req_q.rd) begin
      rsp_ready_q <= 1'b0;
    end else if (rsp_valid_i) begin
      rsp_ready_q <= 1'b1;
      rsp_q       <= rsp_data_i;
    end
  end

  // Drive the turnaround zero and the read data, each change just after an
  // MDC rising edge, and release the line after the edge that takes bit 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oe_q  <= 1'b0;
      out_q <= 1'b1;
    end else if (rise && read_q && match_q) begin
      if (state_q == MDIO_TURN && bit_q == '0) begin
        oe_q  <= 1'b1;
        out_q <= 1'b0;
      end else if (state_q == MDIO_TURN) begin
        out_q <= rsp_q[DATA_BITS-1];
      end else if (state_q == MDIO_DATA && bit_q != BIT_W'(DATA_BITS - 1)) begin
        out_q <= rsp_q[BIT_W'(DATA_BITS-2)-bit_q];
      end else begin
        oe_q  <= 1'b0;
        out_q <= 1'b1;
      end
    end
  end

  assign mdio_o = out_q;
  assign mdio_oe_o = oe_q;
  assign req_o = req_q;

  `QPH_ASSERT_NEVER(
      a_read_data_late, clk_i, rst_ni,
      rise && read_q && match_q && state_q == MDIO_TURN && bit_q == BIT_W'(1) && !rsp_ready_q)
  `QPH_ASSERT_NEVER(a_read_and_write, clk_i, rst_ni, req_q.rd && req_q.wr)
  `QPH_ASSERT_NEVER(a_drive_outside_read, clk_i, rst_ni,
                    oe_q && !(read_q && match_q && (state_q == MDIO_TURN || state_q == MDIO_DATA)))
  `QPH_ASSERT_KNOWN(a_line_known, clk_i, rst_ni, {mdio_oe_o, mdio_o})

endmodule
