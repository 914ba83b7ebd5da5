// Top-level testbench: two instances back to back

// B has stream ports in variant B and in the mixed pair, where A keeps GMII
`ifdef QPH_VARIANT_B
`define QPH_STREAM_B
`elsif QPH_VARIANT_MIXED
`define QPH_STREAM_B
`endif

module tb_top;

  import qph_pkg::*;
  import qph_regs_pkg::*;
  import qph_model_dpi::*;
  import qph_channel_dpi::*;
  import qph_frame_pkg::*;
  import tb_top_pkg::*;

  localparam realtime TX_PERIOD_PS = 1.0e6 / 325.0;
  localparam realtime CLIENT_PERIOD_PS = 8000.0;
  localparam logic [31:0] PHY_ID_A = 32'h5150_A001;
  localparam logic [31:0] PHY_ID_B = 32'h5150_B002;
  localparam logic [15:0] MODE_FORCE_DATA = 16'h0001;
  localparam logic [15:0] MODE_LOOP_HOLD = 16'h0002;
  localparam logic [15:0] MODE_AGC_HOLD = 16'h0004;
  localparam int THP_SET = 1;
  localparam int NEW_SET = 2;
  localparam int GAIN_UNITY = PGA_UNITY;

  // Block size built into this model, so that each size compiles on its own
`ifdef QPH_TB_FULL
  localparam int BUILT_CW_PER_SB = 8;
`else
  localparam int BUILT_CW_PER_SB = 1;
`endif

  //--------------------------------------------------------------------------
  // Settings
  //--------------------------------------------------------------------------
  int cw_per_sb = 1;
  int profile = PROFILE_IDEAL;
  real snr_db = 300.0;
  real tx_ppm[2] = '{0.0, 0.0};
  real client_ppm[2] = '{0.0, 0.0};
  string traffic = "random";
  int directions = 3;
  int len_min = 64;
  int len_max = 512;
  int gap_min = 12;
  int gap_max = 64;
  real gap_per_byte = 0.0;
  int er_pct = 0;
  bit with_fcs = 1'b1;
  real traffic_blocks = 4.0;
  string reset_kind = "none";
  int reset_inst = 1;
  real reset_at = 1.5;
  int reset_cycles = 300;
  int countdown_len = 4;
  int min_frames = 10;
  int min_after = 10;
  int min_cross = 0;
  int min_dry = 0;
  int latency_limit = 0;
  longint max_cycles = 64'd4_000_000;
  int mdc_ns = 80;
  int link_blocks = 12;
  real settle_blocks = 6.0;
  bit client_match;
  int ffe_shift = 0;
  int acq_threshold = -1;
  real client_rate = 1.0;
  string thp_arm = "none";
  real thp_at = 0.5;
  real step_at = -1.0;
  real tx_ppm_step = 0.0;
  real client_ppm_step = 0.0;
  int client_step_inst = 1;
  int own_set[2] = '{THP_SET, THP_SET};
  int shadow_ffe[2][16];
  int shadow_fb[2][16];
  int shadow_thp[2][16];
  int shadow_set[2] = '{THP_SET, THP_SET};
  int shadow_partner_set[2] = '{THP_SET, THP_SET};
  int live_seq[2];
  bit switch_dropped;
  bit auto_start;
  int startup_blocks = 16;
  real start_phase[2];
  real pga_error_db[2];
  int lead = 64;
  realtime reset_release;
  realtime data_time[2];

  int block_cycles;
  realtime block_time;
  realtime tx_half[2];
  realtime client_half[2];
  bit clocks_on;

  //--------------------------------------------------------------------------
  // Clocks, resets and port signals, index 0 for A and 1 for B
  //--------------------------------------------------------------------------
  logic clk_tx[2] = '{1'b0, 1'b0};
  logic clk_client[2] = '{1'b0, 1'b0};
  logic rst_tx_n[2] = '{1'b1, 1'b1};
  logic rst_rx_n[2] = '{1'b1, 1'b1};
  logic rst_client_n[2] = '{1'b1, 1'b1};
  logic rst_mgmt_n[2] = '{1'b1, 1'b1};

  logic [8:0] dac[2];
  logic [8:0] adc[2];
  logic [7:0] pga_gain[2];
  logic [23:0] pll_freq[2];
  logic mdc[2];
  logic mdio_line[2];
  logic station_mdio[2];
  logic station_oe[2];
  logic phy_mdio[2];
  logic phy_oe[2];
  logic [4:0] phy_addr[2] = '{5'd3, 5'd17};
  logic [7:0] txd[2];
  logic tx_en[2];
  logic tx_er[2];
  logic [7:0] rxd[2];
  logic rx_dv[2];
  logic rx_er[2];

`ifdef QPH_STREAM_B
  // Stream ports, with tx_en and rx_dv standing for a packet open on each side
  logic [63:0] s_tdata[2];
  logic [7:0] s_tkeep[2];
  logic s_tlast[2];
  logic s_tuser[2];
  logic s_tvalid[2];
  logic s_tready[2];
  logic [63:0] m_tdata[2];
  logic [7:0] m_tkeep[2];
  logic m_tlast[2];
  logic m_tuser[2];
  logic m_tvalid[2];
  logic m_tready[2];
  logic tx_packet_dry[2];
  logic rx_packet_cut[2];
  logic rx_packet_drop[2];
  logic rx_frame_empty[2];

`ifdef QPH_VARIANT_MIXED
  localparam int FIRST_STREAM = 1;
  logic [7:0] gmii_rxd[2];
  logic gmii_rx_dv[2];
  logic gmii_rx_er[2];

  assign rxd[0] = gmii_rxd[0];
  assign rx_dv[0] = gmii_rx_dv[0];
  assign rx_er[0] = gmii_rx_er[0];
`else
  localparam int FIRST_STREAM = 0;
`endif

  for (genvar i = FIRST_STREAM; i < 2; i++) begin : g_stream_flags
    assign tx_en[i] = s_tvalid[i];
    assign rx_dv[i] = m_tvalid[i];
    assign rx_er[i] = m_tvalid[i] & m_tuser[i];
  end
`endif

  initial begin
    if (!$value$plusargs("cw_per_sb=%d", cw_per_sb)) cw_per_sb = 1;
  end

  // The pair stays in reset unless the size asked for is the one built
  tb_top_pair #(
      .CW_PER_SB(BUILT_CW_PER_SB),
      .PHY_ID_A (PHY_ID_A),
      .PHY_ID_B (PHY_ID_B)
  ) u_pair (
      .enable_i      (cw_per_sb == BUILT_CW_PER_SB),
      .clk_tx_i      (clk_tx),
      .clk_client_i  (clk_client),
      .rst_tx_n_i    (rst_tx_n),
      .rst_rx_n_i    (rst_rx_n),
      .rst_client_n_i(rst_client_n),
      .rst_mgmt_n_i  (rst_mgmt_n),
      .dac_o         (dac),
      .adc_i         (adc),
      .pga_gain_o    (pga_gain),
      .pll_freq_o    (pll_freq),
      .mdc_i         (mdc),
      .mdio_i        (mdio_line),
      .mdio_o        (phy_mdio),
      .mdio_oe_o     (phy_oe),
`ifdef QPH_STREAM_B
      .s_axis_tdata_i  (s_tdata),
      .s_axis_tkeep_i  (s_tkeep),
      .s_axis_tlast_i  (s_tlast),
      .s_axis_tuser_i  (s_tuser),
      .s_axis_tvalid_i (s_tvalid),
      .s_axis_tready_o (s_tready),
      .m_axis_tdata_o  (m_tdata),
      .m_axis_tkeep_o  (m_tkeep),
      .m_axis_tlast_o  (m_tlast),
      .m_axis_tuser_o  (m_tuser),
      .m_axis_tvalid_o (m_tvalid),
      .m_axis_tready_i (m_tready),
      .tx_packet_dry_o (tx_packet_dry),
      .rx_packet_cut_o (rx_packet_cut),
      .rx_packet_drop_o(rx_packet_drop),
      .rx_frame_empty_o(rx_frame_empty),
`endif
`ifdef QPH_VARIANT_MIXED
      .gmii_txd_i    (txd),
      .gmii_tx_en_i  (tx_en),
      .gmii_tx_er_i  (tx_er),
      .gmii_rxd_o    (gmii_rxd),
      .gmii_rx_dv_o  (gmii_rx_dv),
      .gmii_rx_er_o  (gmii_rx_er),
`elsif QPH_VARIANT_B
`else
      .gmii_txd_i    (txd),
      .gmii_tx_en_i  (tx_en),
      .gmii_tx_er_i  (tx_er),
      .gmii_rxd_o    (rxd),
      .gmii_rx_dv_o  (rx_dv),
      .gmii_rx_er_o  (rx_er),
`endif
      .phy_addr_i    (phy_addr)
  );

  for (genvar i = 0; i < 2; i++) begin : g_mdio_line
    assign mdio_line[i] = station_oe[i] ? station_mdio[i] : (phy_oe[i] ? phy_mdio[i] : 1'b1);
  end

  //--------------------------------------------------------------------------
  // Bus-functional models
  //--------------------------------------------------------------------------
  qph_mdio_bfm u_mdio_a (
      .mdc_o    (mdc[0]),
      .mdio_o   (station_mdio[0]),
      .mdio_oe_o(station_oe[0]),
      .mdio_i   (mdio_line[0])
  );

  qph_mdio_bfm u_mdio_b (
      .mdc_o    (mdc[1]),
      .mdio_o   (station_mdio[1]),
      .mdio_oe_o(station_oe[1]),
      .mdio_i   (mdio_line[1])
  );

  // The stream models keep the GMII instance names, so every scenario drives either variant
`ifdef QPH_VARIANT_B
  qph_axis_tx_bfm u_gmii_tx_a (
      .clk_i   (clk_client[0]),
      .rst_n_i (rst_client_n[0]),
      .tdata_o (s_tdata[0]),
      .tkeep_o (s_tkeep[0]),
      .tlast_o (s_tlast[0]),
      .tuser_o (s_tuser[0]),
      .tvalid_o(s_tvalid[0]),
      .tready_i(s_tready[0])
  );

  qph_axis_rx_bfm u_gmii_rx_a (
      .clk_i   (clk_client[0]),
      .rst_n_i (rst_client_n[0]),
      .tdata_i (m_tdata[0]),
      .tkeep_i (m_tkeep[0]),
      .tlast_i (m_tlast[0]),
      .tuser_i (m_tuser[0]),
      .tvalid_i(m_tvalid[0]),
      .tready_o(m_tready[0])
  );
