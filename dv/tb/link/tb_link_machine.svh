// Startup machine cases of the link testbench: partner scripts, data and
// decoder stand-ins, and a model of the specification's rules

localparam int ReleaseDelay = 700;
localparam int MidPos = BlkLen / 2;
localparam int CheckPos = MidPos + 500;
localparam int LoudLimit = 256;
localparam int HoldBlocks = 4;
localparam int TxDownLimit = 3;
localparam int PcsLag = 1000;

typedef enum int {
  MsFixed,
  MsTrain,
  MsData,
  MsFallback
} model_mode_e;

// Per-block script of the partner and of the stand-ins
int s_loud[MaxBlocks][NUM_SUBBLOCKS];
int s_fail[MaxBlocks][NUM_SUBBLOCKS];
int s_corr[MaxBlocks][NUM_SUBBLOCKS];
int s_lock[MaxBlocks];
int s_block_lock[MaxBlocks];
int s_report_after;
int s_report_block;

// Decoder release queue
int r_cycle[$];
int r_fail[$];
int r_corr[$];
int r_num[$];
int loud_count;

// Model of the rules
logic [7:0] causes_seen;
logic [3:0] timeout_states;
link_state_e x_state;
int x_blocks;
int x_loaded;
int x_load_seq;
int x_load_set;
thp_set_t x_load_taps;
int x_offer_set;
thp_set_t x_offer_taps;
int x_live_set;
thp_set_t x_live_taps;
int x_withdrawn;
int x_partner_back;
bit x_pilots_before;
int x_silent_returns;
int x_blind_returns;
int x_offer_returns;
int phs_loud;
bit x_report_stale;
bit x_count_abreast;
bit x_fallback_counts;
int x_seen_start;
int x_hdr_good;
int x_hdr_run;
int x_prev_valid;
link_state_e x_prev_state;
link_state_e x_partner_state;
int x_silent[4];
int x_run;
bit x_rx_up;
bit x_rx_before;
bit x_partner_rx_up;
bit x_tx_hold;
bit x_blk_released;
bit x_blk_good;
int x_fail_run;
int x_late_switches;

// Equalizer bank stand-in, driven by the link's outputs: the offer taps that
// each bank holds, and the taps that the partner took for each set number
thp_set_t bank_live;
thp_set_t bank_train;
bit bank_live_valid;
bit bank_train_valid;
bit bank_offer;
bit bank_stopped;
thp_set_t partner_taps[16];
bit partner_taps_valid[16];
int tx_down_cycles;
int x_error_sum;
int x_quality;
int x_quality_low;
fallback_e x_fallback;
int x_fallback_blocks;
bit x_dd_hold;
bit x_hold_set;
int x_fail_count;
int hold_checks;
int x_relinks;
int x_acq_restarts;
int x_fallbacks;
relink_cause_e x_cause;
int x_restarts;
bit x_relinked;
bit x_lock_before;
int x_count_blocks;
int x_state_restarted;
int x_fallback_restarted;
int machine_checks;
int x_fail_drops;
int rx_only_seen;
int relinks_seen;
int loads_seen;
int link_ups_seen;

function automatic bit machine_case();
  return case_name inside {"linkup", "startup", "apart", "partner", "relink", "timeout",
                           "fallback", "abandon", "partner_train", "silent_return", "tx_reset",
                           "fail_run", "rx_report", "tx_hold", "fail_forced", "pcs_ready",
                           "stale_report"};
endfunction

// Odd PAM16 level of a data symbol in the equalizer format, loud ones at 3 or more
function automatic int data_value(int loud);
  int level;
  level = loud ? 3 + 2 * $urandom_range(6) : 1;
  return ($urandom_range(1) ? level : -level) * 128;
endfunction

function automatic int hdr_limit();
  return hdr_fail_limit == 0 ? 1 : int'(hdr_fail_limit);
endfunction

// A report is taken only once it has shown the last training restart
function automatic bit offer_ready();
  return eq_report.converged && eq_report.offer_valid && !x_report_stale;
endfunction

function automatic int fail_limit();
  return fail_blocks == 0 ? 1 : int'(fail_blocks);
endfunction

function automatic bit data_ok();
  return x_state == LS_DATA && locked && x_partner_state == LS_DATA && x_hdr_run < hdr_limit();
endfunction

