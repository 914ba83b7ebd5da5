// Level-1 BCH decoder testbench

`ifndef QPH_TB_BUILD_DIR
`define QPH_TB_BUILD_DIR "build/bch_dec"
`endif

module tb_bch_dec;
  import qph_pkg::*;
  import qph_bch_dec_pkg::*;

  typedef logic [BCH_N-1:0] word_t;
  typedef logic [BCH_SLOT_W-1:0] slot_t;

  typedef struct {
    int      index;
    int      number;
    cw_tag_t tag;
    slot_t   slot;
    longint  first_cycle;
    longint  last_cycle;
  } pending_t;

  localparam int unsigned MAX_MESSAGES = 20;

  // Clock, reset and the decoder
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b1;
  logic                     hb_valid = 1'b0;
  logic       [L1_BITS-1:0] hb_bits = '0;
  logic                     hb_first = 1'b0;
  logic                     hb_last = 1'b0;
  logic                     hb_cut = 1'b0;
  cw_tag_t                  hb_tag = '0;
  slot_t                    hb_slot = '0;
  logic                     dec_valid;
  logic       [L1_BITS-1:0] dec_bits;
  logic                     dec_first;
  logic                     dec_last;
  logic                     dec_fail;
  bch_count_t               dec_count;
  cw_tag_t                  dec_tag;
  slot_t                    dec_slot;
  logic                     dec_cut;

  always #5 clk = ~clk;

  // Assert the reset before the first clock edge
  initial #1 rst_n = 1'b0;

  qph_bch_dec u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .hb_valid_i (hb_valid),
      .hb_bits_i  (hb_bits),
      .hb_first_i (hb_first),
      .hb_last_i  (hb_last),
      .hb_tag_i   (hb_tag),
      .hb_slot_i  (hb_slot),
      .hb_cut_i   (hb_cut),
      .dec_valid_o(dec_valid),
      .dec_bits_o (dec_bits),
      .dec_first_o(dec_first),
      .dec_last_o (dec_last),
      .dec_fail_o (dec_fail),
      .dec_count_o(dec_count),
      .dec_tag_o  (dec_tag),
      .dec_slot_o (dec_slot),
      .dec_cut_o  (dec_cut)
  );

  // Vectors from the galois generator
  word_t       rx_words               [$];
  word_t       exp_words              [$];
  int unsigned exp_fail               [$];
  int unsigned exp_count              [$];

  // Options
  string       vectors;
  string       vector_dir;
  int unsigned seed = 1;
  int unsigned gap_min = 0;
  int unsigned gap_max = 0;
  int unsigned point_gap_max = 0;
  int unsigned resets = 0;
  int unsigned cut_every = 0;
  int unsigned passes = 1;
  bit          check_rate = 1'b0;

  // Scoreboard
  int          drive_index = -1;
  int          drive_number = -1;
  longint      cycle = 0;
  longint      cycle_limit = 0;
  int unsigned errors = 0;
  int unsigned planned = 0;
  int unsigned checked = 0;
  int unsigned failed = 0;
  int unsigned corrected = 0;
  int unsigned aborted = 0;
  int unsigned cut_words = 0;
  int unsigned marks_seen = 0;
  int unsigned marks_alone = 0;
  int unsigned latency_min = '1;
  int unsigned latency_max = 0;
  longint      interval_min = -1;
  longint      interval_max = 0;
  int unsigned rate_samples = 0;

  pending_t    pending                [$];
  pending_t    current;
  bit          out_active = 1'b0;
  int unsigned out_point = 0;
  word_t       out_word;
  longint      prev_out_first = -1;
  longint      prev_in_first = -1;

  // Breaks: the number of the last whole word ahead of each expected mark
  int          last_whole = -1;
  bit          whole_since_cut = 1'b0;
  int          mark_after             [$];
  int          last_released = -1;

  function automatic void stop(string text);
    $display("ERROR: %s", text);
    $display("TEST FAILED");
    $fatal(1, text);
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors <= MAX_MESSAGES) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // Remainder of the word (stream bit 0 at the highest degree) modulo g(x)
  function automatic logic [BCH_PARITY:0] remainder(word_t word);
    logic [BCH_PARITY:0] rem = '0;
    for (int p = 0; p < BCH_N; p++) begin
      rem = {rem[BCH_PARITY-1:0], word[p]};
      if (rem[BCH_PARITY]) rem ^= BCH_GEN;
    end
    return rem;
  endfunction

  function automatic int unsigned popcount(word_t word);
    int unsigned ones = 0;
    for (int p = 0; p < BCH_N; p++) ones += int'(word[p]);
    return ones;
  endfunction

  task automatic load_vectors(string path);
    int fd;
    int words;
    word_t rx;
    word_t expected;
    int unsigned fail;
    int unsigned count;
    fd = $fopen(path, "r");
    if (fd == 0) stop($sformatf("cannot open %s, make models writes it", path));
    if ($fscanf(fd, "%d", words) != 1) stop($sformatf("bad header in %s", path));
    for (int i = 0; i < words; i++) begin
      if ($fscanf(fd, "%h %h %d %d", rx, expected, fail, count) != 4) begin
        stop($sformatf("bad line %0d in %s", i + 2, path));
      end
      rx_words.push_back(rx);
      exp_words.push_back(expected);
      exp_fail.push_back(fail);
      exp_count.push_back(count);
    end
    $fclose(fd);
    $display("loaded %0d words from %s", words, path);
  endtask

  // Check a finished output codeword against galois and against the code
  function automatic void close_codeword();
    int index = current.index;
    if (out_word !== exp_words[index]) begin
      error($sformatf(
            "word %0d: %0d bits differ from the expected output",
            index,
            popcount(
                out_word ^ exp_words[index]
            )
            ));
    end
    if (exp_fail[index] != 0) begin
      if (out_word !== rx_words[index])
        error($sformatf("word %0d: failed word was changed", index));
    end else begin
      if (remainder(out_word) != '0) error($sformatf("word %0d: output is no codeword", index));
      if (popcount(out_word ^ rx_words[index]) != exp_count[index]) begin
        error($sformatf("word %0d: corrected bits differ from the count", index));
      end
    end
    checked++;
    if (checked % 10 == 0) begin
      $display("checked %0d of %0d words, %0d failures, %0d bits corrected", checked,
               planned - aborted, failed, corrected);
    end
  endfunction

  // Monitor: record what the decoder took in, check what it gives out
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle_limit != 0 && cycle > cycle_limit) begin
      stop($sformatf("watchdog, no completion after %0d cycles", cycle));
    end

    if (!rst_n) begin
      if (dec_valid !== 1'b0) error("output valid during reset");
      pending.delete();
      out_active = 1'b0;
      prev_out_first = -1;
      prev_in_first = -1;
      mark_after.delete();
      whole_since_cut = 1'b0;
    end else begin
      // Drop an open word at a break and expect one mark behind the last whole word
      if (hb_cut) begin
        if (pending.size() != 0 && pending[pending.size()-1].last_cycle < 0) begin
          void'(pending.pop_back());
          cut_words++;
        end
        if (whole_since_cut) mark_after.push_back(last_whole);
        whole_since_cut = 1'b0;
      end
      if (hb_valid && hb_first) begin
        pending.push_back('{drive_index, drive_number, hb_tag, hb_slot, cycle, -1});
      end
      if (hb_valid && hb_last && pending.size() != 0) begin
        pending[pending.size()-1].last_cycle = cycle;
        last_whole = pending[pending.size()-1].number;
        whole_since_cut = 1'b1;
      end

      // A mark comes with the last point of its word or alone after it, never inside a word
      if (dec_cut) begin
        marks_seen++;
        marks_alone += int'(!dec_valid);
        if (dec_valid && !dec_last) error("break mark inside a word");
        if (!dec_valid && out_active) error("break mark inside a word");
      end

      if (out_active && !dec_valid) begin
        error($sformatf("word %0d: output stalls at point %0d", current.index, out_point));
        out_active = 1'b0;
      end

      if (dec_valid) begin
        if (dec_first) begin
          if (out_active) error($sformatf("word %0d: next word starts early", current.index));
          if (pending.size() == 0 || pending[0].last_cycle < 0) begin
            error("output without a complete input word");
            out_active = 1'b0;
          end else begin
            int unsigned latency;
            current = pending.pop_front();
            if (mark_after.size() != 0 && mark_after[0] < current.number) begin
              error($sformatf(
                    "word %0d: released before the break mark after word %0d",
                    current.number,
                    mark_after[0]
                    ));
              void'(mark_after.pop_front());
            end
            out_active = 1'b1;
            out_point = 0;
            latency = int'(cycle - current.last_cycle);
            if (latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
            if (latency > BCH_LATENCY_MAX) begin
              error($sformatf("word %0d: latency %0d cycles", current.index, latency));
            end
            if (prev_out_first >= 0) begin
              longint interval;
              interval = cycle - prev_out_first;
              if (interval_min < 0 || interval < interval_min) interval_min = interval;
              if (interval > interval_max) interval_max = interval;
              if (check_rate && interval != current.first_cycle - prev_in_first) begin
                error($sformatf(
                      "word %0d: output interval %0d, input interval %0d",
                      current.index,
                      interval,
                      current.first_cycle - prev_in_first
                      ));
              end
              rate_samples++;
            end
            prev_out_first = cycle;
            prev_in_first  = current.first_cycle;
            if (dec_fail !== 1'(exp_fail[current.index])) begin
              error($sformatf(
                    "word %0d: fail flag %0b, expected %0d",
                    current.index,
                    dec_fail,
                    exp_fail[current.index]
                    ));
            end
            if (dec_count !== bch_count_t'(exp_count[current.index])) begin
              error($sformatf(
                    "word %0d: count %0d, expected %0d",
                    current.index,
                    dec_count,
                    exp_count[current.index]
                    ));
            end
            if (dec_tag !== current.tag || dec_slot !== current.slot) begin
              error($sformatf("word %0d: tag or slot differs", current.index));
            end
            failed += int'(dec_fail);
            corrected += int'(dec_count);
          end
        end else if (!out_active) begin
          error("output point outside a word");
        end

        if (out_active) begin
          out_word[L1_BITS*out_point+:L1_BITS] = dec_bits;
          if (dec_last !== (out_point == CW_POINTS - 1)) begin
            error($sformatf("word %0d: last flag at point %0d", current.index, out_point));
          end
          if (dec_first !== (out_point == 0)) begin
            error($sformatf("word %0d: first flag at point %0d", current.index, out_point));
          end
          if (out_point == CW_POINTS - 1) begin
            close_codeword();
            out_active = 1'b0;
            last_released = current.number;
          end
          out_point++;
        end
      end

      // Match the mark once its word has left
      if (dec_cut) begin
        if (mark_after.size() == 0) begin
          error("break mark without a break");
        end else if (mark_after[0] != last_released) begin
          error($sformatf(
                "break mark after word %0d, expected after word %0d", last_released, mark_after[0]
                ));
          void'(mark_after.pop_front());
        end else begin
          void'(mark_after.pop_front());
        end
      end
    end
  end

  // Drive one point at the falling edge, the decoder samples it at the next rising edge
  task automatic drive_point(int index, int point, cw_tag_t tag, slot_t slot);
    hb_valid = 1'b1;
    hb_bits  = rx_words[index][L1_BITS*point+:L1_BITS];
    hb_first = point == 0;
    hb_last  = point == CW_POINTS - 1;
    hb_tag   = point == 0 ? tag : cw_tag_t'($urandom);
    hb_slot  = point == 0 ? slot : slot_t'($urandom_range(3, 0));
    if (point == 0) drive_index = index;
  endtask

  // Break the stream for one cycle between points
  task automatic drive_cut();
    @(negedge clk);
    hb_valid = 1'b0;
    hb_first = 1'b0;
    hb_last  = 1'b0;
    hb_cut   = 1'b1;
    @(negedge clk);
    hb_cut = 1'b0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      hb_valid = 1'b0;
      hb_first = 1'b0;
      hb_last  = 1'b0;
      hb_bits  = L1_BITS'($urandom);
    end
  endtask

  initial begin : driver
    int unsigned reset_word      [$];
    int unsigned reset_point     [$];
    int unsigned total;
    int          index;
    cw_tag_t     tag;
    slot_t       slot;
    bit          cut;
    int unsigned cut_point;
    bit          in_reset = 1'b0;
    int          break_at;
    int          break_points    [5] = '{-1, 0, 247, 450, CW_POINTS - 2};
    int unsigned breaks = 0;

    if (!$value$plusargs("vectors=%s", vectors)) stop("+vectors=<set> is required");
    if (!$value$plusargs("vector_dir=%s", vector_dir)) vector_dir = `QPH_TB_BUILD_DIR;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gap_min=%d", gap_min));
    void'($value$plusargs("gap_max=%d", gap_max));
    void'($value$plusargs("point_gap_max=%d", point_gap_max));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("passes=%d", passes));
    void'($value$plusargs("cut_every=%d", cut_every));
    check_rate = $test$plusargs("check_rate");
    void'($urandom(seed));

    load_vectors({vector_dir, "/", vectors, ".txt"});
    total = passes * rx_words.size();
    planned = total;
    cycle_limit = longint'(total) * (CW_POINTS * (2 + point_gap_max) + gap_max + 8) + 5000;
    $display("vectors %s, %0d words, gaps %0d..%0d, point gaps 0..%0d, %0d resets, seed %0d",
             vectors, total, gap_min, gap_max, point_gap_max, resets, seed);
    if (cut_every != 0) begin
      $display("a break in every %0d words, after points %0d, %0d, %0d, %0d and %0d in turn",
               cut_every, break_points[0], break_points[1], break_points[2], break_points[3],
               break_points[4]);
    end

    // Pick the words cut short by a reset, away from the first and last
    for (int r = 0; r < int'(resets); r++) begin
      reset_word.push_back($urandom_range(total - 2, 1));
      reset_point.push_back($urandom_range(CW_POINTS - 1, 0));
    end

    idle(4);
    @(negedge clk);
    rst_n = 1'b1;
    idle(3);

    for (int unsigned n = 0; n < total; n++) begin
      index = int'(n % rx_words.size());
      tag = cw_tag_t'($urandom);
      slot = slot_t'($urandom_range(2, 0));
      cut = 1'b0;
      cut_point = 0;
      break_at = -2;
      drive_number = int'(n);
      if (cut_every != 0 && n % cut_every == cut_every - 1 && n + 1 < total) begin
        break_at = break_points[breaks%5];
        breaks++;
      end

      // A break before point 0 leaves the stream between two words
      if (break_at == -1) drive_cut();

      foreach (reset_word[r]) begin
        if (reset_word[r] == n) begin
          cut = 1'b1;
          cut_point = reset_point[r];
        end
      end

      for (int point = 0; point < CW_POINTS; point++) begin
        @(negedge clk);
        if (in_reset) begin
          rst_n = 1'b1;
          in_reset = 1'b0;
        end
        if (cut && point == int'(cut_point)) begin
          // Reset in mid-word and release it with the first point of the next word
          hb_valid = 1'b0;
          rst_n = 1'b0;
          in_reset = 1'b1;
          aborted += int'(point == 0) + pending.size() + int'(out_active);
          $display("reset at point %0d of word %0d with %0d words in flight", point, n,
                   pending.size() + int'(out_active));
          idle($urandom_range(4, 1));
          break;
        end
        drive_point(index, point, tag, slot);
        idle(1 + $urandom_range(point_gap_max, 0));
        if (point == break_at) begin
          drive_cut();
          break;
        end
      end
      if (!cut && n + 1 < total) idle($urandom_range(gap_max, gap_min));
    end
    idle(1);

    // Drain and make sure nothing else comes out
    wait (pending.size() == 0 && !out_active);
    idle(2 * CW_POINTS);

    $display("latency from last input point to first output bit: %0d..%0d cycles (limit %0d)",
             latency_min, latency_max, BCH_LATENCY_MAX);
    if (rate_samples != 0) begin
      $display("output words start every %0d..%0d cycles over %0d intervals", interval_min,
               interval_max, rate_samples);
    end
    $display("%0d words checked, %0d cut by reset, %0d failures, %0d bits corrected", checked,
             aborted, failed, corrected);
    if (cut_every != 0) begin
      $display("%0d breaks, %0d open words dropped, %0d break marks, %0d of them alone", breaks,
               cut_words, marks_seen, marks_alone);
      if (cut_words == 0 || marks_seen == 0) error("no break reached the decoder");
    end
    if (mark_after.size() != 0) error($sformatf("%0d break marks missing", mark_after.size()));
    if (checked + aborted + cut_words != planned)
      error($sformatf("%0d words missing", planned - aborted - cut_words - checked));
    if (errors != 0) begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
