// Two-port RAM, read of the address being written returns old data

`include "qph_assert.svh"

module qph_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  if (DEPTH < 2) begin : g_param_check
    $error("qph_ram_1r1w: DEPTH must be at least 2");
  end

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) mem_q[wr_addr_i] <= wr_data_i;
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) rd_data_o <= mem_q[rd_addr_i];
    end
  end else begin : g_macros
    // Pick the register file with the smaller footprint in total, counting
    // its 2 um halo (fakeregfile_64x64 396 um2, fakeregfile_128x64 465 um2)
    localparam int unsigned COLUMNS = (WIDTH + 63) / 64;
    localparam bit DEEP = (DEPTH + 127) / 128 * 465 < (DEPTH + 63) / 64 * 396;
    localparam int unsigned WORDS = DEEP ? 128 : 64;
    localparam int unsigned BITS = 64;
    localparam int unsigned WORD_W = $clog2(WORDS);
    localparam int unsigned BANKS = (DEPTH + WORDS - 1) / WORDS;
    localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;

    logic [WORD_W-1:0] rd_word;
    logic [WORD_W-1:0] wr_word;
    logic [BANK_W-1:0] rd_bank;
    logic [BANK_W-1:0] wr_bank;
    logic [BANK_W-1:0] read_bank_q;
    logic [COLUMNS*BITS-1:0] wr_data_wide;
    logic [COLUMNS*BITS-1:0] bank_rd_data[BANKS];

    // Split the addresses into macro and word
    assign rd_word = WORD_W'(32'(rd_addr_i));
    assign wr_word = WORD_W'(32'(wr_addr_i));
    if (BANKS > 1) begin : g_bank_select
      assign rd_bank = BANK_W'(rd_addr_i >> WORD_W);
      assign wr_bank = BANK_W'(wr_addr_i >> WORD_W);
    end else begin : g_one_bank
      assign rd_bank = '0;
      assign wr_bank = '0;
    end
    always_comb begin
      wr_data_wide = '0;
      wr_data_wide[WIDTH-1:0] = wr_data_i;
    end

    // Steer the read data from the macro that was read
    always_ff @(posedge clk_i) begin
      if (rd_en_i) read_bank_q <= rd_bank;
    end
    assign rd_data_o = bank_rd_data[read_bank_q][WIDTH-1:0];

    // Both ports share one clock. A read of the word being written at the
    // same edge returns the old word, which the macro model follows.
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic read;
      logic write;

      assign read  = rd_en_i && rd_bank == BANK_W'(b);
      assign write = wr_en_i && wr_bank == BANK_W'(b);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (DEEP) begin : g_deep
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read),
              .raddr_in (rd_word),
              .rdata_out(bank_rd_data[b][c*BITS+:BITS]),
              .wclk     (clk_i),
              .wen_in   (write),
              .waddr_in (wr_word),
              .wdata_in (wr_data_wide[c*BITS+:BITS]),
              .wmask_in ('1)
          );
        end else begin : g_shallow
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read),
              .raddr_in (rd_word),
              .rdata_out(bank_rd_data[b][c*BITS+:BITS]),
              .wclk     (clk_i),
              .wen_in   (write),
              .waddr_in (wr_word),
              .wdata_in (wr_data_wide[c*BITS+:BITS]),
              .wmask_in ('1)
          );
        end
      end
    end
  end

  `QPH_ASSERT_NEVER(a_rd_addr_range, clk_i, 1'b1, rd_en_i && 32'(rd_addr_i) >= DEPTH)
  `QPH_ASSERT_NEVER(a_wr_addr_range, clk_i, 1'b1, wr_en_i && 32'(wr_addr_i) >= DEPTH)

endmodule