`else
  qph_gmii_tx_bfm u_gmii_tx_a (
      .clk_i  (clk_client[0]),
      .txd_o  (txd[0]),
      .tx_en_o(tx_en[0]),
      .tx_er_o(tx_er[0])
  );

  qph_gmii_rx_bfm u_gmii_rx_a (
      .clk_i  (clk_client[0]),
      .rxd_i  (rxd[0]),
      .rx_dv_i(rx_dv[0]),
      .rx_er_i(rx_er[0])
  );
`endif

`ifdef QPH_STREAM_B
  qph_axis_tx_bfm u_gmii_tx_b (
      .clk_i   (clk_client[1]),
      .rst_n_i (rst_client_n[1]),
      .tdata_o (s_tdata[1]),
      .tkeep_o (s_tkeep[1]),
      .tlast_o (s_tlast[1]),
      .tuser_o (s_tuser[1]),
      .tvalid_o(s_tvalid[1]),
      .tready_i(s_tready[1])
  );

  qph_axis_rx_bfm u_gmii_rx_b (
      .clk_i   (clk_client[1]),
      .rst_n_i (rst_client_n[1]),
      .tdata_i (m_tdata[1]),
      .tkeep_i (m_tkeep[1]),
      .tlast_i (m_tlast[1]),
      .tuser_i (m_tuser[1]),
      .tvalid_i(m_tvalid[1]),
      .tready_o(m_tready[1])
  );
`else
  qph_gmii_tx_bfm u_gmii_tx_b (
      .clk_i  (clk_client[1]),
      .txd_o  (txd[1]),
      .tx_en_o(tx_en[1]),
      .tx_er_o(tx_er[1])
  );

  qph_gmii_rx_bfm u_gmii_rx_b (
      .clk_i  (clk_client[1]),
      .rxd_i  (rxd[1]),
      .rx_dv_i(rx_dv[1]),
      .rx_er_i(rx_er[1])
  );
