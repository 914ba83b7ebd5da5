// PCS transmit unit testbench

module tb_pcs_tx;
  import qph_pkg::*;
  import tb_pcs_tx_pkg::*;
  import qph_pcs_tx_pkg::RD_RUN;

  localparam real CLIENT_PERIOD_PS = 8000.0;
  localparam real TX_PERIOD_PS = 1.0e6 / 325.0;
  localparam int SMALL_CYCLES = 160;
  localparam int POINT_CYCLES = 2;
  localparam int INFO_POINT_COUNT = 417;
  localparam int POINT_COUNT = 494;
  localparam int MAX_FRAME_BYTES = 1530;

  // Case settings
  int unsigned seed;
  int blocks;
  int cw_per_sb;
  real client_ppm;
  real tx_ppm;
  string traffic;
  int gap_min;
  int gap_max;
  int er_pct;
  bit er_start;
  bit er_preamble;
  int gap_er_pct;
  int runt_pct;
  int link_plan;
  longint client_reset_at;
  longint tx_reset_at;
  int reset_len;
  bit client_reset_run;
  int reset_byte;
  bit exact_count;
  longint stall_at;
  int stall_len;
  string tx_reset_mode;
  bit fill_check;
  bit verbose;
  int fill_low_limit;
  int fill_high_limit;
  string hold;
  string hold_reset;
  int hold_lane;
  bit hold_writing;
  int hold_sweep;
  int sweep_first;
  int sweep_span;

  // Clocks and resets
  logic clk_client = 1'b0;
  logic clk_tx = 1'b0;
  logic rst_client_n = 1'b0;
  logic rst_tx_n = 1'b0;
  real client_half_ps;
  real tx_half_ps;

  // Client port
  logic [7:0] gmii_txd = '0;
  logic gmii_tx_en = 1'b0;
  logic gmii_tx_er = 1'b0;
  logic link_up = 1'b0;
  qph_pcs_tx_pkg::drop_count_t client_frame_drop;
  logic client_stop = 1'b0;
  int stop_left;
  bit flush_check;
  bit dry_check;
  int reset_fill;
  logic client_frame_cut;

  // Line port
  logic [6:0] pay_bits;
  logic pay_take = 1'b0;
  logic pay_take7 = 1'b0;
  logic pay_blk_first = 1'b0;
  logic pay_sb_first = 1'b0;
  logic tx_idle_insert;
  logic tx_idle_delete;
  logic tx_frame_cut;
  logic tx_fill_valid;
  logic [5:0] tx_fill;

  // Models
  line_decoder decoder;
  scoreboard board;

  // Run state
  longint client_cycle;
  longint tx_cycle;
  longint max_tx_cycles;
  longint traffic_end;
  int blocks_done;
  int errors;
  int drops;
  int client_cuts;
  int inserts;
  int deletes;
  int line_cuts;
  int samples;
  int sample_min;
  int sample_max;
  int rd_fill_min;
  int rd_fill_max;
  int wr_fill_max;
  bit steady;
  longint words_written;
  int link_cut_expected;
  int link_lost_expected;
  longint reset_client_cycle;
  longint release_client_cycle;
  int drops_after_release;
  int flush_drops;
  bit tx_reset_done;
  bit tx_released;
  bit tx_reset_active;
  longint whole_until;
  longint may_until;
  bit client_reset_done;

  qph_pcs_tx u_dut (
      .clk_client_i       (clk_client),
      .rst_client_ni      (rst_client_n),
      .gmii_txd_i         (gmii_txd),
      .gmii_tx_en_i       (gmii_tx_en),
      .gmii_tx_er_i       (gmii_tx_er),
      .link_up_i          (link_up),
      .client_stop_i      (client_stop),
      .client_frame_drop_o(client_frame_drop),
      .client_frame_cut_o (client_frame_cut),
      .clk_tx_i           (clk_tx),
      .rst_tx_ni          (rst_tx_n),
      .pay_bits_o         (pay_bits),
      .pay_take_i         (pay_take),
      .pay_take7_i        (pay_take7),
      .pay_blk_first_i    (pay_blk_first),
      .pay_sb_first_i     (pay_sb_first),
      .tx_idle_insert_o   (tx_idle_insert),
      .tx_idle_delete_o   (tx_idle_delete),
      .tx_frame_cut_o     (tx_frame_cut),
      .tx_fill_valid_o    (tx_fill_valid),
      .tx_fill_o          (tx_fill)
  );

  function automatic void fail(string msg);
    errors++;
    $display("[tb] error: %s", msg);
  endfunction

  // Read the case
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 2;
    if (!$value$plusargs("cw_per_sb=%d", cw_per_sb)) cw_per_sb = CW_PER_SB_FULL;
    if (!$value$plusargs("client_ppm=%f", client_ppm)) client_ppm = 0.0;
    if (!$value$plusargs("tx_ppm=%f", tx_ppm)) tx_ppm = 0.0;
    if (!$value$plusargs("traffic=%s", traffic)) traffic = "b2b64";
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = 12;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 12;
    if (!$value$plusargs("er_pct=%d", er_pct)) er_pct = 0;
    er_start = $test$plusargs("er_start");
    er_preamble = $test$plusargs("er_preamble");
    if (!$value$plusargs("gap_er_pct=%d", gap_er_pct)) gap_er_pct = 0;
    if (!$value$plusargs("runt_pct=%d", runt_pct)) runt_pct = 0;
    if (!$value$plusargs("link_plan=%d", link_plan)) link_plan = 0;
    if (!$value$plusargs("client_reset_at=%d", client_reset_at)) client_reset_at = 0;
    if (!$value$plusargs("tx_reset_at=%d", tx_reset_at)) tx_reset_at = 0;
    if (!$value$plusargs("reset_len=%d", reset_len)) reset_len = 20;
    client_reset_run = $test$plusargs("client_reset_run");
    if (!$value$plusargs("reset_byte=%d", reset_byte)) reset_byte = 0;
    exact_count = $test$plusargs("exact_count");
    if (!$value$plusargs("stall_at=%d", stall_at)) stall_at = 0;
    if (!$value$plusargs("stall_len=%d", stall_len)) stall_len = 0;
    if (!$value$plusargs("tx_reset_mode=%s", tx_reset_mode)) tx_reset_mode = "restart";
    fill_check = $test$plusargs("fill_check");
    flush_check = $test$plusargs("flush_check");
    dry_check = $test$plusargs("dry_check");
    if (!$value$plusargs("reset_fill=%d", reset_fill)) reset_fill = 0;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("fill_low=%d", fill_low_limit)) fill_low_limit = 2;
    if (!$value$plusargs("fill_high=%d", fill_high_limit)) fill_high_limit = 30;
    if (!$value$plusargs("hold=%s", hold)) hold = "";
    if (!$value$plusargs("hold_reset=%s", hold_reset)) hold_reset = "client";
    if (!$value$plusargs("hold_lane=%d", hold_lane)) hold_lane = 7;
    hold_writing = $test$plusargs("hold_writing");
    if (!$value$plusargs("hold_sweep=%d", hold_sweep)) hold_sweep = 0;
    if (!$value$plusargs("sweep_first=%d", sweep_first)) sweep_first = -8;
    if (!$value$plusargs("sweep_span=%d", sweep_span)) sweep_span = 31;
    if (hold != "") begin
      traffic = "hold";
      gap_min = 300;
      gap_max = 400;
      if (hold_reset == "tx") tx_reset_mode = "continue";
      if (hold_reset == "client") client_reset_run = hold_writing;
    end
    void'($urandom(seed));

    client_half_ps = CLIENT_PERIOD_PS / (1.0 + client_ppm * 1.0e-6) / 2.0;
    tx_half_ps = TX_PERIOD_PS / (1.0 + tx_ppm * 1.0e-6) / 2.0;
    max_tx_cycles = longint'(blocks) * block_len(cw_per_sb) + 20000 + stall_len;
    traffic_end = longint'(real'(max_tx_cycles - 20000) * 125.0 / 325.0) - 2000;

    // End the traffic earlier in client cycles for a client clock far off
    if (dry_check) begin
      traffic_end = longint'(real'(traffic_end) * (1.0 + client_ppm * 1.0e-6));
    end

    decoder = new();
    board = new();
    sample_min = 1 << 30;
    rd_fill_min = 1 << 30;

    $display("[tb] case: traffic %s, client %0.1f ppm, tx %0.1f ppm, %0d blocks of %0d cycles",
             traffic, client_ppm, tx_ppm, blocks, block_len(cw_per_sb));
    check_generator();
    if (traffic == "hold") hold_setup();
    if (hold_sweep > 0) begin
      for (int i = 0; i < hold_sweep; i++) sweep_offset.push_back(sweep_first + i % sweep_span);
    end
  end

  // Check the generator model against the S1 sequence of the specification
  function automatic void check_generator();
    lfsr_ref s1;
    logic [127:0] bits;
    s1 = new(S1_LFSR_LEN, S1_LFSR_TAP, 64'(S1_LFSR_SEED));
    for (int i = 0; i < 128; i++) bits[127-i] = s1.next();
    if (bits !== 128'h223ACE19F65F6B225219186168EDB517) begin
      fail($sformatf("generator model gives S1 0x%032x", bits));
    end else begin
      $display("[tb] generator model matches the S1 sequence");
    end
  endfunction

  // Clocks
  initial begin
    #1;
    forever #(client_half_ps) clk_client = ~clk_client;
  end

  initial begin
    #1;
    forever #(tx_half_ps) clk_tx = ~clk_tx;
  end

  initial begin
    #(35ns);
    rst_tx_n = 1'b1;
    #(52ns);
    rst_client_n = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Client

  tx_frame cur_frame;
  int byte_index;
  int gap_left;
  int frame_sel;
  bit client_hold;
  bit start_now;
  longint link_down_until;
  longint link_next_event = 10000;
  int link_step;

  // Build the next frame: preamble, SFD, frame number and random bytes
  function automatic tx_frame new_frame();
    tx_frame frame;
    int len;
    frame = new();
    frame.id = board.sent.size();
    frame.expect_kind = EXP_GOOD;
    if (traffic == "hold") hold_frame_started(frame);
    if (traffic == "hold" && hold_lens.size() > 0 && hold_lens[0] < 8) begin
      len = hold_lens.pop_front();
      frame.runt = 1;
      frame.expect_kind = EXP_ARRIVE;
      for (int i = 0; i < len; i++) frame.data.push_back(8'h55);
      board.sent.push_back(frame);
      return frame;
    end
    if (runt_pct > 0 && $urandom_range(99) < runt_pct) begin
      len = $urandom_range(1, 7);
      frame.runt = 1;
      frame.expect_kind = EXP_ARRIVE;
      for (int i = 0; i < len; i++) frame.data.push_back(8'h55);
      board.sent.push_back(frame);
      return frame;
    end
    case (traffic)
      "b2b1522": len = 1522;
      "mix": begin
        len = frame_sel % 2 == 1 ? 1522 : 64;
        frame_sel++;
      end
      "random":  len = $urandom_range(64, 1522);
      "hold":    len = hold_lens.size() > 0 ? hold_lens.pop_front() : 64;
      default:   len = 64;
    endcase
    for (int i = 0; i < 7; i++) frame.data.push_back(8'h55);
    frame.data.push_back(8'hD5);
    for (int i = 0; i < 4; i++) frame.data.push_back(8'(frame.id >> (8 * i)));
    for (int i = 12; i < len + 8; i++) frame.data.push_back(8'($urandom));
    board.sent.push_back(frame);
    return frame;
  endfunction

  function automatic int next_gap();
    if (traffic == "hold" && hold_gaps.size() > 0) return hold_gaps.pop_front();
    return $urandom_range(gap_min, gap_max);
  endfunction

  // Pick the byte that carries tx_er, favouring the start and the end, one of
  // the first eight bytes after the SFD with +er_start, or a byte of the
  // preamble and SFD with +er_preamble, which puts it in the start block's
  // group or in the block after it depending on the start lane
  function automatic int er_position(int len);
    int span;
    int choice;
    if (er_start && len > 16) return $urandom_range(8, 15);
    if (er_preamble && len > 8) return $urandom_range(0, 7);
    span   = len < 8 ? len - 1 : 7;
    choice = $urandom_range(3);
    if (choice == 0) return $urandom_range(0, span);
    if (choice == 1) return len - 1 - $urandom_range(0, span);
    return $urandom_range(0, len - 1);
  endfunction

  int er_at;

  // Mark frames that overlap a reset as free to be lost or cut
  function automatic void excuse_recent(longint from_cycle);
    for (int i = board.sent.size() - 1; i >= 0; i--) begin
      if (board.sent[i].last_cycle != 0 && board.sent[i].last_cycle < from_cycle) break;
      if (board.sent[i].expect_kind != EXP_LOST) board.sent[i].expect_kind = EXP_MAY;
    end
  endfunction

  // Planned link changes
  function automatic bit link_wanted();
    case (link_plan)
      0: return 1'b1;
      default: begin
        if (client_cycle < 3000) return 1'b0;
        return client_cycle >= link_down_until;
      end
    endcase
  endfunction

  always @(posedge clk_client) begin
    bit drive_en;
    bit drive_er;
    logic [7:0] drive_data;
    bit link_now;
    client_cycle++;

    // Note the first edge at which the core sees the reset request
    if (sweep_request_wait && client_stop) begin
      sweep_request.push_back($realtime);
      sweep_request_wait = 1'b0;
    end

    // Plan link drops in the middle of frames
    if (link_plan != 0 && cur_frame != null && byte_index == 20 && client_cycle >= link_next_event
        && link_step < 3) begin
      link_down_until = client_cycle + (link_step == 1 ? 2 : 2500);
      link_next_event = client_cycle + 15000;
      link_step++;
    end
    link_now = link_wanted();

    // Assert the client reset in the middle of a frame on both sides, or with
    // +reset_byte after that byte of a frame that the line has not begun
    if (hold_fire_client && !client_hold) begin
      hold_fire_client   = 1'b0;
      client_reset_done  = 1'b1;
      reset_client_cycle = client_cycle;
      client_stop <= 1'b1;
      stop_left = 3;
      client_hold = 1'b1;
      sweep_request_wait = hold_sweep > 0;
      $display("[tb] client reset at client cycle %0d", client_cycle);
    end else if (client_reset_at != 0 && !client_reset_done && client_cycle >= client_reset_at
        && cur_frame != null && int'(u_dut.wr_fill) >= reset_fill
        && (reset_byte == 0 ? byte_index > 16 && decoder.in_frame
                            : byte_index == reset_byte && !decoder.in_frame)) begin
      client_reset_done  = 1'b1;
      reset_client_cycle = client_cycle;
      client_stop <= 1'b1;
      stop_left = 3;
      client_hold = 1'b1;
      excuse_recent(client_cycle - 400);
      $display("[tb] client reset at client cycle %0d, frame %0d byte %0d", client_cycle,
               cur_frame.id, byte_index);
    end else if (client_hold && client_reset_done && client_cycle == reset_client_cycle + reset_len)
    begin
      rst_client_n <= 1'b1;
      client_stop <= 1'b0;
      client_hold = 1'b0;
      start_now = cur_frame == null && traffic != "hold";
      sweep_pending = 1'b0;
      release_client_cycle = client_cycle;
      whole_until = client_cycle + 64;
      if (traffic == "hold") $display("[tb] client reset released");
      else if (start_now) $display("[tb] client reset released, new frame in the first cycle");
      else $display("[tb] client reset released inside frame %0d, byte %0d", cur_frame.id, byte_index);
    end

    // Reset the client side after two cycles of the request, as the core does
    if (stop_left > 0) begin
      stop_left--;
      if (stop_left == 0) rst_client_n <= #(2345ps) 1'b0;
    end

    // Follow a transmit reset
    if (tx_reset_active && tx_reset_mode == "restart" && !client_hold) begin
      client_hold = 1'b1;
    end
    if (tx_released) begin
      tx_released = 1'b0;
      sweep_pending = 1'b0;
      tx_reset_active = 1'b0;
      release_client_cycle = client_cycle;
      whole_until = client_cycle + 64;
      if (client_hold) begin
        client_hold = 1'b0;
        start_now   = 1'b1;
        $display("[tb] tx reset released, new frame in the first client cycle");
      end
    end

    // Start the planned frames once the client is in a gap
    if (hold_plan_valid && pos_known && cur_frame == null && !client_hold && hold_lens.size() == 0
        && client_cycle >= 200) begin
      hold_plan();
    end

    drive_en   = 1'b0;
    drive_er   = 1'b0;
    drive_data = 8'h00;
    if (client_hold && client_reset_run && cur_frame != null) begin
      // Run the frame on across the client reset, as a MAC that is not reset does
      drive_en = 1'b1;
    end else if (client_hold) begin
      if (cur_frame != null) begin
        cur_frame.last_cycle = client_cycle;
        cur_frame = null;
      end
      gap_left = next_gap();
    end else if (client_cycle < 200 || client_cycle > traffic_end) begin
      if (cur_frame != null) begin
        drive_en = 1'b1;
      end
    end else begin
      if (start_now) begin
        gap_left = 0;
      end
      if (cur_frame == null && gap_left == 0) begin
        cur_frame = new_frame();
        cur_frame.first_cycle = client_cycle;
        byte_index = 0;
        er_at = -1;
        if (er_pct > 0 && $urandom_range(99) < er_pct) er_at = er_position(cur_frame.data.size());
        if (start_now || tx_reset_active || client_cycle <= whole_until) begin
          cur_frame.expect_kind = EXP_WHOLE;
        end
        if (client_cycle <= may_until && cur_frame.expect_kind == EXP_GOOD) begin
          cur_frame.expect_kind = EXP_MAY;
        end

        // A client this slow leaves the FIFO dry, so any frame may be cut
        if (dry_check && cur_frame.expect_kind == EXP_GOOD) begin
          cur_frame.expect_kind = EXP_ARRIVE;
        end
        start_now = 1'b0;
      end
      if (cur_frame != null) begin
        drive_en = 1'b1;
      end else begin
        gap_left--;
        drive_er   = gap_er_pct > 0 && $urandom_range(99) < gap_er_pct;
        drive_data = drive_er ? 8'h0F : 8'h07;
      end
    end

    // Drive the frame byte and note what the writer will see with it
    if (drive_en) begin
      drive_data = cur_frame.data[byte_index];
      drive_er   = byte_index == er_at;
      if (drive_er) begin
        cur_frame.has_er = 1'b1;
        if (cur_frame.expect_kind == EXP_GOOD) cur_frame.expect_kind = EXP_BAD;
      end
      if (!link_now) begin
        if (byte_index == 0) begin
          cur_frame.expect_kind = EXP_LOST;
          link_lost_expected++;
        end else if (!cur_frame.cut_by_link && cur_frame.expect_kind != EXP_LOST) begin
          cur_frame.cut_by_link = 1'b1;
          cur_frame.expect_kind = EXP_BAD;
          link_cut_expected++;
        end
      end
      byte_index++;
      if (byte_index == cur_frame.data.size()) begin
        cur_frame.last_cycle = client_cycle;
        cur_frame = null;
        gap_left = next_gap();
      end
    end
    gmii_tx_en <= drive_en;
    gmii_tx_er <= drive_er;
    gmii_txd   <= drive_data;
    link_up    <= link_now;
  end

  // Client counters and FIFO level
  always @(posedge clk_client) begin
    if (rst_client_n) begin
      if (client_frame_drop != 0) begin
        drops += int'(client_frame_drop);
        if (release_client_cycle != 0) drops_after_release += int'(client_frame_drop);
        else flush_drops += int'(client_frame_drop);
      end
      if (client_frame_cut) client_cuts++;
      if (u_dut.wr_valid) words_written++;
      if (!u_dut.u_writer.down_q && !u_dut.wr_flush && steady
          && int'(u_dut.wr_fill) > wr_fill_max) begin
        wr_fill_max = int'(u_dut.wr_fill);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held frame start

  localparam int HOLD_LEAD = 900;
  localparam int HOLD_GAP = 600;
  localparam int HOLD_TRIES = 12;
  int hold_lens[$];
  int hold_gaps[$];
  tx_frame hold_started[$];
  tx_frame hold_target;
  tx_frame hold_before;
  int hold_target_id = -1;
  longint hold_word;
  bit hold_plan_valid;
  longint hold_plan_word;
  bit hold_busy;
  bit hold_waits;
  int hold_attempts;
  bit hold_done;
  bit hold_fire_client;
  bit hold_fire_tx;
  int hold_countdown = -1;
  longint hold_read_cycle;
  int hold_read_sc;
  bit hold_read_seen;
  int hold_inserts;
  longint hold_fire_cycle;
  longint pos_offset;
  bit pos_known;
  longint line_offset;
  bit line_known;
  int line_inserts;
  int line_deletes;
  longint wr_words;
  bit wr_prev_en;
  longint rd_words;
  int bits_from[];
  longint pred_word;
  bit pred_valid;
  int pred_error;
  int pred_count;
  int target_sc;
  bit take_since_pause;
  bit read_since_pause;
  realtime pause_end_time;
  realtime pause_read_time;

  // Sweep of the reset request around the end of the pause
  int sweep_index;
  int sweep_offset[$];
  realtime sweep_request[$];
  realtime sweep_take[$];
  realtime sweep_read[$];
  int sweep_drops[$];
  int sweep_cuts[$];
  int sweep_line_cuts[$];
  tx_frame sweep_frame[$];
  bit sweep_pending;
  bit sweep_measure;
  bit sweep_request_wait;
  realtime sweep_reset[$];
  realtime sweep_flush[$];

  // Bits that the line takes from each cycle of a data sub-block to its end
  function automatic void hold_setup();
    int cycles;
    cycles = cw_per_sb * CW_SYMS;
    bits_from = new[cycles + 1];
    bits_from[cycles] = 0;
    for (int sc = cycles - 1; sc >= 0; sc--) begin
      bits_from[sc] = bits_from[sc+1];
      if (sc % POINT_CYCLES == 0) begin
        bits_from[sc] += (sc / POINT_CYCLES) % POINT_COUNT < INFO_POINT_COUNT ? 7 : 3;
      end
    end
    if (hold == "pad" || hold == "runt") target_sc = cycles - 110;
    else target_sc = cycles;
  endfunction

  function automatic bit hold_lead_word();
    return hold == "pad" || hold == "runt";
  endfunction

  // Note each frame start for the word position of the client bytes
  function automatic void hold_frame_started(tx_frame frame);
    hold_started.push_back(frame);
    if (frame.id == hold_target_id) hold_target = frame;
    if (frame.id == hold_target_id - 1 && hold_lead_word()) hold_before = frame;
  endfunction

  // Tie client cycles to byte positions at each start written
  function automatic void hold_word_start(longint index, int lane);
    tx_frame frame;
    longint offset;
    if (hold_started.size() == 0) begin
      fail($sformatf("start in written word %0d lane %0d without a frame", index, lane));
      return;
    end
    frame  = hold_started.pop_front();
    frame.fifo_pos = 8 * index + lane;
    offset = 8 * index + lane - frame.first_cycle;
    if (!pos_known) begin
      pos_offset = offset;
      pos_known  = 1'b1;
    end else if (offset != pos_offset) begin
      fail($sformatf("frame %0d written at byte offset %0d, expected %0d", frame.id, offset,
                     pos_offset));
    end
    if (frame == hold_target && (index != hold_word || lane != hold_lane)) begin
      fail($sformatf("frame %0d starts in word %0d lane %0d, planned word %0d lane %0d", frame.id,
                     index, lane, hold_word, hold_lane));
    end
  endfunction

  // Plan the frames so that the target frame starts in the predicted word
  function automatic void hold_plan();
    longint first_pos;
    longint start_cycle;
    int lead;
    int frame_len;
    hold_plan_valid = 1'b0;
    lead = hold == "pad" ? 72 + 1 : (hold == "runt" ? 1 + 8 : 0);
    frame_len = hold_writing ? 1522 : 64;
    first_pos = 8 * hold_plan_word + hold_lane - lead;

    // A one-byte runt in the last lane of a line block is a frame the
    // encoder can code, so move it one byte earlier
    if (hold == "runt") begin
      if (!line_known || line_inserts != inserts || line_deletes != deletes) begin
        $display("[tb] hold: line position of the runt not known, no attempt");
        return;
      end
      if ((first_pos + line_offset) % 8 == 7) begin
        lead++;
        first_pos--;
      end
    end
    start_cycle = first_pos - pos_offset;
    if (start_cycle < client_cycle + 12) begin
      $display("[tb] hold: word %0d is too close, no attempt", hold_plan_word);
      return;
    end
    gap_left = int'(start_cycle - client_cycle);
    hold_word = hold_plan_word;
    hold_target_id = board.sent.size() + (lead > 0 ? 1 : 0);
    hold_target = null;
    hold_before = null;
    case (hold)
      "pad": begin
        hold_lens = '{64, frame_len};
        hold_gaps = '{1, HOLD_GAP};
      end
      "runt": begin
        hold_lens = '{1, frame_len};
        hold_gaps = '{lead - 1, HOLD_GAP};
      end
      default: begin
        hold_lens = '{frame_len};
        hold_gaps = '{HOLD_GAP};
      end
    endcase
    hold_busy = 1'b1;
    hold_read_seen = 1'b0;
    hold_attempts++;
    if (verbose) begin
      $display("[tb] hold: frame %0d planned in word %0d lane %0d from client cycle %0d",
               hold_target_id, hold_word, hold_lane, start_cycle);
    end
  endfunction

  function automatic void hold_miss(string why);
    $display("[tb] hold: attempt %0d missed, %s", hold_attempts, why);
    hold_busy = 1'b0;
    hold_waits = 1'b0;
    hold_countdown = -1;
  endfunction

  // Request the reset with the target frame's start word held
  function automatic void hold_fire();
    hold_busy = 1'b0;
    hold_waits = 1'b0;
    hold_fire_cycle = tx_cycle;
    if (hold_target == null) begin
      fail("held frame not started");
      return;
    end
    if (hold_sweep > 0) begin
      sweep_index++;
      hold_target.expect_kind = EXP_MAY;
      sweep_frame.push_back(hold_target);
      sweep_drops.push_back(drops);
      sweep_cuts.push_back(client_cuts);
      sweep_line_cuts.push_back(line_cuts);
      sweep_pending = 1'b1;
      sweep_measure = 1'b1;
    end else begin
      hold_done = 1'b1;
      hold_target.expect_kind = EXP_LOST;
      if (hold_before != null) begin
        hold_before.expect_kind = hold_reset == "client" ? EXP_ARRIVE : EXP_MAY;
      end
    end
    $display("[tb] hold: %s reset with frame %0d held in word %0d lane %0d, read at tx cycle %0d",
             hold_reset, hold_target.id, hold_word, hold_lane, hold_read_cycle);
    if (hold_reset == "client") hold_fire_client = 1'b1;
    else hold_fire_tx = 1'b1;
  endfunction

  // Follow the reads and the schedule, predict the held word and fire
  function automatic void hold_tx_step();
    bit at_target;
    bit pause_first;
    // Keep the first take and the first read after the pause up to the flush
    if (u_dut.rd_flush && sweep_measure) begin
      sweep_measure = 1'b0;
      sweep_take.push_back(take_since_pause ? pause_end_time : 0);
      sweep_read.push_back(read_since_pause ? pause_read_time : 0);
      sweep_flush.push_back($realtime);
    end
    if (u_dut.rd_flush) begin
      rd_words = 0;
      pred_count = 0;
      pred_valid = 1'b0;
    end else if (u_dut.rd_valid && u_dut.rd_ready) begin
      if (hold_busy && !hold_read_seen && rd_words == hold_word) begin
        hold_read_cycle = tx_cycle;
        hold_read_sc = in_small ? -1 : sched_cycle;
        hold_read_seen = 1'b1;
      end
      if (!read_since_pause) pause_read_time = $realtime;
      read_since_pause = 1'b1;
      rd_words++;
    end
    if (pay_take && !take_since_pause) begin
      take_since_pause = 1'b1;
      pause_end_time = $realtime;
    end
    pause_first = in_small && sched_cycle == 0;
    if (pause_first) begin
      take_since_pause = 1'b0;
      read_since_pause = 1'b0;
    end

    // Predict the word read at the target from the bits still to be taken
    if (!in_small && sched_cycle == target_sc - HOLD_LEAD) begin
      pred_word = rd_words - 1 + (bits_from[sched_cycle] - bits_from[target_sc]) / 65;
      pred_valid = 1'b1;
      if (!hold_busy && !sweep_pending && pred_count >= 1
          && (hold_sweep > 0 ? sweep_index < hold_sweep : !hold_done && hold_attempts < HOLD_TRIES))
      begin
        hold_plan_word  = pred_word + pred_error;
        hold_plan_valid = 1'b1;
      end
    end
    at_target = target_sc == cw_per_sb * CW_SYMS ? pause_first
                                                 : !in_small && sched_cycle == target_sc;
    if (at_target && pred_valid) begin
      pred_error = int'(rd_words - 1 - pred_word);
      pred_count++;
      pred_valid = 1'b0;
    end

    // Check the word read last before the pause for a pause or an insertion
    if (hold_busy && !hold_waits && pause_first && !hold_lead_word()) begin
      if (!hold_read_seen) hold_miss("word not read before the pause");
      else if (rd_words - 1 != hold_word) hold_miss("word not the last read before the pause");
      else if (tx_cycle - hold_read_cycle > 30) hold_miss("word read too early");
      else begin
        hold_waits = 1'b1;
        hold_inserts = inserts;
        if (hold == "pause") begin
          hold_countdown = SMALL_CYCLES + (hold_sweep > 0 ? sweep_offset[sweep_index] : -120);
        end
      end
    end
    if (hold_waits && hold == "insert" && !in_small && sched_cycle == 40) begin
      if (rd_words - 1 != hold_word) hold_miss("word released before the insertion");
      else if (inserts == hold_inserts) hold_miss("no idle byte inserted");
      else hold_countdown = 0;
    end

    // Check the word read early in a parity part for padding or a runt
    if (hold_busy && !hold_waits && hold_read_seen && hold_lead_word()) begin
      if (hold_read_sc < target_sc - 44 || hold_read_sc > target_sc + 26) begin
        hold_miss($sformatf("word read at cycle %0d of the sub-block", hold_read_sc));
      end else begin
        hold_waits = 1'b1;
        hold_countdown = 12;
      end
    end

    if (hold_countdown == 0) begin
      hold_countdown = -1;
      if (hold_waits) hold_fire();
    end else if (hold_countdown > 0) begin
      hold_countdown--;
    end
  endfunction

  // Word count and start lanes of the writer
  always @(posedge clk_client) begin
    if (!rst_client_n || u_dut.wr_flush) begin
      wr_words = 0;
      wr_prev_en = 1'b0;
      pos_known = 1'b0;
      hold_started.delete();
    end else if (traffic == "hold" && u_dut.wr_valid && u_dut.wr_ready) begin
      for (int lane = 0; lane < 8; lane++) begin
        bit prev_en;
        prev_en = lane == 0 ? wr_prev_en : u_dut.wr_data.lane[lane-1].en;
        if (u_dut.wr_data.lane[lane].en && !prev_en) hold_word_start(wr_words, lane);
      end
      wr_prev_en = u_dut.wr_data.lane[7].en;
      wr_words++;
    end
  end

  // ---------------------------------------------------------------------------
  // Encoder

  int sb_index;
  bit in_small;
  int sched_cycle;
  int data_cycles;
  bit take_q;
  bit stalled;
  bit take7_q;
  bit blk_first_q;
  longint reset_tx_cycle;
  int reset_len_count;

  // Present the pull of the next cycle and capture the bits of this one
  always @(posedge clk_tx or negedge rst_tx_n) begin
    if (!rst_tx_n) begin
      pay_take <= 1'b0;
      pay_take7 <= 1'b0;
      pay_blk_first <= 1'b0;
      pay_sb_first <= 1'b0;
      take_q = 1'b0;
      sb_index = 0;
      in_small = 1'b1;
      sched_cycle = 0;
      if (sweep_measure) begin
        sweep_measure = 1'b0;
        sweep_take.push_back(take_since_pause ? pause_end_time : 0);
        sweep_read.push_back(read_since_pause ? pause_read_time : 0);
        sweep_flush.push_back($realtime);
      end
      rd_words = 0;
      pred_count = 0;
      pred_valid = 1'b0;
      if (decoder != null) decoder.restart();
    end else begin
      bit take_next;
      int point;
      tx_cycle++;
      data_cycles = cw_per_sb * CW_SYMS;
      if (traffic == "hold") hold_tx_step();
      if (take_q) begin
        decoder.take(pay_bits, take7_q ? 7 : 3, blk_first_q);
      end

      // Stop pulling for a while to overflow the FIFO
      stalled = stall_len != 0 && tx_cycle >= stall_at && tx_cycle < stall_at + stall_len;
      if (stall_len != 0 && tx_cycle == stall_at) begin
        excuse_recent(client_cycle - 400);
        may_until = client_cycle + longint'(real'(stall_len) * 125.0 / 325.0) + 16000;
        $display("[tb] encoder stops pulling for %0d cycles at tx cycle %0d", stall_len, tx_cycle);
      end

      take_next = 1'b0;
      if (stalled) begin
        pay_sb_first <= 1'b0;
      end else if (!in_small && sched_cycle % POINT_CYCLES == 0) begin
        point = (sched_cycle / POINT_CYCLES) % POINT_COUNT;
        take_next = 1'b1;
        take7_q = point < INFO_POINT_COUNT;
        blk_first_q = sched_cycle == 0 && sb_index == 0;
        pay_sb_first <= sched_cycle == 0;
      end else begin
        pay_sb_first <= 1'b0;
      end
      take_q = take_next;
      pay_take <= take_next;
      pay_take7 <= take_next && take7_q;
      pay_blk_first <= take_next && blk_first_q;

      // Step through the block
      if (!stalled) sched_cycle++;
      if (in_small && sched_cycle == SMALL_CYCLES) begin
        in_small = 1'b0;
        sched_cycle = 0;
      end else if (!in_small && sched_cycle == data_cycles) begin
        in_small = 1'b1;
        sched_cycle = 0;
        sb_index++;
        if (sb_index == NUM_SUBBLOCKS) begin
          sb_index = 0;
          blocks_done++;
        end
        if (sb_index % 7 == 0) report_progress();
      end
    end
  end

  // Assert the transmit reset in the middle of a frame on both sides
  always @(posedge clk_tx) begin
    if (hold_fire_tx && !tx_reset_active) begin
      hold_fire_tx    = 1'b0;
      reset_len_count = 0;
      tx_reset_done   = 1'b1;
      tx_reset_active = 1'b1;
      reset_tx_cycle  = tx_cycle;
      max_tx_cycles += tx_cycle;
      traffic_end += longint'(real'(tx_cycle) * 125.0 / 325.0);
      rst_tx_n <= #(1111ps) 1'b0;
      $display("[tb] tx reset at tx cycle %0d", tx_cycle);
    end else if (tx_reset_at != 0 && !tx_reset_done && tx_cycle >= tx_reset_at && decoder.in_frame
        && cur_frame != null && byte_index > 16 && int'(u_dut.wr_fill) >= reset_fill) begin
      tx_reset_done   = 1'b1;
      tx_reset_active = 1'b1;
      reset_tx_cycle  = tx_cycle;

      // The schedule starts again, so the run grows by the block cut short
      max_tx_cycles += tx_cycle;
      traffic_end += longint'(real'(tx_cycle) * 125.0 / 325.0);
      rst_tx_n <= #(1111ps) 1'b0;
      excuse_recent(client_cycle - 400);
      $display("[tb] tx reset at tx cycle %0d, client frame %0d byte %0d", tx_cycle, cur_frame.id,
               byte_index);
    end else if (tx_reset_done && !rst_tx_n && reset_tx_cycle != 0) begin
      reset_len_count++;
      if (reset_len_count == reset_len) begin
        rst_tx_n <= 1'b1;
        reset_tx_cycle = 0;
        tx_released = 1'b1;
        $display("[tb] tx reset released at tx cycle %0d", tx_cycle);
      end
    end
  end

  // Transmit counters, fill samples and decoded frames
  always @(posedge clk_tx) begin
    if (rst_tx_n) begin
      if (tx_idle_insert) inserts++;
      if (tx_idle_delete) deletes++;
      if (tx_frame_cut) line_cuts++;
      if (tx_fill_valid) begin
        samples++;
        if (verbose) begin
          $display("[tb] tx cycle %0d: fill sample %0d, mode %0d, insert %0d, delete %0d",
                   tx_cycle, tx_fill, u_dut.u_adapter.mode_q, inserts, deletes);
        end
        if (u_dut.u_adapter.mode_q == RD_RUN && samples > 1) begin
          steady = 1'b1;
          if (int'(tx_fill) < sample_min) sample_min = int'(tx_fill);
          if (int'(tx_fill) > sample_max) sample_max = int'(tx_fill);
        end
      end
      if (steady && u_dut.u_adapter.mode_q == RD_RUN && !u_dut.rd_flush) begin
        if (int'(u_dut.rd_fill) < rd_fill_min) rd_fill_min = int'(u_dut.rd_fill);
        if (int'(u_dut.rd_fill) > rd_fill_max) rd_fill_max = int'(u_dut.rd_fill);
      end
      while (decoder.done_q.size() > 0) begin
        board.last = null;
        board.check(decoder.done_q.pop_front());

        // Note where the client bytes fall in the line blocks
        if (traffic == "hold" && board.last != null && board.last.fifo_pos >= 0
            && !board.last.runt && !tx_reset_done) begin
          line_offset  = board.last_rx.start_pos - board.last.fifo_pos;
          line_known   = 1'b1;
          line_inserts = inserts;
          line_deletes = deletes;
        end
      end
    end
  end

  // FIFO level assertions for the rate cases
  always @(posedge clk_tx) begin
    if (fill_check && steady && rst_tx_n && u_dut.u_adapter.mode_q == RD_RUN
        && int'(u_dut.rd_fill) < fill_low_limit) begin
      fail($sformatf("FIFO fill %0d entries at the reader", u_dut.rd_fill));
    end
  end

  always @(posedge clk_client) begin
    if (fill_check && steady && rst_client_n && !u_dut.u_writer.down_q && !u_dut.wr_flush
        && int'(u_dut.wr_fill) > fill_high_limit) begin
      fail($sformatf("FIFO fill %0d entries at the writer", u_dut.wr_fill));
    end
  end

  function automatic void report_progress();
    $display(
        "[tb] block %0d.%0d: %0d frames sent, %0d received (%0d bad, %0d lost), samples %0d..%0d, fill %0d..%0d, insert %0d, delete %0d",
        blocks_done, sb_index / 7 * 25, board.sent.size(), board.received, board.received_bad,
        board.lost, sample_min, sample_max, rd_fill_min, rd_fill_max, inserts, deletes);
  endfunction

  // Watchdog
  always @(posedge clk_tx) begin
    if (tx_cycle > max_tx_cycles) begin
      $display("[tb] watchdog: %0d tx cycles", tx_cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
    if (errors + decoder.errors + board.errors > 20) begin
      finish_test();
    end
  end

  // End of the case
  initial begin
    wait (blocks_done == blocks);
    finish_test();
  end

  // Counts of the held frame and the frame before it
  function automatic void hold_check();
    int expect_drops;
    int expect_cuts;
    int expect_line_cuts;
    int expect_lost;
    if (!hold_done) begin
      fail($sformatf("no start held at a reset in %0d attempts", hold_attempts));
      return;
    end
    expect_drops = hold_writing ? 0 : 1;
    expect_cuts = hold_writing ? 1 : 0;
    expect_line_cuts = 0;
    expect_lost = 1;
    $display("[tb] held frame %0d (%0d bytes): %s", hold_target.id, hold_target.data.size(),
             hold_target.arrived ? string'("arrived") : string'("lost"));
    if (hold_before != null) begin
      $display("[tb] frame %0d before it (%0d bytes): %s, %0d bytes", hold_before.id,
               hold_before.data.size(), !hold_before.arrived ? string'("lost") :
               hold_before.arrived_bad ? string'("marked bad") : string'("intact"),
               hold_before.arrived_len);

      // A frame that the reader had begun ends bad on the line at a client
      // reset and is lost without a count with the tx datapath
      if (hold_before.arrived_bad && !hold_before.runt) expect_line_cuts = 1;
      if (!hold_before.arrived) expect_lost++;
      if (hold_reset == "tx" && expect_line_cuts != 0) begin
        fail($sformatf("frame %0d arrived cut after a tx reset", hold_before.id));
      end
      if (hold_before.runt && hold_before.arrived && !hold_before.arrived_bad) begin
        fail($sformatf("runt %0d arrived unmarked", hold_before.id));
      end
    end
    $display("[tb] held start: %0d dropped, %0d cut, %0d cut on the line, %0d lost, expected %0d, %0d, %0d, %0d",
             drops, client_cuts, line_cuts, board.lost, expect_drops, expect_cuts, expect_line_cuts,
             expect_lost);
    if (hold_target.arrived) fail($sformatf("held frame %0d reached the line", hold_target.id));
    if (drops != expect_drops || client_cuts != expect_cuts || line_cuts != expect_line_cuts
        || board.lost != expect_lost) begin
      fail("counts at the reset differ from the frames lost and cut");
    end
  endfunction

  always @(negedge rst_client_n) begin
    if (hold_sweep > 0 && hold_reset == "client" && client_cycle > 200) begin
      sweep_reset.push_back($realtime);
    end
  end

  always @(negedge rst_tx_n) begin
    if (hold_sweep > 0 && hold_reset == "tx" && tx_cycle > 200) begin
      sweep_reset.push_back($realtime);
      sweep_request.push_back($realtime);
    end
  end

  // Count of each frame at the sweep points. The first read after the pause
  // follows the held start at once, so it stands for the time the start was
  // sent. The request is the first edge at which the core sees client_stop_i.
  function automatic void sweep_check();
    int points;
    real client_ns;
    real tx_ns;
    real twice_first;
    real twice_last;
    real twice_last_reset;
    real once_last;
    real flush_min;
    real flush_max;
    points = sweep_frame.size();
    sweep_drops.push_back(drops);
    sweep_cuts.push_back(client_cuts);
    sweep_line_cuts.push_back(line_cuts);
    client_ns = CLIENT_PERIOD_PS / 1000.0;
    tx_ns = TX_PERIOD_PS / 1000.0;
    twice_first = 1.0e9;
    twice_last = -1.0e9;
    twice_last_reset = -1.0e9;
    once_last = -1.0e9;
    flush_min = 1.0e9;
    flush_max = -1.0e9;
    if (points < hold_sweep || sweep_request.size() != points || sweep_read.size() != points
        || sweep_reset.size() != points) begin
      fail($sformatf("%0d of %0d sweep points reached", points, hold_sweep));
      return;
    end
    for (int i = 0; i < points; i++) begin
      int writer;
      int line;
      real start_ns;
      real reset_ns;
      real flush_ns;
      writer = sweep_drops[i+1] - sweep_drops[i] + sweep_cuts[i+1] - sweep_cuts[i];
      line = sweep_line_cuts[i+1] - sweep_line_cuts[i];
      reset_ns = (sweep_reset[i] - sweep_request[i]) / 1ns;
      flush_ns = (sweep_flush[i] - sweep_reset[i]) / 1ns;
      if (flush_ns < flush_min) flush_min = flush_ns;
      if (flush_ns > flush_max) flush_max = flush_ns;
      if (sweep_read[i] != 0) begin
        start_ns = (sweep_read[i] - sweep_request[i]) / 1ns;
        $display("[tb] sweep %0d: start %0.2f ns after the request, reset at %0.2f: writer %0d, line %0d",
                 i, start_ns, reset_ns, writer, line);
      end else begin
        $display("[tb] sweep %0d: start not sent before the flush: writer %0d, line %0d", i, writer,
                 line);
      end
      if (sweep_cuts[i+1] != sweep_cuts[i]) fail($sformatf("sweep %0d: whole frame cut", i));
      if (writer + line < 1 || writer > 1 || line > 1) begin
        fail($sformatf("sweep %0d: frame %0d counted %0d times by the writer and %0d on the line", i,
                       sweep_frame[i].id, writer, line));
      end
      if (line != int'(sweep_frame[i].arrived && sweep_frame[i].arrived_bad)) begin
        fail($sformatf("sweep %0d: %0d line cuts, frame %0d %s", i, line, sweep_frame[i].id,
                       sweep_frame[i].arrived ? string'("arrived") : string'("lost")));
      end
      if (sweep_frame[i].arrived && !sweep_frame[i].arrived_bad) begin
        fail($sformatf("sweep %0d: frame %0d arrived intact across the reset", i, sweep_frame[i].id));
      end
      if (sweep_read[i] == 0 && line != 0) begin
        fail($sformatf("sweep %0d: frame %0d on the line with no read after its start", i,
                       sweep_frame[i].id));
      end
      if (sweep_read[i] != 0 && line == 0) begin
        fail($sformatf("sweep %0d: frame %0d sent before the flush but not cut on the line", i,
                       sweep_frame[i].id));
      end

      // Counted twice only with the start sent from three client cycles before
      // the request until the flush, and once on the line before that, with
      // one client cycle allowed for the synchronized read position
      if (sweep_read[i] != 0 && writer == 1 && line == 1) begin
        if (start_ns < twice_first) twice_first = start_ns;
        if (start_ns > twice_last) twice_last = start_ns;
        if (start_ns - reset_ns > twice_last_reset) twice_last_reset = start_ns - reset_ns;
        if (start_ns < -4.0 * client_ns) begin
          fail($sformatf("sweep %0d: counted twice with the start %0.2f ns before the request", i,
                         -start_ns));
        end
      end
      if (sweep_read[i] != 0 && writer == 0) begin
        if (start_ns > once_last) once_last = start_ns;
        if (start_ns > -2.0 * client_ns) begin
          fail($sformatf("sweep %0d: counted once with the start %0.2f ns before the request", i,
                         -start_ns));
        end
      end
    end
    $display("[tb] sweep: reset %0.2f ns after the request, flush at the adapter %0.2f to %0.2f ns after the reset",
             2.0 * client_ns + 2.345 - client_ns, flush_min, flush_max);
    if (twice_last < twice_first) begin
      fail("no frame counted twice in the sweep");
    end else begin
      $display("[tb] sweep: counted twice with the start sent from %0.2f to %0.2f ns after the request, %0.2f ns after the reset at the latest",
               twice_first, twice_last, twice_last_reset);
      if (once_last > -1.0e9) begin
        $display("[tb] sweep: counted once on the line with the start sent %0.2f ns after the request at the latest",
                 once_last);
      end
      $display("[tb] sweep: stated %0.2f ns before the request to %0.2f ns after the reset",
               3.0 * client_ns, 3.0 * tx_ns);
    end
  endfunction

  // At a tx reset a frame counts as dropped when its start was not sent. One
  // sent less than a client cycle before the reset can be dropped too,
  // depending on the clock phase, and one sent earlier is lost uncounted.
  function automatic void sweep_tx_check();
    int points;
    real client_ns;
    real counted_first;
    real lost_last;
    points = sweep_frame.size();
    sweep_drops.push_back(drops);
    sweep_cuts.push_back(client_cuts);
    sweep_line_cuts.push_back(line_cuts);
    client_ns = CLIENT_PERIOD_PS / 1000.0;
    counted_first = 1.0e9;
    lost_last = -1.0e9;
    if (points < hold_sweep || sweep_reset.size() != points || sweep_read.size() != points) begin
      fail($sformatf("%0d of %0d sweep points reached", points, hold_sweep));
      return;
    end
    for (int i = 0; i < points; i++) begin
      int writer;
      real start_ns;
      writer = sweep_drops[i+1] - sweep_drops[i];
      start_ns = (sweep_reset[i] - sweep_read[i]) / 1ns;
      if (sweep_read[i] != 0) begin
        $display("[tb] sweep %0d: start %0.2f ns before the tx reset: dropped %0d", i, start_ns,
                 writer);
      end else begin
        $display("[tb] sweep %0d: start not sent before the tx reset: dropped %0d", i, writer);
      end
      if (sweep_cuts[i+1] != sweep_cuts[i] || sweep_line_cuts[i+1] != sweep_line_cuts[i]) begin
        fail($sformatf("sweep %0d: whole frame cut", i));
      end
      if (writer > 1) fail($sformatf("sweep %0d: frame %0d dropped %0d times", i, sweep_frame[i].id,
                                     writer));
      if (sweep_frame[i].arrived) begin
        fail($sformatf("sweep %0d: frame %0d arrived across the tx reset", i, sweep_frame[i].id));
      end
      if (sweep_read[i] == 0 && writer != 1) begin
        fail($sformatf("sweep %0d: frame %0d with its start unsent not dropped", i,
                       sweep_frame[i].id));
      end
      if (sweep_read[i] != 0 && writer == 1) begin
        if (start_ns > lost_last) lost_last = start_ns;
        if (start_ns > 1.5 * client_ns) begin
          fail($sformatf("sweep %0d: dropped with the start sent %0.2f ns before the reset", i,
                         start_ns));
        end
      end
      if (sweep_read[i] != 0 && writer == 0) begin
        if (start_ns < counted_first) counted_first = start_ns;
      end
    end
    if (lost_last < 0.0 || counted_first > 1.0e8) begin
      fail("the sweep did not reach both a dropped and an uncounted frame with a sent start");
    end else begin
      $display("[tb] sweep: dropped with the start sent up to %0.2f ns before the tx reset, uncounted from %0.2f ns",
               lost_last, counted_first);
      $display("[tb] sweep: stated under %0.2f ns, depending on the clock phase", client_ns);
    end
  endfunction

  function automatic void finish_test();
    longint balance;
    board.finish();
    $display("[tb] frames: %0d sent, %0d received, %0d bad, %0d lost, %0d lost whole",
             board.sent.size(), board.received, board.received_bad, board.lost, board.lost_whole);
    $display("[tb] line: %0d blocks, smallest gap %0d bytes", decoder.blocks, decoder.min_gap);
    $display("[tb] counters: drop %0d, client cut %0d, insert %0d, delete %0d, line cut %0d",
             drops, client_cuts, inserts, deletes, line_cuts);
    $display("[tb] fill samples %0d..%0d, reader fill %0d..%0d, writer fill max %0d (entries)",
             sample_min, sample_max, rd_fill_min, rd_fill_max, wr_fill_max);

    if (board.received == 0) fail("no frame arrived");
    if (board.sent.size() < 10) fail("too few frames sent");
    if (!steady) fail("the rate adapter never settled");

    // Counters against what the testbench knows
    if (link_plan != 0) begin
      if (drops != link_lost_expected) begin
        fail($sformatf(
             "%0d frames dropped, %0d started with the link down", drops, link_lost_expected));
      end
      if (client_cuts != link_cut_expected) begin
        fail($sformatf("%0d frames cut, %0d lost the link", client_cuts, link_cut_expected));
      end
    end
    if (traffic == "hold") begin
      if (hold_sweep > 0 && hold_reset == "tx") sweep_tx_check();
      else if (hold_sweep > 0) sweep_check();
      else hold_check();
    end else if (client_reset_at == 0 && tx_reset_at == 0) begin
      if (stall_len == 0 && !dry_check && line_cuts != 0)
        fail($sformatf("%0d frames cut on the line", line_cuts));
      if (stall_len == 0 && link_plan == 0 && drops != 0)
        fail($sformatf("%0d frames dropped", drops));

      // Bytes in equal bytes out plus inserts minus deletes, within what the
      // pipeline holds
      balance = words_written * 8 - longint'(u_dut.rd_fill) * 8 - decoder.line_bytes
          - longint'(deletes) + longint'(inserts);
      $display("[tb] byte balance %0d (written %0d, line %0d)", balance, words_written * 8,
               decoder.line_bytes);
      if (balance < -8 || balance > 80 + (dry_check ? longint'(line_cuts) * MAX_FRAME_BYTES : 0))
        fail("insert and delete counts do not balance");
    end else begin
      // The rest of a frame that runs on across the reset is no frame of its own
      if (client_reset_run && drops_after_release != board.lost_whole) begin
        fail($sformatf("%0d frames dropped after the reset against %0d lost whole", drops_after_release,
                       board.lost_whole));
      end
      if (board.lost_whole > drops_after_release) begin
        fail($sformatf(
             "%0d frames lost after the reset, %0d drops counted",
             board.lost_whole,
             drops_after_release
             ));
      end
    end
    // Every frame lost at the reset is counted as dropped or cut, apart from
    // one that the reader had started
    if (flush_check) begin
      $display("[tb] flush: %0d frames lost, %0d dropped by the flush, %0d dropped after it, %0d cut",
               board.lost, flush_drops, drops_after_release, client_cuts);
      if (flush_drops == 0) fail("the flush dropped no whole frame");
      if (board.lost > drops + client_cuts + 1 || drops + client_cuts > board.lost + 1) begin
        fail($sformatf("%0d frames lost against %0d counted", board.lost, drops + client_cuts));
      end
    end
    // Every frame lost or marked at the reset is counted exactly once, as
    // dropped, as cut by the writer or as cut on the line
    if (exact_count) begin
      $display("[tb] exact count: %0d lost and %0d marked against %0d dropped, %0d cut, %0d cut on the line",
               board.lost, board.received_bad, drops, client_cuts, line_cuts);
      if (board.lost + board.received_bad != drops + client_cuts + line_cuts) begin
        fail($sformatf("%0d frames lost or marked, %0d counted", board.lost + board.received_bad,
                       drops + client_cuts + line_cuts));
      end
      // A run that goes on into the reset is cut by the writer. Without
      // +client_reset_run the enable falls with the request, so the frame is
      // whole and dropped by the flush.
      if (reset_byte != 0 && client_reset_run
          && (client_cuts != 1 || line_cuts != 0 || flush_drops != 0)) begin
        fail($sformatf("frame cut at byte %0d before the line began it: %0d client cuts, %0d line cuts, %0d dropped by the flush",
                       reset_byte, client_cuts, line_cuts, flush_drops));
      end
      if (reset_byte != 0 && !client_reset_run
          && (client_cuts != 0 || line_cuts != 0 || flush_drops != 1)) begin
        fail($sformatf("frame ended at byte %0d with the request: %0d client cuts, %0d line cuts, %0d dropped by the flush",
                       reset_byte, client_cuts, line_cuts, flush_drops));
      end
    end
    // Every frame that the dry FIFO cuts ends bad on the line, is counted once,
    // and its rest is read and dropped. Nothing is lost or cut on the client side.
    if (dry_check) begin
      $display("[tb] dry FIFO: %0d frames cut on the line, %0d received bad", line_cuts,
               board.received_bad);
      if (line_cuts == 0) fail("the FIFO never ran dry inside a frame");
      if (board.received_bad != line_cuts) begin
        fail($sformatf("%0d frames received bad, %0d cut on the line", board.received_bad,
                       line_cuts));
      end
      if (board.lost != 0 || drops != 0 || client_cuts != 0) begin
        fail($sformatf("%0d frames lost, %0d dropped and %0d cut by the writer", board.lost, drops,
                       client_cuts));
      end
      if (inserts == 0) fail("no idle byte inserted with a slower client");
    end
    if (fill_check) begin
      if (client_ppm > 0 && deletes == 0) fail("no idle byte deleted with a faster client");
      if (client_ppm < 0 && inserts == 0) fail("no idle byte inserted with a slower client");
    end

    errors += decoder.errors + board.errors;
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endfunction

endmodule
