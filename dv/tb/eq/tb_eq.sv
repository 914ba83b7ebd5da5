// Equalizer unit testbench

module tb_eq;
  import qph_pkg::*;
  import qph_eq_pkg::*;
  import qph_model_dpi::*;
  import qph_channel_dpi::*;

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
  eq_mode_e mode;
  logic restart;
  qph_acq_pkg::lag_t lag;
  eq_adapt_cfg_t adapt_cfg;
  eq_report_t report;
  logic est_valid;
  qph_acq_pkg::lag_t est_main_lag;
  eq_adapt_status_t status;
  logic pilots;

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
      .partner_valid_i    (1'b0),
      .partner_set_i      ('0),
      .psw_pending_i      (1'b0),
      .pilot_amp_i        (pilot_amp),
      .hdr_amp_i          (hdr_amp),
      .eq_valid_o         (eq_valid),
      .eq_o               (eq_out),
      .eq_tag_o           (eq_tag),
      .active_commit_seq_o(active_seq),
      .armed_o            (armed),
      .mode_i             (mode),
      .train_restart_i    (restart),
      .lag_i              (lag),
      .adapt_cfg_i        (adapt_cfg),
      .report_o           (report),
      .pilots_o           (pilots),
      .est_valid_o        (est_valid),
      .est_main_lag_o     (est_main_lag),
      .status_o           (status)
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

  // SLOTS in flight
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


  // Adaptation stimulus and reference
  localparam int STABLE_CYCLES = 64;
  localparam int EST_WINDOW = 64;
  localparam int ST_MODE = 0;
  localparam int ST_LAG = 1;
  localparam int ST_GEAR = 2;
  localparam int ST_CONVERGED = 3;
  localparam int ST_OFFER_VALID = 4;
  localparam int ST_TRAINING = 5;
  localparam int ST_EST_VALID = 6;
  localparam int ST_EST_LAG = 7;
  localparam int ST_ERR_POWER = 8;
  localparam int ST_OFFER = 9;
  localparam int ST_EST = 25;
  localparam int ST_FFE = 41;
  localparam int ST_FB = 57;

  bit use_model = 0;
  bit data_gaps = 0;
  int gap_count = 0;
  int lag_override = -1;
  int restart_position = 0;
  int eqa;
  int eqa_y[RING];
  longint eqa_pos[RING];
  bit eqa_have[RING];
  int model_state[EQA_STATE];
  int stable_since[EQA_STATE];
  int est_change;
  int est_old_valid;
  int est_old_lag;
  eq_mode_e drv_mode = EQ_MODE_FIXED;
  bit drv_restart = 0;
  bit restart_prev = 0;
  int drv_lag = 0;
  eq_adapt_cfg_t drv_adapt = ADAPT_CFG_RESET;
  int converge_limit = 4;
  longint report_checks = 0;
  longint status_checks = 0;
  longint est_checks = 0;

  int src_tx = 0;
  int src_chan = 0;
  int src_cw = CW_PER_SB;
  int src_blk_len = BLK_LEN;
  bit src_on = 0;
  bit src_zero_data = 1;
  bit src_silent = 0;
  int src_hdr_amp = int'(HDR_AMP_DEFAULT);
  int src_blocks = 0;
  string profile_name = "15m";
  real snr_db = 25.01;

  // Show the first few errors of every kind, a kind being the text ahead of the first digit
  int error_kinds[string];

  function automatic string error_kind(string msg);
    for (int i = 0; i < msg.len(); i++) begin
      if (msg[i] >= "0" && msg[i] <= "9") return msg.substr(0, i - 1);
    end
    return msg;
  endfunction

  function automatic void fail(string msg);
    string kind;
    kind = error_kind(msg);
    errors++;
    if (!error_kinds.exists(kind)) error_kinds[kind] = 0;
    error_kinds[kind]++;
    if (error_kinds[kind] <= 5) begin
      $display("ERROR cycle %0d: %s", cyc, msg);
    end
  endfunction

  function automatic void error_summary();
    foreach (error_kinds[kind]) $display("%0d errors of kind '%s'", error_kinds[kind], kind);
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
  function automatic rx_tag_t tag_at(int pos, int cw_per_sb = CW_PER_SB);
    rx_tag_t t;
    int sb;
    int off;
    int sb_len;
    t = '0;
    sb_len = SMALL_LEN + cw_per_sb * CW_SYMS;
    sb = pos / sb_len;
    off = pos % sb_len;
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
    if (use_model) qph_dpi_eqa_reset(eqa);
    for (int k = 0; k < EQA_STATE; k++) begin
      model_state[k]  = 0;
      stable_since[k] = 0;
    end
    for (int r = 0; r < RING; r++) eqa_have[r] = 0;
    est_change = -1000;
    est_old_valid = 0;
    est_old_lag = 0;
    restart_prev = 0;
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
    if (use_model) begin
      check_adapt();
      return;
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
    mode = drv_mode;
    restart = drv_restart;
    lag = qph_acq_pkg::lag_t'(drv_lag);
    adapt_cfg = drv_adapt;
    if (use_model) begin
      qph_dpi_eqa_sample(eqa, int'(drv_valid), drv_valid ? drv_smp : 0, int'(drv_tag.blk_start),
                         int'(drv_tag.kind), int'(drv_tag.small_index), int'(drv_tag.sym));
    end
  endfunction

  // One cycle of stimulus, checks and reference, run from the clock process
  int run_cycles = 0;
  bit make_stimulus = 0;

  function automatic void cycle_body();
    if (release_next) begin
      rst_n = 1'b1;
      release_next = 0;
    end
    if (make_stimulus) begin
      drv_valid = !(gaps && !tags_on && $urandom_range(0, 31) == 0);
      drv_smp   = adc_word();
      if (src_on && data_gaps && gap_here()) begin
        drv_valid = 0;
        drv_smp = 0;
        drv_tag = tag_at(blk_pos, src_cw);
        gap_count++;
      end else if (src_on) begin
        source_next();
      end else if (tags_on) begin
        drv_tag = tag_at(blk_pos);
        blk_pos = (blk_pos + 1) % BLK_LEN;
      end else begin
        drv_tag = '0;
      end
    end
    check_outputs();
    model_step();
    drive();
    if (use_model) adapt_step();
    cyc++;
    drv_cfg_valid = 0;
    restart_prev = drv_restart;
    drv_restart = 0;
  endfunction

  always @(negedge clk) begin
    if (run_cycles > 0) begin
      cycle_body();
      run_cycles--;
    end
  end

  task automatic run(int n, bit stimulus);
    make_stimulus = stimulus;
    run_cycles = n;
    wait (run_cycles == 0);
  endtask

  task automatic tick();
    run(1, 0);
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
    run(n, 1);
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


  // Adaptation settings as the model takes them
  function automatic void adapt_ints(output int cfg[EQA_CFG]);
    cfg[0] = int'(drv_adapt.freeze);
    cfg[1] = int'(drv_adapt.train_lead);
    cfg[2] = int'(drv_adapt.est_shift);
    for (int g = 0; g < 4; g++) begin
      cfg[3+3*g] = int'(drv_adapt.gears[g].ffe_shift);
      cfg[4+3*g] = int'(drv_adapt.gears[g].fb_shift);
      cfg[5+3*g] = int'(drv_adapt.gears[g].length);
    end
    cfg[15] = int'(drv_adapt.track_shift);
    cfg[16] = int'(drv_adapt.conv_threshold);
    cfg[17] = int'(drv_adapt.conv_run);
  endfunction

  // Decision of the position that reaches the decision point this cycle
  function automatic void adapt_step();
    int a;
    int id;
    int cfg[EQA_CFG];
    int rec[EQA_REC];
    int st[EQA_STATE];
    a = cyc - DECIDE_AGE;
    if (a < 0) return;
    id = rec_set[a%RING];
    adapt_ints(cfg);
    qph_dpi_eqa_decide(eqa, int'(drv_mode), int'(restart_prev), drv_lag, int'(drv_psw_next), cfg,
                       set_delay[id], set_ffe[id], set_fb[id]);
    while (qph_dpi_eqa_pull(eqa, rec) != 0) begin
      eqa_y[rec[0]%RING] = rec[2];
      eqa_pos[rec[0]%RING] = rec[0];
      eqa_have[rec[0]%RING] = 1;
    end
    qph_dpi_eqa_state(eqa, st);
    if (st[ST_EST_VALID] != model_state[ST_EST_VALID] || st[ST_EST_LAG] != model_state[ST_EST_LAG]) begin
      est_old_valid = model_state[ST_EST_VALID];
      est_old_lag = model_state[ST_EST_LAG];
      est_change = cyc;
    end
    for (int k = 0; k < EQA_STATE; k++) begin
      if (st[k] != model_state[k]) stable_since[k] = cyc;
      model_state[k] = st[k];
    end
  endfunction

  function automatic bit settled(int k);
    return cyc - stable_since[k] > STABLE_CYCLES;
  endfunction

  function automatic void report_tap_error(int i);
    fail($sformatf("report offer tap %0d %0d, expected %0d", i + 1, report.offer_taps[i], model_state[ST_OFFER+i]));
  endfunction

  // Register values on status_o in the layout of the model state
  function automatic void status_ints(output int seen[EQA_STATE]);
    seen[ST_MODE] = int'(status.mode);
    seen[ST_LAG] = int'(status.lag);
    seen[ST_GEAR] = int'(status.gear);
    seen[ST_CONVERGED] = int'(status.converged);
    seen[ST_OFFER_VALID] = int'(status.offer_valid);
    seen[ST_TRAINING] = int'(status.training);
    seen[ST_EST_VALID] = int'(status.est_valid);
    seen[ST_EST_LAG] = int'(status.est_main_lag);
    seen[ST_ERR_POWER] = int'(status.err_power);
    for (int i = 0; i < NUM_TAPS; i++) begin
      seen[ST_OFFER+i] = int'(status.offer_taps[i]);
      seen[ST_EST+i] = int'($signed(status.est_taps[i]));
      seen[ST_FFE+i] = int'(status.live_ffe[i]);
      seen[ST_FB+i] = int'(status.live_fb[i]);
    end
  endfunction

  function automatic string field_name(int k);
    if (k >= ST_FB) return $sformatf("live feedback tap %0d", k - ST_FB + 1);
    if (k >= ST_FFE) return $sformatf("live FFE tap %0d", k - ST_FFE);
    if (k >= ST_EST) return $sformatf("estimate %0d", k - ST_EST);
    if (k >= ST_OFFER) return $sformatf("offer tap %0d", k - ST_OFFER + 1);
    case (k)
      ST_MODE: return "mode";
      ST_LAG: return "lag";
      ST_GEAR: return "gear";
      ST_CONVERGED: return "converged";
      ST_OFFER_VALID: return "offer_valid";
      ST_TRAINING: return "training";
      ST_EST_VALID: return "est_valid";
      ST_EST_LAG: return "est_main_lag";
      default: return "error power";
    endcase
  endfunction

  // Compare settled register values only, because their timing is free
  function automatic void check_status();
    int seen[EQA_STATE];
    status_ints(seen);
    for (int k = 0; k < EQA_STATE; k++) begin
      if (cyc - stable_since[k] > STABLE_CYCLES) begin
        status_checks++;
        if (seen[k] != model_state[k]) begin
          fail($sformatf("status %s %0d, expected %0d", field_name(k), seen[k], model_state[k]));
        end
      end
    end
  endfunction

  // Report, estimate and status against the model, and eq_o of the slot leaving now
  function automatic void check_adapt();
    int s;
    int r;
    s = cyc - int'(EQ_LAT);

    report_checks++;
    if (report.converged !== model_state[ST_CONVERGED][0]) begin
      fail($sformatf("report converged %0b, expected %0d", report.converged, model_state[ST_CONVERGED]));
    end
    if (report.offer_valid !== model_state[ST_OFFER_VALID][0]) begin
      fail($sformatf("report offer_valid %0b, expected %0d", report.offer_valid,
                     model_state[ST_OFFER_VALID]));
    end
    for (int i = 0; i < NUM_TAPS; i++) begin
      if (int'(report.offer_taps[i]) != model_state[ST_OFFER+i]) report_tap_error(i);
    end

    est_checks++;
    if (cyc - est_change >= EST_WINDOW) begin
      if (est_valid !== model_state[ST_EST_VALID][0] || est_main_lag !== 4'(model_state[ST_EST_LAG])) begin
        fail($sformatf("estimate valid %0b lag %0d, expected %0d and %0d", est_valid, est_main_lag,
                       model_state[ST_EST_VALID], model_state[ST_EST_LAG]));
      end
    end else begin
      if (!((est_valid === model_state[ST_EST_VALID][0] && est_main_lag === 4'(model_state[ST_EST_LAG]))
          || (est_valid === est_old_valid[0] && est_main_lag === 4'(est_old_lag)))) begin
        fail($sformatf("estimate valid %0b lag %0d during an update", est_valid, est_main_lag));
      end
    end

    check_status();

    if (s < 0) begin
      if (eq_valid !== 1'b0) fail("output valid before any sample");
      return;
    end
    r = s % RING;
    if (eq_valid !== rec_valid[r]) begin
      fail($sformatf("eq_valid_o %0b for slot %0d, expected %0b", eq_valid, s, rec_valid[r]));
      return;
    end
    if (!rec_valid[r]) return;
    if (!eqa_have[r] || eqa_pos[r] != longint'(s)) begin
      fail($sformatf("model has no output for slot %0d", s));
      return;
    end
    checked++;
    if (eq_tag !== rec_tag[r]) fail($sformatf("slot %0d tag %h, expected %h", s, eq_tag, rec_tag[r]));
    if (eq_out !== ffe_out_t'(eqa_y[r])) begin
      fail($sformatf("slot %0d kind %0d sym %0d: eq_o %0d, expected %0d", s, rec_tag[r].kind,
                     rec_tag[r].sym, eq_out, eqa_y[r]));
    end
    if (rec_tag[r].kind != SB_DATA) checked_small++;
  endfunction

  // Line source: model transmitter and channel, one symbol a cycle
  function automatic void source_open(int cw_per_sb, bit zero_data, int taps[NUM_TAPS]);
    int profile;
    profile = profile_name == "50m" ? PROFILE_50M : PROFILE_15M;
    if (src_tx != 0) qph_dpi_tx_free(src_tx);
    src_tx = qph_dpi_tx_create(cw_per_sb, int'(PILOT_AMP_DEFAULT), src_hdr_amp,
                               int'(DATA_SCALE_UNIT), 0, 0, taps);
    if (src_chan == 0) src_chan = qph_chan_create(profile, snr_db, 17, 0.0, 0.0);
    if (src_tx == 0 || src_chan == 0) fail("model transmitter or channel not created");
    src_cw = cw_per_sb;
    src_blk_len = block_len(cw_per_sb);
    src_zero_data = zero_data;
    src_on = 1;
    tags_on = 1;
    blk_pos = 0;
    $display("cycle %0d: line source on %s at %0.2f dB, %0d codewords a sub-block, %s data", cyc,
             profile_name, snr_db, cw_per_sb, zero_data ? "zero" : "precoded");
  endfunction

  // Cycles without a sample fall inside data sub-blocks, away from the small sub-blocks
  function automatic bit gap_here();
    rx_tag_t next;
    next = tag_at(blk_pos, src_cw);
    return next.kind == SB_DATA && next.sym >= 40 && next.sym < 13'(src_cw * CW_SYMS - 40)
        && $urandom_range(0, 15) == 0;
  endfunction

  function automatic void source_next();
    int info[TX_INFO];
    int dac;
    dac = qph_dpi_tx_pull(src_tx, info);
    if (src_zero_data && info[2] == int'(SB_DATA)) dac = 0;
    if (src_silent && info[2] != int'(SB_S1)) dac = 0;
    qph_chan_push(src_chan, dac);
    drv_valid = 1;
    drv_smp = qph_chan_pull(src_chan, 0, PGA_UNITY);
    drv_tag = tag_at(info[1], src_cw);
    blk_pos = (info[1] + 1) % src_blk_len;
    if (blk_pos == 0) src_blocks++;
  endfunction

  task automatic source_to(int pos);
    do stream(1); while (blk_pos != pos);
  endtask

  // Change the mode so that the block-start position is the first one decided with it
  task automatic mode_at_block(eq_mode_e new_mode);
    source_to(DECIDE_AGE);
    drv_mode = new_mode;
  endtask

  // Pulse the restart so that it acts on the given position of the block
  task automatic restart_at(int pos, eq_mode_e new_mode);
    source_to((pos + DECIDE_AGE - 1 + src_blk_len) % src_blk_len);
    drv_mode = new_mode;
    drv_restart = 1;
    stream(2);
    $display("cycle %0d: restart in mode %s at block position %0d", cyc, new_mode.name(), pos);
  endtask

  function automatic void start_model();
    use_model = 1;
    if (eqa == 0) eqa = qph_dpi_eqa_create(int'(PILOT_AMP_DEFAULT), int'(HDR_AMP_DEFAULT));
    if (eqa == 0) fail("adaptation model not created");
  endfunction

  function automatic void show_state(string what);
    $display("cycle %0d: %s: mode %0d gear %0d converged %0d offer %0d error power %0d estimate %0b lag %0d",
             cyc, what, model_state[ST_MODE], model_state[ST_GEAR], model_state[ST_CONVERGED],
             model_state[ST_OFFER_VALID], model_state[ST_ERR_POWER], model_state[ST_EST_VALID],
             model_state[ST_EST_LAG]);
  endfunction

  function automatic void offer_taps(output int taps[NUM_TAPS]);
    for (int i = 0; i < NUM_TAPS; i++) taps[i] = model_state[ST_OFFER+i];
  endfunction

  // Estimate block, then a restart in Train at the next block start
  task automatic train_from_start(int cw_per_sb, output int lag_used);
    int zero[NUM_TAPS];
    for (int i = 0; i < NUM_TAPS; i++) zero[i] = 0;
    source_open(cw_per_sb, 1, zero);
    source_to(0);
    source_to(100);
    show_state("estimate block");
    if (!model_state[ST_EST_VALID]) fail("no channel estimate after a whole block");
    lag_used = lag_override >= 0 ? lag_override : model_state[ST_EST_LAG];
    drv_lag = lag_used;
    restart_at(restart_position, EQ_MODE_TRAIN);
  endtask

  // Train until the offer and one block more
  task automatic train_to_offer(int max_blocks);
    int b;
    b = 0;
    while (!model_state[ST_OFFER_VALID] && b < max_blocks) begin
      source_to(0);
      source_to(DECIDE_AGE + 8);
      b++;
      show_state($sformatf("training block %0d", b));
    end
    if (!model_state[ST_OFFER_VALID]) fail($sformatf("no offer after %0d blocks", max_blocks));
    source_to(0);
  endtask

  // Swap the line to precoded data with the offer and enter Data at the block start
  task automatic enter_data();
    int taps[NUM_TAPS];
    offer_taps(taps);
    source_to(0);
    source_open(src_cw, 0, taps);
    mode_at_block(EQ_MODE_DATA);
    $display("cycle %0d: Data mode with the offered set", cyc);
  endtask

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


  // Adaptation tests
  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int main_tap();
    int best;
    best = 0;
    for (int i = 1; i < NUM_TAPS; i++) begin
      if (magnitude(model_state[ST_FFE+i]) > magnitude(model_state[ST_FFE+best])) best = i;
    end
    return best;
  endfunction

  task automatic test_estimate();
    int zero[NUM_TAPS];
    for (int i = 0; i < NUM_TAPS; i++) zero[i] = 0;
    start_model();
    source_open(CW_PER_SB, 1, zero);
    for (int b = 0; b < 4; b++) begin
      source_to(0);
      source_to(200);
      show_state($sformatf("block %0d", b));
      if (b == 0) begin
        if (!model_state[ST_EST_VALID]) fail("no estimate after the first whole block");
        // Both channels give a lag of 2 at the default threshold
        if (model_state[ST_EST_LAG] != 2) fail($sformatf("estimate lag %0d, expected 2", model_state[ST_EST_LAG]));
        drv_lag = model_state[ST_EST_LAG];
        drv_adapt.est_shift = 1;
      end
      if (b == 1) drv_adapt.est_shift = 6;
      if (b == 2) drv_adapt.est_shift = 0;
    end
    if (est_checks < 1000) fail("estimate outputs not checked");
  endtask

  task automatic test_training(int extra_blocks);
    int lag_used;
    start_model();
    train_from_start(CW_PER_SB, lag_used);
    train_to_offer(8);
    for (int b = 0; b < extra_blocks; b++) begin
      source_to(DECIDE_AGE + 8);
      show_state("after the offer");
      source_to(0);
    end
  endtask

  // Main cursor of the channel table, the MAIN_LAG that software loads
  function automatic int table_lag();
    real taps[64];
    int count;
    int best;
    count = qph_chan_taps(profile_name == "50m" ? PROFILE_50M : PROFILE_15M, taps);
    best = 0;
    for (int i = 1; i < count; i++) if (taps[i] > taps[best]) best = i;
    return best;
  endfunction

  task automatic test_tracking(int blocks);
    int lag_used;
    int anchor;
    int anchor_value;

    // The tags follow tap 0 of the channel, so the anchor meets the main cursor only at the table lag
    lag_override = table_lag();
    $display("lag_i from MAIN_LAG = %0d, the main cursor of the channel table", lag_override);
    test_training(0);
    enter_data();
    source_to(DECIDE_AGE + 8);
    anchor = int'(drv_adapt.train_lead);
    anchor_value = model_state[ST_FFE+anchor];
    $display("cycle %0d: main tap C_%0d = %0d, largest tap C_%0d", cyc, anchor, anchor_value, main_tap());
    if (main_tap() != anchor) fail($sformatf("trained main tap at C_%0d, not at the anchor C_%0d", main_tap(), anchor));
    for (int b = 0; b < blocks; b++) begin
      source_to(0);
      source_to(DECIDE_AGE + 8);
      if (b % 4 == 3 || b == blocks - 1) begin
        $display("cycle %0d: Data block %0d, %0d outputs checked, C_%0d = %0d, C_%0d = %0d, C_%0d = %0d", cyc, b + 1,
                 checked, anchor - 1, model_state[ST_FFE+anchor-1], anchor, model_state[ST_FFE+anchor], anchor + 1,
                 model_state[ST_FFE+anchor+1]);
      end
    end
    if (model_state[ST_FFE+anchor] != anchor_value) fail("anchor tap changed in Data mode");
    if (main_tap() != anchor) fail($sformatf("main tap moved from C_%0d to C_%0d", anchor, main_tap()));
    if (status.live_ffe[anchor] !== ffe_tap_t'(anchor_value)) fail("anchor tap in the status changed");
  endtask

  task automatic test_fallback();
    int taps[NUM_TAPS];
    int first_taps[NUM_TAPS];
    int first_fb[NUM_TAPS];
    int b;
    bit moved;
    test_training(0);
    enter_data();
    offer_taps(first_taps);
    repeat (2) source_to(0);
    for (int i = 0; i < NUM_TAPS; i++) first_fb[i] = model_state[ST_FB+i];
    restart_at(SMALL_LEN + 300, EQ_MODE_FALLBACK);
    show_state("fallback started");

    // An announcement at the block start that takes the offer does not switch yet
    set_psw(1, 1);
    b = 0;
    while (!model_state[ST_OFFER_VALID] && b < 8) begin
      source_to(0);
      source_to(DECIDE_AGE + 8);
      b++;
      show_state($sformatf("fallback block %0d", b));
    end
    set_psw(0, 0);
    if (!model_state[ST_OFFER_VALID]) fail("no offer in fallback");

    // A block start that the partner does not name keeps the banks
    source_to(0);
    source_to(DECIDE_AGE + 8);
    if (!model_state[ST_OFFER_VALID]) fail("switch without the partner's announcement");

    // The partner names the next block start for its new set
    offer_taps(taps);
    source_to(0);
    source_open(src_cw, 0, taps);
    source_to(DECIDE_AGE - 2);
    set_psw(1, 1);
    source_to(DECIDE_AGE + 3);
    set_psw(0, 0);
    source_to(DECIDE_AGE + 8);
    show_state("after the switch");
    if (model_state[ST_OFFER_VALID] || model_state[ST_CONVERGED] || model_state[ST_TRAINING]) begin
      fail("banks did not switch at the named block start");
    end

    // Return to the earlier set in fallback mode, as after an offer taken back
    if ($test$plusargs("switch_back")) begin
      moved = 0;
      for (int i = 0; i < NUM_TAPS; i++) moved |= model_state[ST_FB+i] != first_fb[i];
      if (!moved) fail("the new feedback set equals the earlier one");
      source_to(0);
      source_open(src_cw, 0, first_taps);
      source_to(DECIDE_AGE - 2);
      set_psw(1, 1);
      source_to(DECIDE_AGE + 3);
      set_psw(0, 0);
      source_to(DECIDE_AGE + 8);
      show_state("after the switch back");
      for (int i = 0; i < NUM_TAPS; i++) begin
        if (model_state[ST_FB+i] != first_fb[i]) begin
          fail($sformatf("live feedback tap %0d is %0d after the switch back, was %0d", i + 1,
                         model_state[ST_FB+i], first_fb[i]));
        end
      end
      source_to(0);
      source_to(DECIDE_AGE + 8);
      show_state("block after the switch back");
    end
    source_to(0);
    mode_at_block(EQ_MODE_DATA);
    repeat (2) source_to(0);
    show_state("Data after fallback");
  endtask

  task automatic test_restart();
    int lag_used;
    int sb_len;
    sb_len = SMALL_LEN + src_cw * CW_SYMS;
    start_model();
    train_from_start(CW_PER_SB, lag_used);

    // Mid-S2 restart with updates in flight
    source_to(0);
    restart_at(8 * sb_len + 80, EQ_MODE_TRAIN);
    show_state("restart inside S2_3");
    source_to(0);
    source_to(DECIDE_AGE + 8);
    show_state("block after it, error power dropped");

    // Restart on the block-start position, and two pulses back to back
    restart_at(0, EQ_MODE_TRAIN);
    source_to(6 * sb_len + 100 + DECIDE_AGE - 1);
    drv_restart = 1;
    stream(1);
    drv_restart = 1;
    stream(2);
    show_state("two pulses");
    train_to_offer(8);

    // Restart in Data keeps the banks but drops the offer
    enter_data();
    source_to(0);
    restart_at(3 * sb_len + 500, EQ_MODE_DATA);
    show_state("restart in Data");
    if (model_state[ST_OFFER_VALID] || model_state[ST_CONVERGED]) fail("restart kept the offer");
    repeat (2) source_to(0);
    source_to(DECIDE_AGE + 8);
    show_state("Data after restart");
  endtask

  task automatic test_freeze();
    int lag_used;
    int sb_len;
    int gear;
    int taps[NUM_TAPS];
    sb_len = SMALL_LEN + src_cw * CW_SYMS;
    start_model();
    train_from_start(CW_PER_SB, lag_used);
    source_to(6 * sb_len + 90);
    drv_adapt.freeze = 1;
    source_to(6 * sb_len + 140);
    gear = model_state[ST_GEAR];
    for (int i = 0; i < NUM_TAPS; i++) taps[i] = model_state[ST_FFE+i];
    $display("cycle %0d: frozen in gear %0d", cyc, gear);
    source_to(0);
    source_to(6 * sb_len + 90);
    show_state("frozen for a block");
    if (model_state[ST_GEAR] != gear) fail("gear moved while frozen");
    for (int i = 0; i < NUM_TAPS; i++) begin
      if (model_state[ST_FFE+i] != taps[i]) fail($sformatf("FFE tap %0d moved while frozen", i));
    end
    drv_adapt.freeze = 0;
    train_to_offer(8);
    enter_data();
    source_to(2 * sb_len);
    drv_adapt.freeze = 1;
    source_to(2 * sb_len + 200);
    for (int i = 0; i < NUM_TAPS; i++) taps[i] = model_state[ST_FFE+i];
    source_to(0);
    source_to(2 * sb_len);
    for (int i = 0; i < NUM_TAPS; i++) begin
      if (model_state[ST_FFE+i] != taps[i]) fail($sformatf("FFE tap %0d tracked while frozen", i));
    end
    drv_adapt.freeze = 0;
    source_to(0);
    show_state("tracking again");
  endtask

  task automatic test_gears();
    int lag_used;
    int zero[NUM_TAPS];
    int sb_len;
    sb_len = SMALL_LEN + src_cw * CW_SYMS;
    start_model();
    drv_adapt.gears[0] = '{length: 8'd1, fb_shift: 4'd0, ffe_shift: 4'd0};
    drv_adapt.gears[1] = '{length: 8'd0, fb_shift: 4'd15, ffe_shift: 4'd15};
    drv_adapt.gears[2] = '{length: 8'd2, fb_shift: 4'd2, ffe_shift: 4'd1};
    drv_adapt.gears[3] = '{length: 8'd5, fb_shift: 4'd11, ffe_shift: 4'd9};
    drv_adapt.train_lead = 4'd9;
    train_from_start(CW_PER_SB, lag_used);

    // Gear 0 lasts one S2, gear 1 one S2 (length 0), gear 2 two S2, gear 3 is kept
    for (int k = 0; k < 5; k++) begin
      source_to((2 * k + 3) * sb_len);
      $display("cycle %0d: after S2_%0d gear %0d", cyc, k, model_state[ST_GEAR]);
      if (model_state[ST_GEAR] != (k == 0 ? 1 : k < 3 ? 2 : 3)) begin
        fail($sformatf("gear %0d after S2_%0d", model_state[ST_GEAR], k));
      end
    end
    source_to(0);
    source_to(DECIDE_AGE + 8);
    show_state("saturating gears");

    // A lag near the end of the window clamps the delay to 15
    drv_lag = 12;
    drv_adapt.gears = ADAPT_CFG_RESET.gears;
    drv_adapt.gears[0] = '{length: 8'd3, fb_shift: 4'd5, ffe_shift: 4'd5};
    drv_adapt.gears[3] = '{length: 8'd0, fb_shift: 4'd7, ffe_shift: 4'd7};
    drv_adapt.conv_run = 4'd0;
    drv_adapt.conv_threshold = 16'hFFFF;
    restart_at(0, EQ_MODE_TRAIN);
    source_to(0);
    source_to(DECIDE_AGE + 8);
    show_state("clamped delay, first block");
    source_to(0);
    source_to(DECIDE_AGE + 8);
    show_state("clamped delay, second block");
    if (!model_state[ST_OFFER_VALID]) fail("run of 0 and the largest threshold gave no offer");
    repeat (2) source_to(0);
  endtask

  task automatic test_gaps();
    int lag_used;
    int sb_len;
    sb_len = SMALL_LEN + src_cw * CW_SYMS;
    test_training(0);
    data_gaps = 1;
    enter_data();
    repeat (3) source_to(0);
    show_state($sformatf("Data with %0d cycles without a sample", gap_count));
    restart_at(5 * sb_len + 200, EQ_MODE_FALLBACK);
    repeat (3) source_to(0);
    show_state($sformatf("fallback with %0d cycles without a sample", gap_count));
    if (gap_count < 1000) fail("too few cycles without a sample");
  endtask

  // Check the pilot flag over the S2 sub-blocks of the block now starting
  task automatic pilots_over_block(bit expected, string what);
    int sb_len;
    sb_len = SMALL_LEN + src_cw * CW_SYMS;
    for (int k = 0; k < int'(NUM_S2); k++) begin
      source_to((2 * k + 2) * sb_len + 8);
      if (pilots !== expected) begin
        fail($sformatf("pilots_o %0b at S2_%0d of %s, expected %0b", pilots, k, what, expected));
      end
    end
    source_to(0);
  endtask

  // The partner falls back to S1-only blocks in the middle of training
  task automatic test_silent(int silent_blocks);
    int lag_used;
    int gear;
    ffe_set_t ffe_before;
    thp_set_t fb_before;
    int tap_before;
    int tap_after;
    int est_lag;
    start_model();
    train_from_start(CW_PER_SB, lag_used);
    source_to(0);
    pilots_over_block(1'b1, "a training block");
    show_state("before the silent blocks");
    est_lag = model_state[ST_EST_LAG];
    gear = int'(status.gear);
    ffe_before = status.live_ffe;
    fb_before = status.live_fb;
    if (gear != model_state[ST_GEAR]) fail("gear differs from the model before the silent blocks");

    // Send S1 alone, so that every S2 position carries noise only
    src_silent = 1;
    $display("cycle %0d: line sends S1 only for %0d blocks", cyc, silent_blocks);
    for (int b = 0; b < silent_blocks; b++) begin
      pilots_over_block(1'b0, $sformatf("silent block %0d", b));

      // A block with silent S2 sub-blocks publishes no channel estimate. Check
      // after the 64 cycles that a publication takes, still inside S1, which
      // is sent in every block.
      source_to(DECIDE_AGE + 80);
      show_state($sformatf("after silent block %0d", b));
      if (!status.est_valid || int'(status.est_main_lag) != est_lag) begin
        fail($sformatf("estimate across silent blocks: valid %0b lag %0d after block %0d, expected the lag %0d of the training blocks",
                       status.est_valid, status.est_main_lag, b, est_lag));
      end
    end
    src_silent = 0;
    show_state("after the silent blocks");
    if (int'(status.gear) != gear) fail($sformatf("gear moved from %0d to %0d while silent", gear, status.gear));
    for (int i = 0; i < NUM_TAPS; i++) begin
      tap_before = int'(ffe_before[i]);
      tap_after = int'(status.live_ffe[i]);
      if (tap_after != tap_before) begin
        fail($sformatf("FFE tap %0d moved from %0d to %0d while silent", i, tap_before, tap_after));
      end
      tap_before = int'(fb_before[i]);
      tap_after = int'(status.live_fb[i]);
      if (tap_after != tap_before) begin
        fail($sformatf("feedback tap %0d moved from %0d to %0d while silent", i + 1, tap_before,
                       tap_after));
      end
    end

    // Train on once the pilots are back
    pilots_over_block(1'b1, "the first block after the silent ones");
    train_to_offer(8);
  endtask

  // The partner sends its headers below a quarter of the pilot amplitude
  task automatic test_weak_headers();
    int zero[NUM_TAPS];
    for (int i = 0; i < NUM_TAPS; i++) zero[i] = 0;
    start_model();
    source_open(CW_PER_SB, 1, zero);
    $display("cycle %0d: headers at %0d, pilots at %0d", cyc, src_hdr_amp, PILOT_AMP_DEFAULT);

    // The first block has no S2 sub-block behind its first header
    source_to(0);
    source_to(0);
    source_to(100);
    show_state("estimate block");
    if (!model_state[ST_EST_VALID]) fail("no channel estimate after two whole blocks");
    drv_lag = lag_override >= 0 ? lag_override : model_state[ST_EST_LAG];
    restart_at(restart_position, EQ_MODE_TRAIN);
    source_to(0);
    pilots_over_block(1'b1, "a training block with weak headers");
    train_to_offer(8);
  endtask

  task automatic test_converge();
    int lag_used;
    int blocks;
    start_model();
    train_from_start(CW_PER_SB_FULL, lag_used);
    $display("cycle %0d: training from block start at lag %0d", cyc, lag_used);
    blocks = 0;
    while (!model_state[ST_CONVERGED] && blocks < converge_limit + 2) begin
      source_to(0);
      source_to(DECIDE_AGE + 8);
      blocks++;
      show_state($sformatf("full block %0d of training", blocks));
    end
    if (!model_state[ST_CONVERGED] || blocks > converge_limit) begin
      fail($sformatf(
           "not converged within %0d full-size blocks (%0d blocks, converged %0d)",
           converge_limit,
           blocks,
           model_state[ST_CONVERGED]
           ));
    end else begin
      $display("converged after %0d full-size blocks", blocks);
    end
  endtask

  initial begin
    string test;
    int blocks;
    bit mild;
    if (!$value$plusargs("test=%s", test)) test = "ffe_delays";
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 4;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("taps=%s", tap_mode)) tap_mode = "mild";
    if (!$value$plusargs("profile=%s", profile_name)) profile_name = "15m";
    if (!$value$plusargs("restart_pos=%d", restart_position)) restart_position = 0;
    if (!$value$plusargs("converge_blocks=%d", converge_limit)) converge_limit = 4;
    void'($value$plusargs("src_hdr_amp=%d", src_hdr_amp));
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
      "estimate": test_estimate();
      "training": test_training(2);
      "tracking": test_tracking(blocks);
      "fallback": test_fallback();
      "restart": test_restart();
      "freeze": test_freeze();
      "gears": test_gears();
      "converge": test_converge();
      "gaps": test_gaps();
      "silent": test_silent(blocks);
      "weak_headers": test_weak_headers();
      default: fail($sformatf("unknown test %s", test));
    endcase

    // Drain the pipeline
    drv_valid = 0;
    tags_on   = 0;
    repeat (EQ_LAT + 2) tick();

    if (eq_ref_errors() != 0) fail("reference read a sample it did not have");
    if (checked < 1000) fail($sformatf("only %0d outputs checked", checked));
    if (use_model) begin
      if (status_checks < 1000 || report_checks < 1000) fail("adaptation outputs not checked");
      $display("%0d report, %0d estimate and %0d settled register checks", report_checks, est_checks,
               status_checks);
    end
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
      error_summary();
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
