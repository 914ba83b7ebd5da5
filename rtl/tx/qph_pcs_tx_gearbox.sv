// PCS transmit scrambler and gearbox

`include "qph_assert.svh"

module qph_pcs_tx_gearbox
  import qph_pkg::*;
#(
    localparam int unsigned POINT_BITS = L1_BITS + L2_BITS
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    block_valid_i,
    output logic                    block_ready_o,
    input  blk65_t                  block_i,
    output logic   [POINT_BITS-1:0] pay_bits_o,
    input  logic                    pay_take_i,
    input  logic                    pay_take7_i,
    input  logic                    pay_blk_first_i
);

  localparam int unsigned BLOCK_BITS = $bits(blk65_t);
  localparam int unsigned LOAD_LEVEL = 2 * POINT_BITS;
  localparam int unsigned BUF_W = LOAD_LEVEL - 1 + BLOCK_BITS;
  localparam int unsigned COUNT_W = $clog2(BUF_W + 1);

  typedef logic [BSCR_LFSR_LEN-1:0] scr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Register r[0..LEN-1] with the seed's most significant bit in r[0]
  function automatic scr_t scr_seed();
    scr_t state;
    for (int i = 0; i < BSCR_LFSR_LEN; i++) begin
      state[i] = BSCR_LFSR_SEED[BSCR_LFSR_LEN-1-i];
    end
    return state;
  endfunction

  function automatic scr_t scr_step(scr_t state);
    return {state[BSCR_LFSR_LEN-2:0], state[BSCR_LFSR_TAP-1] ^ state[BSCR_LFSR_LEN-1]};
  endfunction

  function automatic scr_t scr_advance(scr_t state, int unsigned steps);
    scr_t next;
    next = state;
    for (int unsigned i = 0; i < steps; i++) begin
      next = scr_step(next);
    end
    return next;
  endfunction

  function automatic logic [POINT_BITS-1:0] scr_bits(scr_t state);
    logic [POINT_BITS-1:0] bits;
    scr_t next;
    next = state;
    for (int i = 0; i < POINT_BITS; i++) begin
      bits[i] = next[0];
      next = scr_step(next);
    end
    return bits;
  endfunction

  localparam scr_t SEED_STATE = scr_seed();
  localparam logic [POINT_BITS-1:0] SEED_BITS = scr_bits(SEED_STATE);
  localparam scr_t SEED_AFTER_SHORT = scr_advance(SEED_STATE, L2_BITS);
  localparam scr_t SEED_AFTER_LONG = scr_advance(SEED_STATE, POINT_BITS);

  logic   [     BUF_W-1:0] buf_q;
  logic   [     BUF_W-1:0] shifted;
  count_t                  count_q;
  count_t                  take_count;
  count_t                  left;
  logic                    load;
  scr_t                    scr_q;
  scr_t                    scr_short;
  scr_t                    scr_long;
  logic   [POINT_BITS-1:0] key;
  logic                    filled_q;

  // Show the next bits, with the restarted sequence on the first point
  assign key = pay_blk_first_i ? SEED_BITS : scr_bits(scr_q);
  assign pay_bits_o = buf_q[POINT_BITS-1:0] ^ key;

  assign scr_short = pay_blk_first_i ? SEED_AFTER_SHORT : scr_advance(scr_q, L2_BITS);
  assign scr_long = pay_blk_first_i ? SEED_AFTER_LONG : scr_advance(scr_q, POINT_BITS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scr_q <= SEED_STATE;
    end else if (pay_take_i) begin
      scr_q <= pay_take7_i ? scr_long : scr_short;
    end
  end

  // Shift out the taken bits and append a block behind the rest
  always_comb begin
    if (!pay_take_i) begin
      take_count = '0;
      shifted = buf_q;
    end else if (pay_take7_i) begin
      take_count = count_t'(POINT_BITS);
      shifted = buf_q >> POINT_BITS;
    end else begin
      take_count = count_t'(L2_BITS);
      shifted = buf_q >> L2_BITS;
    end
  end

  assign left = count_q - take_count;
  assign block_ready_o = count_q < count_t'(LOAD_LEVEL);
  assign load = block_valid_i && block_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q    <= '0;
      count_q  <= '0;
      filled_q <= 1'b0;
    end else begin
      buf_q   <= load ? shifted | (BUF_W'(block_i) << left) : shifted;
      count_q <= load ? left + count_t'(BLOCK_BITS) : left;
      if (count_q >= count_t'(POINT_BITS)) begin
        filled_q <= 1'b1;
      end
    end
  end

  // Pull protocol and a gearbox that never runs dry
  `QPH_ASSERT(a_take_spacing, clk_i, rst_ni, pay_take_i |=> !pay_take_i)
  `QPH_ASSERT(a_flags_on_take, clk_i, rst_ni, pay_blk_first_i || pay_take7_i |-> pay_take_i)
  `QPH_ASSERT(a_take_filled, clk_i, rst_ni, pay_take_i |-> count_q >= count_t'(POINT_BITS))
  `QPH_ASSERT(a_never_empty, clk_i, rst_ni, filled_q |-> count_q >= count_t'(POINT_BITS))
  `QPH_ASSERT(a_count_range, clk_i, rst_ni, count_q <= count_t'(BUF_W))
  `QPH_ASSERT_KNOWN(a_bits_known, clk_i, rst_ni, pay_take_i ? pay_bits_o : '0)

endmodule