`endif

  //--------------------------------------------------------------------------
  // Checks and bookkeeping
  //--------------------------------------------------------------------------
  int errors = 0;
  longint cycles = 0;
  bit configured[2];
  bit in_tx_reset[2];
  int tx_reset_age[2];
  bit expect_restart[2];
  int mdio_clash = 0;

  // Channel 0 carries A to B, channel 1 carries B to A
  int chan[2];
  int coef_delay[2];
  int coef_ffe[2][16];
  int coef_fb[2][16];
  real coef_gain[2];
  int cursor[2];
  int ffe_seq[2];

  qph_frame_scoreboard scoreboard[2];
  tb_top_line line[2];

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR %0t: %s", $realtime, message);
  endfunction

  function automatic string inst_name(int inst);
    return inst == 0 ? "A" : "B";
  endfunction

  //--------------------------------------------------------------------------
  // Clock generators, started once the settings are known
  //--------------------------------------------------------------------------
  for (genvar i = 0; i < 2; i++) begin : g_clock
    initial begin
      wait (clocks_on);
      #(i * 701.3);
      forever begin
        #(tx_half[i]);
        clk_tx[i] = ~clk_tx[i];
      end
    end
    initial begin
      wait (clocks_on);
      #(i * 2333.7 + 911.0);
      forever begin
        #(client_half[i]);
        clk_client[i] = ~clk_client[i];
      end
    end
  end

  // Cycle watchdog on the transmit clock of A
  always @(posedge clk_tx[0]) begin
    cycles <= cycles + 1;
    if (cycles == max_cycles) begin
      $display("ERROR %0t: watchdog after %0d cycles", $realtime, cycles);
      report_all();
      $display("TEST FAILED");
      $finish;
    end
  end


  // Last tx edge before each MDC rising edge, which fixes the cycles of a software reset
  realtime last_tx_rise[2];
  realtime tx_rise_at_mdc[2];
  for (genvar i = 0; i < 2; i++) begin : g_mdc_edge
    always @(posedge clk_tx[i]) last_tx_rise[i] = $realtime;
    always @(posedge mdc[i]) tx_rise_at_mdc[i] = last_tx_rise[i];
  end

  // Channel from each transmitter to the partner's ADC, one symbol per transmit clock.
  // The receiver runs on the partner's transmit clock, which is where a locked PLL
  // sits. The channel model moves the sampling instant by the receiver's own
  // frequency word against the offset between the two references instead.
  for (genvar i = 0; i < 2; i++) begin : g_line
    logic [8:0] sample = '0;
    assign adc[1-i] = sample;

    always @(posedge clk_tx[i]) begin
      int word;
      int freq_word;
      word = int'($signed(dac[i]));
      freq_word = auto_start ? int'($signed(pll_freq[1-i])) : 0;
      if (chan[i] != 0) begin
        qph_chan_push(chan[i], inject_word(i, word));
        sample <= 9'(qph_chan_pull(chan[i], freq_word, int'(pga_gain[1-i])));
      end
      if (line[i] != null) line[i].push(word, $realtime);

      // The DAC word is zero while the transmit datapath is held in reset
      if (!rst_tx_n[i]) tx_reset_age[i]++;
      else tx_reset_age[i] = 0;
      if (tx_reset_age[i] > 8 && word != 0) fail($sformatf("DAC word %0d of %s in tx reset", word, inst_name(i)));

      if (station_oe[i] && phy_oe[i]) mdio_clash++;
    end

    // Held loops show the loaded words at the ports
    always @(posedge clk_tx[1-i]) begin
      if (configured[i] && rst_rx_n[i]) begin
        if (pll_freq[i] != '0) fail($sformatf("frequency word %0d of %s with the loop held", $signed(pll_freq[i]),
                                              inst_name(i)));
        if (pga_gain[i] != 8'(GAIN_UNITY))
          fail($sformatf("gain word %0d of %s with the AGC held", pga_gain[i], inst_name(i)));
      end
    end
  end

  //--------------------------------------------------------------------------
  // Register access through MDIO
  //--------------------------------------------------------------------------
  // Keep the address and data accesses of one indirect access together,
  // because the progress report and the case read the same instance at once
  semaphore ext_lock[2];
  initial for (int i = 0; i < 2; i++) ext_lock[i] = new(1);

  function automatic logic [15:0] mode_word(bit force_data);
    return (force_data ? MODE_FORCE_DATA : 16'h0) | MODE_LOOP_HOLD | MODE_AGC_HOLD | 16'(countdown_len << 8);
  endfunction

  `include "tb_top_test_modes.svh"

  //--------------------------------------------------------------------------
  // Channel with free-running sampling, for the startup cases
  //--------------------------------------------------------------------------
  function automatic int open_channel(int c);
    real ratio;
    real ppm;
    real gain;
    int seed;

    // Offset of the transmitter against the receiver's own reference
    ratio = (1.0 + tx_ppm[c] * 1.0e-6) / (1.0 + tx_ppm[1-c] * 1.0e-6);
    ppm = (ratio - 1.0) * 1.0e6;

    // Draw the start phase and the PGA error unless a plusarg gave them
    seed = 32'h5EED_0000 + c * 7919 + int'($urandom % 1000);
    if (start_phase[c] < 0.0) start_phase[c] = real'($urandom % 1_000_000) / 1.0e6;
    if (pga_error_db[c] > 99.0) pga_error_db[c] = real'(int'($urandom % 1201) - 600) / 100.0;
    gain = coef_gain[c] * $pow(10.0, pga_error_db[c] / 20.0);
    $display("[tb] channel %s: %0.3f ppm, start phase %0.4f symbol, ADC gain %0.2f dB off its design", inst_name(c),
             ppm, start_phase[c], pga_error_db[c]);
    // Start the sampling instant behind the newest DAC word, because it drifts
    // by up to 22.6 symbols a full block until the loop has the frequency
    return qph_chan_create_raw(profile, gain, qph_chan_noise_sigma(profile, snr_db), seed,
                               start_phase[c] - real'(lead), ppm);
  endfunction

  //--------------------------------------------------------------------------
  // Traffic
  //--------------------------------------------------------------------------
  bit traffic_on;
  realtime traffic_start;
  realtime traffic_stop;

  function automatic int driver_pending(int inst);
    return inst == 0 ? u_gmii_tx_a.pending() : u_gmii_tx_b.pending();
  endfunction

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  //--------------------------------------------------------------------------
  // Reset of one domain of one instance under traffic
  //--------------------------------------------------------------------------
  function automatic bit resets_tx(string kind);
    return kind == "tx" || kind == "all" || kind == "sw";
  endfunction

  //--------------------------------------------------------------------------
  // THP change of A under traffic, with B arming the matching FFE set
  //--------------------------------------------------------------------------
  int new_ffe[16];
  int new_fb[16];
  longint thp_fail_settled = -1;
  realtime thp_recovered;

  // Filter the FFE of B by 1 + z^-1/4. The combined response keeps its main
  // cursor and its post-cursors become b * (1 + z^-1/4), which gives a second
  // THP set far enough from the first that a mismatch fails codewords.
  function automatic void derive_second_set();
    for (int i = 0; i < 16; i++) begin
      new_ffe[i] = coef_ffe[0][i] + (i > 0 ? (coef_ffe[0][i-1] + 2) >>> 2 : 0);
      new_fb[i] = coef_fb[0][i] + (i > 0 ? (coef_fb[0][i-1] + 2) >>> 2 : 512);
      if (new_ffe[i] < -32768 || new_ffe[i] > 32767 || new_fb[i] < -8192 || new_fb[i] > 8191)
        fail($sformatf("tap %0d of the second set out of range", i));
    end
    $display("[tb] second THP set of A: %p", new_fb);
  endfunction

  //--------------------------------------------------------------------------
  // Clock step of B and the fills of the rate adapters
  //--------------------------------------------------------------------------
  bit fill_watch;
  int fill_watchers;
  int fill_min[2][2] = '{'{999, 999}, '{999, 999}};
  int fill_max[2][2];
  int fill_reads[2];

  //--------------------------------------------------------------------------
  // Register read-back under traffic, once the event of the case is over
  //--------------------------------------------------------------------------
  bit readback_in_traffic;
  bit event_over;
  bit readback_done;

  //--------------------------------------------------------------------------
  // Read-back of what runs and of the counters
  //--------------------------------------------------------------------------
  longint counters[2][string];
  longint start_failures[2][2];

  //--------------------------------------------------------------------------
  // Latency from the ADC sample of a frame's first payload symbol to its first GMII byte
  //--------------------------------------------------------------------------
  real latency_max[2];
  real latency_min[2];
  real latency_mean[2];
  int latency_count[2];

  function automatic void measure_latency(int d);
    real sum = 0.0;
    latency_count[d] = 0;
    latency_max[d] = 0.0;
    latency_min[d] = 1.0e9;
    foreach (scoreboard[d].frames[k]) begin
      qph_frame frame = scoreboard[d].frames[k];
      real cycles_taken;
      if (!frame.delivered || !frame.on_line || frame.rx_time <= 0) continue;
      cycles_taken = (frame.rx_time - frame.line_time) / tx_half[d] / 2.0 - real'(cursor[d] + 1);
      if (auto_start) cycles_taken -= real'(lead);
      sum += cycles_taken;
      latency_count[d]++;
      if (cycles_taken > latency_max[d]) latency_max[d] = cycles_taken;
      if (cycles_taken < latency_min[d]) latency_min[d] = cycles_taken;
    end
    latency_mean[d] = latency_count[d] > 0 ? sum / latency_count[d] : 0.0;
  endfunction

  //--------------------------------------------------------------------------
  // Reports
  //--------------------------------------------------------------------------
  function automatic void report_all();
    int stats[4];
    for (int d = 0; d < 2; d++) begin
      if (scoreboard[d] != null) scoreboard[d].report();
      if (line[d] != null) line[d].report();
      if (chan[d] != 0) begin
        qph_chan_stats(chan[d], stats);
        $display("channel %s: %0d words, %0d ADC samples clipped, %0d late", d == 0 ? "A to B" : "B to A", stats[1],
                 stats[3], stats[2]);
      end
    end
  endfunction

  `include "tb_top_stats.svh"
  `include "tb_top_client.svh"
  `include "tb_top_decoder.svh"

  // Frequency and gain words of a receiver, and how far its sampling instant has moved
  function automatic void show_receiver(int inst);
    int stats[4];
    real moved;
    qph_chan_stats(chan[1-inst], stats);
    moved = qph_chan_instant(chan[1-inst]) - real'(stats[0] - 1) + real'(lead) - start_phase[1-inst];
    $display("[tb] receiver %s: frequency word %0.3f ppm, gain word %0d, sampling instant moved %0.3f symbol",
             inst_name(inst), real'($signed(pll_freq[inst])) * 1.0e6 / 4294967296.0, pga_gain[inst], moved);
  endfunction

  `include "tb_top_startup.svh"
  `include "tb_top_timing.svh"
  `include "tb_top_regs.svh"
  `include "tb_top_drop.svh"
  `include "tb_top_rxup.svh"
  `include "tb_top_flush.svh"

  // Scenario steps run as class methods, which Verilator compiles as
  // functions of their own instead of inlining them into one process
  class steps;

    static task automatic c22_write(int inst, logic [4:0] address, logic [15:0] data);
      if (inst == 0) u_mdio_a.write(phy_addr[0], address, data);
      else u_mdio_b.write(phy_addr[1], address, data);
    endtask

    static task automatic c22_read(int inst, logic [4:0] address, output logic [15:0] data);
      bit ack;
      if (inst == 0) begin
        u_mdio_a.read(phy_addr[0], address, data);
        ack = u_mdio_a.last_ack;
      end else begin
        u_mdio_b.read(phy_addr[1], address, data);
        ack = u_mdio_b.last_ack;
      end
      if (!ack) fail($sformatf("%s gave no answer to a read of register 0x%02h", inst_name(inst), address));
    endtask

    static task automatic ext_write(int inst, logic [15:0] addr, logic [15:0] data);
      ext_lock[inst].get();
      c22_write(inst, C22_IND_ADDR, addr);
      c22_write(inst, C22_IND_DATA, data);
      ext_lock[inst].put();
    endtask

    static task automatic ext_read(int inst, logic [15:0] addr, output logic [15:0] data);
      ext_lock[inst].get();
      c22_write(inst, C22_IND_ADDR, addr);
      c22_read(inst, C22_IND_DATA, data);
      ext_lock[inst].put();
    endtask

    static task automatic ext_write_burst(int inst, logic [15:0] addr, logic [15:0] words[$]);
      ext_lock[inst].get();
      c22_write(inst, C22_IND_ADDR, addr);
      foreach (words[i]) c22_write(inst, C22_IND_DATA_INC, words[i]);
      ext_lock[inst].put();
    endtask

    static task automatic ext_read_burst(int inst, logic [15:0] addr, int count, output logic [15:0] words[$]);
      logic [15:0] data;
      words = {};
      ext_lock[inst].get();
      c22_write(inst, C22_IND_ADDR, addr);
      for (int i = 0; i < count; i++) begin
        c22_read(inst, C22_IND_DATA_INC, data);
        words.push_back(data);
      end
      ext_lock[inst].put();
    endtask

    // Write the registers given as +regN and +valN
    static task automatic write_plusarg_regs(int inst);
      for (int k = 1; k <= 4; k++) begin
        int address;
        int value;
        if ($value$plusargs($sformatf("reg%0d=%%h", k), address) && $value$plusargs($sformatf("val%0d=%%h", k), value)) begin
          ext_write(inst, 16'(address), 16'(value));
          $display("[tb] %s register 0x%04h written 0x%04h", inst_name(inst), address, value);
        end
      end
    endtask

    static task automatic start_machine(int inst);
      logic [15:0] control;
      write_plusarg_regs(inst);
      ext_read(inst, EXT_LINK_CTRL, control);
      if (control != 16'h0003) fail($sformatf("%s LINK_CTRL reads 0x%04h after reset", inst_name(inst), control));
    endtask

    // Poll both ends from the reset release until both are in Data and the link is up
    static task automatic wait_startup(output bit up);
      logic [15:0] status[2];
      logic [15:0] last[2] = '{16'hFFFF, 16'hFFFF};
      realtime limit = reset_release + startup_blocks * block_time;
      up = 1'b0;
      data_time = '{-1.0, -1.0};
      while ($realtime < limit) begin
        fork
          ext_read(0, EXT_LINK_STATUS, status[0]);
          ext_read(1, EXT_LINK_STATUS, status[1]);
        join
        if (status != last) begin
          logic [15:0] monitor[2];
          logic [15:0] timing[2];
          fork
            begin
              ext_read(0, EXT_LINK_MONITOR, monitor[0]);
              ext_read(0, EXT_TIM_STATUS, timing[0]);
            end
            begin
              ext_read(1, EXT_LINK_MONITOR, monitor[1]);
              ext_read(1, EXT_TIM_STATUS, timing[1]);
            end
          join
          $display("[tb] %0t: block %0.2f, link status A 0x%04h B 0x%04h, timing lock A %0d B %0d, last relink cause A %0d B %0d",
                   $realtime, ($realtime - reset_release) / block_time, status[0], status[1], timing[0][0], timing[1][0],
                   monitor[0][10:8], monitor[1][10:8]);
        end
        last = status;
        for (int i = 0; i < 2; i++)
          if (data_time[i] < 0.0 && status[i][2:0] == 3'(LS_DATA)) data_time[i] = $realtime;
        if (status[0][3] && status[1][3]) begin
          up = 1'b1;
          break;
        end
        #(block_time / 16);
      end
      for (int i = 0; i < 2; i++)
        if (data_time[i] < 0.0) $display("[tb] %s not in Data after %0d blocks", inst_name(i), startup_blocks);
        else $display("[tb] %s in Data %0.2f blocks after reset", inst_name(i), (data_time[i] - reset_release) / block_time);
      if (up) $display("[tb] %0t: link up %0.2f blocks after reset", $realtime, ($realtime - reset_release) / block_time);
    endtask

    static task automatic design_sets();
      real taps[64];
      for (int c = 0; c < 2; c++) begin
        int status = qph_chan_coef(profile, snr_db, coef_delay[c], coef_ffe[c], coef_fb[c], coef_gain[c]);
        int count = qph_chan_taps(profile, taps);
        if (status < 0) fail($sformatf("no equalizer design for channel profile %0d", profile));
        if (status == 1) $display("note: a tap of the design for profile %0d saturates", profile);
        cursor[c] = 0;
        for (int k = 0; k < count; k++) if (taps[k] > taps[cursor[c]]) cursor[c] = k;
        if (auto_start) chan[c] = open_channel(c);
        else chan[c] = qph_chan_create(profile, snr_db, 32'h5EED_0000 + c * 7919 + int'($urandom % 1000), 0.0, 0.0);
        if (chan[c] == 0) fail("channel model not created");
      end
      // Move the FFE along its delay line, which gives the same output with a larger main-tap delay
      if (ffe_shift != 0) begin
        for (int c = 0; c < 2; c++) begin
          int moved[16];
          for (int i = 0; i < 16; i++)
            moved[i] = (i - ffe_shift >= 0 && i - ffe_shift < 16) ? coef_ffe[c][i-ffe_shift] : 0;
          coef_ffe[c] = moved;
          coef_delay[c] += ffe_shift;
        end
        $display("[tb] FFE moved by %0d taps", ffe_shift);
      end
      $display("[tb] channel profile %0d, %s, main-tap delay %0d, main cursor at tap %0d, ADC gain %0.4f", profile,
               snr_db >= 200.0 ? "no noise" : $sformatf("%0.2f dB", snr_db), coef_delay[0], cursor[0], coef_gain[0]);
      $display("[tb] THP taps of A: %p", coef_fb[0]);
      $display("[tb] FFE taps of B: %p", coef_ffe[0]);
    endtask

    // Load the sets, gain and holds of one instance and commit them
    static task automatic load_sets(int inst);
      logic [15:0] words[$];
      logic [15:0] status;
      int in = 1 - inst;

      // Stop the startup machine, which runs from reset, before forcing anything
      ext_write(inst, EXT_LINK_CTRL, 16'h0002);
      ext_write(inst, EXT_MODE, mode_word(1'b0));
      write_plusarg_regs(inst);
      if (acq_threshold >= 0) ext_write(inst, EXT_ACQ_THRESHOLD, 16'(acq_threshold));

      // Tell acquisition where the main cursor of the incoming channel lies
      ext_write(inst, EXT_MAIN_LAG, 16'(cursor[in]));
      words = {16'h0000, 16'h0000, 16'(GAIN_UNITY)};
      ext_write_burst(inst, EXT_FREQ_LO, words);

      words = {};
      for (int i = 0; i < 16; i++) words.push_back(16'(coef_ffe[in][i]));
      words.push_back(16'(coef_delay[in]));
      words.push_back(16'(own_set[in]));
      ext_write_burst(inst, EXT_FFE_TAP, words);
      words = {};
      for (int i = 0; i < 16; i++) words.push_back(16'(coef_fb[in][i] & 16'h3FFF));
      ext_write_burst(inst, EXT_FB_TAP, words);
      ext_write(inst, EXT_FFE_COMMIT, 16'h0002);

      words = {};
      for (int i = 0; i < 16; i++) words.push_back(16'(coef_fb[inst][i] & 16'h3FFF));
      words.push_back(16'(own_set[inst]));
      words.push_back(16'h0001);
      ext_write_burst(inst, EXT_THP_TAP, words);

      ext_read(inst, EXT_THP_COMMIT, status);
      $display("[tb] %s: sets loaded, THP commit status 0x%04h", inst_name(inst), status);
      if (status[2]) fail($sformatf("%s refused the THP commit", inst_name(inst)));
      ext_read(inst, EXT_FFE_COMMIT, status);
      ffe_seq[inst] = int'(status[15:8]);
      live_seq[inst] = ffe_seq[inst];
      shadow_ffe[inst] = coef_ffe[in];
      shadow_fb[inst] = coef_fb[in];
      shadow_thp[inst] = coef_fb[inst];
      shadow_set[inst] = own_set[inst];
      shadow_partner_set[inst] = own_set[in];
    endtask

    // Wait until the committed THP set is live at the transmitter
    static task automatic wait_thp_live(int inst);
      logic [15:0] status;
      realtime limit = $realtime + (countdown_len + 3) * block_time;
      forever begin
        ext_read(inst, EXT_TX_STATUS, status);
        if (int'(status[3:0]) == own_set[inst] && !status[8]) break;
        if ($realtime > limit) begin
          $display("[tb] %s: THP set still pending before forced Data (TX_STATUS 0x%04h)", inst_name(inst), status);
          break;
        end
        #(block_time / 4);
      end
    endtask

    // Let the mode write land away from the block starts of both transmitters
    static task automatic wait_mid_block(int lead_cycles);
      int waited = 0;
      forever begin
        @(posedge clk_tx[0]);
        waited++;
        if (line[0].locked && line[1].locked) begin
          int pos_a = (line[0].fill + lead_cycles) % block_cycles;
          int pos_b = (line[1].fill + lead_cycles) % block_cycles;
          if (pos_a > block_cycles / 6 && pos_a < block_cycles * 5 / 6 && pos_b > block_cycles / 6 &&
              pos_b < block_cycles * 5 / 6)
            break;
        end
        if (waited > 2 * block_cycles) break;
      end
    endtask

    static task automatic force_data_both();
      fork
        c22_write(0, C22_IND_ADDR, EXT_MODE);
        c22_write(1, C22_IND_ADDR, EXT_MODE);
      join
      wait_mid_block(64 * mdc_ns * 1000 / int'(TX_PERIOD_PS) + 64);
      fork
        c22_write(0, C22_IND_DATA, mode_word(1'b1));
        c22_write(1, C22_IND_DATA, mode_word(1'b1));
      join
      configured = '{1'b1, 1'b1};
      $display("[tb] %0t: forced Data on both instances", $realtime);
    endtask

    // Poll the link status of both instances
    static task automatic wait_link_up(output bit up, input int blocks_allowed);
      logic [15:0] status[2];
      logic [15:0] last[2] = '{16'hFFFF, 16'hFFFF};
      realtime limit = $realtime + blocks_allowed * block_time;
      up = 1'b0;
      while ($realtime < limit) begin
        fork
          ext_read(0, EXT_LINK_STATUS, status[0]);
          ext_read(1, EXT_LINK_STATUS, status[1]);
        join
        if (status != last) $display("[tb] %0t: link status A 0x%04h B 0x%04h", $realtime, status[0], status[1]);
        last = status;
        if (status[0][3] && status[1][3]) begin
          up = 1'b1;
          $display("[tb] %0t: link up, status A 0x%04h B 0x%04h", $realtime, status[0], status[1]);
          return;
        end
        #(block_time / 8);
      end
      $display("[tb] %0t: link status A 0x%04h B 0x%04h", $realtime, status[0], status[1]);
    endtask

    static task automatic push_frame(int inst, qph_frame frame);
      if (inst == 0) u_gmii_tx_a.push(frame);
      else u_gmii_tx_b.push(frame);
    endtask

    static task automatic make_frame(int inst);
      int length;
      int gap;
      qph_frame frame;
      case (traffic)
        "b2b": begin
          length = ($urandom % 2) ? 1522 : 64;
          gap = 12;
        end
        "b2b64": begin
          length = 64;
          gap = 12;
        end
        "b2b1522": begin
          length = 1522;
          gap = 12;
        end
        // One gap in three is shorter than the gap floor of the line
        "mixed": begin
          length = rand_range(len_min, len_max);
          gap = ($urandom % 3) == 0 ? rand_range(1, 7) : rand_range(gap_min, gap_max);
        end
        // Pairs of a frame with tx_er and one that follows at a gap of 1 to 11 bytes
        "er_pairs": begin
          length = rand_range(len_min, len_max);
          gap = scoreboard[inst].frames.size() % 2 ? rand_range(1, 11) : rand_range(gap_min, gap_max);
        end
        default: begin
          length = rand_range(len_min, len_max);
          gap = rand_range(gap_min, gap_max);
        end
      endcase
      if (gap_per_byte > 0.0 && gap < int'(gap_per_byte * length) + gap_min) gap = int'(gap_per_byte * length) + gap_min;
      frame = scoreboard[inst].add(length, with_fcs, gap);
      if (er_pct > 0 && int'($urandom % 100) < er_pct) frame.er_index = rand_range(PREAMBLE_LEN, frame.bytes.size() - 1);

      // Put the error of the first frame of a pair on its last byte, in its last group or behind its start
      if (traffic == "er_pairs" && frame.id % 2 == 0) begin
        case ($urandom % 4)
          0, 1: frame.er_index = frame.bytes.size() - 1;
          2: frame.er_index = rand_range(frame.bytes.size() - 8, frame.bytes.size() - 1);
          default: frame.er_index = rand_range(0, 15);
        endcase
      end
      push_frame(inst, frame);
    endtask

    static task automatic run_traffic(int inst);
      while (traffic_on) begin
        if (driver_pending(inst) < 3 && !traffic_held[inst]) make_frame(inst);
        else @(posedge clk_client[inst]);
      end
    endtask

    static task automatic drain();
      realtime limit = $realtime + 3 * block_time + 200_000_000.0;
      while ((driver_pending(0) > 0 || driver_pending(1) > 0) && $realtime < limit) #(block_time / 64);
      while ($realtime < limit) begin
        bit done = 1'b1;
        for (int d = 0; d < 2; d++)
          if (scoreboard[d].next_id < scoreboard[d].started_count()) done = 1'b0;
        if (done) break;
        #(block_time / 64);
      end
      #(20 * CLIENT_PERIOD_PS);
    endtask

    static task automatic set_reset(int inst, string kind, logic value);
      case (kind)
        "tx": rst_tx_n[inst] = value;
        "rx": rst_rx_n[inst] = value;
        "client": rst_client_n[inst] = value;
        "mgmt": rst_mgmt_n[inst] = value;
        "all": begin
          rst_tx_n[inst] = value;
          rst_rx_n[inst] = value;
          rst_client_n[inst] = value;
          rst_mgmt_n[inst] = value;
        end
        default: ;
      endcase
    endtask

    // The GMII receive port is idle from the fifth client edge after a client
    // reset is asserted until the reset ends. A frame cut before that carries
    // rx_er, which the scoreboard checks.
    static task automatic watch_client_port(int inst);
      int edges = 0;
      int last_busy = 0;
      while (!rst_client_n[inst]) begin
        @(posedge clk_client[inst]);
        edges++;
        @(negedge clk_client[inst]);
        if (rst_client_n[inst]) break;
        if (rx_dv[inst] || rx_er[inst]) begin
          last_busy = edges;
          if (edges >= 5)
            fail($sformatf("receive port of %s shows rx_dv %0d rx_er %0d %0d client edges into its client reset",
                           inst_name(inst), rx_dv[inst], rx_er[inst], edges));
        end
      end
      $display("[tb] %0t: receive port of %s idle after client edge %0d of its client reset, checked over %0d edges",
               $realtime, inst_name(inst), last_busy, edges);
    endtask

    static task automatic reset_under_traffic();
      int inst = reset_inst;
      realtime lead_time = 60_000.0 * TX_PERIOD_PS;
      logic [15:0] id1;
      logic [15:0] control;
      bit up;
      realtime assert_time;
      realtime client_period;

      #((reset_at * block_time) + ($urandom % 1000) * TX_PERIOD_PS);

      // Wait for a frame on the client port of the instance, or for the beat named by +reset_beat
`ifdef QPH_VARIANT_B
      if (reset_lead != "") begin
        wait_offered_beat(inst);
      end else if (reset_beat != "") begin
        wait_beat(inst);
      end else begin
        while (!tx_en[inst]) @(posedge clk_client[inst]);
        repeat (int'($urandom % 40)) @(posedge clk_client[inst]);
      end
`else
      while (!tx_en[inst]) @(posedge clk_client[inst]);
      repeat (int'($urandom % 40)) @(posedge clk_client[inst]);
`endif
      for (int d = 0; d < 2; d++) scoreboard[d].open_window($realtime - lead_time);
      if (resets_tx(reset_kind)) line[inst].allow_restart(1'b1, reset_kind != "all");
      if (reset_kind != "tx" && reset_kind != "client") configured[inst] = 1'b0;

      // Assert between clock edges, or at the lead named by +reset_lead before the next one
      client_period = 2.0 * client_half[inst];
`ifdef QPH_VARIANT_B
      if (reset_lead != "") lead_reset(inst, client_period);
      else #(($urandom % 997) * 1.0);
`else
      #(($urandom % 997) * 1.0);
`endif
      assert_time = $realtime;
`ifdef QPH_VARIANT_B
      if (reset_beat != "") cut_frame = last_accepted(inst);
`endif
      client_period = 2.0 * client_half[inst];
      if (reset_kind == "sw") begin
        realtime period = 2.0 * tx_half[inst];
        realtime edge36;
        realtime edge40;

        // Let the client driver finish its frame and hold the next one for the first cycle after the reset
        if (inst == 0) u_gmii_tx_a.hold = 1'b1;
        else u_gmii_tx_b.hold = 1'b1;
        while (inst == 0 ? u_gmii_tx_a.busy() : u_gmii_tx_b.busy()) @(posedge clk_client[inst]);
        if (driver_pending(inst) == 0) make_frame(inst);

        // Count tx edges from the MDC edge that samples the last data bit of the write
        c22_write(inst, C22_CONTROL, 16'h8000);
        edge36 = tx_rise_at_mdc[inst] + 36.0 * period;
        edge40 = edge36 + 4.0 * period;
        $display("[tb] %0t: software reset of %s written, tx datapath runs from %0t", $realtime, inst_name(inst),
                 edge40 + period);
        fork
          begin
            #(edge40 + 1000.0 - mdc_ns * 500.0 - $realtime);
            c22_read(inst, C22_PHY_ID1, id1);
            c22_read(inst, C22_CONTROL, control);
            if (control[15]) fail($sformatf("CONTROL of %s reads 0x%04h after the software reset", inst_name(inst),
                                            control));
          end
          begin
            // The client datapath runs from the seventh client edge after edge 36
            #(edge36 - $realtime);
            repeat (5) @(posedge clk_client[inst]);
            #(client_period / 2.0);
            if (inst == 0) u_gmii_tx_a.start_next();
            else u_gmii_tx_b.start_next();
            @(posedge clk_client[inst]);
            $display("[tb] %0t: software reset of %s ends, first frame byte at the next client edge", $realtime,
                     inst_name(inst));
            reset_end = $realtime;
            if (inst == 0) u_gmii_tx_a.hold = 1'b0;
            else u_gmii_tx_b.hold = 1'b0;
          end
        join
      end else begin
        // Keep the status reads off an end whose management interface is in reset
        if (rx_watch && (reset_kind == "mgmt" || reset_kind == "all")) ext_lock[inst].get();
        set_reset(inst, reset_kind, 1'b0);
        $display("[tb] %0t: %s reset of %s asserted", $realtime, reset_kind, inst_name(inst));
        if (reset_kind == "client" || reset_kind == "all") begin
          fork
            watch_client_port(inst);
          join_none
        end
        #(reset_cycles * TX_PERIOD_PS);

        // Release just after a client clock edge. The client driver puts the first
        // byte of a frame on the port for the first client edge after the release,
        // and the station's first MDC rising edge follows the release within a tx
        // cycle, so both ports see an access in their first cycle.
        if (inst == 0) u_gmii_tx_a.hold = 1'b1;
        else u_gmii_tx_b.hold = 1'b1;
        while (inst == 0 ? u_gmii_tx_a.busy() : u_gmii_tx_b.busy()) @(posedge clk_client[inst]);
        if (driver_pending(inst) == 0) make_frame(inst);
        @(posedge clk_client[inst]);
        fork
          begin
            #(6.0 * client_period + 1100.0 - mdc_ns * 500.0);
            c22_read(inst, C22_PHY_ID1, id1);
          end
          begin
            #(5.5 * client_period);
            if (inst == 0) u_gmii_tx_a.start_next();
            else u_gmii_tx_b.start_next();
          end
          begin
            #(6.0 * client_period + 100.0);
            set_reset(inst, reset_kind, 1'b1);
            reset_end = $realtime;
            $display("[tb] %0t: %s reset of %s released after %0.0f ns", $realtime, reset_kind, inst_name(inst),
                     ($realtime - assert_time) / 1000.0);
            if (inst == 0) u_gmii_tx_a.hold = 1'b0;
            else u_gmii_tx_b.hold = 1'b0;
          end
        join
        if (rx_watch && (reset_kind == "mgmt" || reset_kind == "all")) ext_lock[inst].put();
      end
      if (id1 != (inst == 0 ? PHY_ID_A[31:16] : PHY_ID_B[31:16]))
        fail($sformatf("PHY_ID1 of %s reads 0x%04h right after the reset", inst_name(inst), id1));

      // Registers come back only from software after a management reset
      if (reset_kind == "mgmt" || reset_kind == "all") begin
        load_sets(inst);
        wait_thp_live(inst);
        ext_write(inst, EXT_MODE, mode_word(1'b1));
        configured[inst] = 1'b1;
      end

      // A partner notices a lost S1 only after some blocks, so let the link settle first
      #(settle_blocks * block_time);
      wait_link_up(up, link_blocks);
      if (!up) begin
        fail($sformatf("link did not return within %0d blocks after the %s reset", link_blocks, reset_kind));
      end else begin
        configured[inst] = 1'b1;
        for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime + block_time);
        $display("[tb] %0t: loss windows close at %0t", $realtime, $realtime + block_time);
      end
      line[inst].allow_restart(1'b0, 1'b0);
    endtask

    static task automatic arm_b(output int seq);
      logic [15:0] value;
      ext_write(1, EXT_FFE_COMMIT, 16'h0001);
      ext_read(1, EXT_FFE_COMMIT, value);
      seq = int'(value[15:8]);
      $display("[tb] %0t: B arms FFE commit %0d for set %0d (FFE_COMMIT 0x%04h)", $realtime, seq, NEW_SET, value);
    endtask

    static task automatic read_counter(int inst, logic [15:0] addr, output longint value);
      logic [15:0] words[$];
      ext_read_burst(inst, addr, 2, words);
      value = longint'({words[1], words[0]});
    endtask

    static task automatic thp_change();
      logic [15:0] words[$];
      logic [15:0] value;
      int seq = -1;
      longint fail_before;
      longint fail_after;
      realtime limit;

      derive_second_set();
      line[0].set_thp(NEW_SET, new_fb);
      #(thp_at * block_time);

      // Load the shadows of both ends, which commits nothing
      words = {};
      for (int i = 0; i < 16; i++) words.push_back(16'(new_ffe[i]));
      words.push_back(16'(coef_delay[0]));
      words.push_back(16'(NEW_SET));
      ext_write_burst(1, EXT_FFE_TAP, words);
      words = {};
      for (int i = 0; i < 16; i++) words.push_back(16'(new_fb[i] & 16'h3FFF));
      ext_write_burst(1, EXT_FB_TAP, words);
      words = {};
      for (int i = 0; i < 16; i++) words.push_back(16'(new_fb[i] & 16'h3FFF));
      words.push_back(16'(NEW_SET));
      ext_write_burst(0, EXT_THP_TAP, words);
      shadow_ffe[1] = new_ffe;
      shadow_fb[1] = new_fb;
      shadow_partner_set[1] = NEW_SET;
      shadow_thp[0] = new_fb;
      shadow_set[0] = NEW_SET;
      read_counter(1, EXT_CW_FAIL_LO, fail_before);

      // Arm before the commit, inside the countdown, or one block after the switch
      if (thp_arm == "a") arm_b(seq);
      ext_write(0, EXT_THP_COMMIT, 16'h0001);
      ext_read(0, EXT_THP_COMMIT, value);
      $display("[tb] %0t: A commits THP set %0d (THP_COMMIT 0x%04h)", $realtime, NEW_SET, value);
      if (value[2] || !value[1] || int'(value[7:4]) != NEW_SET) fail($sformatf("THP commit of A reads 0x%04h", value));
      limit = $realtime + (countdown_len + 4) * block_time;
      // Open the loss window at the commit when B arms only after the switch.
      // A failed codeword ends the frame open at B within microseconds, so its
      // mark can arrive before B's report of the switch has been read.
      if (thp_arm == "c") for (int d = 0; d < 2; d++) scoreboard[d].open_window($realtime);
      if (thp_arm == "b") begin
        do begin
          ext_read(1, EXT_PARTNER_SETS, value);
        end while (!(value[8] && int'(value[7:4]) == NEW_SET) && $realtime < limit);
        if (!value[8]) fail($sformatf("B never saw the countdown of A (PARTNER_SETS 0x%04h)", value));
        else arm_b(seq);
      end

      // A tx reset of A inside the countdown drops the switch, and set 1 stays live at both ends
      if (reset_kind == "tx") begin
        do begin
          ext_read(1, EXT_PARTNER_SETS, value);
        end while (!value[8] && $realtime < limit);
        if (!value[8]) fail($sformatf("B never saw the countdown of A (PARTNER_SETS 0x%04h)", value));
        reset_inst = 0;
        reset_at = 0.0;
        switch_dropped = 1'b1;
        reset_under_traffic();
        ext_read(0, EXT_THP_COMMIT, value);
        if (value[1] || value[2] || int'(value[7:4]) != NEW_SET)
          fail($sformatf("THP_COMMIT of A reads 0x%04h after the tx reset", value));
        ext_read(0, EXT_TX_STATUS, value);
        if (int'(value[3:0]) != THP_SET || value[8]) fail($sformatf("TX_STATUS of A reads 0x%04h after the tx reset", value));
        #(block_time);
        read_counter(1, EXT_CW_FAIL_LO, fail_after);
        thp_fail_settled = fail_after;
        return;
      end

      // Wait for the switch as B reports it
      do begin
        ext_read(1, EXT_PARTNER_SETS, value);
      end while (!(int'(value[3:0]) == NEW_SET && !value[8]) && $realtime < limit);
      if (int'(value[3:0]) != NEW_SET) fail($sformatf("B never saw set %0d go live (PARTNER_SETS 0x%04h)", NEW_SET, value));
      $display("[tb] %0t: B reports set %0d live at A", $realtime, NEW_SET);
      if (thp_arm == "c") begin
        #(block_time);
        arm_b(seq);
      end

      // Wait until B runs the armed set
      limit = $realtime + link_blocks * block_time;
      do begin
        ext_read(1, EXT_EQ_STATUS, value);
      end while (int'(value[7:0]) != seq && $realtime < limit);
      if (int'(value[7:0]) != seq) begin
        fail($sformatf("B never applied FFE commit %0d (EQ_STATUS 0x%04h)", seq, value));
      end else begin
        thp_recovered = $realtime;
        $display("[tb] %0t: B runs FFE commit %0d", $realtime, seq);
      end
      coef_ffe[0] = new_ffe;
      coef_fb[0] = new_fb;
      own_set[0] = NEW_SET;

      // The link recovers and no codeword fails once the set is live at both ends
      #(block_time);
      read_counter(1, EXT_CW_FAIL_LO, fail_after);
      thp_fail_settled = fail_after;
      $display("[tb] %0t: B counted %0d failed codewords across the switch", $realtime, fail_after - fail_before);
      if (thp_arm == "c") begin
        if (fail_after == fail_before) fail("no codeword failed while B ran the old FFE against the new THP set");
        for (int d = 0; d < 2; d++) scoreboard[d].close_window($realtime);
      end
    endtask

    static task automatic ppm_step();
      #(step_at * block_time);
      while (!tx_en[1] || !tx_en[0]) @(posedge clk_client[1]);
      tx_half[1] = TX_PERIOD_PS / (1.0 + tx_ppm_step * 1.0e-6) / 2.0;
      client_half[client_step_inst] = CLIENT_PERIOD_PS / client_rate / (1.0 + client_ppm_step * 1.0e-6) / 2.0;
      $display("[tb] %0t: tx clock of B steps from %0.1f to %0.1f ppm, client clock of %s from %0.1f to %0.1f ppm",
               $realtime, tx_ppm[1], tx_ppm_step, inst_name(client_step_inst), client_ppm[client_step_inst],
               client_ppm_step);
    endtask

    // Read the fill samples of the client FIFO (32 entries) and the elastic buffer (64 entries)
    static task automatic watch_fills(int inst);
      logic [15:0] value;
      int fill[2];
      fill_watchers++;
      while (fill_watch) begin
        ext_read(inst, EXT_TX_FILL, value);
        fill[0] = int'(value[5:0]);
        ext_read(inst, EXT_EBUF_FILL, value);
        fill[1] = int'(value[6:0]);
        fill_reads[inst]++;
        for (int k = 0; k < 2; k++) begin
          if (fill[k] < fill_min[inst][k]) fill_min[inst][k] = fill[k];
          if (fill[k] > fill_max[inst][k]) fill_max[inst][k] = fill[k];
        end
        if (fill[0] == 0 || fill[0] > 32) fail($sformatf("client FIFO fill sample %0d of %s", fill[0], inst_name(inst)));
        if (fill[1] == 0 || fill[1] > 64)
          fail($sformatf("elastic buffer fill sample %0d of %s", fill[1], inst_name(inst)));
      end
      fill_watchers--;
    endtask

    static task automatic check_registers(int inst);
      logic [15:0] words[$];
      logic [15:0] value;
      int in = 1 - inst;
      string who = inst_name(inst);

      ext_read(inst, EXT_MODE, value);
      if (value != mode_word(1'b1)) fail($sformatf("%s MODE reads 0x%04h", who, value));
      ext_read_burst(inst, EXT_FREQ_LO, 3, words);
      if (words[0] != 0 || words[1] != 0 || words[2] != 16'(GAIN_UNITY))
        fail($sformatf("%s FREQ and GAIN read %p", who, words));
      ext_read_burst(inst, EXT_FFE_TAP, 18, words);
      for (int i = 0; i < 16; i++)
        if (words[i] != 16'(shadow_ffe[inst][i])) fail($sformatf("%s FFE tap %0d reads 0x%04h", who, i, words[i]));
      if (words[16][3:0] != 4'(coef_delay[in]) || words[17][3:0] != 4'(shadow_partner_set[inst]))
        fail($sformatf("%s main-tap delay %0d and partner set %0d read back", who, words[16], words[17]));
      ext_read_burst(inst, EXT_FB_TAP, 16, words);
      for (int i = 0; i < 16; i++)
        if (words[i][13:0] != 14'(shadow_fb[inst][i]))
          fail($sformatf("%s feedback tap %0d reads 0x%04h", who, i, words[i]));
      ext_read_burst(inst, EXT_THP_TAP, 18, words);
      for (int i = 0; i < 16; i++)
        if (words[i][13:0] != 14'(shadow_thp[inst][i])) fail($sformatf("%s THP tap %0d reads 0x%04h", who, i, words[i]));
      if (words[16][3:0] != 4'(shadow_set[inst])) fail($sformatf("%s THP_SET reads %0d", who, words[16]));
      if (words[17][2] || words[17][1] || int'(words[17][7:4]) != shadow_set[inst])
        fail($sformatf("%s THP_COMMIT reads 0x%04h", who, words[17]));

      // Status of what runs
      // After a dropped switch B still holds the commit for the set that never went live
      ext_read(inst, EXT_FFE_COMMIT, value);
      ffe_seq[inst] = int'(value[15:8]);
      if (switch_dropped && inst == 1) begin
        ext_read(inst, EXT_EQ_STATUS, value);
        if (int'(value[7:0]) != live_seq[inst])
          fail($sformatf("%s EQ_STATUS 0x%04h, commit %0d expected to run", who, value, live_seq[inst]));
      end else begin
        if (!value[5] || value[4])
          fail($sformatf("%s FFE_COMMIT reads 0x%04h (live, nothing armed expected)", who, value));
        ext_read(inst, EXT_EQ_STATUS, value);
        if (int'(value[7:0]) != ffe_seq[inst] || value[8] || !value[9])
          fail($sformatf("%s EQ_STATUS 0x%04h, last commit %0d", who, value, ffe_seq[inst]));
      end
      ext_read(inst, EXT_TX_STATUS, value);
      if (int'(value[3:0]) != own_set[inst] || value[8]) fail($sformatf("%s TX_STATUS reads 0x%04h", who, value));
      ext_read(inst, EXT_PARTNER_SETS, value);
      if (int'(value[3:0]) != own_set[in] || value[8]) fail($sformatf("%s PARTNER_SETS reads 0x%04h", who, value));
      ext_read(inst, EXT_LINK_STATUS, value);
      if (value[2:0] != 3'(LS_DATA) || !value[3] || value[10:8] != 3'(LS_DATA))
        fail($sformatf("%s LINK_STATUS reads 0x%04h", who, value));
      $display("[tb] %s: registers read back, FFE commit %0d live, LINK_STATUS 0x%04h", who, ffe_seq[inst], value);
    endtask

    // Both ends stay in Data after an automatic startup
    static task automatic check_link(int inst);
      logic [15:0] status;
      logic [15:0] relinks;
      ext_read(inst, EXT_LINK_STATUS, status);
      ext_read(inst, EXT_RELINK_COUNT, relinks);
      if (status[2:0] != 3'(LS_DATA) || !status[3] || status[10:8] != 3'(LS_DATA))
        fail($sformatf("%s LINK_STATUS reads 0x%04h", inst_name(inst), status));
      $display("[tb] %s: LINK_STATUS 0x%04h, %0d relinks", inst_name(inst), status, relinks);
    endtask

    // Read the header and codeword failure counters
    static task automatic read_failures(int inst, output longint values[2], input string point);
      logic [15:0] words[$];
      ext_read_burst(inst, EXT_HDR_FAIL_LO, 2, words);
      values[0] = longint'({words[1], words[0]});
      ext_read_burst(inst, EXT_CW_FAIL_LO, 2, words);
      values[1] = longint'({words[1], words[0]});
      $display("[tb] %s: %0d failed headers and %0d failed codewords %s", inst_name(inst), values[0], values[1], point);
    endtask

    static task automatic read_counters(int inst);
      string names[15] = '{"HDR_FAIL", "HDR_GOOD", "HDR_CORRECTED", "CW_FAIL", "CW_CORRECTED", "BLK_ERR",
                           "PHASE_MISMATCH", "FRAME_DROP", "CLIENT_FRAME_CUT", "TX_FRAME_CUT", "TX_IDLE_INSERT",
                           "TX_IDLE_DELETE", "RX_IDLE_INSERT", "RX_IDLE_DELETE", "EBUF_BAD_FRAME"};
      logic [15:0] words[$];
      string text = "";
      ext_read_burst(inst, EXT_HDR_FAIL_LO, 30, words);
      for (int i = 0; i < 15; i++) begin
        counters[inst][names[i]] = longint'({words[2*i+1], words[2*i]});
        text = {text, $sformatf(" %s=%0d", names[i], counters[inst][names[i]])};
      end
      $display("[tb] %s counters:%s", inst_name(inst), text);
    endtask

    static task automatic progress();
      forever begin
        #(block_time);
        $display("[tb] %0t: block %0d of A, frames A to B %0d sent %0d intact, B to A %0d sent %0d intact", $realtime,
                 line[0].block_seq, scoreboard[0].started_count(), scoreboard[0].intact, scoreboard[1].started_count(),
                 scoreboard[1].intact);
        if (auto_start) begin
          logic [15:0] adapt[2];
          logic [15:0] power[2];
          logic [15:0] offset[2];
          for (int i = 0; i < 2; i++) show_receiver(i);
          fork
            begin
              ext_read(0, EXT_EQ_ADAPT_STATUS, adapt[0]);
              ext_read(0, EXT_EQ_ERR_POWER, power[0]);
              ext_read(0, EXT_TIM_DD_OFFSET, offset[0]);
            end
            begin
              ext_read(1, EXT_EQ_ADAPT_STATUS, adapt[1]);
              ext_read(1, EXT_EQ_ERR_POWER, power[1]);
              ext_read(1, EXT_TIM_DD_OFFSET, offset[1]);
            end
          join

          // Report the timing error of the block that just ended
          for (int i = 0; i < 2; i++) begin
            real mean;
            real rms;
            block_timing(i, $realtime - block_time, $realtime, mean, rms);
            if (mean == mean)
              $display("[tb] receiver %s: timing error over the last block mean %0.4f rms %0.4f symbol, TIM_DD_OFFSET %0d",
                       inst_name(i), mean, rms, int'($signed(offset[i][13:0])));
          end
          $display("[tb] equalizer status A 0x%04h B 0x%04h, error power A %0d B %0d", adapt[0], adapt[1], power[0],
                   power[1]);
        end
      end
    endtask

    `include "tb_top_test_modes_steps.svh"
    `include "tb_top_stats_steps.svh"
    `include "tb_top_startup_steps.svh"
    `include "tb_top_timing_steps.svh"
    `include "tb_top_client_steps.svh"
    `include "tb_top_decoder_steps.svh"
    `include "tb_top_regs_steps.svh"
    `include "tb_top_drop_steps.svh"
    `include "tb_top_rxup_steps.svh"
    `include "tb_top_flush_steps.svh"

    // Case
    static task automatic run();
      bit up;
      logic [15:0] value;
      bit clean;
      int total_errors;

      $timeformat(-9, 1, " ns", 0);
      void'($value$plusargs("profile=%d", profile));
      void'($value$plusargs("snr=%f", snr_db));
      void'($value$plusargs("tx_ppm_a=%f", tx_ppm[0]));
      void'($value$plusargs("tx_ppm_b=%f", tx_ppm[1]));
      void'($value$plusargs("client_ppm_a=%f", client_ppm[0]));
      void'($value$plusargs("client_ppm_b=%f", client_ppm[1]));
      void'($value$plusargs("traffic=%s", traffic));
      void'($value$plusargs("directions=%d", directions));
      void'($value$plusargs("len_min=%d", len_min));
      void'($value$plusargs("len_max=%d", len_max));
      void'($value$plusargs("gap_min=%d", gap_min));
      void'($value$plusargs("gap_max=%d", gap_max));
      void'($value$plusargs("gap_per_byte=%f", gap_per_byte));
      void'($value$plusargs("er_pct=%d", er_pct));
      if ($test$plusargs("no_fcs")) with_fcs = 1'b0;
      client_match = $test$plusargs("client_match");
      void'($value$plusargs("ffe_shift=%d", ffe_shift));
      void'($value$plusargs("acq_threshold=%d", acq_threshold));
      void'($value$plusargs("traffic_blocks=%f", traffic_blocks));
      void'($value$plusargs("reset=%s", reset_kind));
      void'($value$plusargs("reset_inst=%d", reset_inst));
      void'($value$plusargs("reset_at=%f", reset_at));
      void'($value$plusargs("reset_cycles=%d", reset_cycles));
      void'($value$plusargs("countdown=%d", countdown_len));
      void'($value$plusargs("min_frames=%d", min_frames));
      void'($value$plusargs("min_after=%d", min_after));
      void'($value$plusargs("min_cross=%d", min_cross));
      void'($value$plusargs("min_dry=%d", min_dry));
      void'($value$plusargs("latency_limit=%d", latency_limit));
      void'($value$plusargs("max_cycles=%d", max_cycles));
      void'($value$plusargs("mdc_ns=%d", mdc_ns));
      void'($value$plusargs("link_blocks=%d", link_blocks));
      void'($value$plusargs("settle_blocks=%f", settle_blocks));
      void'($value$plusargs("thp_arm=%s", thp_arm));
      void'($value$plusargs("thp_at=%f", thp_at));
      void'($value$plusargs("step_at=%f", step_at));
      void'($value$plusargs("tx_ppm_step_b=%f", tx_ppm_step));
      void'($value$plusargs("client_ppm_step=%f", client_ppm_step));
      void'($value$plusargs("client_step_inst=%d", client_step_inst));
      auto_start = $test$plusargs("auto");
      readback_in_traffic = $test$plusargs("readback_in_traffic");
      void'($value$plusargs("startup_blocks=%d", startup_blocks));
      void'($value$plusargs("lead=%d", lead));
      start_phase = '{-1.0, -1.0};
      pga_error_db = '{100.0, 100.0};
      void'($value$plusargs("phase_a=%f", start_phase[0]));
      void'($value$plusargs("phase_b=%f", start_phase[1]));
      void'($value$plusargs("pga_error_a=%f", pga_error_db[0]));
      void'($value$plusargs("pga_error_b=%f", pga_error_db[1]));
      if (cw_per_sb != BUILT_CW_PER_SB) begin
        $display("ERROR: this model is built for %0d codewords a sub-block, not %0d", BUILT_CW_PER_SB, cw_per_sb);
        $display("TEST FAILED");
        $finish;
      end
      clean = reset_kind == "none" && thp_arm != "c" && link_event == "none" && !dec_failures && drop_snr < 0.0 &&
          !rx_silence && flush_plan == "";

      block_cycles = int'(block_len(cw_per_sb));
      if (client_match)
        client_rate = real'(block_payload_bits(cw_per_sb)) * 64.0 / 65.0 / real'(block_cycles) * 325.0 / 1000.0;
      for (int i = 0; i < 2; i++) begin
        tx_half[i] = TX_PERIOD_PS / (1.0 + tx_ppm[i] * 1.0e-6) / 2.0;
        client_half[i] = CLIENT_PERIOD_PS / client_rate / (1.0 + client_ppm[i] * 1.0e-6) / 2.0;
      end
      block_time = block_cycles * 2.0 * tx_half[0];
      $display("[tb] case: %0d codewords a sub-block (%0d-cycle blocks), traffic %s for %0.1f blocks, reset %s",
               cw_per_sb, block_cycles, traffic, traffic_blocks, reset_kind);
      $display("[tb] clocks: tx A %0.1f ppm, tx B %0.1f ppm, client A %0.1f ppm, client B %0.1f ppm of %0.3f MHz",
               tx_ppm[0], tx_ppm[1], client_ppm[0], client_ppm[1], 125.0 * client_rate);

      if (regs_case) begin
        run_regs_case();
        return;
      end

      // Models, checkers and scoreboards
      design_sets();
      for (int d = 0; d < 2; d++) begin
        scoreboard[d] = new(d == 0 ? "frames A to B" : "frames B to A", d == 0 ? 8'hAB : 8'hBA);
        scoreboard[d].bad_is_error = er_pct == 0;
        line[d] = new(inst_name(d), cw_per_sb, 2.0 * tx_half[d]);
        line[d].set_thp(THP_SET, coef_fb[d]);
        line[d].scoreboard = scoreboard[d];
      end
      line[0].partner = line[1];
      line[1].partner = line[0];
      u_gmii_rx_b.scoreboard = scoreboard[0];
      u_gmii_rx_a.scoreboard = scoreboard[1];

      // Power-on reset, then the receive monitors
      power_on();
      u_gmii_rx_a.enable = 1'b1;
      u_gmii_rx_b.enable = 1'b1;
      fork
        progress();
      join_none

      // Check the identifiers and the silence at an address that is not strapped
      for (int i = 0; i < 2; i++) begin
        logic [15:0] id1;
        logic [15:0] id2;
        logic [31:0] id;
        if (i == 1 && hold_b_reset) continue;
        c22_read(i, C22_PHY_ID1, id1);
        c22_read(i, C22_PHY_ID2, id2);
        id = i == 0 ? PHY_ID_A : PHY_ID_B;
        if ({id1, id2} != id) fail($sformatf("%s PHY identifier reads 0x%04h%04h", inst_name(i), id1, id2));
      end
      u_mdio_a.read(phy_addr[0] + 5'd1, C22_PHY_ID1, value);
      if (u_mdio_a.last_ack) fail("A answered at an address that is not its own");
      if (scenario == "snr_drop") scenario_snr_drop();
      else if (scenario != "") run_startup_scenario();

      // Start up on their own, or load both instances, let THP go live and force Data on both
      if (auto_start) begin
        fork
          start_machine(0);
          start_machine(1);
        join
        wait_startup(up);
      end else begin
        fork
          load_sets(0);
          load_sets(1);
        join
        fork
          wait_thp_live(0);
          wait_thp_live(1);
        join
        fork
          read_failures(0, start_failures[0], "before forced Data");
          read_failures(1, start_failures[1], "before forced Data");
        join
        force_data_both();
        wait_link_up(up, link_blocks);
      end
      if (!up) begin
        if (auto_start) fail($sformatf("link not up within %0d blocks of reset", startup_blocks));
        else fail($sformatf("link not up within %0d blocks of forced Data", link_blocks));
        fork
          read_counters(0);
          read_counters(1);
        join
        report_all();
        $display("TEST FAILED");
        $finish;
      end
      for (int d = 0; d < 2; d++) scoreboard[d].checking_from = $realtime;
      fork
        read_failures(0, start_failures[0], "when traffic starts");
        read_failures(1, start_failures[1], "when traffic starts");
      join

      run_test_case();
      if (rx_checks) start_status_watch();

      // Traffic in both directions
      traffic_on = 1'b1;
      traffic_start = $realtime;
      $display("[tb] %0t: traffic starts", $realtime);
      fork
        if (directions & 1) run_traffic(0);
        if (directions & 2) run_traffic(1);
      join_none
      if (decoder_check) begin
        decoder_busy = 1'b1;
        fork
          check_decoder();
        join_none
      end
      if (step_at >= 0.0) begin
        fill_watch = 1'b1;
        fork
          watch_fills(0);
          watch_fills(1);
          ppm_step();
        join_none
      end
      if (readback_in_traffic && !auto_start) begin
        fork
          begin
            wait (event_over);
            fork
              check_registers(0);
              check_registers(1);
            join
            readback_done = 1'b1;
          end
        join_none
      end
      if (thp_arm != "none") begin
        fork
          begin
            thp_change();
            event_over = 1'b1;
          end
          #(traffic_blocks * block_time);
        join
      end else if (flush_plan != "") begin
        flush_case();
        event_over = 1'b1;
        #(traffic_blocks * block_time);
      end else if (client_cut != "") begin
        client_cut_case();
        event_over = 1'b1;
        #(traffic_blocks * block_time);
      end else if (reset_kind == "rx_tx") begin
        rx_tx_reset_under_traffic();
        event_over = 1'b1;
        #(traffic_blocks * block_time);
      end else if (reset_kind != "none") begin
        if (rx_return) begin
          fork
            mark_reset_event();
            watch_return(reset_inst);
          join_none
        end
        reset_under_traffic();
        event_over = 1'b1;
        #(traffic_blocks * block_time);
      end else if (rx_silence) begin
        rx_silence_under_traffic();
        event_over = 1'b1;
        #(traffic_blocks * block_time);
      end else if (link_event != "none") begin
        link_event_under_traffic();
        event_over = 1'b1;
        #(traffic_blocks * block_time);
      end else if (drop_snr > 0.0 && rx_drop) begin
        rx_drop_under_traffic();
        event_over = 1'b1;
        #(traffic_blocks * block_time);
      end else if (drop_snr > 0.0) begin
        snr_drop_under_traffic();
        event_over = 1'b1;
        #(traffic_blocks * block_time);
      end else begin
        event_over = 1'b1;
        #(traffic_blocks * block_time);
      end
      traffic_on = 1'b0;
      traffic_stop = $realtime;
      $display("[tb] %0t: traffic stops, draining", $realtime);
      drain();
      fill_watch = 1'b0;
      wait (fill_watchers == 0);

      wait (!decoder_busy);

      // Read back what runs and the counters. After a read-back under traffic
      // LINK_STATUS is read once more, because its link-up bit latches low.
      if (auto_start) begin
        fork
          check_link(0);
          check_link(1);
        join
      end else if (readback_in_traffic) begin
        wait (readback_done);
        fork
          check_link(0);
          check_link(1);
        join
      end else begin
        fork
          check_registers(0);
          check_registers(1);
        join
      end
      fork
        read_counters(0);
        read_counters(1);
      join
      check_stats();
      if (flush_plan != "") check_flush();
      if (flush_plan == "held" && flush_points.size() > 1) check_held();
      if (rx_checks) check_rx_rules();
`ifdef QPH_VARIANT_B
      if (reset_beat != "") check_cut(reset_inst, cut_frame);
      if (reset_lead != "") check_ready_edges(reset_inst);
`endif

      // Final accounting
      for (int d = 0; d < 2; d++) begin
        int sent;
        sent = scoreboard[d].started_count();
        if ((directions >> d) & 1) scoreboard[d].finish(min_frames);
        else scoreboard[d].finish(0);
        if ((reset_kind != "none" || thp_arm == "c" || (drop_snr > 0.0 && d == 1 - event_inst)) &&
            ((directions >> d) & 1) && scoreboard[d].intact_after_windows < min_after)
          fail($sformatf("%s: only %0d intact frames after the loss window", scoreboard[d].name,
                         scoreboard[d].intact_after_windows));
        if (drop_snr > 0.0 && d == 1 - event_inst && scoreboard[d].marked != 1)
          fail($sformatf("%s: %0d frames marked bad across the SNR drop, only the cut one expected", scoreboard[d].name,
                         scoreboard[d].marked));
        if (min_dry > 0 && ((directions >> d) & 1) && scoreboard[d].dry_ends < min_dry)
          fail($sformatf("%s: only %0d paused packets ended dry as expected, at least %0d needed", scoreboard[d].name,
                         scoreboard[d].dry_ends, min_dry));
        measure_latency(d);
        if (latency_count[d] > 0)
          $display("[tb] latency %s, ADC sample to first GMII byte: %0d frames, min %0.1f, mean %0.1f, max %0.1f rx cycles",
                   d == 0 ? "A to B" : "B to A", latency_count[d], latency_min[d], latency_mean[d], latency_max[d]);
        if (latency_limit > 0 && latency_count[d] == 0 && ((directions >> d) & 1))
          fail("no frame latency measured");
        if (latency_limit > 0 && latency_max[d] >= latency_limit)
          fail($sformatf("latency %0.1f rx cycles, the limit is %0d", latency_max[d], latency_limit));
        $display("[tb] offered load %s: %0d frames, %0.3f Gb/s of client bytes", scoreboard[d].name, sent,
                 8.0 * (d == 0 ? u_gmii_tx_a.bytes_sent : u_gmii_tx_b.bytes_sent) / (traffic_stop - traffic_start) *
                     1000.0);
      end

      for (int i = 0; i < 2; i++) begin
        string who;
        who = inst_name(i);
        if (line[i].blocks_compared == 0) fail($sformatf("no block of %s compared with the model", who));
        if (clean && line[i].line_errors != 0) fail($sformatf("%0d error lanes on the line of %s", line[i].line_errors, who));
        if (clean) begin
          if (counters[i]["HDR_FAIL"] != start_failures[i][0] || counters[i]["CW_FAIL"] != start_failures[i][1])
            fail($sformatf("%s counted %0d failed headers and %0d failed codewords under traffic", who,
                           counters[i]["HDR_FAIL"] - start_failures[i][0], counters[i]["CW_FAIL"] - start_failures[i][1]));
          if (!auto_start && counters[i]["HDR_FAIL"] != 0)
            fail($sformatf("%s counted %0d failed headers", who, counters[i]["HDR_FAIL"]));
          if (!auto_start && counters[i]["CW_FAIL"] != 0)
            fail($sformatf("%s counted %0d failed codewords", who, counters[i]["CW_FAIL"]));
          if (counters[i]["EBUF_BAD_FRAME"] != 0 || counters[i]["CLIENT_FRAME_CUT"] != 0 ||
              counters[i]["TX_FRAME_CUT"] != 0 || counters[i]["FRAME_DROP"] != 0)
            fail($sformatf("%s counted dropped, cut or elastic-buffer frames", who));
          if (counters[i]["HDR_GOOD"] == 0 || counters[i]["HDR_GOOD"] > line[1-i].blocks_header)
            fail($sformatf("%s counted %0d good headers, %0d were sent", who, counters[i]["HDR_GOOD"],
                           line[1-i].blocks_header));
        end
      end
      if (thp_arm != "none") begin
        if (switch_dropped && line[0].set_blocks[NEW_SET] != 0)
          fail($sformatf("%0d blocks of A with THP set %0d after the switch was dropped", line[0].set_blocks[NEW_SET],
                         NEW_SET));
        if (!switch_dropped && line[0].set_blocks[NEW_SET] == 0)
          fail($sformatf("no block of A with THP set %0d compared", NEW_SET));
        if (thp_fail_settled < 0 || counters[1]["CW_FAIL"] != thp_fail_settled)
          fail($sformatf("B counted %0d failed codewords after set %0d was live at both ends",
                         counters[1]["CW_FAIL"] - thp_fail_settled, NEW_SET));
        $display("[tb] blocks of A with set %0d: %0d, with set %0d: %0d", THP_SET, line[0].set_blocks[THP_SET], NEW_SET,
                 line[0].set_blocks[NEW_SET]);
      end
      if (step_at >= 0.0) begin
        for (int i = 0; i < 2; i++) begin
          $display("[tb] %s fill samples (%0d reads): client FIFO %0d to %0d of 32, elastic buffer %0d to %0d of 64",
                   inst_name(i), fill_reads[i], fill_min[i][0], fill_max[i][0], fill_min[i][1], fill_max[i][1]);
          if (fill_reads[i] < 10) fail($sformatf("only %0d fill samples of %s", fill_reads[i], inst_name(i)));
        end
      end
      if (min_cross > 0) begin
        for (int i = 0; i < 2; i++)
          if (line[i].cross_s1 < min_cross || line[i].cross_phs < min_cross || line[i].cross_s2 < min_cross)
            fail($sformatf("too few frames of %s cross S1, PHS and S2 (%0d, %0d, %0d)", inst_name(i), line[i].cross_s1,
                           line[i].cross_phs, line[i].cross_s2));
      end
      if (mdio_clash != 0) fail($sformatf("station and PHY drove MDIO together in %0d cycles", mdio_clash));
      for (int d = 0; d < 2; d++) begin
        int stats[4];
        qph_chan_stats(chan[d], stats);
        if (stats[2] != 0) fail($sformatf("%0d samples of channel %0d taken ahead of the newest DAC word", stats[2], d));
      end

      report_all();
      total_errors = errors + u_mdio_a.errors + u_mdio_b.errors;
      for (int d = 0; d < 2; d++) total_errors += scoreboard[d].errors + line[d].errors;
      $display("[tb] %0d tx cycles of A, %0d errors", cycles, total_errors);
      if (total_errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    endtask
  endclass

  initial steps::run();

endmodule
