// Level-2 point buffer

module qph_msd1_l2buf
  import qph_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            wr_valid_i,
    input  logic      [1:0] wr_slot_i,
    input  logic      [8:0] wr_point_i,
    input  l2_point_t       wr_point_data_i,
    input  logic            rd_en_i,
    input  logic      [1:0] rd_slot_i,
    input  logic      [8:0] rd_point_i,
    output l2_point_t       rd_data_o
);

  `include "qph_assert.svh"

  localparam int unsigned NUM_SLOTS = 3;
  localparam int unsigned SLOT_WORDS = CW_POINTS / 2;
  localparam int unsigned DEPTH = NUM_SLOTS * SLOT_WORDS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WIDTH = 2 * $bits(l2_point_t);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam logic [8:0] LAST_POINT = 9'(CW_POINTS - 1);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef l2_point_t [1:0] word_t;

  function automatic addr_t word_addr(logic [1:0] slot, logic [7:0] word);
    return addr_t'(slot) * addr_t'(SLOT_WORDS) + addr_t'(word);
  endfunction

  l2_point_t even_q;
  logic [1:0] even_slot_q;
  logic [8:0] even_point_q;
  logic push;
  logic pop;
  addr_t fifo_addr_q[FIFO_DEPTH];
  word_t fifo_word_q[FIFO_DEPTH];
  logic fifo_wr_ptr_q;
  logic fifo_rd_ptr_q;
  logic [1:0] fifo_count_q;

  logic rd_word;
  logic ram_en;
  logic ram_we;
  addr_t ram_addr;
  word_t ram_rdata;

  logic req_valid_q;
  logic req_odd_q;
  logic [1:0] req_slot_q;
  logic [8:0] req_point_q;
  logic out_valid_q;
  l2_point_t odd_q;
  l2_point_t rd_data_q;
  logic [NUM_SLOTS-1:0] unread_q;
  logic rd_pair_ok;

  // Hold the even point until its odd partner completes the word
  assign push = wr_valid_i && wr_point_i[0];

  always_ff @(posedge clk_i) begin
    if (wr_valid_i && !wr_point_i[0]) begin
      even_q <= wr_point_data_i;
      even_slot_q <= wr_slot_i;
      even_point_q <= wr_point_i;
    end
  end

  // Queue words for the cycles the reads leave free
  assign rd_word = rd_en_i && !rd_point_i[0];
  assign pop = !rd_word && fifo_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_ptr_q <= 1'b0;
      fifo_rd_ptr_q <= 1'b0;
      fifo_count_q  <= '0;
    end else begin
      if (push) begin
        fifo_wr_ptr_q <= !fifo_wr_ptr_q;
      end
      if (pop) begin
        fifo_rd_ptr_q <= !fifo_rd_ptr_q;
      end
      fifo_count_q <= fifo_count_q + {1'b0, push} - {1'b0, pop};
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_addr_q[fifo_wr_ptr_q] <= word_addr(wr_slot_i, wr_point_i[8:1]);
      fifo_word_q[fifo_wr_ptr_q] <= {wr_point_data_i, even_q};
    end
  end

  // Give the port to every even-point read, otherwise to the oldest queued word
  assign ram_en   = rd_word || fifo_count_q != '0;
  assign ram_we   = !rd_word;
  assign ram_addr = rd_word ? word_addr(rd_slot_i, rd_point_i[8:1]) : fifo_addr_q[fifo_rd_ptr_q];

  qph_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(fifo_word_q[fifo_rd_ptr_q]),
      .rdata_o(ram_rdata)
  );

  // Return the even point from the RAM word and keep the odd one for the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      req_valid_q <= rd_en_i;
      out_valid_q <= req_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    req_odd_q   <= rd_point_i[0];
    req_slot_q  <= rd_slot_i;
    req_point_q <= rd_point_i;
    if (req_valid_q && !req_odd_q) begin
      rd_data_q <= ram_rdata[0];
      odd_q <= ram_rdata[1];
    end else if (req_valid_q) begin
      rd_data_q <= odd_q;
    end
  end

  assign rd_data_o = rd_data_q;

  // Check the read order and mark slots holding a whole codeword that has not been read out
  assign rd_pair_ok = req_valid_q && !req_odd_q && req_slot_q == rd_slot_i
      && req_point_q == rd_point_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (wr_valid_i && wr_point_i == LAST_POINT && wr_slot_i == 2'(s)) begin
          unread_q[s] <= 1'b1;
        end else if (rd_en_i && rd_point_i == LAST_POINT && rd_slot_i == 2'(s)) begin
          unread_q[s] <= 1'b0;
        end
      end
    end
  end

  `QPH_ASSERT_NEVER(a_fifo_overflow, clk_i, rst_ni, push && !pop && fifo_count_q == 2'(FIFO_DEPTH))
  `QPH_ASSERT(a_wr_pair, clk_i, rst_ni,
              !push || (even_slot_q == wr_slot_i && even_point_q == wr_point_i - 1'b1))
  `QPH_ASSERT(a_wr_range, clk_i, rst_ni,
              !wr_valid_i || (wr_slot_i < 2'(NUM_SLOTS) && wr_point_i <= LAST_POINT))
  `QPH_ASSERT_NEVER(a_slot_overwrite, clk_i, rst_ni, wr_valid_i && unread_q[wr_slot_i])
  `QPH_ASSERT_NEVER(a_read_incomplete, clk_i, rst_ni, rd_en_i && !unread_q[rd_slot_i])
  `QPH_ASSERT(a_rd_range, clk_i, rst_ni,
              !rd_en_i || (rd_slot_i < 2'(NUM_SLOTS) && rd_point_i <= LAST_POINT))
  `QPH_ASSERT(a_rd_odd_follows_even, clk_i, rst_ni, !(rd_en_i && rd_point_i[0]) || rd_pair_ok)
  `QPH_ASSERT_NEVER(a_rd_delayed, clk_i, rst_ni, rd_word && !(ram_en && !ram_we))
  `QPH_ASSERT(a_rd_data_known, clk_i, rst_ni, !out_valid_q || !$isunknown(rd_data_o))

endmodule
