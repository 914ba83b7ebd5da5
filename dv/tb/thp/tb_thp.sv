// THP unit testbench

module tb_thp;
  import qph_pkg::*;

  import "DPI-C" function void thp_ref_reset();
  import "DPI-C" function void thp_ref_set_next_tap(
    input int index,
    input int value
  );
  import "DPI-C" function int thp_ref_active_tap(input int index);
  import "DPI-C" function int thp_ref_step(
    input  int sym,
    input  int blk_first,
    input  int sb_first,
    input  int tap_switch,
    input  int scale,
    output int x
  );

  localparam int TAP_MAX = (1 << (THP_TAP_W - 1)) - 1;
  localparam int TAP_MIN = -(1 << (THP_TAP_W - 1));
  localparam int TAP_ONE = 1 << THP_TAP_F;

  typedef struct {
    longint    due;
    dac_word_t dac;
    tx_req_t   req;
  } expect_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        sym_valid;
  pam_sym_t    sym;
  tx_req_t     sym_req;
  thp_set_t    taps_next;
  scale_t      scale;
  logic        dac_valid;
  dac_word_t   dac;
  tx_req_t     dac_req;
  thp_set_t    taps_active;

  // Case settings
  int unsigned seed;
  int          blocks;
  int          cw_per_sb;
  int          sb_per_blk;
  int          gap_min;
  int          gap_max;
  int          switch_pct;
  int          reset_at;
  int          reset_len;
  int          min_saturated;
  string       tap_mode;
  string       scale_mode;

  // Run state
  expect_t     expect_q         [$];
  longint      cycle;
  longint      max_cycles;
  int          errors;
  int          driven;
  int          checked;
  int          saturated;
  int          switches;
  int          resets;
  bit          reset_pending;
  bit          release_pending;
  bit          flag_whole_block;

  always #5 clk = ~clk;

  qph_thp u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .sym_valid_i  (sym_valid),
      .sym_i        (sym),
      .sym_req_i    (sym_req),
      .taps_next_i  (taps_next),
      .scale_i      (scale),
      .dac_valid_o  (dac_valid),
      .dac_o        (dac),
      .dac_req_o    (dac_req),
      .taps_active_o(taps_active)
  );

  // Report a mismatch and stop after a few
  function automatic void fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors >= 10) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  // Compare the outputs of the last clock edge
  function automatic void check_outputs();
    expect_t item;
    if (!rst_n) begin
      if (dac_valid) fail("dac_valid_o asserted in reset");
      return;
    end
    for (int i = 0; i < NUM_TAPS; i++) begin
      if (int'(taps_active[i]) != thp_ref_active_tap(i)) begin
        fail($sformatf("taps_active_o tap %0d differs from the reference", i + 1));
        break;
      end
    end
    if (expect_q.size() > 0 && expect_q[0].due < cycle) begin
      fail($sformatf("missing output due at cycle %0d", expect_q[0].due));
      void'(expect_q.pop_front());
    end
    if (dac_valid) begin
      if (expect_q.size() == 0 || expect_q[0].due != cycle) begin
        fail("unexpected dac_valid_o");
      end else begin
        item = expect_q.pop_front();
        if (dac !== item.dac) begin
          fail($sformatf(
               "dac_o %0d, expected %0d (sb %0d cw %0d sym %0d)",
               dac,
               item.dac,
               item.req.sb_index,
               item.req.cw,
               item.req.cw_sym
               ));
        end
        if (dac_req !== item.req) fail("dac_req_o differs from the request");
        checked++;
      end
    end
  endfunction

  // Advance to the next falling edge, check, and leave the inputs to the caller
  task automatic tick();
    @(negedge clk);
    cycle++;
    check_outputs();
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  endtask

  function automatic thp_tap_t clamp_tap(int value);
    if (value > TAP_MAX) return thp_tap_t'(TAP_MAX);
    if (value < TAP_MIN) return thp_tap_t'(TAP_MIN);
    return thp_tap_t'(value);
  endfunction

  function automatic int rand_between(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Draw a tap set in the style of the case
  function automatic thp_set_t new_tap_set();
    thp_set_t taps;
    string mode;
    int budget;
    int pick;
    mode = tap_mode;
    if (mode == "mixed") begin
      pick = $urandom_range(2);
      mode = pick == 0 ? "real" : pick == 1 ? "full" : "extreme";
    end
    case (mode)
      "real": begin
        // b1 near 1.5 and the sum near 2, decaying tail
        taps[0] = clamp_tap(TAP_ONE * 3 / 2 + rand_between(-256, 256));
        budget  = TAP_ONE / 2 + rand_between(-192, 192);
        for (int i = 1; i < NUM_TAPS; i++) begin
          taps[i] = clamp_tap(budget / (1 << i) + rand_between(-48, 48));
        end
      end
      "extreme": begin
        for (int i = 0; i < NUM_TAPS; i++) begin
          taps[i] = $urandom_range(1) ? thp_tap_t'(TAP_MAX) : thp_tap_t'(TAP_MIN);
        end
      end
      default: begin
        for (int i = 0; i < NUM_TAPS; i++) begin
          taps[i] = thp_tap_t'($urandom);
        end
      end
    endcase
    return taps;
  endfunction

  function automatic scale_t new_scale();
    case (scale_mode)
      "unit":  return DATA_SCALE_UNIT;
      "sat":   return scale_t'(rand_between(320, (1 << SCALE_W) - 1));
      default: return scale_t'($urandom);
    endcase
  endfunction

  function automatic void send_next_taps(thp_set_t taps);
    taps_next = taps;
    for (int i = 0; i < NUM_TAPS; i++) begin
      thp_ref_set_next_tap(i, int'(taps[i]));
    end
  endfunction

  // Idle cycle with junk on the data inputs
  task automatic idle_cycle();
    tick();
    sym_valid = 1'b0;
    sym = pam_sym_t'($urandom);
    sym_req = tx_req_t'($urandom);
  endtask

  task automatic do_reset();
    tick();
    rst_n = 1'b0;
    sym_valid = 1'b0;
    driven -= expect_q.size();
    expect_q.delete();
    thp_ref_reset();
    send_next_taps(taps_next);
    resets++;
    $display("cycle %0d: reset for %0d cycles", cycle, reset_len);
    for (int i = 1; i < reset_len; i++) begin
      tick();
    end
    release_pending = 1'b1;
  endtask

  // Drive one data symbol and queue its reference output
  task automatic drive_symbol(tx_req_t req);
    int x;
    int word;
    pam_sym_t value;
    if (release_pending) begin
      @(negedge clk);
      cycle++;
      rst_n = 1'b1;
      release_pending = 1'b0;
    end else begin
      tick();
    end
    value = pam_sym_t'(2 * rand_between(0, 15) - 15);
    sym_valid = 1'b1;
    sym = value;
    sym_req = req;
    word = thp_ref_step(int'(value), int'(req.blk_first), int'(req.sb_first), int'(req.tap_switch),
                        int'(scale), x);
    if (((x * int'(scale) + (1 << (SCALE_F - 1))) >>> SCALE_F) != word) saturated++;
    expect_q.push_back('{due: cycle + THP_LAT, dac: dac_word_t'(word), req: req});
    driven++;
  endtask

  // One data sub-block after its gap; returns 1 when a reset cut it short
  task automatic run_sub_block(int sb, bit tap_switch, bit after_reset, output bit cut);
    tx_req_t req;
    int gap;
    int sb_len;
    cut = 1'b0;
    sb_len = cw_per_sb * CW_SYMS;
    gap = after_reset ? 0 : rand_between(gap_min, gap_max);
    for (int i = 0; i < gap; i++) begin
      idle_cycle();
      if (i == THP_LAT + 1 && scale_mode != "unit" && $urandom_range(1)) begin
        scale = new_scale();
      end
    end
    for (int s = 0; s < sb_len; s++) begin
      if (reset_pending && s > 0 && cycle >= reset_at) begin
        reset_pending = 1'b0;
        do_reset();
        cut = 1'b1;
        return;
      end
      req = '0;
      req.blk_first = sb == 0 && s == 0;
      req.sb_first = s == 0;
      req.cw_first = s % CW_SYMS == 0;
      req.tap_switch = tap_switch && (flag_whole_block || (sb == 0 && s == 0));
      req.sb_index = 5'(sb);
      req.cw = 3'(s / CW_SYMS);
      req.cw_sym = 10'(s % CW_SYMS);
      drive_symbol(req);
    end
  endtask

  initial begin
    bit cut;
    bit after_reset;
    bit tap_switch;
    bit next_switch;
    int blk;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 4;
    if (!$value$plusargs("cw_per_sb=%d", cw_per_sb)) cw_per_sb = 1;
    if (!$value$plusargs("sb_per_blk=%d", sb_per_blk)) sb_per_blk = NUM_SUBBLOCKS;
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = SMALL_LEN;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = SMALL_LEN;
    if (!$value$plusargs("switch_pct=%d", switch_pct)) switch_pct = 50;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_len=%d", reset_len)) reset_len = 3;
    if (!$value$plusargs("min_saturated=%d", min_saturated)) min_saturated = 0;
    if (!$value$plusargs("taps=%s", tap_mode)) tap_mode = "real";
    if (!$value$plusargs("scale=%s", scale_mode)) scale_mode = "unit";
    void'($urandom(seed));

    max_cycles = longint'(blocks + 1) * sb_per_blk * (cw_per_sb * CW_SYMS + gap_max + 1) + 1000;
    $display("tb_thp: seed %0d, %0d blocks of %0d sub-blocks of %0d codewords, taps %s, scale %s",
             seed, blocks, sb_per_blk, cw_per_sb, tap_mode, scale_mode);

    cycle = 0;
    errors = 0;
    driven = 0;
    checked = 0;
    saturated = 0;
    switches = 0;
    resets = 0;
    reset_pending = reset_at > 0;
    release_pending = 1'b0;
    sym_valid = 1'b0;
    sym = '0;
    sym_req = '0;
    scale = new_scale();
    thp_ref_reset();
    send_next_taps(new_tap_set());

    // Leave reset
    repeat (4) tick();
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;

    after_reset = 1'b0;
    next_switch = 1'b1;
    blk = 0;
    while (blk < blocks) begin
      tap_switch = next_switch;
      if (tap_switch) switches++;
      // Flag the switch on the first symbol only, as the framer does, or on the whole block
      flag_whole_block = $urandom_range(1) == 1;
      cut = 1'b0;
      for (int sb = 0; sb < sb_per_blk && !cut; sb++) begin
        // Move taps_next freely where no load can happen
        if (!(tap_switch && sb == 0) && $urandom_range(3) == 0) begin
          send_next_taps(new_tap_set());
        end
        run_sub_block(sb, tap_switch, after_reset, cut);
        after_reset = 1'b0;
      end

      // Restart in the first cycle after a reset, and load the next set ahead of its block
      after_reset = cut;
      next_switch = int'($urandom_range(99)) < (cut ? 50 : switch_pct);
      if (next_switch) send_next_taps(new_tap_set());
      blk++;
      $display("cycle %0d: block %0d done, %0d symbols checked, %0d saturated, %0d switches",
               cycle, blk, checked, saturated, switches);
    end

    // Drain the pipeline
    repeat (THP_LAT + 2) idle_cycle();

    if (expect_q.size() != 0) fail($sformatf("%0d outputs never appeared", expect_q.size()));
    if (checked != driven) fail($sformatf("checked %0d of %0d symbols", checked, driven));
    if (checked == 0) fail("no symbol checked");
    if (saturated < min_saturated) begin
      fail($sformatf("only %0d saturated words, the case needs %0d", saturated, min_saturated));
    end
    if (reset_at > 0 && resets == 0) fail("the reset point was never reached");

    $display("tb_thp: %0d symbols checked, %0d saturated, %0d tap switches, %0d resets", checked,
             saturated, switches, resets);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