function automatic bit expect_rx_up();
  return data_ok() && pcs_ready && x_fail_run < fail_limit() && (x_rx_up || x_run >= int'(link_up_run)) &&
      x_silent[0] + x_silent[1] + x_silent[2] + x_silent[3] == 0;
endfunction

// The link also needs the partner's report of its receive path and, after a
// tx reset, a report of the partner's receive path down
function automatic bit expect_link_up();
  return expect_rx_up() && x_partner_rx_up && own_tx_up && !x_tx_hold;
endfunction

// Equalizer stand-in: the restart pulse of the link clears the report two
// cycles later, as the equalizer does, and an offer follows some blocks later
int m_cycle;
int cur_block;
int rep_ready_block;
int rep_clear_in = 0;

always @(posedge clk) if (rx_rst_n && train_restart) rep_clear_in = 2;

int restart_cycle = -1;

// One restart pulse a cycle, whatever asks for it
task automatic restart_equalizer();
  if (restart_cycle == m_cycle) return;
  restart_cycle = m_cycle;
  x_restarts++;
  x_report_stale = 1'b1;
  if (s_report_block >= 0)
    rep_ready_block = cur_block + s_report_after > s_report_block ? cur_block + s_report_after :
        s_report_block;
endtask

task automatic model_reset();
  x_state = LS_S1_ONLY;
  x_blocks = 0;
  x_loaded = 0;
  x_load_seq = 0;
  x_load_set = 0;
  x_load_taps = '0;
  x_offer_set = 0;
  x_offer_taps = '0;
  x_live_set = 0;
  x_live_taps = '0;
  x_withdrawn = 0;
  x_partner_back = 0;
  x_pilots_before = 1'b0;
  x_silent_returns = 0;
  x_blind_returns = 0;
  x_tx_hold = 0;
  x_partner_rx_up = 0;
  x_rx_before = 0;
  x_blk_released = 0;
  x_blk_good = 0;
  x_fail_run = 0;
  x_late_switches = 0;
  x_fail_drops = 0;
  bank_live_valid = 0;
  bank_train_valid = 0;
  bank_offer = 0;
  bank_stopped = 0;
  for (int i = 0; i < 16; i++) partner_taps_valid[i] = 0;
  tx_down_cycles = -1;
  x_offer_returns = 0;
  x_report_stale = 1'b0;
  x_count_abreast = 1'b0;
  x_fallback_counts = 1'b0;
  rep_clear_in = 0;
  x_seen_start = 0;
  x_hdr_good = 0;
  x_hdr_run = 0;
  x_prev_valid = 0;
  x_prev_state = LS_S1_ONLY;
  x_partner_state = LS_S1_ONLY;
  for (int i = 0; i < 4; i++) x_silent[i] = 0;
  x_run = 0;
  x_rx_up = 0;
  x_error_sum = 0;
  x_quality = 255;
  x_quality_low = 0;
  x_fallback = FB_IDLE;
  x_fallback_blocks = 0;
  x_dd_hold = 0;
  x_fail_count = 0;
  x_relinks = 0;
  x_acq_restarts = 0;
  x_fallbacks = 0;
  x_cause = RELINK_NONE;
  x_restarts = 0;
  x_count_blocks = 0;
  x_state_restarted = 0;
  x_fallback_restarted = 0;
  causes_seen = '0;
  timeout_states = '0;
endtask

// Enter a state, restarting its block count
task automatic enter(link_state_e next);
  if (next != x_state) begin
    $display("model: state %0d to %0d", x_state, next);
    x_blocks = 0;
    x_state_restarted = 1;
  end
  if (next == LS_TRAIN && x_state != LS_TRAIN) restart_equalizer();
  x_state = next;
  if (x_state != LS_DATA) x_fallback = FB_IDLE;
  if (x_state == LS_S1_ONLY) begin
    x_loaded = 0;
    x_seen_start = 0;
    x_hdr_good = 0;
    x_hdr_run = 0;
    x_prev_valid = 0;
  end
  if (x_state != LS_DATA) begin
    x_run = 0;
    x_rx_up = 0;
  end
endtask

task automatic relink(relink_cause_e cause);
  if (!auto_start || x_state == LS_S1_ONLY) return;
  $display("model: relink, cause %0d", cause);
  causes_seen[cause] = 1'b1;
  if (cause == RELINK_TIMEOUT) timeout_states[x_state] = 1'b1;
  x_cause = cause;
  x_relinks++;
  x_relinked = 1'b1;
  x_fail_run = 0;
  x_blk_released = 0;
  x_blk_good = 0;

  // A partner reset keeps the own timing and goes back to Train only
  if (cause == RELINK_PARTNER) begin
    x_loaded = 0;
    enter(LS_TRAIN);
  end else begin
    x_acq_restarts++;
    enter(LS_S1_ONLY);
  end
endtask

// Relink triggers that are levels, and the forward steps that they allow
task automatic model_levels();
  // A tx reset holds the link down until the partner reports its receive path down
  if (!own_tx_up) x_tx_hold = 1;
  if (!auto_start) begin
    enter(force_data && locked ? LS_DATA : LS_S1_ONLY);
  end else begin
    // Train is entered on block timing alone, so timing lock low counts there only as a loss
    if ((!timing_lock && x_state != LS_TRAIN) || lock_lost) relink(RELINK_TIMING);
    else if (!locked) relink(RELINK_S1);
    else if (x_hdr_run >= hdr_limit()) relink(RELINK_HEADER);

    // A relink holds the machine in S1-only for the cycle
    if (x_state == LS_S1_ONLY && locked && !x_relinked) begin
      enter(LS_TRAIN);
    end else if (x_state == LS_TRAIN && offer_ready() && x_hdr_good && timing_lock && x_lock_before) begin
      x_offer_set = (int'(partner_tx_set) + 1) % 16;
      x_offer_taps = eq_report.offer_taps;
      enter(LS_OFFER);
    end else if (x_state == LS_TRAIN && timing_lock && !x_lock_before) begin
      restart_equalizer();
    end
    if (x_fallback == FB_TRAIN && offer_ready()) begin
      x_live_set = x_offer_set;
      x_live_taps = x_offer_taps;
      x_offer_set = (int'(partner_tx_set) + 1) % 16;
      x_offer_taps = eq_report.offer_taps;
      x_fallback = FB_OFFER;
      x_fallback_blocks = 0;
      x_fallback_restarted = 1;
    end
    if (x_fallback == FB_OFFER && int'(partner_tx_set) == x_offer_set) begin
      x_fallback = FB_IDLE;
      x_fallbacks++;
    end
    if (x_fallback == FB_HOLD && x_fallback_blocks >= HoldBlocks && int'(partner_tx_set) == x_offer_set &&
        !psw_pending) begin
      $display("model: withdrawn set released");
      x_fallback = FB_IDLE;
    end
    model_timeouts();
    if (x_fail_run >= fail_limit() && !x_relinked) relink(RELINK_FAILED);
  end

  // A failed-block run at its limit takes the receive path down, which ends the run
  if (x_fail_run >= fail_limit()) begin
    $display("model: receive path down on the failed-block run");
    x_fail_drops++;
    x_rx_up = 0;
    x_fail_run = 0;
  end
  if (!data_ok()) begin
    x_run = 0;
    x_rx_up = 0;
  end
  if (!locked) begin
    x_error_sum = 0;
    for (int i = 0; i < 4; i++) x_silent[i] = 0;
  end
  if (!locked) begin
    x_seen_start = 0;
    x_hdr_good = 0;
    x_hdr_run = 0;
    x_prev_valid = 0;
  end
endtask

// Rules applied at a receive block start. The link counts the block in the
// cycle after the block start tag, so the counts step after this cycle's rules.
task automatic model_block_start();
  x_count_blocks = 1;

  // A state counts only the blocks that find the partner abreast, and the
  // offer step of a fallback does not count while the partner counts down to
  // the offered set
  x_count_abreast = x_hdr_good && x_partner_state >= x_state;

  // A block with the receive path up in which codewords were released and all
  // failed extends the run of failed blocks
  if (!rx_up) begin
    x_fail_run = 0;
  end else if (x_blk_good) begin
    x_fail_run = 0;
  end else if (x_blk_released && x_fail_run < 15) begin
    x_fail_run++;
    $display("model: block without a good codeword, run %0d", x_fail_run);
  end
  x_blk_released = 0;
  x_blk_good = 0;
  x_fallback_counts = !(x_fallback == FB_OFFER && psw_pending && int'(psw_set) == x_offer_set);
  x_quality = 255 - ((x_error_sum >= 4080 ? 4080 : x_error_sum) / 16);
  x_quality_low = x_quality < int'(quality_threshold);
  x_error_sum = 0;
  if (auto_start && x_fallback == FB_IDLE && x_state == LS_DATA && link_up && fallback_enable &&
      x_quality_low) begin
    $display("model: fallback starts at quality %0d", x_quality);
    x_fallback = FB_TRAIN;
    x_fallback_blocks = 0;
    x_fallback_restarted = 1;
    restart_equalizer();
  end
endtask

task automatic model_count_blocks();
  // A timer that restarts in this cycle does not count the block
  if (x_count_blocks) begin
    if (!x_state_restarted && x_count_abreast) x_blocks++;
    if (!x_fallback_restarted && x_fallback_counts) x_fallback_blocks++;
  end
  if (x_state == LS_DATA && link_up) x_blocks = 0;
  x_count_blocks = 0;
  x_state_restarted = 0;
  x_fallback_restarted = 0;
endtask

// Timeouts of the state and of a fallback step
task automatic model_timeouts();
  int limit;
  case (x_state)
    LS_TRAIN: limit = int'(train_timeout);
    LS_OFFER: limit = int'(offer_timeout);
    LS_DATA: limit = int'(data_timeout);
    default: limit = 0;
  endcase
  if (auto_start && limit != 0 && x_blocks >= limit) relink(RELINK_TIMEOUT);
  limit = x_fallback == FB_TRAIN ? int'(train_timeout) : x_fallback == FB_OFFER ? int'(offer_timeout) : 0;
  if (limit != 0 && x_fallback_blocks >= limit) begin
    $display("model: fallback abandoned in step %0d", x_fallback);
    if (x_fallback == FB_OFFER) begin
      // Take the offer back, so the header offers the set the partner runs,
      // and hold the withdrawn set while a countdown to it can still arrive
      x_offer_set = x_live_set;
      x_offer_taps = x_live_taps;
      x_withdrawn++;
      x_fallback = FB_HOLD;
      x_fallback_blocks = 0;
      x_fallback_restarted = 1;
    end else begin
      x_fallback = FB_IDLE;
    end
  end
endtask

// Rules applied at a header outcome
task automatic model_header(bit good, hdr_msg_t msg);
  // A partner that reports its receive path down has lost the old schedule of this end
  if (own_tx_up && good && !msg.rx_up) x_tx_hold = 0;
  if (!locked) return;
  if (!good) begin
    x_hdr_good = 0;
    if (x_seen_start && x_hdr_run < 15) x_hdr_run++;
    return;
  end
  x_partner_state = msg.state;
  x_partner_rx_up = msg.rx_up;
  if (auto_start && (x_state == LS_OFFER || x_state == LS_DATA) && x_prev_valid && msg.state < x_prev_state) begin
    relink(RELINK_PARTNER);
  end else if (auto_start && x_state == LS_TRAIN && x_prev_valid && msg.state < x_prev_state) begin
    // A partner that goes back while this end trains restarts training
    x_partner_back++;
    restart_equalizer();
  end

  x_prev_valid = 1;
  x_prev_state = msg.state;
  x_seen_start = 1;
  x_hdr_good = 1;
  x_hdr_run = 0;
  if (auto_start && (x_state == LS_OFFER || x_state == LS_DATA) && msg.offer_valid &&
      (msg.state == LS_OFFER || msg.state == LS_DATA) &&
      (!x_loaded || int'(msg.offer_set) != x_load_set)) begin
    x_loaded = 1;
    x_load_seq = (x_load_seq + 1) % 16;
    x_load_set = int'(msg.offer_set);
    x_load_taps = msg.offer_taps;
    $display("model: load of set %0d", x_load_set);
    if (x_state == LS_OFFER) enter(LS_DATA);
  end
endtask

// Rules applied to a codeword at the equalizer and at its release
task automatic model_cw_end(int num, int loud);
  if (!locked) return;
  x_silent[num%4] = loud < LoudLimit;
  x_rx_up = expect_rx_up();
endtask

task automatic model_release(int num, int fail, int corrected);
  bit bad;
  bad = fail != 0 || x_silent[num%4] != 0;
  if (locked) x_silent[num%4] = 0;
  if (rx_up) begin
    x_blk_released = 1;
    if (!bad) x_blk_good = 1;
  end
  if (!data_ok() || bad) x_run = 0;
  else if (x_run < 255) x_run++;
  x_rx_up = expect_rx_up();
  if (locked && x_error_sum < 4080) x_error_sum += bad ? 32 : corrected;

  // Three failed codewords in a row hold the decision-directed path while a
  // fallback can follow, and a good one ends the hold outside a fallback
  x_fail_count = bad ? (x_fail_count < 3 ? x_fail_count + 1 : 3) : 0;
  if (bad && x_fail_count >= 3 && auto_start && fallback_enable && link_up) begin
    x_dd_hold = 1;
    x_hold_set = 1;
  end
  if (!bad && x_fallback == FB_IDLE) x_dd_hold = 0;
endtask

function automatic eq_mode_e expect_mode();
  if (!auto_start) return EQ_MODE_FIXED;
  case (x_state)
    LS_TRAIN, LS_OFFER: return EQ_MODE_TRAIN;
    LS_DATA: begin
      if (x_fallback != FB_IDLE) return EQ_MODE_FALLBACK;
      return int'(partner_tx_set) == x_offer_set ? EQ_MODE_DATA : EQ_MODE_TRAIN;
    end
    default: return EQ_MODE_FIXED;
  endcase
endfunction

// Enable the detector in Data unless the equalizer trains
function automatic bit expect_dd_enable();
  return x_state == LS_DATA && expect_mode() != EQ_MODE_TRAIN;
endfunction

// Hold the decision-directed path from a failed codeword to the end of the fallback
function automatic bit expect_dd_hold();
  return x_dd_hold && expect_dd_enable();
endfunction

// Compare the link with the model
task automatic check_machine(int b, string where);
  bit offering;
  machine_checks++;
  offering = auto_start && (x_state == LS_OFFER || x_state == LS_DATA);
  if (state != x_state) fail($sformatf("block %0d %0s: state %0d, expected %0d", b, where, state, x_state));
  if (rx_up != expect_rx_up() || link_tx.rx_up != expect_rx_up())
    fail($sformatf("block %0d %0s: rx_up %0d to the header %0d, expected %0d (run %0d, failed blocks %0d)",
                   b, where, rx_up, link_tx.rx_up, expect_rx_up(), x_run, x_fail_run));
  if (partner_rx_up != x_partner_rx_up)
    fail($sformatf("block %0d %0s: partner rx_up %0d, expected %0d", b, where, partner_rx_up,
                   x_partner_rx_up));
  if (link_up != expect_link_up())
    fail($sformatf("block %0d %0s: link_up %0d, expected %0d (rx_up %0d, partner %0d, tx hold %0d)", b,
                   where, link_up, expect_link_up(), expect_rx_up(), x_partner_rx_up, x_tx_hold));
  if (eq_mode != expect_mode())
    fail($sformatf("block %0d %0s: equalizer mode %0d, expected %0d", b, where, eq_mode, expect_mode()));
  if (dd_enable != expect_dd_enable())
    fail($sformatf("block %0d %0s: dd_enable %0d, expected %0d", b, where, dd_enable, expect_dd_enable()));
  if (dd_hold != expect_dd_hold())
    fail($sformatf("block %0d %0s: dd_hold %0d, expected %0d", b, where, dd_hold, expect_dd_hold()));
  if (expect_dd_hold()) hold_checks++;
  if (link_tx.offer_valid != offering ||
      (offering && (int'(link_tx.offer_set) != x_offer_set || link_tx.offer_taps != x_offer_taps)))
    fail($sformatf("block %0d %0s: offer %0d set %0d, expected %0d set %0d", b, where,
                   link_tx.offer_valid, link_tx.offer_set, offering, x_offer_set));
  if (link_tx.load_valid != 1'(x_loaded) || int'(link_tx.load_seq) != x_load_seq ||
      (x_loaded && (int'(link_tx.load_set) != x_load_set || link_tx.load_taps != x_load_taps)))
    fail($sformatf("block %0d %0s: load %0d seq %0d set %0d, expected %0d %0d %0d", b, where,
                   link_tx.load_valid, link_tx.load_seq, link_tx.load_set, x_loaded, x_load_seq,
                   x_load_set));
  if (dut_acq_restarts != x_acq_restarts)
    fail($sformatf("block %0d %0s: %0d acquisition restarts, expected %0d", b, where, dut_acq_restarts,
                   x_acq_restarts));
  if (int'(dut_relinks) != x_relinks || (x_relinks > 0 && dut_cause != x_cause))
    fail($sformatf("block %0d %0s: %0d relinks cause %0d, expected %0d cause %0d", b, where,
                   dut_relinks, dut_cause, x_relinks, x_cause));
  if (dut_fallback != (x_fallback inside {FB_TRAIN, FB_OFFER}) || int'(dut_fallbacks) != x_fallbacks)
    fail($sformatf("block %0d %0s: fallback %0d count %0d, expected %0d %0d", b, where,
                   dut_fallback, dut_fallbacks, x_fallback inside {FB_TRAIN, FB_OFFER}, x_fallbacks));
  if (int'(dut_quality) != x_quality || link_tx.link_quality != dut_quality)
    fail($sformatf("block %0d %0s: quality %0d, expected %0d", b, where, dut_quality, x_quality));
  if (link_tx.fallback_req != (x_fallback inside {FB_TRAIN, FB_OFFER}))
    fail($sformatf("block %0d %0s: fallback_req %0d", b, where, link_tx.fallback_req));
  if (link_up) link_ups_seen++;
  if (rx_up && !link_up) rx_only_seen++;
endtask

// Set the banks up at a restart as the equalizer does, in the mode of the
// cycle after the pulse
bit restart_before = 1'b0;

always @(posedge clk) begin
  if (rx_rst_n && restart_before) begin
    if (eq_mode == EQ_MODE_FALLBACK) begin
      bank_train = bank_live;
      bank_train_valid = bank_live_valid;
    end else if (eq_mode == EQ_MODE_TRAIN) begin
      bank_live_valid = 0;
    end
    bank_offer = 0;
    bank_stopped = 0;
  end
  restart_before = rx_rst_n && train_restart;
end

// Put a new offer into the bank that trains in the link's mode
task automatic bank_take_offer(thp_set_t taps);
  if (eq_mode == EQ_MODE_TRAIN) begin
    bank_live = taps;
    bank_live_valid = 1;
  end else if (eq_mode == EQ_MODE_FALLBACK) begin
    bank_train = taps;
    bank_train_valid = 1;
    bank_offer = 1;
  end
endtask

// At a partner switch the banks swap in fallback mode when the training bank
// holds an offer or the set that was live before a switch. Codewords fail when
// the live bank then holds other taps than the partner took for its new set.
task automatic model_partner_switch(int b, int set);
  thp_set_t held;
  bit held_valid;
  if (!auto_start) return;
  if (eq_mode == EQ_MODE_FALLBACK && (bank_offer || bank_stopped)) begin
    held = bank_live;
    held_valid = bank_live_valid;
    bank_live = bank_train;
    bank_live_valid = bank_train_valid;
    bank_train = held;
    bank_train_valid = held_valid;
    bank_offer = 0;
    bank_stopped = 1;
    if (!dut_fallback) x_late_switches++;
    $display("equalizer: banks switch at the partner's switch to set %0d in block %0d", set, b);
  end
  if (state == LS_DATA && partner_taps_valid[set] &&
      (!bank_live_valid || bank_live != partner_taps[set]))
    fail($sformatf("block %0d: partner switches to set %0d while the live bank holds other taps", b,
                   set));
endtask

// Partner script
int ps_train_at;
int ps_offer_at;
int ps_reset_at;
int ps_state;
int ps_offer_set;
thp_set_t ps_offer_taps;
int ps_committed;
int ps_bad_from;
int ps_bad_len;
int ps_fail_hdr_from;
int ps_fail_hdr_to;
int ps_ignore_from;
int ps_gap_at;
int ps_gap2_at;
int ps_ignore_to;
bit ps_no_offer;
int ps_own_data;
int ps_rx_from;
int ps_rx_clear_from;
int ps_rx_clear_to;
int tx_reset_block;
bit tx_reset_up;
bit tx_reset_rx_up;
bit tx_reset_rx_drop;

task automatic machine_setup();
  int value;
  auto_start = !(case_name inside {"linkup", "tx_hold", "fail_forced", "pcs_ready", "stale_report"});
  force_data = !auto_start;
  fallback_enable = 1'b1;
  hdr_fail_limit = 4'd3;
  link_up_run = 8'd6;
  quality_threshold = 8'd0;
  train_timeout = 8'd0;
  offer_timeout = 8'd0;
  data_timeout = 8'd0;
  s_report_after = 1;
  s_report_block = -1;
  ps_train_at = 2;
  ps_offer_at = 4;
  ps_reset_at = -1;
  ps_state = 0;
  ps_offer_set = 9;
  for (int t = 0; t < int'(NUM_TAPS); t++) ps_offer_taps[t] = thp_tap_t'($urandom_range(16383));
  ps_committed = -1;
  ps_bad_from = -1;
  ps_bad_len = 0;
  ps_fail_hdr_from = -1;
  ps_fail_hdr_to = -1;
  ps_ignore_from = -1;
  ps_ignore_to = -1;
  ps_gap_at = -1;
  ps_gap2_at = -1;
  ps_no_offer = 1'b0;
  ps_own_data = 0;
  ps_rx_from = 0;
  ps_rx_clear_from = -1;
  ps_rx_clear_to = -1;
  tx_reset_block = -1;
  tx_reset_up = 1'b0;
  tx_reset_rx_up = 1'b0;
  tx_reset_rx_drop = 1'b0;
  fail_blocks = 4'd2;
  for (int b = 0; b < MaxBlocks; b++) begin
    s_pcs_down[b] = 0;
    s_lock[b] = 1;
    s_block_lock[b] = 1;
    for (int k = 0; k < int'(NUM_SUBBLOCKS); k++) begin
      s_loud[b][k] = 800 + $urandom_range(188);
      s_fail[b][k] = 0;
      s_corr[b][k] = $urandom_range(3);
    end
  end
  s_lock[0] = 0;
  case (case_name)
    "linkup": begin
      // Forced Data: silence at the threshold, failures and a partner leaving Data
      link_up_run = 8'd4;
      ps_train_at = 0;
      ps_offer_at = 0;
      for (int b = 2; b < MaxBlocks; b++) begin
        for (int k = 0; k < int'(NUM_SUBBLOCKS); k++) begin
          if ($urandom_range(99) < 4) s_fail[b][k] = 1;
          case ($urandom_range(19))
            0: s_loud[b][k] = LoudLimit - 1;
            1: s_loud[b][k] = LoudLimit;
            2: s_loud[b][k] = LoudLimit + 1;
            3: s_loud[b][k] = $urandom_range(LoudLimit - 2);
            default: ;
          endcase
        end
      end
    end
    "startup": s_report_block = 3;
    "apart": begin
      // The partner starts ten blocks late and offers five blocks after that,
      // so this end waits in Train and in Offer past both timeouts
      s_report_block = 2;
      ps_train_at = 11;
      ps_offer_at = 16;
      train_timeout = 8'd3;
      offer_timeout = 8'd3;
    end
    "partner": begin
      s_report_block = 2;
      ps_reset_at = 14;
      data_timeout = 8'd12;
    end
    "relink": begin
      s_report_block = 2;
      hdr_fail_limit = 4'd2;
      s_lock[12] = 0;
      ps_fail_hdr_from = 20;
      s_block_lock[30] = 0;
    end
    "timeout": begin
      // No convergence at first, then a partner in Offer whose headers carry no offer
      train_timeout = 8'd3;
      offer_timeout = 8'd2;
      s_report_block = 12;
      ps_train_at = 2;
      ps_offer_at = 8;
      ps_no_offer = 1'b1;
    end
    "fallback": begin
      s_report_block = 2;
      quality_threshold = 8'd220;
      train_timeout = 8'd6;
      offer_timeout = 8'd6;
      ps_bad_from = 12;
      ps_bad_len = 6;

      // Fail a few codewords of two blocks, which holds the decision-directed path
      if ($value$plusargs("fail_at=%d", value)) begin
        for (int b = value; b < value + 2; b++) begin
          for (int k = 0; k < 4; k++) s_fail[b][k] = 1;
        end
      end
    end
    "partner_train": begin
      // The partner is silent for a block, then goes back from Offer to Train,
      // while this end still trains
      s_report_block = 9;
      ps_gap_at = 4;
      ps_reset_at = 6;
      train_timeout = 8'd12;
    end
    "silent_return": begin
      // The partner drops to S1-only for a block before any of its headers
      // has been decoded here, and again while this end offers
      s_report_block = 7;
      ps_train_at = 2;
      ps_offer_at = 11;
      ps_fail_hdr_from = 2;
      ps_fail_hdr_to = 6;
      ps_gap_at = 4;
      ps_gap2_at = 9;
    end
    "abandon": begin
      // The partner ignores the first fallback offer, so the offer step times
      // out, and loads the offer of the next fallback. The quality stays low
      // until the next fallback starts after the withdrawn set is released.
      s_report_block = 2;
      quality_threshold = 8'd220;
      train_timeout = 8'd6;
      offer_timeout = 8'd4;
      ps_bad_from = 12;
      ps_bad_len = 14;
      ps_ignore_from = 12;
      ps_ignore_to = 21;
    end
    "tx_reset": begin
      // The own transmitter is reset under traffic. The partner reports Data
      // for two more blocks, is silent for one as it relinks, and trains again.
      s_report_block = 2;
      data_timeout = 8'd12;
      tx_reset_block = 14;
      ps_gap_at = 17;
      ps_reset_at = 18;
    end
    "fail_run": begin
      // Every codeword of three blocks fails with the link up
      s_report_block = 2;
      for (int b = 14; b < 17; b++) begin
        for (int k = 0; k < int'(NUM_SUBBLOCKS); k++) s_fail[b][k] = 1;
      end
    end
    "rx_report": begin
      // The partner reaches Data but reports its receive path up only from
      // block 14, and down again for blocks 20 and 21
      s_report_block = 2;
      ps_rx_from = 14;
      ps_rx_clear_from = 20;
      ps_rx_clear_to = 22;
    end
    "tx_hold": begin
      // Forced Data. The own transmitter is reset in block 10, with block
      // timing or, with +unlock, while block timing is lost. The partner stays
      // in Data, reports its receive path up for two more blocks, down for two
      // and up again.
      tx_reset_block = 10;
      ps_rx_clear_from = 13;
      ps_rx_clear_to = 15;
      if ($test$plusargs("unlock")) s_block_lock[10] = 0;
    end
    "fail_forced": begin
      // Forced Data: every codeword of three blocks fails
      for (int b = 12; b < 15; b++) begin
        for (int k = 0; k < int'(NUM_SUBBLOCKS); k++) s_fail[b][k] = 1;
      end
    end
    "pcs_ready": begin
      // Forced Data: the receive PCS drops its report with the receive path up,
      // briefly, across codeword releases, after a failed codeword and for a
      // block and a half, and block timing is lost once
      s_pcs_down[8] = 300;
      s_pcs_down[11] = 3000;
      s_fail[14][13] = 1;
      s_pcs_down[14] = 3000;
      s_pcs_down[17] = BlkLen + MidPos;
      s_block_lock[22] = 0;
    end
    "stale_report": begin
      // Forced Data: the partner sends one S1-only block, as after its rx
      // reset, and later reports its receive path down for two blocks after
      // block timing of this end is lost. Both times the own receive path
      // returns before the partner's next header.
      ps_gap_at = 10;
      s_block_lock[18] = 0;
      ps_rx_clear_from = 19;
      ps_rx_clear_to = 21;
    end
    default: ;
  endcase
  if ($value$plusargs("offer_timeout=%d", value)) offer_timeout = 8'(value);
  $display("machine: auto %0d, report from block %0d, partner Train at %0d and Offer at %0d, offer timeout %0d",
           auto_start, s_report_block, ps_train_at, ps_offer_at, offer_timeout);
endtask

// Partner state, offer and commit of block b, decided at the start of block b - 1
task automatic plan_machine(int b, ref hdr_msg_t msg);
  int state_now;
  if (case_name == "linkup") begin
    state_now = (b >= 2 && b % 7 == 5) ? 0 : (b >= 2 && b % 7 == 6) ? 1 : 3;
  end else if (!auto_start) begin
    state_now = b == ps_gap_at ? 0 : 3;
  end else begin
    if (b == ps_reset_at) begin
      $display("partner: reset before block %0d", b);
      ps_train_at = b;
      ps_offer_at = b + 2;
      ps_state = 1;
    end
    if (b >= ps_offer_at && ps_state < 2) ps_state = 2;
    else if (b >= ps_train_at && ps_state < 1) ps_state = 1;
    // The partner loads the offer of this end and counts down to it
    if (ps_state == 2 && link_tx.offer_valid && ps_committed != int'(link_tx.offer_set) && !ps_no_offer) begin
      ps_state = 3;
    end
    state_now = ps_state;
    if (b == ps_gap_at || b == ps_gap2_at) state_now = 0;
  end
  p_state[b] = state_now;
  msg.state = link_state_e'(state_now);

  // The partner's receive path comes up in its second block in Data once it
  // has seen this end in Data for two blocks
  ps_own_data = state == LS_DATA ? ps_own_data + 1 : 0;
  msg.rx_up = state_now == 3 && b > 0 && p_state[b-1] == 3 && ps_own_data >= 2 && b >= ps_rx_from &&
      !(b >= ps_rx_clear_from && b < ps_rx_clear_to);
  msg.offer_valid = auto_start && state_now >= 2 && !ps_no_offer;
  msg.offer_set = 4'(ps_offer_set);
  msg.offer_taps = ps_offer_taps;
  msg.fallback_req = 1'b0;
  if (auto_start && state_now == 3 && link_tx.offer_valid &&
      ps_committed != int'(link_tx.offer_set) && m_armed == 0 && m_countdown == 0 &&
      !(b >= ps_ignore_from && b < ps_ignore_to)) begin
    p_commit[b] = 1;
    p_commit_set[b] = int'(link_tx.offer_set);
    partner_taps[link_tx.offer_set] = link_tx.offer_taps;
    partner_taps_valid[link_tx.offer_set] = 1;
    p_commit_len[b] = 1 + $urandom_range(2);
    ps_committed = int'(link_tx.offer_set);
    m_armed = 1;
    m_armed_set = p_commit_set[b];
    m_armed_len = p_commit_len[b];
    $display("partner: commits set %0d in block %0d", ps_committed, b);
  end
  for (int k = 0; k < int'(NUM_SUBBLOCKS); k++) begin
    if (state_now != 3) s_loud[b][k] = 0;
    if (ps_bad_from >= 0 && b >= ps_bad_from && b < ps_bad_from + ps_bad_len) s_corr[b][k] = 28;
  end
endtask

// Stand-ins and model steps of one cycle, after the link's inputs are set
int link_drops;
int x_stale_clears = 0;
bit last_link_up;
int s_pcs_down[MaxBlocks];
int pcs_lag = PcsLag;
int pcs_window = 0;
int pcs_drops = 0;
int pcs_returns = 0;
bit pcs_was_down = 1'b0;

task automatic machine_cycle(int lb, int lp);
  int num;
  link_state_e state_before;
  fallback_e fallback_before;
  m_cycle++;
  state_before = x_state;
  fallback_before = x_fallback;
  x_hold_set = 0;
  cur_block = lb;
  x_relinked = 1'b0;
  if (m_cycle == 1) begin
    rep_ready_block = s_report_block;
    link_drops = 0;
    last_link_up = 1'b0;
  end

  // Own transmitter: reset for 60 cycles where the script asks
  own_tx_up = !(lb == tx_reset_block && lp >= MidPos && lp < MidPos + 60);
  if (lb == tx_reset_block && lp == MidPos) begin
    tx_reset_up = link_up;
    tx_reset_rx_up = rx_up;
    $display("own transmitter: reset in block %0d with link up %0d and rx_up %0d", lb, link_up, rx_up);
  end
  if (lb >= tx_reset_block && tx_reset_rx_up && !rx_up && tx_reset_block >= 0) tx_reset_rx_drop = 1'b1;
  tx_down_cycles = own_tx_up ? -1 : tx_down_cycles + 1;
  if (tx_down_cycles >= TxDownLimit && link_up)
    fail($sformatf("block %0d: link still up %0d cycles into a tx reset", lb, tx_down_cycles));

  // Timing lock: absent in block 0 and for 400 cycles where the script drops it
  timing_lock = lb > 0 && !(s_lock[lb] == 0 && lp >= MidPos && lp < MidPos + 400);
  lock_lost = lb > 0 && s_lock[lb] == 0 && lp == MidPos;

  // Receive PCS: not ready without block timing and for PcsLag cycles after it
  // returns, as the phase is taken and the buffer refilled, and not ready in
  // the windows that the script asks for, from MidPos + 100
  if (!locked) pcs_lag = PcsLag;
  else if (pcs_lag > 0) pcs_lag--;
  if (s_pcs_down[lb] > 0 && lp == MidPos + 100) pcs_window = s_pcs_down[lb];
  else if (pcs_window > 0) pcs_window--;
  if (pcs_ready && pcs_window > 0 && rx_up) pcs_drops++;
  pcs_ready = locked && pcs_lag == 0 && pcs_window == 0;
  if (!pcs_ready) x_rx_up = 0;

  // Equalizer: clear the report after a restart, and report an offer some blocks later
  if (rep_clear_in > 0) begin
    rep_clear_in--;
    if (rep_clear_in == 0) eq_report = '0;
  end
  if (s_report_block >= 0 && !eq_report.converged && rep_clear_in == 0 &&
               (lb > rep_ready_block || (lb == rep_ready_block && lp >= MidPos))) begin
    eq_report.converged = 1'b1;
    eq_report.offer_valid = 1'b1;
    for (int t = 0; t < int'(NUM_TAPS); t++) eq_report.offer_taps[t] = thp_tap_t'($urandom_range(16383));
    bank_take_offer(eq_report.offer_taps);
    $display("equalizer: offer ready in block %0d", lb);
  end

  // Rules at a block start and at header outcomes
  if (lp == 0 && eq_valid && eq_tag.blk_start) model_block_start();
  if (hdr_valid) model_header(1'b1, hdr_msg);
  if (hdr_fail) model_header(1'b0, hdr_msg);

  // Decoder: release each codeword a fixed delay after its last symbol
  cw_valid = 1'b0;
  if (r_cycle.size() > 0 && r_cycle[0] == m_cycle) begin
    cw_valid = 1'b1;
    cw_fail = 1'(r_fail[0]);
    cw_corrected = 5'(r_corr[0]);
    cw_num_lsb = 2'(r_num[0]);
    model_release(r_num[0], r_fail[0], r_corr[0]);
    void'(r_cycle.pop_front());
    void'(r_fail.pop_front());
    void'(r_corr.pop_front());
    void'(r_num.pop_front());
  end
  // Equalizer pilot flag: a header sub-block with 64 of 128 symbols at 2 units or more is loud
  if (eq_valid && eq_tag.kind == SB_PHS && eq_tag.sym >= sym_index_t'(GUARD_LEN) &&
      eq_tag.sym < sym_index_t'(GUARD_LEN + PILOT_LEN)) begin
    if (eq_tag.sym == sym_index_t'(GUARD_LEN)) phs_loud = 0;
    if (eq >= 256 || eq <= -256) phs_loud++;
    if (eq_tag.sym == sym_index_t'(GUARD_LEN + PILOT_LEN - 1)) pilots = phs_loud >= 64;
  end
  if (eq_valid && eq_tag.kind == SB_DATA) begin
    if (eq_tag.cw_sym == 0) loud_count = 0;
    if (eq >= 256 || eq <= -256) loud_count++;
    if (eq_tag.cw_sym == cw_sym_t'(CW_SYMS - 1)) begin
      num = int'(eq_tag.sb_index);
      model_cw_end(num, loud_count);
      r_cycle.push_back(m_cycle + ReleaseDelay);
      r_fail.push_back(s_fail[lb][num]);
      r_corr.push_back(s_corr[lb][num]);
      r_num.push_back(num);
    end
  end

  model_levels();

  // Training restarts in Train when the partner's pilots return
  if (pilots && !x_pilots_before && auto_start) begin
    if (x_state == LS_TRAIN) begin
      x_silent_returns++;
      // Count a return after a gap, not the partner's first pilots
      if (!x_seen_start && x_silent_returns > 1) x_blind_returns++;
      restart_equalizer();
    end else if (x_state == LS_OFFER) begin
      x_offer_returns++;
    end
  end
  x_pilots_before = pilots;
  model_count_blocks();

  // The hold ends with the fallback, and with Data
  if (fallback_before != FB_IDLE && x_fallback == FB_IDLE && !x_hold_set) x_dd_hold = 0;
  if (state_before != LS_DATA || x_state != LS_DATA) x_dd_hold = 0;
  x_lock_before = timing_lock;
  if (!eq_report.converged) x_report_stale = 1'b0;

  if (last_link_up && !link_up) link_drops++;
  last_link_up = link_up;
  // Count a return of the receive path after a window of the script
  if (pcs_window > 0) begin
    pcs_was_down = 1'b1;
  end else if (pcs_was_down && rx_up) begin
    pcs_was_down = 1'b0;
    pcs_returns++;
  end
  // Forget the partner's report of its receive path when the own one goes down
  if (x_rx_before && !expect_rx_up()) begin
    x_partner_rx_up = 0;
    k_rx_up = 1'b0;
    x_stale_clears++;
  end
  x_rx_before = expect_rx_up();

  if (lb > 0 && (lp == WindowPos || lp == CheckPos)) begin
    check_machine(lb, lp == WindowPos ? "start" : "middle");
    if (dut_restarts != x_restarts)
      fail($sformatf("block %0d: %0d training restarts, expected %0d", lb, dut_restarts, x_restarts));
  end
endtask

// The case must have walked the path it is named after
task automatic machine_final();
  $display("machine: %0d checks, %0d checks with link up, %0d with only the receive path up, %0d link drops, %0d receive path drops on failed blocks, %0d relinks (causes 0x%0h), %0d fallbacks, %0d offers taken back, %0d bank switches after an offer was taken back, %0d returns from silence (%0d before a good header, %0d in Offer)",
           machine_checks, link_ups_seen, rx_only_seen, link_drops, x_fail_drops, x_relinks, causes_seen,
           x_fallbacks, x_withdrawn, x_late_switches, x_silent_returns, x_blind_returns, x_offer_returns);
  $display("machine: decision-directed path held in %0d checks", hold_checks);
  if (machine_checks == 0) fail("no machine check ran");
  case (case_name)
    "linkup": if (link_ups_seen == 0 || link_drops < 2) fail("the link never came up and went down twice");
    "startup": if (link_ups_seen == 0 || x_relinks != 0) fail("startup did not reach link up alone");
    "apart": if (link_ups_seen == 0 || x_relinks != 0) fail("startup did not reach link up alone");
    "partner": if (!causes_seen[RELINK_PARTNER] || !link_up) fail("no partner reset with a return to link up");
    "relink": if (!causes_seen[RELINK_TIMING] || !causes_seen[RELINK_HEADER] || !causes_seen[RELINK_S1])
      fail("not every relink trigger was seen");
    "timeout": if (timeout_states != 4'b0110) fail($sformatf("timeouts seen in states 0x%0h", timeout_states));
    "fallback": begin
      if (x_fallbacks == 0 || !link_up) fail("no fallback completed under traffic");
      if ($test$plusargs("fail_at") && hold_checks == 0) fail("decision-directed path never held");
    end
    "partner_train": if (x_partner_back == 0 || x_silent_returns == 0 || x_relinks != 0 || !link_up)
      fail("no partner reset and no return from silence seen in Train, or a relink, or no link up");
    "silent_return": if (x_blind_returns == 0 || x_offer_returns == 0 || x_relinks != 0 || !link_up)
      fail("no return from silence before a good header and in Offer, or a relink, or no link up");
    "abandon": begin
      // With a short offer timeout the partner's countdown comes after the
      // withdrawal, and the switches to and from the withdrawn set are the test
      if ($test$plusargs("late_switch")) begin
        if (x_withdrawn == 0 || x_late_switches == 0 || x_relinks != 0 || !link_up)
          fail("no partner switch to a withdrawn offer under traffic");
      end else if (x_withdrawn == 0 || x_fallbacks == 0 || x_relinks != 0 || !link_up) begin
        fail("no fallback abandoned in the offer step and then completed under traffic");
      end
    end
    "tx_reset": if (!tx_reset_up || !causes_seen[RELINK_PARTNER] || !link_up)
      fail("no tx reset with the link up and no return to link up after the partner relinked");
    "fail_run": if (!causes_seen[RELINK_FAILED] || !link_up)
      fail("no relink on a run of failed blocks with a return to link up");
    "rx_report": if (rx_only_seen == 0 || link_drops == 0 || x_relinks != 0 || !link_up)
      fail("the link did not wait for the partner's report, drop with it and return without a relink");
    "tx_hold": begin
      if (!tx_reset_up || link_drops != 1 || !link_up)
        fail("no tx reset with the link up, or no single return to link up after the partner's report");
      if (!$test$plusargs("unlock") && (!tx_reset_rx_up || tx_reset_rx_drop))
        fail("the receive path did not stay up across the tx reset");
    end
    "stale_report": if (x_stale_clears < 2 || link_drops < 2 || rx_only_seen == 0 || !link_up || !rx_up)
      fail("the receive path did not fall twice and return ahead of the link, or no return to link up");
    "fail_forced": if (x_fail_drops == 0 || x_relinks != 0 || !link_up || !rx_up)
      fail("no receive path drop on failed blocks in forced Data with a return to link up");
    "pcs_ready": if (pcs_drops < 4 || pcs_returns < 4 || !link_up || !rx_up)
      fail($sformatf("receive path dropped %0d times with the PCS and returned %0d times, against 4",
                     pcs_drops, pcs_returns));
    default: ;
  endcase
endtask
