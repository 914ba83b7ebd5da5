// Equalizer unit testbench

module tb_eq;
  import qph_pkg::*;
  import qph_eq_pkg::*;

  import "DPI-C" function void eq_ref_reset();
  import "DPI-C" function void eq_ref_push(input int sample);
  import "DPI-C" function int eq_ref_output(
    input int slot,
    input int ffe[NUM_TAPS],
    input int delay,
    input int fb[NUM_TAPS],
    input int valid,
    input int kind,
    input int sym,
    input int small_index,
    input int pilot_amp,
    input int hdr_amp
  );
  import "DPI-C" function int eq_ref_errors();
  import "DPI-C" function int eq_ref_selftest();

  localparam int unsigned CW_PER_SB = 1;
  localparam int BLK_LEN = block_len(CW_PER_SB);
  localparam int SB_LEN = SMALL_LEN + CW_PER_SB * CW_SYMS;
  localparam int TIMEOUT = BLK_LEN + GUARD_LEN;
  // A coefficient decision is taken when its sample has been in the unit this long
  localparam int DECIDE_AGE = NUM_TAPS - 1;
  localparam int RING = 64;
  localparam int MAX_SETS = 256;

  // Clock, reset and watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint clock_count = 0;
  longint max_cycles = 2_000_000;

  always #5 clk = ~clk;

  // Give the asynchronous reset an edge at the start
  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > max_cycles) begin
      $display("watchdog: %0d cycles without finishing", clock_count);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // Device under test
  logic smp_valid;
  adc_word_t smp;
  rx_tag_t smp_tag;
  logic cfg_valid;
  eq_cfg_t cfg;
  logic psw_next;
  set_num_t psw_set;
  amp_t pilot_amp;
  amp_t hdr_amp;
  logic eq_valid;
  ffe_out_t eq_out;
  rx_tag_t eq_tag;
  commit_seq_t active_seq;
  logic armed;

  qph_eq #(
      .CW_PER_SB(CW_PER_SB)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .smp_valid_i        (smp_valid),
      .smp_i              (smp),
      .smp_tag_i          (smp_tag),
      .cfg_valid_i        (cfg_valid),
      .cfg_i              (cfg),
      .psw_next_i         (psw_next),
      .psw_set_i          (psw_set),
      .pilot_amp_i        (pilot_amp),
      .hdr_amp_i          (hdr_amp),
      .eq_valid_o         (eq_valid),
      .eq_o               (eq_out),
      .eq_tag_o           (eq_tag),
      .active_commit_seq_o(active_seq),
      .armed_o            (armed),
      .mode_i             (EQ_MODE_FIXED),
      .train_restart_i    (1'b0),
      .lag_i              ('0),
      .adapt_cfg_i        (qph_eq_pkg::ADAPT_CFG_RESET),
      .report_o           (),
      .est_valid_o        (),
      .est_main_lag_o     (),
      .status_o           ()
  );

  // Coefficient sets, set 0 being the all-zero set after reset
  int set_ffe[MAX_SETS][NUM_TAPS];
  int set_fb[MAX_SETS][NUM_TAPS];
  int set_delay[MAX_SETS];
  int set_partner[MAX_SETS];
  bit set_now[MAX_SETS];
  int set_seq[MAX_SETS];
  int num_sets = 1;
  string tap_mode = "mild";

  // Expected coefficient state
  int model_active;
  bit model_armed;
  int model_armed_id;
  bit model_timing;
  int model_since;
  int applies;

  // Slots in flight
  bit rec_valid[RING];
  rx_tag_t rec_tag[RING];
  int rec_set[RING];
  int cyc;
  bit release_next;

  // Stimulus of the current cycle
  bit drv_valid;
  int drv_smp;
  rx_tag_t drv_tag;
  bit drv_cfg_valid;
  int drv_cfg_set;
  bit drv_psw_next;
  int drv_psw_set;
  bit tags_on;
  bit gaps;
  int blk_pos;

  int errors = 0;
  longint checked = 0;
  longint checked_small = 0;
  longint header_neg = 0;
  longint header_pos = 0;
  longint saturated = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cyc, msg);
    end
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

  // Uniform, with each end of the range drawn one time in eight
  function automatic int rand_edge(int lo, int hi);
    int pick;
    pick = rand_range(0, 7);
    if (pick == 0) return lo;
    if (pick == 1) return hi;
    return rand_range(lo, hi);
  endfunction

  // Tag of a position in the block
  function automatic rx_tag_t tag_at(int pos);
    rx_tag_t t;
    int sb;
    int off;
    t = '0;
    sb = pos / SB_LEN;
    off = pos % SB_LEN;
    t.blk_start = pos == 0;
    t.sb_index = 5'(sb);
    if (off < SMALL_LEN) begin
      if (sb == 0) begin
        t.kind = SB_S1;
      end else if (sb % 2 == 1) begin
        t.kind = SB_PHS;
        t.small_index = 4'((sb - 1) / 2);
      end else begin
        t.kind = SB_S2;
        t.small_index = 4'((sb - 2) / 2);
      end
      t.sym = 13'(off);
    end else begin
      t.kind = SB_DATA;
      t.sym = 13'(off - SMALL_LEN);
      t.cw = 3'((off - SMALL_LEN) / CW_SYMS);
      t.cw_sym = 10'((off - SMALL_LEN) % CW_SYMS);
    end
    return t;
  endfunction

  function automatic int ffe_tap(bit mild, bit main);
    if (mild) begin
      return main ? rand_range(256, 1024) : rand_range(-128, 127);
    end
    return rand_edge(-32768, 32767);
  endfunction

  function automatic int fb_tap(bit mild);
    if (mild) begin
      return rand_range(-512, 511);
    end
    return rand_edge(-8192, 8191);
  endfunction

  function automatic int adc_word();
    return rand_edge(-256, 255);
  endfunction

  // Make a new set with a fresh sequence number
  function automatic int new_set(bit now, int partner, int delay, bit mild);
    int id;
    id = num_sets++;
    set_now[id] = now;
    set_partner[id] = partner;
    set_delay[id] = delay;
    set_seq[id] = (set_seq[id-1] + rand_range(1, 255)) % 256;
    for (int i = 0; i < NUM_TAPS; i++) begin
      set_ffe[id][i] = ffe_tap(mild, i == delay);
      set_fb[id][i]  = fb_tap(mild);
    end
    return id;
  endfunction

  function automatic eq_cfg_t pack_cfg(int id);
    eq_cfg_t c;
    c.commit_seq  = commit_seq_t'(set_seq[id]);
    c.apply_now   = set_now[id];
    c.partner_set = set_num_t'(set_partner[id]);
    c.main_delay  = main_delay_t'(set_delay[id]);
    for (int i = 0; i < NUM_TAPS; i++) begin
      c.ffe_taps[i] = ffe_tap_t'(set_ffe[id][i]);
      c.fb_taps[i]  = thp_tap_t'(set_fb[id][i]);
    end
    return c;
  endfunction

  function automatic void model_reset();
    model_active = 0;
    model_armed = 0;
    model_armed_id = 0;
    model_timing = 0;
    model_since = 0;
    cyc = 0;
    for (int r = 0; r < RING; r++) begin
      rec_valid[r] = 0;
      rec_set[r]   = 0;
    end
    eq_ref_reset();
  endfunction

  // Compare the outputs of this cycle with the reference
  function automatic void check_outputs();
    int s;
    int r;
    int expected;
    int id;
    s = cyc - int'(EQ_LAT);
    if (active_seq !== commit_seq_t'(set_seq[model_active])) begin
      fail($sformatf("active_commit_seq_o %0d, expected %0d", active_seq, set_seq[model_active]));
    end
    if (armed !== model_armed) begin
      fail($sformatf("armed_o %0b, expected %0b", armed, model_armed));
    end
    if (s < 0) begin
      if (eq_valid !== 1'b0) fail("output valid before any sample");
      return;
    end
    r = s % RING;
    id = rec_set[r];
    expected = eq_ref_output(
        s,
        set_ffe[id],
        set_delay[id],
        set_fb[id],
        int'(rec_valid[r]),
        int'(rec_tag[r].kind),
        int'(rec_tag[r].sym),
        int'(rec_tag[r].small_index),
        int'(pilot_amp),
        int'(hdr_amp)
    );
    if (eq_valid !== rec_valid[r]) begin
      fail($sformatf("eq_valid_o %0b for slot %0d, expected %0b", eq_valid, s, rec_valid[r]));
      return;
    end
    if (!rec_valid[r]) return;
    checked++;
    if (eq_tag !== rec_tag[r]) begin
      fail($sformatf("slot %0d tag %h, expected %h", s, eq_tag, rec_tag[r]));
    end
    if (eq_out !== ffe_out_t'(expected)) begin
      fail($sformatf(
           "slot %0d set %0d kind %0d sym %0d: eq_o %0d, expected %0d",
           s,
           id,
           rec_tag[r].kind,
           rec_tag[r].sym,
           eq_out,
           expected
           ));
    end
    if (expected == 8191 || expected == -8192) saturated++;
    if (rec_tag[r].kind != SB_DATA) begin
      checked_small++;
      if (rec_tag[r].kind == SB_PHS && rec_tag[r].sym >= 13'(GUARD_LEN)
          && rec_tag[r].sym < 13'(GUARD_LEN + PILOT_LEN)) begin
        if (expected < 0) header_neg++;
        else header_pos++;
      end
    end
  endfunction

  // Coefficient decision for the slot that reaches the decision point this cycle
  function automatic void model_step();
    int a;
    bit at_start;
    bit apply;
    a = cyc - DECIDE_AGE;
    at_start = a >= 0 && rec_valid[a%RING] && rec_tag[a%RING].blk_start;
    apply = 0;
    if (model_armed) begin
      if (at_start) begin
        apply = set_now[model_armed_id]
            || (drv_psw_next && drv_psw_set == set_partner[model_armed_id]);
      end else begin
        apply = set_now[model_armed_id] && !model_timing;
      end
    end
    if (at_start) begin
      model_timing = 1;
      model_since  = 0;
    end else if (model_timing) begin
      if (model_since == TIMEOUT - 1) model_timing = 0;
      model_since++;
    end
    if (apply) begin
      $display("cycle %0d: set %0d goes live at slot %0d%s", cyc, model_armed_id, a,
               at_start ? " (block start)" : "");
      model_active = model_armed_id;
      model_armed  = 0;
      applies++;
    end
    if (drv_cfg_valid) begin
      model_armed = 1;
      model_armed_id = drv_cfg_set;
    end
    if (a >= 0) rec_set[a%RING] = model_active;
  endfunction

  function automatic void drive();
    int r;
    r = cyc % RING;
    smp_valid = drv_valid;
    smp = adc_word_t'(drv_smp);
    smp_tag = drv_tag;
    cfg_valid = drv_cfg_valid;
    cfg = drv_cfg_valid ? pack_cfg(drv_cfg_set) : 'x;
    psw_next = drv_psw_next;
    psw_set = set_num_t'(drv_psw_set);
    rec_valid[r] = drv_valid;
    rec_tag[r] = drv_tag;
    eq_ref_push(drv_valid ? drv_smp : 0);
  endfunction

  task automatic tick();
    @(negedge clk);
    if (release_next) begin
      rst_n = 1'b1;
      release_next = 0;
    end
    check_outputs();
    model_step();
    drive();
    cyc++;
    drv_cfg_valid = 0;
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    smp_valid = 1'b0;
    cfg_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    model_reset();
    release_next = 1;
  endtask

  // Stream samples; with tags off the tag is all zero and cycles may go without a sample
  task automatic stream(int n);
    repeat (n) begin
      drv_valid = !(gaps && !tags_on && $urandom_range(0, 31) == 0);
      drv_smp   = adc_word();
      if (tags_on) begin
        drv_tag = tag_at(blk_pos);
        blk_pos = (blk_pos + 1) % BLK_LEN;
      end else begin
        drv_tag = '0;
      end
      tick();
    end
  endtask

  task automatic stream_to(int pos);
    do stream(1); while (blk_pos != pos);
  endtask

  function automatic void commit(int id);
    drv_cfg_valid = 1;
    drv_cfg_set   = id;
  endfunction

  function automatic void expect_active(int id, bit still_armed, string what);
    if (model_active != id || model_armed != still_armed) begin
      fail($sformatf(
           "%s: set %0d live (armed %0b), expected set %0d (armed %0b)",
           what,
           model_active,
           model_armed,
           id,
           still_armed
           ));
    end else begin
      $display("cycle %0d: %s, set %0d live, armed %0b", cyc, what, id, still_armed);
    end
  endfunction

  function automatic void set_psw(bit next, int set_num);
    drv_psw_next = next;
    drv_psw_set  = set_num;
  endfunction

  // Tests
  task automatic test_ffe_delays();
    int id;
    gaps = 1;
    for (int k = 0; k < 32; k++) begin
      id = new_set(1, 0, k % NUM_TAPS, k % 2 == 1);
      commit(id);
      stream(300);
      expect_active(id, 0, $sformatf("delay %0d", k % NUM_TAPS));
    end
  endtask

  task automatic test_feedback(int blocks, bit mild);
    int id;
    id = new_set(1, 0, 7, mild);
    commit(id);
    stream(100);
    tags_on = 1;
    blk_pos = 0;
    for (int b = 0; b < blocks; b++) begin
      stream(BLK_LEN / 2);
      id = new_set(1, 0, (3 * b + 5) % NUM_TAPS, mild);
      commit(id);
      stream_to(BLK_LEN / 2 + 100);
      if (b > 0) expect_active(id - 1, 1, $sformatf("block %0d", b));
      $display("cycle %0d: block %0d, %0d outputs checked, %0d in small sub-blocks", cyc, b,
               checked, checked_small);
      stream_to(0);
    end
    stream(200);
  endtask

  task automatic test_arming();
    int set_a;
    int set_b;
    int set_c;
    int set_d;
    int set_e;
    int set_f;
    int set_g;
    int set_h;
    int set_i;
    set_a = new_set(1, 0, 6, 1);
    commit(set_a);
    stream(100);
    expect_active(set_a, 0, "untimed apply_now");
    tags_on = 1;
    blk_pos = 0;
    set_psw(0, 0);

    // Block 0: arm set B for partner set 5
    stream_to(BLK_LEN / 2);
    set_b = new_set(0, 5, 9, 1);
    commit(set_b);
    stream_to(0);
    stream_to(BLK_LEN / 2);
    expect_active(set_a, 1, "block 1, nothing announced");

    // Block 1: the partner announces another set
    set_psw(1, 3);
    stream_to(0);
    stream_to(BLK_LEN / 2);
    expect_active(set_a, 1, "block 2, set 3 announced");

    // Block 2: the partner names the next block for set 5
    set_psw(1, 5);
    stream_to(0);
    stream_to(BLK_LEN / 2);
    expect_active(set_b, 0, "block 3, set 5 announced");

    // Blocks 3 to 5: set C for partner set 7 is never announced
    set_psw(0, 0);
    set_c = new_set(0, 7, 4, 1);
    commit(set_c);
    stream_to(0);
    stream_to(BLK_LEN / 2);
    set_psw(1, 6);
    stream_to(0);
    stream_to(BLK_LEN / 2);
    set_psw(1, 2);
    stream_to(0);
    stream_to(BLK_LEN / 2);
    expect_active(set_b, 1, "block 5, set 7 never announced");

    // Block 5: apply_now replaces set C and applies at the next block start
    set_d = new_set(1, 7, 12, 1);
    commit(set_d);
    stream_to(BLK_LEN / 2 + 1000);
    expect_active(set_b, 1, "block 5, apply_now pending");
    stream_to(0);
    stream_to(BLK_LEN / 2);
    expect_active(set_d, 0, "block 6, apply_now");

    // Block 6: the announcement is already up when set E is committed
    set_psw(1, 9);
    stream_to(BLK_LEN / 2 + 500);
    set_e = new_set(0, 9, 2, 1);
    commit(set_e);
    stream_to(0);
    stream_to(BLK_LEN / 2);
    expect_active(set_e, 0, "block 7, set 9 announced before the commit");

    // Block 7: a later commit for the same partner set replaces an armed one
    set_psw(1, 4);
    set_f = new_set(0, 4, 0, 1);
    commit(set_f);
    stream_to(BLK_LEN - 40);
    set_g = new_set(0, 4, 15, 1);
    commit(set_g);
    stream_to(BLK_LEN / 2);
    expect_active(set_g, 0, "block 8, latest commit wins");

    // Block 8: a commit just in time for the block start
    set_psw(0, 0);
    stream_to(DECIDE_AGE - 1);
    set_h = new_set(1, 0, 3, 1);
    commit(set_h);
    stream_to(BLK_LEN / 2);
    expect_active(set_h, 0, "block 9, commit one cycle before the decision");

    // Block 9: a commit one cycle too late waits for the following block
    stream_to(DECIDE_AGE);
    set_i = new_set(1, 0, 11, 1);
    commit(set_i);
    stream_to(BLK_LEN / 2);
    expect_active(set_h, 1, "block 10, commit in the decision cycle");
    stream_to(0);
    stream_to(BLK_LEN / 2);
    expect_active(set_i, 0, "block 11");
    stream_to(0);
    stream(200);
  endtask

  task automatic test_timing_loss();
    int set_a;
    int set_b;
    int set_c;
    int set_d;
    int set_e;
    set_a = new_set(1, 0, 8, 1);
    commit(set_a);
    stream(100);
    tags_on = 1;
    blk_pos = 0;
    stream_to(BLK_LEN / 2);
    set_b = new_set(1, 0, 1, 1);
    commit(set_b);
    stream_to(0);
    stream_to(BLK_LEN / 2);
    expect_active(set_b, 0, "block 1");

    // Lose the tags in mid-block
    tags_on = 0;
    stream(100);
    set_c = new_set(1, 0, 13, 1);
    commit(set_c);
    stream(1000);
    expect_active(set_b, 1, "tags lost, block timing still held");
    stream(TIMEOUT - BLK_LEN / 2);
    expect_active(set_c, 0, "block timing timed out");
    set_d = new_set(1, 0, 10, 1);
    commit(set_d);
    stream(300);
    expect_active(set_d, 0, "untimed apply_now");

    // Find the blocks again
    tags_on = 1;
    blk_pos = 0;
    stream_to(BLK_LEN / 2);
    set_e = new_set(1, 0, 14, 1);
    commit(set_e);
    stream(1000);
    expect_active(set_d, 1, "timing found again");
    stream_to(BLK_LEN / 2);
    expect_active(set_e, 0, "next block start");
    stream(200);
  endtask

  task automatic test_reset();
    int set_a;
    int set_b;
    int set_c;
    int set_d;
    set_a = new_set(1, 0, 5, 1);
    commit(set_a);
    stream(100);
    tags_on = 1;
    blk_pos = 0;
    stream_to(BLK_LEN / 2);
    set_b = new_set(1, 0, 9, 1);
    commit(set_b);
    stream_to(SB_LEN + 60);
    expect_active(set_b, 0, "before reset");

    // Reset inside PHS0 with outputs in flight, then resend the word at once
    reset_dut(4);
    $display("reset released, sample and commit in the first cycle");
    set_c = new_set(1, 0, 12, 1);
    commit(set_c);
    tags_on = 0;
    stream(1);
    expect_active(0, 1, "first cycle after reset");
    stream(500);
    expect_active(set_c, 0, "after reset");
    tags_on = 1;
    blk_pos = 0;
    stream_to(BLK_LEN / 2);
    set_d = new_set(1, 0, 0, 1);
    commit(set_d);
    stream_to(0);
    stream_to(1000);
    expect_active(set_d, 0, "block after reset");
    stream(200);
  endtask

  initial begin
    string test;
    int blocks;
    bit mild;
    if (!$value$plusargs("test=%s", test)) test = "ffe_delays";
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 4;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("taps=%s", tap_mode)) tap_mode = "mild";
    mild = tap_mode == "mild";
    $display("tb_eq: test %s, taps %s, block of %0d symbols, latency %0d", test, tap_mode, BLK_LEN,
             EQ_LAT);
    if (eq_ref_selftest() != 1) begin
      $display("ERROR: reference S1 generator differs from the specification");
      $display("TEST FAILED");
      $fatal(1);
    end

    pilot_amp = mild ? amp_t'(PILOT_AMP_DEFAULT) : amp_t'($urandom_range(0, 511));
    hdr_amp = mild ? amp_t'(HDR_AMP_DEFAULT) : amp_t'($urandom_range(0, 511));
    set_seq[0] = 0;
    for (int i = 0; i < NUM_TAPS; i++) begin
      set_ffe[0][i] = 0;
      set_fb[0][i]  = 0;
    end
    set_delay[0]  = 0;
    drv_cfg_valid = 0;
    set_psw(0, 0);
    tags_on = 0;
    gaps = 0;
    smp_valid = 0;
    smp = '0;
    smp_tag = '0;
    cfg_valid = 0;
    cfg = '0;
    psw_next = 0;
    psw_set = '0;
    reset_dut(3);

    case (test)
      "ffe_delays": test_ffe_delays();
      "feedback": test_feedback(blocks, mild);
      "arming": test_arming();
      "timing_loss": test_timing_loss();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test));
    endcase

    // Drain the pipeline
    drv_valid = 0;
    tags_on   = 0;
    repeat (EQ_LAT + 2) tick();

    if (eq_ref_errors() != 0) fail("reference read a sample it did not have");
    if (checked < 1000) fail($sformatf("only %0d outputs checked", checked));
    if (test == "feedback" || test == "arming") begin
      if (checked_small < 1000) fail("too few small sub-block outputs checked");
      if (mild && (header_neg < 100 || header_pos < 100)) begin
        fail($sformatf(
             "header decisions one-sided: %0d negative, %0d positive", header_neg, header_pos));
      end
    end
    $display("checked %0d outputs (%0d in small sub-blocks, %0d saturated), %0d set changes",
             checked, checked_small, saturated, applies);
    $display("header decisions: %0d negative, %0d positive", header_neg, header_pos);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
