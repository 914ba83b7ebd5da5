// Test cases of the management testbench, included in tb_mgmt

// -----------------------------------------------------------------------------
// Shared steps

// Return 1 ps after the edge that ends cycle target, when every process of
// that edge has run, so that calls are placed to the cycle
task automatic wait_cyc(longint unsigned target);
  while (cyc < target) begin
    @(posedge clk_tx);
    #(1ps);
  end
endtask

task automatic wait_rx(int unsigned n);
  repeat (n) @(posedge clk_rx);
endtask

task automatic release_tx();
  arst_tx_n = 1'b1;
  wait (rst_tx_n);
  repeat (10) @(posedge clk_tx);
endtask

// Wait for a condition on the testbench state, failing after a number of cycles
task automatic wait_loads(int unsigned count, int unsigned limit, string what);
  longint unsigned stop = cyc + limit;
  while (m_loads < count && cyc < stop) @(posedge clk_tx);
  check(m_loads >= count, $sformatf("%s: no THP switch within %0d cycles", what, limit));
endtask

task automatic wait_idle_framer(string what);
  longint unsigned stop = cyc + 6 * block_len(CwPerSb);
  while ((m_armed || m_count != '0 || m_load_due) && cyc < stop) @(posedge clk_tx);
  check(!(m_armed || m_count != '0 || m_load_due), {what, ": framer switch still pending"});
endtask

task automatic wait_sends(int unsigned count, string what);
  int unsigned n = 0;
  while (eq_sends < count && n < 20000) begin
    @(posedge clk_rx);
    n++;
  end
  check(eq_sends >= count, $sformatf("%s: equalizer commit not received", what));
endtask

task automatic wait_applies(int unsigned count, string what);
  int unsigned n = 0;
  while (eq_applies < count && n < 4 * RxBlockLen) begin
    @(posedge clk_rx);
    n++;
  end
  check(eq_applies >= count, $sformatf("%s: equalizer commit not applied", what));
endtask

// Let the snapshots catch up with the rx and client state
task automatic settle();
  repeat (300) @(posedge clk_tx);
endtask

task automatic check_thp_status(string why);
  logic [15:0] data;
  reg_read("THP_COMMIT", data);
  check(
      get("THP_COMMIT", "REFUSED", data) == m_last_refused, $sformatf(
      "%s: REFUSED reads %0d, expected %0d", why, get("THP_COMMIT", "REFUSED", data), m_last_refused
      ));
  check(get("THP_COMMIT", "LAST_SET", data) == m_last_set, $sformatf(
        "%s: LAST_SET reads %0d, expected %0d", why, get("THP_COMMIT", "LAST_SET", data), m_last_set
        ));
  check(get("THP_COMMIT", "PENDING", data) == (m_armed || m_count != '0), $sformatf(
        "%s: PENDING reads %0d", why, get("THP_COMMIT", "PENDING", data)));
  check(get("THP_COMMIT", "COMMIT", data) == 0, {why, ": COMMIT does not read 0"});
endtask

// FFE and feedback shadows
typedef struct {
  ffe_set_t   ffe;
  thp_set_t   fb;
  logic [3:0] delay;
  logic [3:0] partner_set;
} ffe_shadow_t;

commit_seq_t ffe_seq = '0;

task automatic write_ffe_shadows(ffe_shadow_t s);
  for (int i = 0; i < NUM_TAPS; i++) reg_write($sformatf("FFE_TAP%0d", i), 16'(s.ffe[i]));
  for (int i = 0; i < NUM_TAPS; i++) reg_write($sformatf("FB_TAP%0d", i), 16'(s.fb[i]) & 16'h3FFF);
  reg_write("FFE_MAIN_DELAY", put("FFE_MAIN_DELAY", "VALUE", s.delay));
  reg_write("FFE_PARTNER_SET", put("FFE_PARTNER_SET", "VALUE", s.partner_set));
endtask

function automatic ffe_shadow_t random_ffe_shadow();
  ffe_shadow_t s;
  s.ffe = random_ffe();
  s.fb = random_thp();
  s.delay = 4'($urandom);
  s.partner_set = 4'($urandom);
  return s;
endfunction

function automatic eq_cfg_t eq_expect(ffe_shadow_t s, commit_seq_t seq, bit apply_now);
  eq_cfg_t cfg;
  cfg.commit_seq = seq;
  cfg.apply_now = apply_now;
  cfg.partner_set = s.partner_set;
  cfg.fb_taps = s.fb;
  cfg.main_delay = s.delay;
  cfg.ffe_taps = s.ffe;
  return cfg;
endfunction

task automatic ffe_commit(bit apply_now);
  ffe_seq = (ffe_seq == '1) ? commit_seq_t'(1) : ffe_seq + 1'b1;
  reg_write("FFE_COMMIT", apply_now ? put("FFE_COMMIT", "APPLY", 1) : put("FFE_COMMIT", "ARM", 1));
endtask

task automatic check_ffe_status(bit armed, bit live, string why);
  logic [15:0] data;
  settle();
  reg_read("FFE_COMMIT", data);
  check(get("FFE_COMMIT", "SEQ", data) == ffe_seq, $sformatf(
        "%s: SEQ reads %0d, expected %0d", why, get("FFE_COMMIT", "SEQ", data), ffe_seq));
  check(get("FFE_COMMIT", "ARMED", data) == armed, {why, ": FFE_COMMIT.ARMED"});
  check(get("FFE_COMMIT", "LIVE", data) == live, {why, ": FFE_COMMIT.LIVE"});
  check(get("FFE_COMMIT", "ARM", data) == 0 && get("FFE_COMMIT", "APPLY", data) == 0, {
        why, ": command bits do not read 0"});
  reg_read("EQ_STATUS", data);
  check(get("EQ_STATUS", "ACTIVE_SEQ", data) == eqm_active_seq, {why, ": EQ_STATUS.ACTIVE_SEQ"});
  check(get("EQ_STATUS", "ARMED", data) == armed, {why, ": EQ_STATUS.ARMED"});
  check(get("EQ_STATUS", "LIVE", data) == live, {why, ": EQ_STATUS.LIVE"});
endtask

function automatic void set_raw_reset(string which, logic value);
  case (which)
    "mgmt": arst_mgmt_n = value;
    "tx": arst_tx_n = value;
    "rx": arst_rx_n = value;
    "client": arst_client_n = value;
    default: check(1'b0, {"unknown reset ", which});
  endcase
endfunction

// Cycles from the call of a one-frame access to its register strobe, and
// from a raw reset release to the first cycle that sees it released
int unsigned write_lat = 0;
int unsigned read_lat = 0;
int unsigned release_lat[string];

task automatic calibrate_write(string name);
  logic [15:0] data;
  bit ack;
  longint unsigned start;
  point_at(16'(addr_of(name)));
  reg_read(name, data);
  point_at(16'(addr_of(name)));
  wait_cyc(cyc + 1);
  start = cyc;
  mdio_write(phy, 5'(addr_of("IND_DATA")), data);
  write_lat = int'(wr_strobe_cyc - start);
  wait_cyc(cyc + 1);
  start = cyc;
  mdio_read(phy, 5'(addr_of("IND_DATA")), data, ack);
  read_lat = int'(rd_strobe_cyc - start);
  $display("access latency: write strobe after %0d cycles, read strobe after %0d", write_lat,
           read_lat);
endtask

task automatic calibrate_release(string which);
  longint unsigned start;
  set_raw_reset(which, 1'b0);
  repeat (20) @(posedge clk_tx);
  #(200ps);
  start = cyc;
  set_raw_reset(which, 1'b1);
  while (rst_end_cyc[which] <= start) @(posedge clk_tx);
  release_lat[which] = int'(rst_end_cyc[which] - start);
  repeat (50) @(posedge clk_tx);
  $display("%s reset: released %0d cycles after its input", which, release_lat[which]);
endtask

// Release a domain reset so that an access through IND_DATA reaches its
// register strobe near the first cycle after the release, at the offset given.
// Returns where the strobe landed relative to that cycle.
task automatic access_at_release(input string which, input int offset, input bit is_read,
                                 input string name, input logic [15:0] wdata,
                                 output logic [15:0] rdata, output int landed);
  longint unsigned now, release_at, call_at;
  bit ack;
  int unsigned lat = is_read ? read_lat : write_lat;
  point_at(16'(addr_of(name)));
  set_raw_reset(which, 1'b0);
  wait_cyc(cyc + 30);
  now = cyc;
  release_at = now + lat + 10;
  call_at = longint'(release_at) + longint'(release_lat[which]) + longint'(offset) - longint'(lat);
  fork
    begin
      wait_cyc(release_at);
      #(200ps);
      set_raw_reset(which, 1'b1);
    end
    begin
      wait_cyc(call_at);
      if (is_read) mdio_read(phy, 5'(addr_of("IND_DATA")), rdata, ack);
      else mdio_write(phy, 5'(addr_of("IND_DATA")), wdata);
    end
  join
  landed = int'((is_read ? rd_strobe_cyc : wr_strobe_cyc)) - int'(rst_end_cyc[which]);
  if (!is_read) note_write(name, wdata);
endtask

// -----------------------------------------------------------------------------
// Reset values, then a write and read-back of every register

task automatic case_regs();
  logic [15:0] value;
  logic [15:0] data;
  bit used_c22[32];
  bit used_ext[int unsigned];
  int unsigned holes = 0;
  bit ack;

  $display("step: reset values of all registers");
  check_all("reset values", 1'b1);
  check_settings("reset settings");

  $display("step: random write to every register, sparing command and self-clearing bits");
  foreach (reg_table::regs[i]) begin
    if (reg_table::regs[i].window) continue;
    value = 16'($urandom) & ~reg_table::regs[i].cmd & ~reg_table::regs[i].sc;
    reg_write(reg_table::regs[i].name, value);
  end
  check_all("after random writes", 1'b1);
  check_settings("written settings");

  $display("step: a second pass, so that every writable bit has been both 0 and 1");
  foreach (reg_table::regs[i]) begin
    if (reg_table::regs[i].window) continue;
    value = ~model[reg_table::regs[i].name] & ~reg_table::regs[i].cmd & ~reg_table::regs[i].sc;
    reg_write(reg_table::regs[i].name, value);
  end
  check_all("after inverted writes", 1'b1);
  check_settings("inverted settings");

  $display("step: addresses outside the table read 0 and ignore writes");
  foreach (reg_table::regs[i]) begin
    if (reg_table::regs[i].c22) used_c22[reg_table::regs[i].addr] = 1'b1;
    else used_ext[reg_table::regs[i].addr] = 1'b1;
  end
  for (int a = 0; a < 32; a++) begin
    if (used_c22[a]) continue;
    mdio_write(phy, 5'(a), 16'($urandom));
    mdio_read(phy, 5'(a), data, ack);
    check(ack && data == '0, $sformatf("Clause 22 register %0d reads 0x%04h", a, data));
    holes++;
  end
  foreach (reg_table::regs[i]) begin
    int unsigned probe[3];
    probe = '{
        reg_table::regs[i].addr + 1,
        reg_table::regs[i].addr + 16,
        (reg_table::regs[i].addr ^ 16'h8000)
    };
    if (reg_table::regs[i].c22) continue;
    foreach (probe[k]) begin
      if (probe[k] > 16'hFFFF || used_ext.exists(probe[k])) continue;
      used_ext[probe[k]] = 1'b1;
      ext_write_addr(16'(probe[k]), 16'($urandom));
      ext_read_addr(16'(probe[k]), data);
      check(data == '0, $sformatf("extended address 0x%04h reads 0x%04h", probe[k], data));
      holes++;
    end
  end
  $display("%0d unused addresses checked", holes);
  check_all("after writes to unused addresses", 1'b1);
endtask

// -----------------------------------------------------------------------------
// Frames for another PHY address, and frames with a short preamble

task automatic case_phy_addr();
  logic [15:0] data;
  logic [15:0] latched;
  logic [4:0] other;
  int unsigned drive_before;
  bit ack;

  $display("step: writes to other PHY addresses change nothing");
  reg_write("GAIN", 16'h0033);
  for (int k = 0; k < 6; k++) begin
    do other = 5'($urandom); while (other == phy);
    mdio_write(other, 5'(addr_of("IND_ADDR")), 16'h0123);
    expect_reg("IND_ADDR", ind_addr_model, $sformatf("write to PHY %0d", other));
    point_at(16'(addr_of("GAIN")));
    mdio_write(other, 5'(addr_of("IND_DATA")), 16'h00AA);
    expect_reg("GAIN", expect_idle("GAIN"), $sformatf("window write to PHY %0d", other));
  end

  $display("step: reads for other PHY addresses get no answer");
  for (int a = 0; a < 32; a++) begin
    if (5'(a) == phy) continue;
    drive_before = phy_drive_cycles;
    mdio_read(5'(a), 5'(addr_of("CONTROL")), data, ack);
    check(!ack && data == 16'hFFFF && phy_drive_cycles == drive_before, $sformatf(
          "PHY %0d answered a read for PHY %0d", phy, a));
  end

  $display("step: a read for another PHY does not latch a counter half");
  rx_rate = 100;
  wait_rx(12000);
  quiet();
  settle();
  reg_read("CW_CORRECTED_LO", data);
  reg_read("CW_CORRECTED_HI", latched);
  rx_rate = 100;
  wait_rx(12000);
  quiet();
  settle();
  do other = 5'($urandom); while (other == phy);
  point_at(16'(addr_of("CW_CORRECTED_LO")));
  mdio_read(other, 5'(addr_of("IND_DATA")), data, ack);
  expect_reg("CW_CORRECTED_HI", latched, "high half after a read for another PHY");
  reg_read("CW_CORRECTED_LO", data);
  reg_read("CW_CORRECTED_HI", data);
  check(data != latched, "counter high half did not move, the check above proves nothing");
  check(expected[CNT_CW_CORRECTED] >> 16 == longint'(data),
        "high half after a read for the own PHY");

  $display("step: a status read for another PHY keeps the latched link state");
  link_up = 1'b1;
  settle();
  mdio_read(other, 5'(addr_of("STATUS")), data, ack);
  expect_field("STATUS", "LINK", 0, "first read after the link came up");
  expect_field("STATUS", "LINK", 1, "second read");

  $display("step: frames with a 31-bit preamble are ignored");
  u_bfm.preamble_len = 31;
  mdio_write(phy, 5'(addr_of("IND_ADDR")), ind_addr_model ^ 16'h5A5A);
  drive_before = phy_drive_cycles;
  mdio_read(phy, 5'(addr_of("CONTROL")), data, ack);
  check(!ack && phy_drive_cycles == drive_before, "answer to a short preamble");
  u_bfm.preamble_len = 32;
  expect_reg("IND_ADDR", ind_addr_model, "write with a short preamble");
endtask

// -----------------------------------------------------------------------------
// Indirect access and its two windows

task automatic case_indirect();
  logic [15:0] words[$];
  logic [15:0] got  [$];
  logic [15:0] data;
  logic [15:0] base;

  $display("step: burst write and read of the FFE shadows through the incrementing window");
  base = 16'(addr_of("FFE_TAP0"));
  for (int i = 0; i < NUM_TAPS; i++) words.push_back(16'($urandom));
  u_bfm.ind_write_burst(phy, base, words);
  foreach (words[i]) note_write($sformatf("FFE_TAP%0d", i), words[i]);
  set_ind_addr(base + 16'(NUM_TAPS));
  expect_reg("IND_ADDR", base + 16'(NUM_TAPS), "address after a burst write");
  u_bfm.ind_read_burst(phy, base, NUM_TAPS, got);
  set_ind_addr(base + 16'(NUM_TAPS));
  foreach (words[i]) check(got[i] == words[i], $sformatf("burst read of FFE_TAP%0d", i));
  expect_reg("IND_ADDR", base + 16'(NUM_TAPS), "address after a burst read");

  $display("step: the plain window leaves the address alone");
  reg_write("IND_ADDR", base + 16'd3);
  for (int k = 0; k < 2; k++) begin
    reg_read("IND_DATA", data);
    check(data == words[3], "read through IND_DATA");
  end
  reg_write("IND_DATA", 16'hBEEF);
  note_write("FFE_TAP3", 16'hBEEF);
  expect_reg("IND_ADDR", base + 16'd3, "address after plain window accesses");
  reg_read("IND_DATA", data);
  check(data == 16'hBEEF, "write through IND_DATA");

  $display("step: the address wraps at the top of the map");
  reg_write("IND_ADDR", 16'hFFFF);
  reg_read("IND_DATA_INC", data);
  check(data == '0, "read of 0xFFFF");
  set_ind_addr(16'h0000);
  expect_reg("IND_ADDR", 16'h0000, "address after the wrap");

  $display("step: the model's indirect helpers");
  u_bfm.ind_write(phy, 16'(addr_of("HDR_AMP")), 16'h0155);
  note_write("HDR_AMP", 16'h0155);
  u_bfm.ind_read(phy, 16'(addr_of("HDR_AMP")), data);
  set_ind_addr(16'(addr_of("HDR_AMP")));
  check(data == expect_idle("HDR_AMP"), "HDR_AMP through ind_write and ind_read");
  check_all("after indirect accesses", 1'b1);
endtask

// -----------------------------------------------------------------------------
// THP commits: refusal while pending, shadow copies, commits at block starts

task automatic case_thp_commit();
  thp_set_t a, b, c;
  int hits_at = 0;
  int hits_before = 0;
  int landed;
  int error_sum = 0;
  int errors_seen = 0;
  longint unsigned call_cyc;
  int lat;
  longint unsigned block;

  release_tx();
  block = block_len(CwPerSb);
  reg_write("MODE", put("MODE", "COUNTDOWN_LEN", 2));
  manual_thp();

  $display("step: commit set 1, then a second commit while it is pending");
  a = random_thp();
  write_thp_shadows(a, 4'd1);
  thp_commit_now(a, 4'd1);
  check_thp_status("first commit");
  check(!m_last_refused, "first commit refused by the model");
  b = random_thp();
  write_thp_shadows(b, 4'd2);
  thp_commit_now(b, 4'd2);
  check_thp_status("commit while pending");
  check(m_last_refused, "commit while pending accepted by the model");
  expect_field("TX_STATUS", "SWITCH_PENDING", 1, "framer during the countdown");

  $display("step: the switch loads the first set, not the shadows written since");
  wait_loads(1, 5 * block, "first switch");
  expect_field("TX_STATUS", "TX_SET", 1, "after the first switch");
  check_thp_status("after the first switch");

  $display("step: commit the shadows written while the first commit was pending");
  thp_commit_now(b, 4'd2);
  check(!m_last_refused, "commit after the switch refused by the model");
  check_thp_status("second commit");
  c = random_thp();
  write_thp_shadows(c, 4'd3);
  wait_loads(2, 5 * block, "second switch");
  expect_field("TX_STATUS", "TX_SET", 2, "after the second switch");

  $display("step: commits timed around the block start that ends a countdown");
  reg_write("MODE", put("MODE", "COUNTDOWN_LEN", 1));
  for (int attempt = 0; attempt < 16 && (hits_at < 2 || hits_before < 1); attempt++) begin
    longint unsigned blk0;
    longint unsigned switch_cyc;
    int unsigned loads_before;
    int offset;
    thp_set_t d;
    thp_set_t e;
    wait_idle_framer("before an aligned attempt");
    // Commit d just after a block start, so that it switches two blocks later
    d = random_thp();
    write_thp_shadows(d, 4'(4 + attempt));
    point_at(16'(addr_of("THP_COMMIT")));
    @(posedge blk_start);
    repeat (2) @(posedge clk_tx);
    blk0 = blk_cyc;
    switch_cyc = blk0 + 2 * block;
    thp_commit_now(d, 4'(4 + attempt));
    check(!m_last_refused, "aligned attempt: first commit refused");
    // Change one tap, and measure the latency with a commit during the countdown
    e = d;
    e[0] = thp_tap_t'($urandom);
    reg_write("THP_TAP0", 16'(e[0]) & 16'h3FFF);
    reg_write("THP_SET", put("THP_SET", "VALUE", 12 - attempt));
    point_at(16'(addr_of("THP_COMMIT")));
    wait_cyc(cyc + 1);
    call_cyc = cyc;
    commit_queue.push_back('{e, 4'(12 - attempt)});
    mdio_write(phy, 5'(addr_of("IND_DATA")), put("THP_COMMIT", "COMMIT", 1));
    repeat (4) @(posedge clk_tx);
    if (attempt == 0) lat = int'(commit_cyc - call_cyc);
    check(m_last_refused, "aligned attempt: commit during the countdown accepted");
    // Aim the timed commit at -1, 0 or 1, corrected by the mean error so far
    offset = (attempt % 3) - 1 - (errors_seen == 0 ? 0 : (error_sum + errors_seen / 2) / errors_seen);
    loads_before = m_loads;
    wait_cyc(switch_cyc + longint'(offset) - lat);
    commit_queue.push_back('{e, 4'(12 - attempt)});
    mdio_write(phy, 5'(addr_of("IND_DATA")), put("THP_COMMIT", "COMMIT", 1));
    repeat (4) @(posedge clk_tx);
    landed = int'(commit_cyc) - int'(switch_cyc);
    $display("attempt %0d: commit %0d cycles from the switching block start, %s", attempt, landed,
             m_last_refused ? "refused" : "accepted");
    error_sum += landed - offset;
    errors_seen++;
    if (landed == 0) hits_at++;
    if (landed < 0) hits_before++;
    check(m_last_refused == (landed < 0), $sformatf(
          "commit %0d cycles from the switching block start: refused %0d", landed, m_last_refused));
    check_thp_status($sformatf("aligned attempt %0d", attempt));
    // Expect d at that block start, and e later if the commit was accepted
    wait_loads(loads_before + 1, 3 * block, "aligned attempt");
    if (!m_last_refused) wait_loads(loads_before + 2, 3 * block, "switch after an aligned commit");
  end
  check(hits_at >= 1, "no commit landed exactly on a switching block start");
  check(hits_before >= 1, "no commit landed just before a switching block start");

  $display("step: with AUTO_START set a commit is refused and never reaches the framer");
  wait_idle_framer("before the commits with AUTO_START set");
  reg_write("LINK_CTRL", model["LINK_CTRL"] | 16'(put("LINK_CTRL", "AUTO_START", 1)));
  begin
    int unsigned commits = m_commits;
    int unsigned loads = m_loads;
    logic [3:0] last_set = m_last_set;
    logic [3:0] tx_set_before = m_tx_set;
    c = random_thp();
    write_thp_shadows(c, 4'd14);
    thp_commit_now(c, 4'd14);
    check(m_last_refused, "commit with AUTO_START set accepted by the model");
    check_thp_status("commit with AUTO_START set");
    check(m_commits == commits, "a commit with AUTO_START set reached the framer");
    expect_field("TX_STATUS", "SWITCH_PENDING", 0, "framer after a commit with AUTO_START set");
    repeat (3 * block) @(posedge clk_tx);
    check(m_loads == loads && m_last_set == last_set, "a commit with AUTO_START set switched THP");
    expect_field("TX_STATUS", "TX_SET", int'(tx_set_before), "three blocks after a commit with AUTO_START set");

    $display("step: the same shadows commit once AUTO_START is cleared");
    manual_thp();
    thp_commit_now(c, 4'd14);
    check(!m_last_refused, "commit after AUTO_START was cleared refused by the model");
    check_thp_status("commit after AUTO_START was cleared");
    wait_loads(loads + 1, 3 * block, "switch after AUTO_START was cleared");
    expect_field("TX_STATUS", "TX_SET", 14, "after the switch with AUTO_START cleared");
  end
  $display("%0d commits, %0d refused, %0d at a block start, %0d switches", m_commits, m_refusals,
           m_at_block_start, m_loads);
endtask

// -----------------------------------------------------------------------------
// FFE commits: arming for a partner set, immediate application, rx reset

task automatic case_ffe_commit();
  ffe_shadow_t f1, f2, f3, f4;
  int unsigned sends;
  int unsigned applies;

  $display("step: arm a commit for partner set 5");
  f1 = random_ffe_shadow();
  f1.partner_set = 4'd5;
  write_ffe_shadows(f1);
  sends   = eq_sends;
  applies = eq_applies;
  ffe_commit(1'b0);
  wait_sends(sends + 1, "armed commit");
  check(eq_sent[$] == eq_expect(f1, ffe_seq, 1'b0), "armed commit carries the wrong word");
  wait_rx(3 * RxBlockLen);
  check(eq_applies == applies, "armed commit applied without the partner's switch");
  check_ffe_status(1'b1, 1'b0, "armed commit");

  $display("step: shadow writes while the commit is armed");
  f2 = random_ffe_shadow();
  f2.partner_set = 4'd6;
  write_ffe_shadows(f2);
  settle();
  check(eq_sends == sends + 1, "shadow write sent a commit");
  check(eqm_armed_cfg == eq_expect(f1, ffe_seq, 1'b0), "armed set changed by a shadow write");

  $display("step: the partner announces set 5");
  psw_request = 5;
  wait_applies(applies + 1, "partner switch");
  check(eqm_active == eq_expect(f1, ffe_seq, 1'b0), "equalizer runs the wrong set");
  check_ffe_status(1'b0, 1'b1, "after the partner switch");
  check(eq_sends == sends + 1, "live commit sent again");

  $display("step: a settings write sends the settings, not the commit again");
  reg_write("GAIN", 16'($urandom));
  check_settings("gain written with a live commit");
  wait_rx(RxBlockLen);
  check(eq_sends == sends + 1 && !eqm_armed, "settings write sent the commit again");

  $display("step: apply the shadows at the next block start");
  sends   = eq_sends;
  applies = eq_applies;
  ffe_commit(1'b1);
  wait_sends(sends + 1, "immediate commit");
  check(eq_sent[$] == eq_expect(f2, ffe_seq, 1'b1), "immediate commit carries the wrong word");
  wait_applies(applies + 1, "immediate commit");
  check(eqm_active == eq_expect(f2, ffe_seq, 1'b1), "equalizer runs the wrong set");
  check_ffe_status(1'b0, 1'b1, "after the immediate commit");

  $display("step: a commit for a set the partner never announces stays armed");
  f3 = random_ffe_shadow();
  f3.partner_set = 4'd9;
  write_ffe_shadows(f3);
  sends   = eq_sends;
  applies = eq_applies;
  ffe_commit(1'b0);
  wait_sends(sends + 1, "commit for set 9");
  psw_request = 3;
  wait_rx(4 * RxBlockLen);
  check(eq_applies == applies, "commit for set 9 applied");
  check_ffe_status(1'b1, 1'b0, "commit for set 9");

  $display("step: an immediate commit replaces the armed one");
  ffe_commit(1'b1);
  wait_sends(sends + 2, "replacing commit");
  wait_applies(applies + 1, "replacing commit");
  check(eqm_active == eq_expect(f3, ffe_seq, 1'b1), "equalizer runs the wrong set");
  check_ffe_status(1'b0, 1'b1, "after the replacing commit");

  $display("step: an rx reset alone brings the live set back without any MDIO write");
  sends   = eq_sends;
  applies = eq_applies;
  pulse_reset("rx", 2000000);
  wait (rst_rx_n);
  check(eqm_active_seq == '0, "equalizer model not reset");
  wait_sends(sends + 1, "after the rx reset");
  check(eq_sent[$] == eq_expect(f3, ffe_seq, 1'b1), "word after the rx reset");
  wait_applies(applies + 1, "after the rx reset");
  check(eqm_active == eq_expect(f3, ffe_seq, 1'b1), "equalizer set after the rx reset");
  check_ffe_status(1'b0, 1'b1, "after the rx reset");
  check_settings("after the rx reset");

  $display("step: an armed commit comes back armed after an rx reset");
  f4 = random_ffe_shadow();
  f4.partner_set = 4'd11;
  write_ffe_shadows(f4);
  ffe_commit(1'b0);
  wait_sends(sends + 2, "commit for set 11");
  sends   = eq_sends;
  applies = eq_applies;
  pulse_reset("rx", 1500000);
  wait (rst_rx_n);
  wait_sends(sends + 1, "armed commit after the rx reset");
  check(eq_sent[$] == eq_expect(f4, ffe_seq, 1'b0), "armed word after the rx reset");
  wait_rx(3 * RxBlockLen);
  check(eq_applies == applies, "armed commit applied after the rx reset");
  check_ffe_status(1'b1, 1'b0, "armed after the rx reset");
  psw_request = 11;
  wait_applies(applies + 1, "partner switch to set 11");
  check(eqm_active == eq_expect(f4, ffe_seq, 1'b0), "equalizer runs the wrong set");
  check_ffe_status(1'b0, 1'b1, "after the switch to set 11");
endtask

// -----------------------------------------------------------------------------
// Counters read while they count

task automatic case_counters();
  longint unsigned value;
  logic [15:0] previous_high[NumCounters];
  int unsigned crossings[NumCounters];
  int pick;

  release_tx();
  foreach (crossings[i]) begin
    crossings[i] = 0;
    previous_high[i] = '0;
  end

  $display("step: read counters in halves while every domain counts");
  tx_rate = 100;
  rx_rate = 100;
  client_rate = 60;
  for (int k = 0; k < 70; k++) begin
    pick = (k % 2 == 0) ? int'(CNT_CW_CORRECTED) : (k % 4 == 1) ? int'(CNT_TX_IDLE_INSERT) :
        $urandom_range(NumCounters - 1);
    read_counter(pick, value);
    if (value[31:16] != previous_high[pick]) crossings[pick]++;
    previous_high[pick] = value[31:16];
    if (k % 10 == 9) $display("%0d reads, %s at %0d", k + 1, counter_names[pick], value);
  end
  check(crossings[CNT_CW_CORRECTED] >= 10, $sformatf(
        "CW_CORRECTED crossed a 16-bit boundary between reads only %0d times",
        crossings[CNT_CW_CORRECTED]
        ));
  check(crossings[CNT_TX_IDLE_INSERT] >= 2, $sformatf(
        "TX_IDLE_INSERT crossed a 16-bit boundary between reads only %0d times",
        crossings[CNT_TX_IDLE_INSERT]
        ));

  $display("step: exact totals once the events stop");
  quiet();
  check_counters("after traffic");

  $display("step: counters ignore writes");
  foreach (counter_names[i]) begin
    reg_write({counter_names[i], "_LO"}, 16'($urandom));
    reg_write({counter_names[i], "_HI"}, 16'($urandom));
  end
  check_counters("after writes to the counters");
endtask

// -----------------------------------------------------------------------------
// Status registers

task automatic case_status();
  logic [15:0] data;
  logic [15:0] fill;

  $display("step: link status latches low");
  expect_field("STATUS", "LINK", 0, "link down");
  @(posedge clk_rx) link_up <= 1'b1;
  settle();
  expect_field("STATUS", "LINK", 0, "first read after the link came up");
  expect_field("STATUS", "LINK", 1, "second read");
  expect_field("STATUS", "LINK", 1, "third read");
  // Keep the snapshot busy, so that a short drop is seen only through the
  // drop count and not as a snapshot with the link down
  rx_rate = 100;
  for (int k = 0; k < 6; k++) begin
    wait_rx($urandom_range(40, 1));
    @(posedge clk_rx) link_up <= 1'b0;
    @(posedge clk_rx) link_up <= 1'b1;
    settle();
    expect_field("STATUS", "LINK", 0, $sformatf("read after one-cycle drop %0d", k));
    expect_field("STATUS", "LINK", 1, "read after that");
  end
  quiet();
  repeat (2) begin
    @(posedge clk_rx) link_up <= 1'b0;
    @(posedge clk_rx) link_up <= 1'b1;
    wait_rx(200);
  end
  expect_field("STATUS", "LINK", 0, "read after two drops");
  expect_field("STATUS", "LINK", 1, "read after that");
  @(posedge clk_rx) link_up <= 1'b0;
  settle();
  expect_field("STATUS", "LINK", 0, "link down, first read");
  expect_field("STATUS", "LINK", 0, "link down, second read");
  reg_read("STATUS", data);
  check((data & ~mask_of("STATUS", "LINK")) == (reg_named("STATUS").reset & ~mask_of(
        "STATUS", "LINK")), "fixed status bits");

  $display("step: timing loop status follows its inputs");
  for (int k = 0; k < 6; k++) begin
    @(posedge clk_rx);
    timing_status <= '{
        lock: 1'($urandom),
        gear: 2'($urandom_range(2)),
        dd: 1'($urandom),
        freq_word: freq_word_t'($urandom),
        dd_offset: TIM_TED_W'($urandom)
    };
    settle();
    expect_field("TIM_STATUS", "LOCK", timing_status.lock, "timing status");
    expect_field("TIM_STATUS", "GEAR", timing_status.gear, "timing status");
    expect_field("TIM_STATUS", "DD", timing_status.dd, "timing status");
    expect_field("TIM_FREQ_LO", "VALUE", timing_status.freq_word[15:0], "timing status");
    expect_field("TIM_FREQ_HI", "VALUE", timing_status.freq_word[23:16], "timing status");
    expect_field("TIM_DD_OFFSET", "VALUE", {timing_status.dd_offset}, "timing status");
  end
  @(posedge clk_rx) timing_status <= '0;
  settle();

  $display("step: receive status follows its inputs");
  for (int k = 0; k < 6; k++) begin
    @(posedge clk_rx);
    link_state <= link_state_e'($urandom_range(3));
    link_up <= 1'($urandom);
    rx_up <= 1'($urandom);
    locked <= 1'($urandom);
    phase_locked <= 1'($urandom);
    partner_state <= link_state_e'($urandom_range(3));
    partner_rx_up <= 1'($urandom);
    partner_tx_set <= 4'($urandom);
    partner_next_set <= 4'($urandom);
    partner_switch_pending <= 1'($urandom);
    ebuf_fill <= qph_msd2_pkg::fill_t'($urandom_range(64));
    relink_count <= 16'($urandom);
    fallback_count <= 16'($urandom);
    link_quality <= 8'($urandom);
    relink_cause <= relink_cause_e'($urandom_range(5));
    link_fallback <= 1'($urandom);
    settle();
    expect_field("LINK_STATUS", "STATE", link_state, "rx status");
    expect_field("LINK_STATUS", "LINK_UP", link_up, "rx status");
    expect_field("LINK_STATUS", "LOCKED", locked, "rx status");
    expect_field("LINK_STATUS", "PHASE_LOCKED", phase_locked, "rx status");
    expect_field("LINK_STATUS", "RX_UP", rx_up, "rx status");
    expect_field("LINK_STATUS", "PARTNER_RX_UP", partner_rx_up, "rx status");
    expect_field("LINK_STATUS", "PARTNER_STATE", partner_state, "rx status");
    expect_field("PARTNER_SETS", "TX_SET", partner_tx_set, "rx status");
    expect_field("PARTNER_SETS", "NEXT_SET", partner_next_set, "rx status");
    expect_field("PARTNER_SETS", "SWITCH_PENDING", partner_switch_pending, "rx status");
    expect_field("EBUF_FILL", "VALUE", ebuf_fill, "rx status");
    expect_field("RELINK_COUNT", "VALUE", relink_count, "rx status");
    expect_field("FALLBACK_COUNT", "VALUE", fallback_count, "rx status");
    expect_field("LINK_MONITOR", "QUALITY", link_quality, "rx status");
    expect_field("LINK_MONITOR", "CAUSE", relink_cause, "rx status");
    expect_field("LINK_MONITOR", "FALLBACK", link_fallback, "rx status");
  end

  $display("step: transmit status and the fill sample");
  release_tx();
  @(posedge clk_tx iff blk_start);
  @(posedge clk_tx iff blk_start);
  expect_field("TX_BLOCK_COUNT", "VALUE", blk_count, "block counter");
  expect_field("TX_STATUS", "TX_SET", 0, "tx status");
  expect_field("TX_STATUS", "COUNTDOWN", 0, "tx status");
  expect_field("TX_STATUS", "SWITCH_PENDING", 0, "tx status");
  for (int k = 0; k < 3; k++) begin
    fill = 16'($urandom_range(32));
    @(posedge clk_tx);
    tx_fill <= 6'(fill);
    tx_fill_valid <= 1'b1;
    @(posedge clk_tx);
    tx_fill_valid <= 1'b0;
    tx_fill <= 6'($urandom_range(32));
    expect_field("TX_FILL", "VALUE", fill, "fill sample");
  end
endtask

// -----------------------------------------------------------------------------
// Management reset alone

task automatic case_mgmt_reset();
  logic [15:0] value;
  eq_cfg_t active_before;
  int unsigned sends;
  logic [15:0] blk_before;
  int unsigned falls_tx, falls_rx, falls_client;
  int unsigned low_cycles;
  thp_set_t pending_taps;
  longint unsigned first_rise;

  release_tx();
  $display("step: load registers, commits and counters");
  foreach (reg_table::regs[i]) begin
    if (reg_table::regs[i].window || reg_table::regs[i].c22) continue;
    value = 16'($urandom) & ~reg_table::regs[i].cmd & ~reg_table::regs[i].sc;
    reg_write(reg_table::regs[i].name, value);
  end
  reg_write("MODE", put("MODE", "COUNTDOWN_LEN", 3) | put("MODE", "FORCE_DATA", 1));
  manual_thp();
  write_ffe_shadows(random_ffe_shadow());
  sends = eq_sends;
  ffe_commit(1'b1);
  wait_sends(sends + 1, "commit before the management reset");
  wait_applies(1, "commit before the management reset");
  pending_taps = random_thp();
  write_thp_shadows(pending_taps, 4'd7);
  thp_commit_now(pending_taps, 4'd7);
  tx_rate = 50;
  rx_rate = 50;
  client_rate = 50;
  repeat (5000) @(posedge clk_tx);
  quiet();
  check_counters("before the management reset");
  check_settings("before the management reset");

  $display("step: management reset alone, with a frame from the first cycle after it");
  active_before = eqm_active;
  sends = eq_sends;
  blk_before = blk_count;
  falls_tx = rst_falls["tx"];
  falls_rx = rst_falls["rx"];
  falls_client = rst_falls["client"];
  arst_mgmt_n = 1'b0;
  #(500ns);
  // Release just after an edge, and start the frame so that its first MDC
  // rising edge falls in the first cycle that sees the reset released
  @(posedge clk_tx);
  low_cycles = (mdc_low_ps + TxPeriod - 1) / TxPeriod;
  fork
    begin
      #((TxPeriod * low_cycles + 200) * 1ps);
      arst_mgmt_n = 1'b1;
    end
    begin
      #((TxPeriod * (low_cycles + 2) + TxPeriod / 2 - mdc_low_ps) * 1ps);
      mdio_write(phy, 5'(addr_of("IND_ADDR")), 16'h0113);
    end
    begin
      @(posedge mdc);
      first_rise = cyc + 1;
    end
  join
  $display("first MDC rising edge in cycle %0d after the reset release",
           int'(first_rise) - int'(rst_end_cyc["mgmt"]));
  check(first_rise == rst_end_cyc["mgmt"], "first MDC edge not in the first cycle after the reset");
  reset_model();
  clear_expected();
  foreach (last_read[i]) last_read[i] = 0;
  m_last_set = 4'(get("THP_COMMIT", "LAST_SET", reg_named("THP_COMMIT").reset));
  m_live_taps = '0;
  m_live_set = '0;
  m_last_refused = 1'(get("THP_COMMIT", "REFUSED", reg_named("THP_COMMIT").reset));
  set_ind_addr(16'h0113);
  expect_reg("IND_ADDR", 16'h0113, "frame started with the reset release");

  $display("step: registers and counters are back at their reset values");
  check_all("after the management reset", 1'b0);
  check_settings("after the management reset");
  check(
      rst_falls["tx"] == falls_tx && rst_falls["rx"] == falls_rx &&
        rst_falls["client"] == falls_client,
      "a datapath was reset with the registers");
  check(eq_sends == sends && eqm_active == active_before, "equalizer set changed");
  check(blk_count != blk_before || blk_start, "framer stopped");
  check_thp_status("after the management reset");
  wait_idle_framer("THP switch pending across the management reset");

  $display("step: counting resumes from zero");
  rx_rate = 50;
  client_rate = 50;
  tx_rate = 50;
  repeat (3000) @(posedge clk_tx);
  quiet();
  check_counters("after the management reset");
endtask

// -----------------------------------------------------------------------------
// tx domain reset alone

task automatic case_tx_reset();
  logic [15:0] value;
  logic [15:0] data;
  int landed;
  int hits = 0;
  int error_sum = 0;
  int errors_seen = 0;
  logic [3:0] set;
  thp_set_t live;
  thp_set_t pending;

  release_tx();
  $display("step: load registers and counters");
  foreach (reg_table::regs[i]) begin
    if (reg_table::regs[i].window || reg_table::regs[i].c22) continue;
    value = 16'($urandom) & ~reg_table::regs[i].cmd & ~reg_table::regs[i].sc;
    reg_write(reg_table::regs[i].name, value);
  end
  reg_write("MODE", put("MODE", "COUNTDOWN_LEN", 1));
  manual_thp();
  live = random_thp();
  write_thp_shadows(live, 4'd3);
  thp_commit_now(live, 4'd3);
  wait_loads(1, 4 * block_len(CwPerSb), "first switch");
  check(m_live_set == 4'd3, "set 3 not live");
  // Commit a second set, pending when the reset comes
  pending = random_thp();
  write_thp_shadows(pending, 4'd4);
  thp_commit_now(pending, 4'd4);
  @(posedge blk_start);
  repeat (10) @(posedge clk_tx);
  check(thp_taps == pending && m_count != '0, "second set not pending");
  tx_rate = 50;
  repeat (4000) @(posedge clk_tx);
  quiet();
  repeat (10) @(posedge clk_tx);

  $display("step: tx reset alone keeps every register and offers the live set again");
  pulse_reset("tx", 300000);
  wait (rst_tx_n);
  repeat (20) @(posedge clk_tx);
  check(thp_taps == live && m_live_taps == live && restart_set == 4'd3,
        "THP taps after the tx reset are not those of the live set");
  check_all("after the tx reset", 1'b0);
  check_counters("after the tx reset");
  check_settings("after the tx reset");
  check_thp_status("after the tx reset");

  $display("step: THP commits with their strobe around the end of a tx reset");
  calibrate_write("THP_COMMIT");
  calibrate_release("tx");
  wait_idle_framer("before the commits at the reset release");
  for (int attempt = 0; attempt < 14 && (attempt < 7 || hits == 0); attempt++) begin
    thp_set_t taps;
    int unsigned loads_before;
    // Aim at -3 to 3, corrected by the mean error so far
    int offset = (attempt % 7) - 3 - (errors_seen == 0 ? 0 : (error_sum + errors_seen / 2) / errors_seen);
    taps = random_thp();
    set  = 4'(offset + 8);
    write_thp_shadows(taps, set);
    commit_queue.push_back('{taps, set});
    loads_before = m_loads;
    $display("offset %0d: THP commit around the end of a tx reset", offset);
    access_at_release("tx", offset, 1'b0, "THP_COMMIT", put("THP_COMMIT", "COMMIT", 1), data,
                      landed);
    repeat (3) @(posedge clk_tx);
    check(
        thp_taps == m_live_taps && restart_set == m_live_set, $sformatf(
        "THP taps after tx reset attempt %0d are not those of the live set %0d", attempt, m_live_set
        ));
    $display("offset %0d: strobe %0d cycles after the release, commit %s", offset, landed,
             m_last_refused ? "refused" : "accepted");
    error_sum += landed - offset;
    errors_seen++;
    if (landed == 0) hits++;
    // Expect a refusal when the commit, two cycles after the strobe, meets the reset
    check(m_last_refused == (landed < -2), $sformatf(
          "commit with its strobe %0d cycles from the release: refused %0d", landed, m_last_refused
          ));
    check_thp_status($sformatf("commit at offset %0d", offset));
    if (!m_last_refused)
      wait_loads(loads_before + 1, 4 * block_len(CwPerSb), "switch after the reset");
  end
  check(hits >= 1, "no access landed in the first cycle after the tx reset");
  check_all("after the tx reset attempts", 1'b0);
endtask

// -----------------------------------------------------------------------------
// rx domain reset alone

task automatic case_rx_reset();
  logic [15:0] value;
  logic [15:0] data;
  int landed;
  int hits = 0;
  int error_sum = 0;
  int errors_seen = 0;
  ffe_shadow_t f;
  int unsigned sends;
  int unsigned applies;
  logic [15:0] resets[string];
  logic [23:0] reset_freq;

  $display("step: load settings, a live commit and counters");
  foreach (reg_table::regs[i]) begin
    if (reg_table::regs[i].window || reg_table::regs[i].c22 || reg_table::regs[i].base inside {"FFE_COMMIT", "THP_COMMIT"})
      continue;
    value = 16'($urandom) & ~reg_table::regs[i].cmd & ~reg_table::regs[i].sc;
    reg_write(reg_table::regs[i].name, value);
  end
  reg_write("MODE", model["MODE"] | put("MODE", "FORCE_DATA", 1));
  f = random_ffe_shadow();
  write_ffe_shadows(f);
  ffe_commit(1'b1);
  wait_applies(1, "commit before the rx reset");
  check_settings("before the rx reset");
  rx_rate = 80;
  wait_rx(5000);
  quiet();

  $display("step: rx reset alone");
  sends = eq_sends;
  applies = eq_applies;
  arst_rx_n = 1'b0;
  wait_rx(20);
  table_resets(resets, reset_freq);
  void'(rx_cfg_diff(resets, reset_freq, "rx settings during the rx reset"));
  arst_rx_n = 1'b1;
  wait (rst_rx_n);
  check_settings("after the rx reset");
  wait_sends(sends + 1, "after the rx reset");
  wait_applies(applies + 1, "after the rx reset");
  check(eqm_active == eq_expect(f, ffe_seq, 1'b1), "equalizer set after the rx reset");
  check_all("after the rx reset", 1'b0);
  check_ffe_status(1'b0, 1'b1, "after the rx reset");
  check_counters("after the rx reset");

  $display("step: counting goes on after the rx reset");
  rx_rate = 80;
  wait_rx(5000);
  quiet();
  check_counters("after counting again");

  $display("step: writes with their strobe around the end of an rx reset");
  calibrate_write("GAIN");
  calibrate_release("rx");
  for (int attempt = 0; attempt < 40 && (attempt < 7 || hits == 0); attempt++) begin
    // Aim at -3 to 3, corrected by the mean error so far
    int offset = (attempt % 7) - 3 - (errors_seen == 0 ? 0 : (error_sum + errors_seen / 2) / errors_seen);
    access_at_release("rx", offset, 1'b0, "GAIN", 16'($urandom), data, landed);
    $display("offset %0d: strobe %0d cycles after the release", offset, landed);
    error_sum += landed - offset;
    errors_seen++;
    if (landed == 0) hits++;
    check_settings($sformatf("gain written %0d cycles from the rx release", landed));
  end
  check(hits >= 1, "no access landed in the first cycle after the rx reset");
  check_all("after the rx resets", 1'b0);
endtask

// -----------------------------------------------------------------------------
// Client domain reset alone

task automatic case_client_reset();
  logic [15:0] low, high;
  int landed;
  int hits = 0;
  int error_sum = 0;
  int errors_seen = 0;
  longint unsigned value;

  $display("step: count, then reset the client domain alone");
  client_rate = 70;
  repeat (6000) @(posedge clk_tx);
  quiet();
  check_counters("before the client reset");
  pulse_reset("client", 400000);
  wait (rst_client_n);
  check_counters("after the client reset");
  client_rate = 70;
  repeat (6000) @(posedge clk_tx);
  quiet();
  check_counters("after counting again");

  $display("step: counter reads with their strobe around the end of a client reset");
  calibrate_write("FRAME_DROP_LO");
  calibrate_release("client");
  for (int attempt = 0; attempt < 40 && (attempt < 7 || hits == 0); attempt++) begin
    // Aim at -3 to 3, corrected by the mean error so far
    int offset = (attempt % 7) - 3 - (errors_seen == 0 ? 0 : (error_sum + errors_seen / 2) / errors_seen);
    access_at_release("client", offset, 1'b1, "FRAME_DROP_LO", '0, low, landed);
    reg_read("FRAME_DROP_HI", high);
    value = {high, low};
    $display("offset %0d: strobe %0d cycles after the release, FRAME_DROP %0d", offset, landed,
             value);
    error_sum += landed - offset;
    errors_seen++;
    if (landed == 0) hits++;
    check(value == expected[CNT_FRAME_DROP], "FRAME_DROP read at the client release");
  end
  check(hits >= 1, "no access landed in the first cycle after the client reset");
endtask

// -----------------------------------------------------------------------------
// Software reset

task automatic case_sw_reset();
  logic [15:0] value;
  int unsigned falls_tx, falls_rx, falls_client;
  int unsigned sends;
  int unsigned applies;
  ffe_shadow_t f;

  release_tx();
  $display("step: load settings, a live commit and counters");
  foreach (reg_table::regs[i]) begin
    if (reg_table::regs[i].window || reg_table::regs[i].c22 || reg_table::regs[i].base inside {"FFE_COMMIT", "THP_COMMIT"})
      continue;
    value = 16'($urandom) & ~reg_table::regs[i].cmd & ~reg_table::regs[i].sc;
    reg_write(reg_table::regs[i].name, value);
  end
  f = random_ffe_shadow();
  write_ffe_shadows(f);
  ffe_commit(1'b1);
  wait_applies(1, "commit before the software reset");
  tx_rate = 50;
  rx_rate = 50;
  client_rate = 50;
  repeat (4000) @(posedge clk_tx);
  quiet();
  repeat (50) @(posedge clk_tx);

  $display("step: software reset");
  falls_tx = rst_falls["tx"];
  falls_rx = rst_falls["rx"];
  falls_client = rst_falls["client"];
  sends = eq_sends;
  applies = eq_applies;
  reg_write("CONTROL", put("CONTROL", "SW_RESET", 1));
  repeat (2000) @(posedge clk_tx);
  check(rst_falls["tx"] == falls_tx + 1, "tx domain not reset once");
  check(rst_falls["rx"] == falls_rx + 1, "rx domain not reset once");
  check(rst_falls["client"] == falls_client + 1, "client domain not reset once");
  check(!sw_rst_tx && !sw_rst_rx && !sw_rst_client, "software reset request still held");
  check(rst_falls["mgmt"] == 0, "management reset asserted");
  expect_field("CONTROL", "SW_RESET", 0, "after the software reset");

  $display("step: registers, counters and the live set survive");
  check_all("after the software reset", 1'b0);
  check_ffe_status(1'b0, 1'b1, "after the software reset");
  check_counters("after the software reset");
  check_settings("after the software reset");
  wait_sends(sends + 1, "after the software reset");
  wait_applies(applies + 1, "after the software reset");
  check(eqm_active == eq_expect(f, ffe_seq, 1'b1), "equalizer set after the software reset");
endtask

// -----------------------------------------------------------------------------
// THP loads of the startup machine

task automatic case_link_load();
  thp_set_t a, b;
  int unsigned commits;
  longint unsigned block;

  release_tx();
  block = block_len(CwPerSb);
  reg_write("MODE", put("MODE", "COUNTDOWN_LEN", 2));

  $display("step: a load from the startup machine commits its set");
  a = random_thp();
  link_send(a, 4'd5, 4'd1, 1'b1, 1'b1);
  check(m_commits == 1 && !m_last_refused, "the load did not commit");
  wait_loads(1, 5 * block, "switch to the loaded set");
  expect_field("TX_STATUS", "TX_SET", 5, "after the switch to the loaded set");
  expect_field("THP_COMMIT", "LAST_SET", 5, "load shown as the last commit");

  $display("step: the same load number sent again commits nothing");
  commits = m_commits;
  link_send(a, 4'd5, 4'd1, 1'b1, 1'b0);
  repeat (2 * block / 3) @(posedge clk_tx);
  check(m_commits == commits, "a word sent again committed");

  $display("step: a word without a valid load commits nothing");
  link_send(random_thp(), 4'd7, 4'd2, 1'b0, 1'b0);
  repeat (200) @(posedge clk_tx);
  check(m_commits == commits, "a word without load_valid committed");

  $display("step: a new load number commits the new set");
  wait_idle_framer("before the second load");
  b = random_thp();
  link_send(b, 4'd6, 4'd3, 1'b1, 1'b1);
  check(m_commits == commits + 1 && !m_last_refused, "the second load did not commit");
  wait_loads(2, 5 * block, "switch to the second loaded set");
  expect_field("TX_STATUS", "TX_SET", 6, "after the second switch");

  $display("step: an MDIO commit with AUTO_START set is refused and a load still commits");
  wait_idle_framer("before the MDIO commit");
  check(get("LINK_CTRL", "AUTO_START", model["LINK_CTRL"]) != 0, "AUTO_START is not set");
  commits = m_commits;
  a = random_thp();
  write_thp_shadows(a, 4'd9);
  thp_commit_now(a, 4'd9);
  check_thp_status("MDIO commit with AUTO_START set");
  check(m_commits == commits, "the MDIO commit reached the framer");
  a = random_thp();
  link_send(a, 4'd10, 4'd4, 1'b1, 1'b1);
  check(m_commits == commits + 1 && !m_last_refused, "the load after the refused MDIO commit did not commit");
  check_thp_status("load after the refused MDIO commit");

  $display("step: a load that meets a pending switch waits for it and then commits");
  b = random_thp();
  link_send(b, 4'd11, 4'd5, 1'b1, 1'b1);
  check(m_commits == commits + 1, "the load during the countdown reached the framer");
  expect_field("THP_COMMIT", "PENDING", 1, "countdown of the first load");
  wait_loads(3, 5 * block, "switch to the first of two loads");
  expect_field("TX_STATUS", "TX_SET", 10, "after the switch to the first of two loads");
  wait_loads(4, 5 * block, "switch to the load that waited");
  check(m_commits == commits + 2 && !m_last_refused, "the load that waited was not accepted");
  expect_field("TX_STATUS", "TX_SET", 11, "after the switch to the load that waited");
  expect_field("THP_COMMIT", "LAST_SET", 11, "load that waited shown as the last commit");

  $display("step: a newer load replaces one that waits");
  a = random_thp();
  link_send(a, 4'd12, 4'd6, 1'b1, 1'b1);
  link_send(random_thp(), 4'd13, 4'd7, 1'b1, 1'b0);
  b = random_thp();
  link_send(b, 4'd14, 4'd8, 1'b1, 1'b1);
  wait_loads(6, 8 * block, "switch to the newest load");
  check(m_commits == commits + 4, "the replaced load was committed as well");
  expect_field("TX_STATUS", "TX_SET", 14, "after the switch to the newest load");
endtask
