// qph_cdc_handshake environment
//
// Every word the source input ever held is kept in a history. Each destination
// update must show one of them, never an older one than the last update (no
// torn, stale or reordered words), and the destination word must not change
// without an update pulse. Directed steps then reset the destination alone,
// the source alone (with and without the source word changing) and both in
// overlapping order, and check that the destination comes back to the
// source's current word with no change at the source.
//
// Plusargs: +src_ps +dst_ps clock periods; +changes source word changes in
// the random phase; +gap mean cycles between changes; +resets random resets
// of either side during the random phase; +max_cycles.

module tb_hs_env #(
    parameter int WIDTH = 64,
    parameter bit AUTO  = 1'b1
) (
    input  bit   en,
    output logic done
);
  import tb_common_pkg::*;

  localparam logic [WIDTH-1:0] RV = {(WIDTH / 2) {2'b10}};

  int unsigned src_ps = 8000, dst_ps = 3077, changes = 300, gap = 100, resets = 0;
  int unsigned max_cycles = 0;

  logic clk_src = 1'b0, clk_dst = 1'b0, arst_src_n = 1'b1, arst_dst_n = 1'b1;
  logic rst_src_n, rst_dst_n;
  logic [WIDTH-1:0] src_data, dst_data;
  logic src_send = 1'b0, src_busy, dst_updated;
  logic main_done = 1'b0, wd_fired = 1'b0;

  assign done = main_done | wd_fired;

  qph_reset_sync u_rst_src (
      .clk_i   (clk_src),
      .rst_ni  (arst_src_n),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (rst_src_n)
  );

  qph_reset_sync u_rst_dst (
      .clk_i   (clk_dst),
      .rst_ni  (arst_dst_n),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (rst_dst_n)
  );

  qph_cdc_handshake #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RV),
      .AUTO_SEND  (AUTO)
  ) u_dut (
      .clk_src_i    (clk_src),
      .rst_src_ni   (rst_src_n),
      .src_data_i   (src_data),
      .src_send_i   (src_send),
      .src_busy_o   (src_busy),
      .clk_dst_i    (clk_dst),
      .rst_dst_ni   (rst_dst_n),
      .dst_data_o   (dst_data),
      .dst_updated_o(dst_updated)
  );

  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH-1:0] w;
    for (int i = 0; i < WIDTH; i++) w[i] = 1'($urandom_range(1));
    return w;
  endfunction

  // ---------------------------------------------------------------------------
  // Source client

  logic [WIDTH-1:0] hist[$];
  logic [WIDTH-1:0] d0;  // the client's word after a source reset
  bit changing = 1'b0, client_reset = 1'b0, expect_busy = 1'b0, poke = 1'b0;
  int unsigned changes_left = 0;

  task automatic set_word(logic [WIDTH-1:0] w);
    src_data <= w;
    hist.push_back(w);
  endtask

  always @(posedge clk_src or negedge rst_src_n) begin
    if (!rst_src_n) begin
      src_send <= 1'b0;
      expect_busy <= 1'b0;
      if (client_reset && src_data != d0) set_word(d0);
    end else if (en) begin
      if (expect_busy) check(src_busy, "source not busy after a send");
      expect_busy <= src_send && !src_busy;
      src_send <= 1'b0;
      if (poke || (changing && changes_left > 0 && $urandom_range(gap) == 0)) begin
        set_word(rand_word());
        if (!poke) changes_left--;
        poke = 1'b0;
        if (!AUTO) src_send <= 1'b1;
      end else if (!AUTO && changing && $urandom_range(40) == 0) begin
        src_send <= 1'b1;  // also while busy: held pending
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Destination checks

  int last_idx = 0;
  int unsigned updates = 0;
  logic [WIDTH-1:0] prev_dst;
  bit prev_ok = 1'b0;

  function automatic int find(logic [WIDTH-1:0] w);
    for (int i = hist.size() - 1; i >= last_idx; i--) if (hist[i] == w) return i;
    return -1;
  endfunction

  bit dst_edge_seen = 1'b0;

  always @(posedge clk_dst) begin
    if (en && !rst_dst_n) begin
      // a reset present from time zero only applies at the first edge
      if (dst_edge_seen)
        check(dst_data == RV && !dst_updated, "destination not at its reset value during reset");
      prev_ok = 1'b0;
      dst_edge_seen = 1'b1;
    end else if (en) begin
      if (dst_updated) begin
        automatic int idx = find(dst_data);
        check(idx >= 0, "destination word is torn, stale or older than the previous one");
        if (idx >= 0) last_idx = idx;
        updates++;
      end else if (prev_ok) begin
        check(dst_data == prev_dst, "destination word changed without an update pulse");
      end
      prev_dst = dst_data;
      prev_ok  = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Clocks, resets, directed steps

  int unsigned src_hold = 0, dst_hold = 0, cycles = 0;

  task automatic pulse(bit src_side, int unsigned dur);
    if (src_side) begin
      src_hold++;
      arst_src_n = 1'b0;
      #(dur);
      src_hold--;
      if (src_hold == 0) arst_src_n = 1'b1;
    end else begin
      dst_hold++;
      arst_dst_n = 1'b0;
      #(dur);
      dst_hold--;
      if (dst_hold == 0) arst_dst_n = 1'b1;
    end
  endtask

  // Wait until the source has been idle for a while, then the destination must
  // hold the source word
  task automatic settle(string what);
    int unsigned idle = 0, n = 0;
    while (idle < 20 && n < 5000) begin
      @(posedge clk_src);
      idle = (rst_src_n && rst_dst_n && !src_busy) ? idle + 1 : 0;
      n++;
    end
    check(idle >= 20, $sformatf("%s: source still busy after %0d cycles", what, n));
    repeat (8) @(posedge clk_dst);
    check(dst_data == src_data, $sformatf("%s: destination does not hold the source word", what));
  endtask

  // Wait for a destination update after a reset, with no change at the source
  task automatic expect_refresh(string what, int unsigned base);
    int unsigned n = 0;
    wait (rst_src_n && rst_dst_n);
    while (updates == base && n < 2000) begin
      @(posedge clk_dst);
      n++;
    end
    check(updates > base, $sformatf("%s: no destination update after the reset", what));
    settle(what);
  endtask

  task automatic reset_wait(bit src_side);
    pulse(src_side, rand_pulse_ps(src_side ? src_ps : dst_ps));
    wait (src_side ? rst_src_n : rst_dst_n);
  endtask

  always @(posedge clk_src) begin
    if (en) begin
      cycles++;
      if (cycles == max_cycles) begin
        check(1'b0, $sformatf("watchdog: not finished after %0d source cycles", max_cycles));
        wd_fired <= 1'b1;
      end
    end
  end

  initial begin
    logic [WIDTH-1:0] v;
    int unsigned base;
    wait (en);
    #1 arst_src_n = 1'b0;  // power-up reset, as an edge
    arst_dst_n = 1'b0;
    void'($value$plusargs("src_ps=%d", src_ps));
    void'($value$plusargs("dst_ps=%d", dst_ps));
    void'($value$plusargs("changes=%d", changes));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("resets=%d", resets));
    max_cycles = (changes + 10) * gap * 10 + 2000 * resets + 200000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("handshake width %0d auto %0d: src %0d ps, dst %0d ps, %0d changes, %0d resets",
             WIDTH, AUTO, src_ps, dst_ps, changes, resets);
    d0 = rand_word();
    src_data = rand_word();
    hist.push_back(src_data);
    fork
      forever #(src_ps / 2 + $urandom_range(src_ps / 32)) clk_src = ~clk_src;
      begin
        #($urandom_range(dst_ps));
        forever #(dst_ps / 2 + $urandom_range(dst_ps / 32)) clk_dst = ~clk_dst;
      end
    join_none
    if ($urandom_range(1)) begin
      #($urandom_range(40 * src_ps, src_ps)) arst_src_n = 1'b1;
      #($urandom_range(40 * dst_ps)) arst_dst_n = 1'b1;
    end else begin
      #($urandom_range(40 * dst_ps, dst_ps)) arst_dst_n = 1'b1;
      #($urandom_range(40 * src_ps)) arst_src_n = 1'b1;
    end
    settle("power-up");

    // Random phase: word changes with resets of either side at any time
    changes_left = changes;
    changing = 1'b1;
    repeat (resets) begin
      automatic bit side = 1'($urandom_range(1));
      automatic int unsigned dur = rand_pulse_ps(side ? src_ps : dst_ps);
      #($urandom_range(20 * gap * (src_ps + dst_ps)));
      fork
        pulse(side, dur);
      join_none
    end
    wait (changes_left == 0 && src_hold == 0 && dst_hold == 0);
    changing = 1'b0;
    settle("random phase");
    $display("random phase: %0d words, %0d destination updates", hist.size(), updates);

    // Destination alone: comes back with the source word, no source change
    repeat (3) begin
      v = src_data;
      base = updates;
      reset_wait(1'b0);
      expect_refresh("destination reset", base);
      check(dst_data == v && src_data == v, "destination reset: word differs from before");
    end

    // Source alone, source word unchanged: the word is sent again, and the
    // destination holds its word meanwhile
    client_reset = 1'b0;
    repeat (3) begin
      v = src_data;
      base = updates;
      reset_wait(1'b1);
      check(dst_data == v, "source reset: destination lost its word");
      expect_refresh("source reset", base);
    end

    // Source alone, the source client is reset with it and changes the word
    client_reset = 1'b1;
    reset_wait(1'b1);
    settle("source and client reset");
    check(dst_data == d0, "source and client reset: destination does not hold the new word");
    client_reset = 1'b0;

    // Both, overlapping in either order, and a change during the resets
    repeat (6) begin
      automatic bit first = 1'($urandom_range(1));
      fork
        pulse(first, 20 * (first ? src_ps : dst_ps));
        begin
          #($urandom_range(15 * (first ? src_ps : dst_ps)));
          pulse(!first, rand_pulse_ps(first ? dst_ps : src_ps));
        end
        if ($urandom_range(1)) begin
          #($urandom_range(10 * src_ps));
          poke = 1'b1;
        end
      join
      wait (rst_src_n && rst_dst_n);
      settle("overlapping resets");
    end

    $display("done: %0d words, %0d destination updates", hist.size(), updates);
    main_done = 1'b1;
  end

endmodule
