// Statistics and payload test cases

  // Bounds of every statistic when a snapshot is taken: the value a
  // microsecond before the write and the value at the write
  realtime snap_time = 0;
  longint unsigned snap_low[NumStats];
  longint unsigned snap_high[NumStats];

  function automatic longint unsigned value_at(int index, realtime t);
    longint unsigned value = 0;
    foreach (stat_history[index][k]) if (stat_history[index][k].t <= t) value = stat_history[index][k].value;
    return value;
  endfunction

  function automatic longint unsigned counter_at(int index, realtime t);
    longint unsigned value = 0;
    foreach (history[index][k]) if (history[index][k].t <= t) value = history[index][k].value;
    return value;
  endfunction

  always @(posedge clk_tx) begin
    if (u_dut.u_stats.req_i.wr && u_dut.u_stats.req_i.addr == qph_regs_pkg::EXT_STATS_CONTROL &&
        u_dut.u_stats.req_i.wdata[0]) begin
      snap_time = $realtime;
      foreach (snap_low[i]) begin
        snap_low[i]  = value_at(i, snap_time - SnapLag);
        snap_high[i] = stat_count[i];
      end
      snap_low[StatCwCorrected]  = counter_at(CNT_CW_CORRECTED, snap_time - SnapLag);
      snap_high[StatCwCorrected] = expected[CNT_CW_CORRECTED];
      snap_low[StatCwFail]       = counter_at(CNT_CW_FAIL, snap_time - SnapLag);
      snap_high[StatCwFail]      = expected[CNT_CW_FAIL];
      foreach (snap_low[i]) begin
        snap_high[i] -= stat_deficit[i];
        snap_low[i] -= stat_deficit[i] + may_lose_total(i);
      end
    end
  end

  // Note the steps of the last rx edge when the rx reset asserts. The reset
  // clears the unit's running total before the counter can sample that step,
  // so the specification (Resets) lets it be lost.
  always @(negedge rst_rx_n) begin
    if ($realtime - rx_last_time < 2 * RxHalf * 1ps) begin
      if (rx_last_step[CNT_CW_CORRECTED] != 0)
        stat_may_lose[StatCwCorrected].push_back(rx_last_step[CNT_CW_CORRECTED]);
      if (rx_last_step[CNT_CW_FAIL] != 0) stat_may_lose[StatCwFail].push_back(rx_last_step[CNT_CW_FAIL]);
    end
  end

  function automatic longint unsigned may_lose_total(int index);
    longint unsigned total = 0;
    foreach (stat_may_lose[index][k]) total += stat_may_lose[index][k];
    return total;
  endfunction

  // Check that a shortfall is made of whole steps that a reset may have lost
  function automatic bit loss_allowed(int index, longint unsigned shortfall);
    int unsigned n = stat_may_lose[index].size();
    if (shortfall == 0) return 1'b1;
    if (n > 16) return 1'b0;
    for (int mask = 1; mask < (1 << n); mask++) begin
      longint unsigned sum = 0;
      for (int k = 0; k < n; k++) if (mask[k]) sum += stat_may_lose[index][k];
      if (sum == shortfall) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Read one 32-bit statistic, low half first
  task automatic read_stat(input int index, output longint unsigned value);
    logic [15:0] low, high;
    if (index == StatLinkQuality) begin
      reg_read(stat_names[index], low);
      value = low;
      return;
    end
    reg_read({stat_names[index], "_LO"}, low);
    reg_read({stat_names[index], "_HI"}, high);
    value = {high, low};
  endtask

  function automatic longint unsigned stat_now(int index);
    if (index == StatCwCorrected) return expected[CNT_CW_CORRECTED] - stat_deficit[index];
    if (index == StatCwFail) return expected[CNT_CW_FAIL] - stat_deficit[index];
    if (index == StatLinkQuality) return link_quality;
    return stat_count[index];
  endfunction

  // Counters only grow, so a value inside the bounds was held in the window
  function automatic bit stat_in_window(int index, longint unsigned value);
    if (index == StatLinkQuality) return value == link_quality;
    return value >= snap_low[index] && value <= snap_high[index];
  endfunction

  task automatic stats_traffic(bit on);
    traffic_pct = on ? 30 : 0;
    pulse_pct   = on ? 4 : 0;
    prbs_pct    = on ? 100 : 0;
    rx_rate     = on ? 20 : 0;
    client_rate = on ? 5 : 0;
    if (!on) begin
      wait (tx_left == 0 && rx_left == 0);
      #(3us);
    end
  endtask

  // Take a snapshot on a quiet device, restart traffic, and compare exactly
  task automatic snapshot_quiet(string why, int unsigned seq);
    longint unsigned want[NumStats];
    longint unsigned value;
    logic [15:0] control;
    stats_traffic(1'b0);
    foreach (want[i]) want[i] = stat_now(i);
    reg_write("STATS_CONTROL", put("STATS_CONTROL", "SNAPSHOT", 1));
    stats_traffic(1'b1);
    reg_read("STATS_CONTROL", control);
    check(get("STATS_CONTROL", "SEQ", control) == seq, $sformatf(
          "%s: STATS_CONTROL.SEQ reads %0d, expected %0d", why, get("STATS_CONTROL", "SEQ", control), seq));
    check(get("STATS_CONTROL", "SNAPSHOT", control) == 0, {why, ": SNAPSHOT reads 1"});
    for (int i = 0; i < NumStats; i++) begin
      read_stat(i, value);
      if (value < want[i] && loss_allowed(i, want[i] - value)) begin
        $display("%s: %s reads %0d against %0d, steps lost at an rx reset", why, stat_names[i], value, want[i]);
        stat_deficit[i] += want[i] - value;
        want[i] = value;
      end
      check(value == want[i], $sformatf("%s: %s reads %0d, expected %0d%s", why, stat_names[i], value,
            want[i], stat_may_lose[i].size() == 0 ? "" :
            $sformatf(" or less by steps of %p lost at an rx reset", stat_may_lose[i])));
      stat_may_lose[i] = {};
    end
    $display("%s: %0d statistics compared, %0d frames and %0d PRBS bits in the snapshot", why, NumStats,
             want[0] + want[4], want[14]);
  endtask

  // Take a snapshot under traffic, and find every value in the window before the command
  task automatic snapshot_busy(string why, int unsigned seq);
    longint unsigned value;
    longint unsigned values[NumStats];
    logic [15:0] control;
    reg_write("STATS_CONTROL", put("STATS_CONTROL", "SNAPSHOT", 1));
    for (int i = 0; i < NumStats; i++) begin
      read_stat(i, value);
      values[i] = value;
      check(stat_in_window(i, value), $sformatf(
            "%s: %s reads %0d, outside %0d to %0d, its values in the microsecond before the snapshot",
            why, stat_names[i], value, snap_low[i], snap_high[i]));
    end
    reg_read("STATS_CONTROL", control);
    check(get("STATS_CONTROL", "SEQ", control) == seq, $sformatf("%s: SEQ reads %0d, expected %0d", why,
          get("STATS_CONTROL", "SEQ", control), seq));

    // The values stay as latched while the counters move on
    #(5us);
    for (int i = 0; i < NumStats; i++) begin
      read_stat(i, value);
      check(value == values[i], $sformatf("%s: %s moved from %0d to %0d without a snapshot", why,
            stat_names[i], values[i], value));
    end
    $display("%s: %0d statistics inside their window", why, NumStats);
  endtask

  // The tx domain stays in reset in this case, as at power-up
  task automatic wait_stats_resets();
    #(1us);
    wait (rst_mgmt_n && rst_rx_n && rst_client_n);
    repeat (50) @(posedge clk_tx);
  endtask

  task automatic case_stats();
    logic [15:0] data;
    int unsigned seq = 0;
    clear_stats();

    // Test controls reach their domains
    expect_reg("PRBS_CONTROL", 16'h0000, "after reset");
    check(!prbs_tx_enable && !prbs_rx_enable, "PRBS enabled after reset");
    reg_write("PRBS_CONTROL", put("PRBS_CONTROL", "TX_ENABLE", 1));
    repeat (4) @(posedge clk_tx);
    check(prbs_tx_enable && !prbs_rx_enable, "TX_ENABLE alone does not enable only the generator");
    reg_write("PRBS_CONTROL", put("PRBS_CONTROL", "RX_ENABLE", 1));
    repeat (8) @(posedge clk_rx);
    check(!prbs_tx_enable && prbs_rx_enable, "RX_ENABLE alone does not enable only the checker");
    expect_field("PRBS_CONTROL", "RX_LOCKED", 0, "checker not locked");
    prbs_locked = 1'b1;
    #(2us);
    expect_field("PRBS_CONTROL", "RX_LOCKED", 1, "checker locked");
    prbs_locked = 1'b0;
    #(2us);
    expect_field("PRBS_CONTROL", "RX_LOCKED", 0, "checker lost lock");

    // Snapshots on a quiet and on a busy device
    for (int i = 0; i < NumStats; i++) expect_reg(i == StatLinkQuality ? stat_names[i] : {stat_names[i], "_LO"},
                                                 16'h0000, "before the first snapshot");
    link_quality = 8'd173;
    stats_traffic(1'b1);
    #(120us);
    snapshot_quiet("first snapshot", ++seq);
    #(20us);
    link_quality = 8'd41;
    snapshot_busy("snapshot under traffic", ++seq);
    #(20us);
    snapshot_quiet("third snapshot", ++seq);

    // Datapath resets clear no statistic
    stats_traffic(1'b0);
    pulse_reset("client", 200_000);
    pulse_reset("rx", 200_000);
    wait_stats_resets();
    stats_traffic(1'b1);
    #(30us);
    snapshot_quiet("after client and rx resets", ++seq);

    // A software reset leaves them too
    reg_write("CONTROL", put("CONTROL", "SW_RESET", 1));
    wait_stats_resets();
    #(30us);
    snapshot_quiet("after a software reset", ++seq);
    stats_traffic(1'b0);

    // The management reset clears the bank, the number and the controls
    pulse_reset("mgmt", 200_000);
    wait_stats_resets();
    reset_model();
    clear_expected();
    clear_stats();
    reg_read("STATS_CONTROL", data);
    check(data == 16'h0000, $sformatf("STATS_CONTROL reads 0x%04h after the management reset", data));
    expect_reg("PRBS_CONTROL", 16'h0000, "after the management reset");
    for (int i = 0; i < NumStats; i++) expect_reg(i == StatLinkQuality ? stat_names[i] : {stat_names[i], "_LO"},
                                                 16'h0000, "after the management reset");
    link_quality = 8'd200;
    stats_traffic(1'b1);
    #(20us);
    snapshot_quiet("after the management reset", 1);
    stats_traffic(1'b0);
  endtask
