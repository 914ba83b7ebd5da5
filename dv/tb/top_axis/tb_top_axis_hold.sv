// Resets of A while its line pauses in a small sub-block

module tb_top_axis_hold;

  import qph_regs_pkg::*;
  import qph_frame_pkg::*;
  import tb_top_pkg::*;

  // Case settings
  string hold_case = "";
  int trials = 6;
  int lead_offset = 0;
  int lead_step = 0;
  int train = 1;
  int random_pct = 50;
  int min_held = 0;
  int reset_hold = 120;
  real warm_blocks = 1.0;

  // A packet is whole at the core once its last beat is this many client
  // cycles old: four buffer beats and the beat on the byte path, 40 bytes,
  // leave the adapter one a cycle
  localparam int WHOLE_CYCLES = 48;

  // The writer counts from the read position three client cycles old, and
  // the flush reaches the adapter at most three tx cycles after the client
  // reset, which takes hold four client edges after the fall. A start on the
  // line in this span around the fall may be counted twice. A start sent just
  // before a pause reaches the DAC only after it, hence the 260 tx cycles.
  localparam real WINDOW_BEFORE_CLIENT = 3.0;
  localparam real WINDOW_AFTER_CLIENT = 6.0;
  localparam real WINDOW_AFTER_TX = 260.0;

  int errors;
  int lead_base;
  int boundary = -1000;
  int last_unsent = -1000;
  int trials_run;
  int trials_held;
  int trials_in_small;
  longint frame_drop_total;
  longint client_cut_total;
  longint tx_cut_total;

  // Frames that B's receive adapter ends before a packet byte
  int empty_frames;

  always @(posedge tb_top.clk_client[1]) if (tb_top.rx_frame_empty[1] && tb_top.rst_client_n[1]) empty_frames++;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR %0t: hold: %s", $realtime, message);
  endfunction

  function automatic realtime client_period();
    return 2.0 * tb_top.client_half[0];
  endfunction

  function automatic realtime tx_period();
    return 2.0 * tb_top.tx_half[0];
  endfunction

  //--------------------------------------------------------------------------
  // Register access of one end, as the testbench itself does it
  //--------------------------------------------------------------------------
  task automatic c22_write(int inst, logic [4:0] address, logic [15:0] data);
    if (inst == 0) tb_top.u_mdio_a.write(tb_top.phy_addr[0], address, data);
    else tb_top.u_mdio_b.write(tb_top.phy_addr[1], address, data);
  endtask

  task automatic c22_read(int inst, logic [4:0] address, output logic [15:0] data);
    bit ack;
    if (inst == 0) begin
      tb_top.u_mdio_a.read(tb_top.phy_addr[0], address, data);
      ack = tb_top.u_mdio_a.last_ack;
    end else begin
      tb_top.u_mdio_b.read(tb_top.phy_addr[1], address, data);
      ack = tb_top.u_mdio_b.last_ack;
    end
    if (!ack) fail($sformatf("no answer to a read of register 0x%02h", address));
  endtask

  task automatic ext_read(int inst, logic [15:0] address, output logic [15:0] data);
    tb_top.ext_lock[inst].get();
    c22_write(inst, C22_IND_ADDR, address);
    c22_read(inst, C22_IND_DATA, data);
    tb_top.ext_lock[inst].put();
  endtask

  task automatic ext_write(int inst, logic [15:0] address, logic [15:0] data);
    tb_top.ext_lock[inst].get();
    c22_write(inst, C22_IND_ADDR, address);
    c22_write(inst, C22_IND_DATA, data);
    tb_top.ext_lock[inst].put();
  endtask

  task automatic read_pair(int inst, logic [15:0] address, output longint value);
    logic [15:0] low;
    logic [15:0] high;
    tb_top.ext_lock[inst].get();
    c22_write(inst, C22_IND_ADDR, address);
    c22_read(inst, C22_IND_DATA_INC, low);
    c22_read(inst, C22_IND_DATA_INC, high);
    tb_top.ext_lock[inst].put();
    value = longint'({high, low});
  endtask

  // FRAME_DROP, CLIENT_FRAME_CUT, TX_FRAME_CUT and STAT_TX_DROPPED of A
  task automatic read_counts(output longint counts[4]);
    logic [15:0] control;
    read_pair(0, EXT_FRAME_DROP_LO, counts[0]);
    read_pair(0, EXT_CLIENT_FRAME_CUT_LO, counts[1]);
    read_pair(0, EXT_TX_FRAME_CUT_LO, counts[2]);
    ext_write(0, EXT_STATS_CONTROL, 16'h0001);
    ext_read(0, EXT_STATS_CONTROL, control);
    read_pair(0, EXT_STAT_TX_DROPPED_LO, counts[3]);
  endtask

  task automatic wait_link_up(output bit up);
    logic [15:0] status[2];
    realtime limit = $realtime + tb_top.link_blocks * tb_top.block_time;
    up = 1'b0;
    while ($realtime < limit) begin
      ext_read(0, EXT_LINK_STATUS, status[0]);
      ext_read(1, EXT_LINK_STATUS, status[1]);
      if (status[0][3] && status[1][3]) begin
        up = 1'b1;
        return;
      end
      #(tb_top.block_time / 16);
    end
  endtask

  //--------------------------------------------------------------------------
  // Line schedule of A
  //--------------------------------------------------------------------------
  // Position of the DAC word at a time within its period of small and data sub-block
  function automatic int period_symbol(realtime at);
    tb_top_line line = tb_top.line[0];
    int n = int'($floor((at - line.time0) / line.period + 0.5));
    return ((n % line.period_length) + line.period_length) % line.period_length;
  endfunction

  function automatic string small_kind(realtime at);
    tb_top_line line = tb_top.line[0];
    int n = int'($floor((at - line.time0) / line.period + 0.5));
    int sb = ((n / line.period_length) % SUBBLOCKS + SUBBLOCKS) % SUBBLOCKS;
    if (sb == 0) return "S1";
    return sb % 2 == 1 ? "header" : "S2";
  endfunction

  // Start of the first small sub-block on the DAC after a time
  function automatic realtime next_small(realtime after);
    tb_top_line line = tb_top.line[0];
    realtime span = line.period_length * line.period;
    longint k = longint'($ceil((after - line.time0) / span));
    return line.time0 + real'(k) * span;
  endfunction

  //--------------------------------------------------------------------------
  // Shortest time from a first beat taken to its start on the line, in the warm-up
  //--------------------------------------------------------------------------
  task automatic calibrate();
    qph_frame_scoreboard board = tb_top.scoreboard[0];
    int used = 0;
    real lowest = 1.0e9;
    real highest = 0.0;
    foreach (board.frames[k]) begin
      qph_frame frame = board.frames[k];
      real cycles;
      if (!frame.on_line || !frame.accepted) continue;
      cycles = (frame.line_time - frame.accept_time) / client_period();
      used++;
      if (cycles < lowest) lowest = cycles;
      if (cycles > highest) highest = cycles;
    end
    lead_base = int'(lowest);
    $display("[hold] %0d warm-up frames on the line, first beat to line %0.1f to %0.1f client cycles", used, lowest,
             highest);
    if (used < 5) fail($sformatf("only %0d warm-up frames on the line", used));
  endtask

  //--------------------------------------------------------------------------
  // Packets of one trial
  //--------------------------------------------------------------------------
  task automatic offer_at(qph_frame frame, realtime at);
    tb_top.u_gmii_tx_a.push(frame);
    #(at - $realtime);
    tb_top.u_gmii_tx_a.start_next();
  endtask

  // Wait until the source of A is empty and the line has carried it all
  task automatic quiet();
    while (tb_top.u_gmii_tx_a.pending() > 0) @(posedge tb_top.clk_client[0]);
    tb_top.u_gmii_tx_a.hold = 1'b1;
    repeat (400) @(posedge tb_top.clk_client[0]);
  endtask

  // Wait until the line checker has closed the block that holds a time
  task automatic wait_line_past(realtime at);
    tb_top_line line = tb_top.line[0];
    realtime limit = $realtime + 4.0 * tb_top.block_time;
    while ((!line.locked || line.time0 <= at + 2.0 * line.period_length * line.period) && $realtime < limit)
      #(tb_top.block_time / 32);
    #(tb_top.block_time / 8);
  endtask

  //--------------------------------------------------------------------------
  // One trial: packets around a pause of the line, then the reset
  //--------------------------------------------------------------------------
  // kind is "client" or "tx". With directed set the reset falls 40 to 100
  // words into the pause and the packets are placed by lead, otherwise both
  // come at random.
  task automatic trial(string kind, string shape, bit directed, int lead, output bit last_sent);
    qph_frame_scoreboard board = tb_top.scoreboard[0];
    tb_top_line line = tb_top.line[0];
    qph_frame packets[$];
    longint start_counts[4];
    longint end_counts[4];
    longint delta[4];
    int frames_before;
    int bad_before;
    int empty_before;
    int empties;
    int sent;
    int cut_on_line;
    int whole_unsent = 0;
    int open_unsent = 0;
    int unsure_unsent = 0;
    int window_starts = 0;
    int marked = 0;
    int lost_sent = 0;
    int never_sent;
    int slack_low;
    int slack_high;
    bit maybe_begun;
    realtime pause;
    realtime fall;
    realtime first_offer;
    int symbol;
    bit in_small;
    bit up;
    string where;
    string begun_note;

    quiet();
    read_counts(start_counts);
    frames_before = line.line_frames;
    bad_before = line.line_frames_bad;
    empty_before = empty_frames + board.marked_unmatched;
    board.open_window($realtime);

    // Pick the pause and the point of the reset
    pause = next_small($realtime + (lead + 300) * client_period());
    if (directed) fall = pause + rand_range(40, 100) * tx_period() + real'($urandom % 997);
    else if (int'($urandom % 100) < random_pct) fall = pause + rand_range(0, 159) * tx_period() + real'($urandom % 997);
    else fall = pause + rand_range(160, line.period_length - 1) * tx_period() + real'($urandom % 997);
    first_offer = pause - lead * client_period();

    // The packet before them, then the train or the open packet
    packets.push_back(board.add(64, 1'b1, 12));
    case (shape)
      "open": packets.push_back(board.add(rand_range(1000, 1400), 1'b1, 12));
      "mixed": begin
        for (int k = 0; k < train; k++) packets.push_back(board.add(rand_range(6, 40), 1'b1, 12));
        packets.push_back(board.add(rand_range(600, 1400), 1'b1, 12));
      end
      default: for (int k = 0; k < train; k++) packets.push_back(board.add(rand_range(6, 40), 1'b1, 12));
    endcase
    fork
      begin
        offer_at(packets[0], first_offer - 120 * client_period());
        for (int k = 1; k < packets.size(); k++) tb_top.u_gmii_tx_a.push(packets[k]);
        #(first_offer - $realtime);
        tb_top.u_gmii_tx_a.start_next();
        tb_top.u_gmii_tx_a.hold = 1'b0;
      end
    join_none

    // Reset of A while the line pauses, or at the random point
    #(fall - $realtime);
    symbol = period_symbol($realtime);
    in_small = symbol < SMALL;
    where = in_small ? $sformatf("%s sub-block, word %0d", small_kind($realtime), symbol) :
                       $sformatf("data sub-block, word %0d", symbol - SMALL);
    if (kind == "tx") begin
      line.allow_restart(1'b1, 1'b1);
      tb_top.rst_tx_n[0] = 1'b0;
    end else begin
      tb_top.rst_client_n[0] = 1'b0;
    end
    $display("[hold] %0t: trial %0d, %s reset of A in its %s, lead %0d client cycles", $realtime, trials_run, kind,
             where, lead);
    if (directed && !in_small) fail($sformatf("the reset of trial %0d fell outside a small sub-block", trials_run));
    trials_in_small += in_small;

    // Release after a client edge
    #(reset_hold * tx_period());
    @(posedge tb_top.clk_client[0]);
    #(client_period() / 4.0);
    if (kind == "tx") tb_top.rst_tx_n[0] = 1'b1;
    else tb_top.rst_client_n[0] = 1'b1;
    wait (tb_top.u_gmii_tx_a.pending() == 0);

    // Let the link return and the line checker close the blocks of the trial
    #(tb_top.settle_blocks * tb_top.block_time);
    wait_link_up(up);
    if (!up) fail($sformatf("link not back within %0d blocks of the %s reset", tb_top.link_blocks, kind));
    if (kind == "tx") line.allow_restart(1'b0, 1'b0);
    wait_line_past(fall);
    board.close_window($realtime);
    read_counts(end_counts);
    for (int k = 0; k < 4; k++) delta[k] = end_counts[k] - start_counts[k];

    // Sort the packets by what the line and the partner show. At a tx reset
    // the block in flight never reaches the line checker, so the partner
    // alone tells which packets left A.
    sent = line.line_frames - frames_before;
    cut_on_line = line.line_frames_bad - bad_before;
    empties = empty_frames + board.marked_unmatched - empty_before;
    foreach (packets[k]) begin
      qph_frame frame = packets[k];
      bit whole = frame.end_time > 0.0 && frame.end_time <= fall - WHOLE_CYCLES * client_period();
      bit still_open = frame.accepted && (frame.end_time <= 0.0 || frame.end_time > fall) &&
          frame.accept_time < fall - WHOLE_CYCLES * client_period();
      bit left_a = kind == "tx" ? frame.delivered : k < sent;
      // A packet cut within its head matches no sent frame on the line, but
      // as the last start of the trial it is the line checker's last one
      realtime start_time = frame.on_line ? frame.line_time : (left_a && k == sent - 1 ? line.line_time : -1.0e30);
      bit near_window = !directed && kind == "client" && start_time >= fall - WINDOW_BEFORE_CLIENT * client_period() &&
          start_time <= fall + WINDOW_AFTER_CLIENT * client_period() + WINDOW_AFTER_TX * tx_period();
      string line_note = "not matched on the line";
      if (start_time > -1.0e29)
        line_note = $sformatf("start on the line %0.1f tx cycles from the reset", (start_time - fall) / tx_period());
      if (start_time > -1.0e29 && !frame.on_line) line_note = {line_note, ", head cut"};
      $display("[hold] packet %0d: %0d bytes, first beat %0.1f, last beat %0.1f client cycles before the reset, %s, delivered %0d, marked %0d",
               frame.id, frame.length(), frame.accepted ? (fall - frame.accept_time) / client_period() : -1.0,
               frame.end_time > 0.0 ? (fall - frame.end_time) / client_period() : -1.0, line_note, frame.delivered,
               frame.marked);
      window_starts += near_window;
      marked += frame.marked;
      if (k == 0 && (!frame.delivered || frame.marked))
        fail($sformatf("packet %0d ahead of trial %0d not intact at B", frame.id, trials_run));
      if (left_a) begin
        // A packet cut within its head reaches B without a packet byte or
        // marked without the number that names it
        if (!frame.delivered && !(k == sent - 1 && cut_on_line == 1 && empties == 1))
          fail($sformatf("packet %0d left A on the line and never reached B", frame.id));
        if (frame.marked || !frame.delivered) lost_sent++;
      end else begin
        if (frame.delivered) fail($sformatf("packet %0d reached B although its start never left A", frame.id));
        // The first packet lost whole at a tx reset may have left the adapter already
        if (kind == "tx" && lost_sent == 0 && whole_unsent + open_unsent + unsure_unsent == 0 && !(k == 1 && lead <= last_unsent))
          maybe_begun = 1'b1;
        if (whole) whole_unsent++;
        else if (still_open && directed) open_unsent++;
        else if (frame.accepted) unsure_unsent++;
      end
    end
    if (kind == "tx") cut_on_line = marked;

    last_sent = kind == "tx" ? packets[packets.size()-1].delivered : sent == packets.size();
    begun_note = "";
    if (maybe_begun) begun_note = ", the first lost one possibly begun";
    $display("[hold] RESULT trial %0d (%s reset, %s, lead %0d): %0d packets, %0d ended bad, %0d reached B without a number, %0d whole and %0d open never sent, %0d undecided, %0d starts near the reset%s",
             trials_run, kind, where, lead, packets.size(), cut_on_line, empties, whole_unsent, open_unsent,
             unsure_unsent, window_starts, begun_note);
    $display("[hold] RESULT trial %0d: FRAME_DROP +%0d, STAT_TX_DROPPED +%0d, CLIENT_FRAME_CUT +%0d, TX_FRAME_CUT +%0d",
             trials_run, delta[0], delta[3], delta[1], delta[2]);
    frame_drop_total += delta[0];
    client_cut_total += delta[1];
    tx_cut_total += delta[2];

    // Counts of the specification. A start sent around a client reset request
    // may be counted by the writer as well, and a packet begun before a tx
    // reset may be lost with the tx datapath without a count.
    never_sent = whole_unsent + open_unsent + unsure_unsent;
    slack_low = maybe_begun ? 1 : 0;
    slack_high = kind == "client" && window_starts > 0 ? 1 : 0;
    if (delta[3] != delta[0])
      fail($sformatf("trial %0d: STAT_TX_DROPPED +%0d, FRAME_DROP +%0d", trials_run, delta[3], delta[0]));
    if (delta[0] + delta[1] < never_sent - slack_low || delta[0] + delta[1] > never_sent + slack_high)
      fail($sformatf("trial %0d: FRAME_DROP +%0d and CLIENT_FRAME_CUT +%0d for %0d packets never sent (%0d to %0d counts expected)",
                     trials_run, delta[0], delta[1], never_sent, never_sent - slack_low, never_sent + slack_high));
    if (delta[0] < whole_unsent - slack_low || delta[0] > whole_unsent + unsure_unsent + slack_high)
      fail($sformatf("trial %0d: FRAME_DROP +%0d for %0d whole packets never sent (%0d undecided)", trials_run, delta[0],
                     whole_unsent, unsure_unsent));
    if (delta[1] < open_unsent || delta[1] > open_unsent + unsure_unsent + slack_high)
      fail($sformatf("trial %0d: CLIENT_FRAME_CUT +%0d for %0d open packets never sent (%0d undecided)", trials_run,
                     delta[1], open_unsent, unsure_unsent));
    if (kind == "tx" && delta[2] != 0) fail($sformatf("trial %0d: TX_FRAME_CUT +%0d at a tx reset", trials_run, delta[2]));
    if (kind == "client" && delta[2] != cut_on_line)
      fail($sformatf("trial %0d: TX_FRAME_CUT +%0d, %0d packets ended bad on the line", trials_run, delta[2],
                     cut_on_line));
    if (cut_on_line > 1) fail($sformatf("trial %0d: %0d packets ended bad on the line", trials_run, cut_on_line));
    if (whole_unsent + open_unsent > 0 && in_small) trials_held++;
    trials_run++;
  endtask

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  //--------------------------------------------------------------------------
  // Case
  //--------------------------------------------------------------------------
  // Find by client resets in pauses the smallest lead at which the start of
  // the last packet leaves A before the reset. Every trial is checked.
  task automatic find_boundary(string shape);
    int lead = lead_base;
    int sent_at = -1000;
    int unsent_at = -1000;
    bit sent;
    for (int k = 0; k < 10 && (sent_at < -999 || unsent_at < -999 || sent_at - unsent_at > 2); k++) begin
      trial("client", shape, 1'b1, lead, sent);
      if (sent && (sent_at < -999 || lead < sent_at)) sent_at = lead;
      if (!sent && lead > unsent_at) unsent_at = lead;
      if (sent_at < -999) lead += 4;
      else if (unsent_at < -999) lead -= 4;
      else lead = (sent_at + unsent_at) / 2;
    end
    if (sent_at < -999 || unsent_at < -999 || sent_at - unsent_at > 2 || sent_at < unsent_at) begin
      fail($sformatf("no lead found that splits sent and unsent starts (sent from %0d, unsent at %0d)", sent_at,
                     unsent_at));
      boundary = lead_base;
    end else begin
      boundary = sent_at;
      last_unsent = unsent_at;
    end
    $display("[hold] %0t: the start of the %s packet leaves A before the reset from a lead of %0d client cycles",
             $realtime, shape, boundary);
  endtask

  task automatic run();
    bit sent;
    int total;
    realtime limit;

    wait (tb_top.traffic_on);
    $display("[hold] %0t: %s case, %0d trials, warm-up traffic for %0.1f blocks", $realtime, hold_case, trials,
             warm_blocks);
    #(warm_blocks * tb_top.block_time);
    tb_top.traffic_held[0] = 1'b1;
    quiet();
    wait_line_past($realtime);
    calibrate();

    case (hold_case)
      "whole", "open": begin
        find_boundary(hold_case);
        for (int k = 0; k < trials; k++) trial("client", hold_case, 1'b1, boundary + lead_offset - k * lead_step, sent);
      end
      "tx": begin
        find_boundary("whole");
        for (int k = 0; k < trials; k++) trial("tx", "whole", 1'b1, boundary + lead_offset - k * lead_step, sent);
      end
      "random": begin
        for (int k = 0; k < trials; k++)
          trial("client", $urandom % 2 ? "mixed" : "whole", 1'b0, lead_base + rand_range(-40, 16), sent);
      end
      default: fail($sformatf("unknown hold case %s", hold_case));
    endcase

    // Final accounting against the scoreboards and the checkers of the testbench
    tb_top.u_gmii_tx_a.hold = 1'b0;
    limit = $realtime + tb_top.block_time;
    while (tb_top.scoreboard[0].next_id < tb_top.scoreboard[0].started_count() && $realtime < limit)
      #(tb_top.block_time / 64);
    tb_top.scoreboard[0].finish(0);
    tb_top.scoreboard[1].finish(0);
    tb_top.report_all();
    $display("[hold] RESULT %0d trials, %0d with the reset in a small sub-block, %0d of them with a packet never sent; FRAME_DROP +%0d, CLIENT_FRAME_CUT +%0d, TX_FRAME_CUT +%0d in all",
             trials_run, trials_in_small, trials_held, frame_drop_total, client_cut_total, tx_cut_total);
    if (trials_held < min_held)
      fail($sformatf("only %0d trials lost a packet that A never sent, at least %0d needed", trials_held, min_held));
    total = errors + tb_top.errors + tb_top.u_mdio_a.errors + tb_top.u_mdio_b.errors;
    for (int d = 0; d < 2; d++) total += tb_top.scoreboard[d].errors + tb_top.line[d].errors;
    $display("[hold] %0d errors", total);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  initial begin
    if ($value$plusargs("hold_case=%s", hold_case)) begin
      void'($value$plusargs("hold_trials=%d", trials));
      void'($value$plusargs("hold_lead=%d", lead_offset));
      void'($value$plusargs("hold_step=%d", lead_step));
      void'($value$plusargs("hold_train=%d", train));
      void'($value$plusargs("hold_random_pct=%d", random_pct));
      void'($value$plusargs("hold_min=%d", min_held));
      void'($value$plusargs("hold_cycles=%d", reset_hold));
      void'($value$plusargs("warm_blocks=%f", warm_blocks));
      run();
    end
  end

endmodule

bind tb_top tb_top_axis_hold u_hold ();
