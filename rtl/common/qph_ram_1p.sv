// Single-port RAM, one access per cycle, read data one cycle after the request

`include "qph_assert.svh"

module qph_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  if (DEPTH < 2) begin : g_param_check
    $error("qph_ram_1p: DEPTH must be at least 2");
  end

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) mem_q[addr_i] <= wdata_i;
        else rdata_o <= mem_q[addr_i];
      end
    end
  end else begin : g_macros
    // Pick the macro with the smaller footprint in total, counting its 2 um
    // halo (fakeram7_256x32 569 um2, fakeram7_128x64 530 um2)
    localparam int unsigned NARROW_COUNT = ((DEPTH + 255) / 256) * ((WIDTH + 31) / 32);
    localparam int unsigned WIDE_COUNT = ((DEPTH + 127) / 128) * ((WIDTH + 63) / 64);
    localparam bit WIDE = WIDE_COUNT * 530 < NARROW_COUNT * 569;
    localparam int unsigned WORDS = WIDE ? 128 : 256;
    localparam int unsigned BITS = WIDE ? 64 : 32;
    localparam int unsigned WORD_W = $clog2(WORDS);
    localparam int unsigned BANKS = (DEPTH + WORDS - 1) / WORDS;
    localparam int unsigned COLUMNS = (WIDTH + BITS - 1) / BITS;
    localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;

    logic [WORD_W-1:0] word;
    logic [BANK_W-1:0] bank;
    logic [BANK_W-1:0] read_bank_q;
    logic [COLUMNS*BITS-1:0] wdata_wide;
    logic [COLUMNS*BITS-1:0] bank_rdata[BANKS];

    // Split the address into macro and word
    assign word = WORD_W'(32'(addr_i));
    if (BANKS > 1) begin : g_bank_select
      assign bank = BANK_W'(addr_i >> WORD_W);
    end else begin : g_one_bank
      assign bank = '0;
    end
    always_comb begin
      wdata_wide = '0;
      wdata_wide[WIDTH-1:0] = wdata_i;
    end

    // Steer the read data from the macro that was read
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) read_bank_q <= bank;
    end
    assign rdata_o = bank_rdata[read_bank_q][WIDTH-1:0];

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic enable;

      assign enable = en_i && bank == BANK_W'(b);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (WIDE) begin : g_wide
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (wdata_wide[c*BITS+:BITS]),
              .rd_out (bank_rdata[b][c*BITS+:BITS])
          );
        end else begin : g_narrow
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(word),
              .wd_in  (wdata_wide[c*BITS+:BITS]),
              .rd_out (bank_rdata[b][c*BITS+:BITS])
          );
        end
      end
    end
  end

  `QPH_ASSERT_NEVER(a_addr_range, clk_i, 1'b1, en_i && 32'(addr_i) >= DEPTH)

endmodule
