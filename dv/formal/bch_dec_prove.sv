// Proof harness of the codeword slots of qph_bch_dec

module bch_dec_prove
  import qph_pkg::*;
  import qph_bch_dec_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     hb_valid,
    input logic    [   L1_BITS-1:0] hb_bits,
    input logic                     hb_first,
    input cw_tag_t                  hb_tag,
    input logic    [BCH_SLOT_W-1:0] hb_slot,
    input logic                     hb_cut
);

  // Latency from the last input point to the first output point
  localparam int unsigned LATENCY_MAX = 700;
  localparam int unsigned AGE_W = 12;

  logic init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  // Feed codewords of exactly CW_POINTS points, at most one point every two cycles
  logic open_q, gap_q;
  bch_point_t point_q;
  logic       hb_last;

  assign hb_last = hb_valid && open_q && point_q == BCH_POINT_W'(CW_POINTS - 1);

  always @(posedge clk) begin
    if (init_q || !rst_n) begin
      open_q  <= 1'b0;
      point_q <= '0;
      gap_q   <= 1'b0;
    end else begin
      gap_q <= hb_valid || hb_cut;
      if (hb_cut) begin
        open_q <= 1'b0;
      end else if (hb_valid && (hb_first || open_q)) begin
        open_q  <= !hb_last;
        point_q <= hb_first ? BCH_POINT_W'(1) : point_q + 1'b1;
      end
    end
  end

  always @* begin
    if (init_q) assume (!rst_n);
    if (gap_q) assume (!hb_valid && !hb_cut);
    if (hb_valid) assume (!hb_cut);
    if (hb_first) assume (hb_valid && !open_q);
  end

  logic dec_valid, dec_first, dec_last, dec_fail, dec_cut;
  logic       [   L1_BITS-1:0] dec_bits;
  bch_count_t                  dec_count;
  cw_tag_t                     dec_tag;
  logic       [BCH_SLOT_W-1:0] dec_slot;

  qph_bch_dec dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .hb_valid_i (hb_valid),
      .hb_bits_i  (hb_bits),
      .hb_first_i (hb_first),
      .hb_last_i  (hb_last),
      .hb_tag_i   (hb_tag),
      .hb_slot_i  (hb_slot),
      .hb_cut_i   (hb_cut),
      .dec_valid_o(dec_valid),
      .dec_bits_o (dec_bits),
      .dec_first_o(dec_first),
      .dec_last_o (dec_last),
      .dec_fail_o (dec_fail),
      .dec_count_o(dec_count),
      .dec_tag_o  (dec_tag),
      .dec_slot_o (dec_slot),
      .dec_cut_o  (dec_cut)
  );

  // Mark the slots that hold a codeword waiting for output
  // A slot is taken at the last point of its codeword and freed as the
  // output of that codeword ends.
  logic [BCH_BUF_SLOTS-1:0] waiting_q;

  always @(posedge clk) begin
    if (init_q || !rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int slot = 0; slot < BCH_BUF_SLOTS; slot++) begin
        if (dut.accept_last && dut.write_slot_q == slot) waiting_q[slot] <= 1'b1;
        else if (dut.out_end && dut.read_slot_q == slot) waiting_q[slot] <= 1'b0;
      end
    end
  end

  // Age the two newest codewords, from 0 in the cycle after the last point
  // Last points are at least 2 * CW_POINTS cycles apart and a codeword leaves
  // at age OUT_END, so no older codeword is still in flight. The stage ages
  // follow the pipeline table of the decoder.
  localparam int unsigned BM_FIRST = 2;
  localparam int unsigned BM_DONE = BM_FIRST + 3 * BCH_T;
  localparam int unsigned SEARCH_FIRST = BM_DONE + 1;
  localparam int unsigned SEARCH_DONE = SEARCH_FIRST + CW_POINTS + 1;
  localparam int unsigned OUT_FIRST = SEARCH_DONE + 1;
  localparam int unsigned OUT_END = OUT_FIRST + CW_POINTS + 1;
  localparam int unsigned FIRST_OUT = OUT_FIRST + 3;

  typedef logic [AGE_W-1:0] age_t;

  logic new_valid_q, old_valid_q, new_out_q;
  age_t new_age_q, old_age_q;

  always @(posedge clk) begin
    if (init_q || !rst_n) begin
      new_valid_q <= 1'b0;
      old_valid_q <= 1'b0;
    end else if (hb_last) begin
      new_valid_q <= 1'b1;
      new_age_q   <= '0;
      new_out_q   <= 1'b0;
      old_valid_q <= new_valid_q && new_age_q < age_t'(OUT_END);
      old_age_q   <= new_age_q + 1'b1;
    end else begin
      if (new_valid_q && new_age_q != '1) new_age_q <= new_age_q + 1'b1;
      if (dec_first) new_out_q <= 1'b1;
      old_valid_q <= old_valid_q && old_age_q < age_t'(OUT_END);
      old_age_q   <= old_age_q + 1'b1;
    end
  end

  // Keep the port inputs of the cycle before, as the input register holds them
  logic valid_d, first_d, last_d, open_d;

  always @(posedge clk) begin
    valid_d <= !init_q && rst_n && hb_valid;
    open_d  <= !init_q && rst_n && open_q;
    if (hb_valid) begin
      first_d <= hb_first;
      last_d  <= hb_last;
    end
  end

  // Place every stage from the age of the codeword in it
  // These invariants make the properties provable by induction over a few
  // cycles. They are proved together with the properties.
  logic new_live, new_held, old_live;
  age_t new_age, old_age;

  assign new_live = new_valid_q && new_age_q <= age_t'(OUT_END);
  assign new_held = new_live && new_age_q != '0;
  assign old_live = old_valid_q && old_age_q <= age_t'(OUT_END);
  assign new_age  = new_age_q;
  assign old_age  = old_age_q;

  always @* begin
    if (!init_q && rst_n) begin
      assert (dut.in_valid_q == valid_d);
      if (valid_d) assert (dut.in_first_q == first_d && dut.in_last_q == last_d);
      assert (dut.open_q == open_d);
      if (open_q) assert (!new_valid_q || new_age_q >= age_t'(2 * point_q));
      if (old_live) assert (new_live && old_age_q >= new_age_q + age_t'(2 * CW_POINTS));
      assert (dut.u_syndrome.done_q == (new_live && new_age == age_t'(BM_FIRST - 1)));
      assert (dut.u_bm.busy_q == (new_live && new_age >= age_t'(BM_FIRST)
                                  && new_age < age_t'(BM_DONE)));
      if (dut.u_bm.busy_q) begin
        assert (age_t'(dut.u_bm.iter_q) * age_t'(3) + age_t'(dut.u_bm.phase_q)
                == new_age - age_t'(BM_FIRST));
      end
      assert (dut.u_bm.done_q == (new_live && new_age == age_t'(BM_DONE)));
      assert (dut.u_chien.busy_q == (new_live && new_age >= age_t'(SEARCH_FIRST)
                                     && new_age < age_t'(SEARCH_FIRST + CW_POINTS)));
      if (dut.u_chien.busy_q)
        assert (age_t'(dut.u_chien.group_q) == new_age - age_t'(SEARCH_FIRST));
      assert (dut.u_chien.sum_valid_q == (new_live && new_age > age_t'(SEARCH_FIRST)
                                          && new_age <= age_t'(SEARCH_FIRST + CW_POINTS)));
      assert (dut.u_chien.sum_last_q == (new_live && new_age == age_t'(SEARCH_FIRST + CW_POINTS)));
      assert (dut.u_chien.done_q == (new_live && new_age == age_t'(SEARCH_DONE)));
      assert (dut.out_busy_q == (new_live && new_age >= age_t'(OUT_FIRST)
                                 || old_live && old_age >= age_t'(OUT_FIRST)));
      if (new_live && new_age >= age_t'(OUT_FIRST)) begin
        assert (age_t'(dut.out_step_q) == new_age - age_t'(OUT_FIRST));
      end
      if (old_live && old_age >= age_t'(OUT_FIRST)) begin
        assert (age_t'(dut.out_step_q) == old_age - age_t'(OUT_FIRST));
      end
      assert (dut.held_q == 3'(new_held) + 3'(old_live));
      assert (dec_first == (new_valid_q && new_age_q == age_t'(FIRST_OUT)));
      if (new_valid_q) assert (new_out_q == (new_age_q > age_t'(FIRST_OUT)));
      assert (waiting_q == (dut.held_q == 2'd0 ? 3'b000 :
              dut.held_q == 2'd1 ? 3'b001 << dut.read_slot_q :
              (3'b001 << dut.read_slot_q) | (3'b001 << dut.slot_next(
          dut.read_slot_q
      ))));
      assert (dut.read_slot_q != 2'd3 && dut.write_slot_q != 2'd3);
      assert (dut.write_slot_q == (dut.held_q == 2'd0 ? dut.read_slot_q :
              dut.held_q == 2'd1 ? dut.slot_next(
          dut.read_slot_q
      ) : dut.slot_next(
          dut.slot_next(dut.read_slot_q)
      )));
    end
  end

  // Properties
  always @* begin
    if (!init_q && rst_n) begin
      // no slot written while its codeword waits, and output only from a
      // waiting slot
      if (dut.accept) assert (!waiting_q[dut.write_slot_q]);
      if (dut.out_busy_q) assert (waiting_q[dut.read_slot_q]);

      // every codeword starts to leave within the latency budget
      assert (!(new_valid_q && !new_out_q && new_age_q >= age_t'(LATENCY_MAX)));

      // a codeword taken and one left open by a cut
      cover (dut.accept_first);
      cover (dut.in_cut_q && dut.open_q);
    end
  end

endmodule
