// Register reset steps, included in the steps class of tb_top

    static string regs_live_names[2] = '{"FFE_COMMIT", "EQ_STATUS"};

    // Unlisted addresses far from the map, read and written on top of the gaps inside it
    static int regs_probes[7] = '{'h00FF, 'h0600, 'h1000, 'h7FFF, 'h8000, 'hFFFE, 'hFFFF};

    static function automatic int regs_key(string name);
      int key = regs[0].find(name);
      if (key < 0) fail($sformatf("%s is missing from the register table", name));
      return key;
    endfunction

    // Fields that follow the client clock from the first data sub-block on, each with its reason
    static function automatic void regs_masks(int inst);
      string names[5] = '{"TX_FILL", "TX_IDLE_INSERT_LO", "TX_IDLE_INSERT_HI", "TX_IDLE_DELETE_LO", "TX_IDLE_DELETE_HI"};
      foreach (names[i]) begin
        int key = regs_key(names[i]);
        regs[inst].ignored[key] = 16'hFFFF;
        if (i == 0)
          regs[inst].ignore_reason[key] = {"the transmitter samples the client FIFO fill every data sub-block, and the ",
                                           "FIFO takes the idle bytes of the client port too"};
        else
          regs[inst].ignore_reason[key] = {"the transmitter inserts and deletes idle bytes among the idle bytes of the ",
                                           "client port as the client and line clocks drift, frames or not"};
      end
    endfunction

    // Extended addresses read and written in bursts, bridging gaps of up to 4
    // unlisted addresses and, with reserved set, one more address past each run
    static function automatic void regs_spans(bit reserved, output int lo[$], output int hi[$]);
      tb_reg_model model = regs[0];
      int addresses[$];
      lo = {};
      hi = {};
      foreach (model.entries[key]) if (key >= REGS_EXT) addresses.push_back(key - REGS_EXT);
      addresses.sort();
      foreach (addresses[i]) begin
        if (hi.size() > 0 && addresses[i] - hi[hi.size()-1] <= 5) begin
          hi[hi.size()-1] = addresses[i];
        end else begin
          lo.push_back(addresses[i]);
          hi.push_back(addresses[i]);
        end
      end
      if (reserved)
        foreach (hi[i]) if (hi[i] < 'hFFFF && (i == hi.size() - 1 || lo[i+1] > hi[i] + 1)) hi[i]++;
    endfunction

    // Status that follows a setting or the top rather than the table
    static function automatic void regs_follow(int inst);
      logic [31:0] id = inst == 0 ? PHY_ID_A : PHY_ID_B;

      // The identifier is the PHY_ID parameter of each top
      regs[inst].status[regs_key("PHY_ID1")] = id[31:16];
      regs[inst].status[regs_key("PHY_ID2")] = id[15:0];

      // Lag in use is MAIN_LAG while no channel estimate has been published
      regs_set_status(inst, regs_key("EQ_ADAPT_STATUS"), "LAG", int'(regs[inst].written[regs_key("MAIN_LAG")]));
    endfunction

    static function automatic void regs_check(int inst, string point, int key, logic [15:0] value, bit window);
      logic [15:0] want;
      logic [15:0] care = 16'hFFFF;
      string text;
      regs_follow(inst);
      want = regs[inst].expected(key);
      regs_reads[inst]++;
      if (regs[inst].ignored.exists(key)) care = ~regs[inst].ignored[key];

      // The framer counts blocks from the end of its own reset
      if (key == regs_key("TX_BLOCK_COUNT")) begin
        int blocks = int'(($realtime - regs_tx_start[inst]) / block_time - 0.5);
        care = '0;
        if (int'(value) < blocks - 1 || int'(value) > blocks + 1) begin
          text = $sformatf("%s after %s: TX_BLOCK_COUNT reads %0d, %0d blocks after the tx datapath started",
                           inst_name(inst), point, value, blocks);
          regs_mismatches[inst]++;
          regs_report.push_back(text);
          fail(text);
        end
      end
      if (((value ^ want) & care) != 0) begin
        text = $sformatf("%s after %s: %s%s reads 0x%04h, expected 0x%04h:%s", inst_name(inst), point,
                         regs[inst].key_name(key), window ? " through the window" : "", value, want,
                         regs[inst].explain(key, value, want, care));
        regs_mismatches[inst]++;
        regs_report.push_back(text);
        fail(text);
      end
    endfunction

    // Clause 22 access that keeps the model in step, with IND_DATA and
    // IND_DATA_INC taken as the extended register at IND_ADDR
    static task automatic regs_write(int inst, int address, logic [15:0] data);
      c22_write(inst, 5'(address), data);
      if (address == 17 || address == 18) begin
        regs[inst].write(REGS_EXT + int'(regs[inst].written[16]), data);
        if (address == 18) regs[inst].written[16] += 16'd1;
      end else begin
        regs[inst].write(address, data);
      end
    endtask

    static task automatic regs_read(int inst, int address, string point);
      logic [15:0] value;
      bit window = address == 17 || address == 18;
      int key = window ? REGS_EXT + int'(regs[inst].written[16]) : address;
      c22_read(inst, 5'(address), value);
      regs_check(inst, point, key, value, window);
      if (address == 18) regs[inst].written[16] += 16'd1;
    endtask

    // Read every register of the map, and with reserved set every unlisted Clause 22 address and the probes
    static task automatic regs_sweep(int inst, string point, bit reserved);
      int lo[$];
      int hi[$];
      int reads = regs_reads[inst];
      int mismatches = regs_mismatches[inst];

      // Read the address register and the windows before the sweep moves IND_ADDR
      regs_read(inst, 16, point);
      regs_read(inst, 17, point);
      regs_read(inst, 18, point);
      regs_read(inst, 16, point);

      // Read the rest of Clause 22
      for (int a = 0; a < 32; a++) begin
        if (a >= 16 && a <= 18) continue;
        if (reserved || regs[inst].entries.exists(a)) regs_read(inst, a, point);
      end

      // Read the extended map in bursts
      regs_spans(reserved, lo, hi);
      foreach (lo[i]) begin
        regs_write(inst, 16, 16'(lo[i]));
        for (int a = lo[i]; a <= hi[i]; a++) regs_read(inst, 18, point);
      end

      // Read the probes, the last at 0xFFFF, after which IND_ADDR wraps to 0
      if (reserved) begin
        foreach (regs_probes[i]) begin
          regs_write(inst, 16, 16'(regs_probes[i]));
          regs_read(inst, 18, point);
        end
        regs_read(inst, 16, point);
      end
      $display("[regs] %0t: %s after %s: %0d reads, %0d mismatches", $realtime, inst_name(inst), point,
               regs_reads[inst] - reads, regs_mismatches[inst] - mismatches);
    endtask

    // Write every address that a reserved sweep reads
    static task automatic regs_write_all(int inst);
      int lo[$];
      int hi[$];
      for (int a = 0; a < 32; a++) begin
        if (a >= 16 && a <= 18) continue;
        regs_write(inst, a, regs_word(inst, a));
      end
      regs_spans(1'b1, lo, hi);
      foreach (lo[i]) begin
        regs_write(inst, 16, 16'(lo[i]));
        for (int a = lo[i]; a <= hi[i]; a++) regs_write(inst, 18, regs_word(inst, REGS_EXT + a));
      end
      foreach (regs_probes[i]) begin
        regs_write(inst, 16, 16'(regs_probes[i]));
        regs_write(inst, 17, 16'hFFFF);
      end
      $display("[regs] %0t: %s: every address written, read-only fields and unlisted addresses with ones",
               $realtime, inst_name(inst));
    endtask

    // Commit a THP set, which leaves a switch pending for the tx reset to drop
    static task automatic regs_thp_commit(int inst);
      int commit = regs_key("THP_COMMIT");
      int tx_status = regs_key("TX_STATUS");
      int set = int'(regs[inst].written[regs_key("THP_SET")]);
      regs_write(inst, 16, 16'(commit - REGS_EXT));
      regs_write(inst, 17, 16'h0001);
      regs_set_status(inst, commit, "PENDING", 1);
      regs_set_status(inst, commit, "REFUSED", 0);
      regs_set_status(inst, commit, "LAST_SET", set);
      regs_read(inst, 17, "the THP commit");

      // The countdown starts at the next block start, so only the pending flag is known here
      regs_set_status(inst, tx_status, "SWITCH_PENDING", 1);
      regs[inst].ignored[tx_status] = regs[inst].field_bits(tx_status, "COUNTDOWN");
      regs_write(inst, 16, 16'(tx_status - REGS_EXT));
      regs_read(inst, 17, "the THP commit");
      regs[inst].ignored.delete(tx_status);
      regs_set_status(inst, tx_status, "SWITCH_PENDING", 0);
      $display("[regs] %0t: %s: THP set %0d committed and pending", $realtime, inst_name(inst), set);
    endtask

    // The equalizer runs the FFE and feedback sets of the commit, shown in the live tap registers
    static function automatic void regs_ffe_running(int inst, logic [15:0] ffe[16], logic [15:0] feedback[16]);
      int ffe_live = regs_key("EQ_LIVE_FFE_TAP0");
      int fb_live = regs_key("EQ_LIVE_FB_TAP0");
      int status = regs_key("EQ_STATUS");
      for (int i = 0; i < 16; i++) begin
        regs[inst].status[ffe_live + i] = ffe[i];
        regs[inst].status[fb_live + i] = feedback[i];
      end
      regs_set_status(inst, status, "ACTIVE_SEQ", 1);
    endfunction

    // Commit the FFE and feedback shadows with APPLY, which the equalizer runs
    // at once because it has no block timing
    static task automatic regs_ffe_commit(int inst);
      int commit = regs_key("FFE_COMMIT");
      int status = regs_key("EQ_STATUS");
      int ffe_live = regs_key("EQ_LIVE_FFE_TAP0");
      logic [15:0] ffe[16];
      logic [15:0] feedback[16];
      for (int i = 0; i < 16; i++) begin
        ffe[i] = regs[inst].written[regs_key("FFE_TAP0") + i];
        feedback[i] = regs[inst].written[regs_key("FB_TAP0") + i];
      end
      regs_write(inst, 16, 16'(commit - REGS_EXT));
      regs_write(inst, 17, 16'h0002);
      regs_set_status(inst, commit, "SEQ", 1);
      regs_set_status(inst, commit, "LIVE", 1);
      regs_set_status(inst, status, "LIVE", 1);
      regs_ffe_running(inst, ffe, feedback);
      regs_ffe_live[inst] = 1'b1;
      regs_read(inst, 17, "the FFE commit");
      regs_write(inst, 16, 16'(status - REGS_EXT));
      regs_read(inst, 17, "the FFE commit");
      regs_write(inst, 16, 16'(ffe_live - REGS_EXT));
      for (int i = 0; i < 32; i++) regs_read(inst, 18, "the FFE commit");
      $display("[regs] %0t: %s: FFE and feedback sets committed and live", $realtime, inst_name(inst));
    endtask

    // Take a statistics snapshot, whose bank must hold the link-quality figure of 255 and no count
    static task automatic regs_snapshot(int inst);
      int control = regs_key("STATS_CONTROL");
      int first = regs_key("STAT_TX_FRAMES_LO");
      int last = regs_key("STAT_LINK_QUALITY");
      regs_write(inst, 16, 16'(control - REGS_EXT));
      regs_write(inst, 17, 16'h0001);
      regs_set_status(inst, control, "SEQ", 1);
      regs_set_status(inst, last, "VALUE", 255);
      regs_read(inst, 17, "the statistics snapshot");
      regs_write(inst, 16, 16'(first - REGS_EXT));
      for (int key = first; key <= last; key++) regs_read(inst, 18, "the statistics snapshot");
      $display("[regs] %0t: %s: statistics snapshot read", $realtime, inst_name(inst));
    endtask

    // Assert one reset and read the map from the first tx cycle after it ends
    static task automatic regs_reset(int inst, string kind, string point, bit reserved);
      set_reset(inst, kind, 1'b0);
      $display("[regs] %0t: %s reset of %s asserted", $realtime, kind, inst_name(inst));
      #(reset_cycles * TX_PERIOD_PS);
      if (kind == "tx") regs_set_status(inst, regs_key("THP_COMMIT"), "PENDING", 0);
      if (kind == "mgmt") begin
        logic [15:0] ffe[16];
        logic [15:0] feedback[16];
        for (int i = 0; i < 16; i++) begin
          ffe[i] = regs[inst].status[regs_key("EQ_LIVE_FFE_TAP0") + i];
          feedback[i] = regs[inst].status[regs_key("EQ_LIVE_FB_TAP0") + i];
        end
        regs[inst].reset_all();
        regs_masks(inst);

        // The equalizer keeps the sets it runs, though no commit names them any more
        if (regs_ffe_live[inst]) begin
          regs_ffe_running(inst, ffe, feedback);
          foreach (regs_live_names[i]) begin
            int key = regs_key(regs_live_names[i]);
            regs[inst].ignored[key] = regs[inst].field_bits(key, "LIVE");
            regs[inst].ignore_reason[key] = {"the specification does not say whether a set that the equalizer keeps ",
                                             "through a management reset is the last commit"};
          end
        end
      end

      // The first MDC rising edge of the sweep comes 1 ns after the release
      fork
        begin
          #(mdc_ns * 500.0 - 1000.0);
          set_reset(inst, kind, 1'b1);
        end
        regs_sweep(inst, point, reserved);
      join
    endtask

    static task automatic regs_sw_reset(int inst, string point, bit reserved);
      regs_write(inst, 0, 16'h8000);
      regs_tx_start[inst] = tx_rise_at_mdc[inst] + 41.0 * 2.0 * tx_half[inst];
      regs_set_status(inst, regs_key("THP_COMMIT"), "PENDING", 0);
      $display("[regs] %0t: software reset of %s written", $realtime, inst_name(inst));

      // The request has ended by the next frame, so SW_RESET reads 0
      regs_read(inst, 0, "the software reset write");
      regs_sweep(inst, point, reserved);
    endtask

    // Power-on sequence of every case. B stays in reset when the case releases it later.
    static task automatic power_on();
      u_mdio_a.set_clock(mdc_ns * 500, mdc_ns * 500);
      u_mdio_b.set_clock(mdc_ns * 500, mdc_ns * 500);

      // Assert every reset with an edge before the clocks start, so that the
      // random initial state is cleared. Hold assertions off for eight client
      // periods, because the client reset is asserted on the fourth client
      // edge and its flops run on their random values until then.
      $assertoff;
      #100.0;
      rst_mgmt_n = '{1'b0, 1'b0};
      rst_tx_n = '{1'b0, 1'b0};
      rst_rx_n = '{1'b0, 1'b0};
      rst_client_n = '{1'b0, 1'b0};
      #100.0;
      clocks_on = 1'b1;
      #(8 * CLIENT_PERIOD_PS);
      $asserton;
      #(36 * CLIENT_PERIOD_PS);

      // Release the domains one by one
      rst_mgmt_n = '{1'b1, !hold_b_reset};
      #(3 * CLIENT_PERIOD_PS);
      rst_tx_n = '{tx_lag_a <= 0.0, !hold_b_reset};

      // Start the block schedule of A a fraction of a block behind that of B
      if (tx_lag_a > 0.0) begin
        fork
          #(tx_lag_a * block_time) rst_tx_n[0] = 1'b1;
        join_none
      end
      #(3 * CLIENT_PERIOD_PS);
      rst_rx_n = '{1'b1, !hold_b_reset};
      #(3 * CLIENT_PERIOD_PS);
      rst_client_n = '{1'b1, !hold_b_reset};
      reset_release = $realtime;
      #(20 * CLIENT_PERIOD_PS);
    endtask

    // Power-on reset, the writes, the domain resets named for the end, then the management reset.
    // Only the first sweep after the writes reads the unlisted addresses, which were written too.
    static task automatic regs_end(int inst);
      string kinds[$];
      string text = regs_kinds[inst];
      int start = 0;
      bit committed = 1'b0;
      bit ffe_committed = 1'b0;
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text.getc(i) == ",") begin
          if (i > start) kinds.push_back(text.substr(start, i - 1));
          start = i + 1;
        end
      end
      regs_sweep(inst, "power-on reset", 1'b0);
      regs_write_all(inst);
      foreach (kinds[k]) begin
        string point = {kinds[k] == "sw" ? "software" : kinds[k], " reset", k == 0 ? " and the writes" : ""};

        // Leave a THP switch pending for the first reset of the tx datapath to drop
        if (!committed && (kinds[k] == "tx" || kinds[k] == "sw")) begin
          regs_thp_commit(inst);
          committed = 1'b1;
        end

        // Run a committed FFE set into the first reset of the rx datapath, which must bring it back
        if (!ffe_committed && (kinds[k] == "rx" || kinds[k] == "sw")) begin
          regs_ffe_commit(inst);
          ffe_committed = 1'b1;
        end
        case (kinds[k])
          "tx", "rx", "client": regs_reset(inst, kinds[k], point, k == 0);
          "sw": regs_sw_reset(inst, point, k == 0);
          default: fail($sformatf("unknown reset kind '%s' for %s", kinds[k], inst_name(inst)));
        endcase
      end
      regs_snapshot(inst);
      regs_reset(inst, "mgmt", "management reset", 1'b0);
    endtask

    // Every register of both ends after every kind of reset, on a silent line
    // without traffic, so that no end leaves S1-only
    static task automatic run_regs_case();
      int total;
      for (int i = 0; i < 2; i++) begin
        regs[i] = new();
        if (!regs[i].load(regs_csv, BUILT_CW_PER_SB == 1)) begin
          $display("ERROR: register table not read: %s", regs[i].load_error);
          $display("TEST FAILED");
          $finish;
        end
        regs[i].reset_all();
        regs_masks(i);
      end
      $display("[regs] %0d rows of %s, %0d addresses", regs[0].rows, regs_csv, regs[0].entries.size());
      $display("[regs] domain resets of A: %s, of B: %s", regs_kinds[0], regs_kinds[1]);
      foreach (regs[0].ignored[key])
        $display("[regs] masked: %s, because %s", regs[0].key_name(key), regs[0].ignore_reason[key]);
      $display("[regs] checked against the time since its tx datapath started: TX_BLOCK_COUNT");
      $display("[regs] following MAIN_LAG: EQ_ADAPT_STATUS.LAG; following the top: PHY_ID1, PHY_ID2");

      // Power-on reset as in every case, with no channel behind the ADC words
      power_on();

      fork
        regs_end(0);
        regs_end(1);
      join

      $display("[regs] RESULT %0d reads of A and %0d of B, %0d mismatches", regs_reads[0], regs_reads[1],
               regs_report.size());
      foreach (regs_report[i]) $display("[regs] mismatch: %s", regs_report[i]);
      if (mdio_clash != 0) fail($sformatf("station and PHY drove MDIO together in %0d cycles", mdio_clash));
      total = errors + u_mdio_a.errors + u_mdio_b.errors;
      $display("[regs] %0d tx cycles of A, %0d errors", cycles, total);
      if (total == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    endtask
