// qph_async_fifo environment: random traffic and backpressure on unrelated
// clocks, resets of either side at any time, scoreboard over flushes
//
// Every word carries {epoch, seq, ~seq}. seq counts accepted writes; epoch
// counts write-side flushes (its own reset or wr_flushed_o). The reader checks
// that words come in order without gaps within an epoch, and that after a
// read-side flush (its own reset or rd_flushed_o) the next word is the first
// word of a newer epoch: no duplicates, no reordering, no stale words.
//
// Plusargs: +wr_ps +rd_ps clock periods; +words total writes; +wr_resets
// +rd_resets resets of one side alone; +mixed_resets overlapping resets of
// both sides; +wr_load +rd_load valid / ready percentages; +max_cycles.

module tb_fifo_env #(
    parameter int DEPTH = 32
) (
    input  bit   en,
    output logic done
);
  import tb_common_pkg::*;

  localparam int W = 64;
  localparam int FW = $clog2(DEPTH) + 1;

  int unsigned wr_ps = 3077, rd_ps = 8000, words = 10000, tail_words = 300;
  int unsigned wr_resets = 0, rd_resets = 0, mixed_resets = 0;
  int unsigned wr_load = 70, rd_load = 70, max_cycles = 0;

  logic clk_wr = 1'b0, clk_rd = 1'b0, arst_wr_n = 1'b1, arst_rd_n = 1'b1;
  logic rst_wr_n, rst_rd_n;
  logic wr_valid, wr_ready, wr_flushed, rd_valid, rd_ready, rd_flushed;
  logic [W-1:0] wr_data, rd_data;
  logic [FW-1:0] wr_fill, rd_fill;
  logic main_done = 1'b0, wd_fired = 1'b0;

  assign done = main_done | wd_fired;

  qph_reset_sync u_rst_wr (
      .clk_i   (clk_wr),
      .rst_ni  (arst_wr_n),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (rst_wr_n)
  );

  qph_reset_sync u_rst_rd (
      .clk_i   (clk_rd),
      .rst_ni  (arst_rd_n),
      .arst_ni (1'b1),
      .sw_rst_i(1'b0),
      .rst_no  (rst_rd_n)
  );

  qph_async_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(W)
  ) u_dut (
      .clk_wr_i    (clk_wr),
      .rst_wr_ni   (rst_wr_n),
      .wr_valid_i  (wr_valid),
      .wr_ready_o  (wr_ready),
      .wr_data_i   (wr_data),
      .wr_fill_o   (wr_fill),
      .wr_flushed_o(wr_flushed),
      .clk_rd_i    (clk_rd),
      .rst_rd_ni   (rst_rd_n),
      .rd_valid_o  (rd_valid),
      .rd_ready_i  (rd_ready),
      .rd_data_o   (rd_data),
      .rd_fill_o   (rd_fill),
      .rd_flushed_o(rd_flushed)
  );

  // ---------------------------------------------------------------------------
  // Writer

  int unsigned seq = 0, epoch = 0, written = 0, written_tail = 0;
  int unsigned epoch_first[int unsigned];
  int unsigned last_wr_e = 0, last_wr_s = 0;
  int unsigned wr_full_cycles = 0, wr_flushes = 0, wr_first_tries = 0;
  bit wr_first = 1'b0, stop_wr = 1'b0, resets_done = 1'b0;

  assign wr_data = {epoch[15:0], seq, ~seq[15:0]};

  always @(posedge clk_wr or negedge rst_wr_n) begin
    if (!rst_wr_n) begin
      // The writer is reset with its side: words not yet accepted are dropped.
      // It tries to write in the very first cycle after the reset.
      epoch    <= epoch + 1;
      wr_valid <= 1'b1;
      wr_first <= 1'b1;
    end else if (en) begin
      wr_first <= 1'b0;
      if (wr_first) begin
        wr_first_tries++;
        check(!wr_ready, "write side ready in its first cycle after reset");
      end
      check(wr_fill <= DEPTH, "write fill above the depth");
      check(wr_ready == (wr_fill != FW'(DEPTH)), "write ready and write fill disagree");
      if (wr_valid && wr_ready) begin
        if (!epoch_first.exists(epoch & 'hffff)) epoch_first[epoch&'hffff] = seq;
        last_wr_e = epoch & 'hffff;
        last_wr_s = seq;
        written++;
        if (resets_done) written_tail++;
        seq <= seq + 1;
      end
      if (wr_flushed) begin
        wr_flushes++;
        epoch <= epoch + 1;
      end
      if (wr_valid && !wr_ready && wr_fill == FW'(DEPTH)) wr_full_cycles++;
      if (written >= words && written_tail >= tail_words) stop_wr = 1'b1;
      wr_valid <= !stop_wr && $urandom_range(99) < wr_load;
    end
  end

  // ---------------------------------------------------------------------------
  // Reader and scoreboard

  int unsigned last_e = 0, last_s = 0, received = 0, rd_flushes = 0, rd_first_tries = 0;
  int unsigned rd_empty_cycles = 0;
  bit have_last = 1'b0, rd_flush_seen = 1'b1, rd_first = 1'b0;

  function automatic void take(logic [W-1:0] d);
    int unsigned e = 32'(d[63:48]);
    int unsigned s = d[47:16];
    check(d[15:0] == ~s[15:0], $sformatf("corrupt word %h", d));
    if (!epoch_first.exists(e)) begin
      check(1'b0, $sformatf("word e%0d s%0d of an epoch never written", e, s));
      return;
    end
    if (!have_last || rd_flush_seen) begin
      if (have_last)
        check(e > last_e, $sformatf(
              "stale word e%0d s%0d after a flush (last e%0d s%0d)", e, s, last_e, last_s));
      check(s == epoch_first[e], $sformatf(
            "first word after a flush is e%0d s%0d, not the first of its epoch (s%0d)",
            e,
            s,
            epoch_first[e]
            ));
    end else begin
      check(e == last_e && s == last_s + 1, $sformatf(
            "word e%0d s%0d after e%0d s%0d: duplicate, reordered or lost", e, s, last_e, last_s));
    end
    have_last = 1'b1;
    rd_flush_seen = 1'b0;
    last_e = e;
    last_s = s;
    received++;
  endfunction

  always @(posedge clk_rd or negedge rst_rd_n) begin
    if (!rst_rd_n) begin
      rd_flush_seen = 1'b1;
      rd_ready <= 1'b1;  // read attempt in the very first cycle after the reset
      rd_first <= 1'b1;
    end else if (en) begin
      rd_first <= 1'b0;
      if (rd_first) begin
        rd_first_tries++;
        check(!rd_valid, "read side valid in its first cycle after reset");
      end
      check(rd_fill <= DEPTH, "read fill above the depth");
      check(rd_valid == (rd_fill != 0), "read valid and read fill disagree");
      if (rd_flushed) begin
        rd_flushes++;
        rd_flush_seen = 1'b1;
      end
      if (rd_valid && rd_ready) take(rd_data);
      if (!rd_valid) rd_empty_cycles++;
      rd_ready <= $urandom_range(99) < rd_load;
    end
  end

  // A side whose peer is held in reset must be down within a few cycles
  int unsigned rd_rst_age = 0, wr_rst_age = 0;

  always @(posedge clk_rd) begin
    if (en) begin
      wr_rst_age = rst_wr_n ? 0 : wr_rst_age + 1;
      if (wr_rst_age > 6) check(!rd_valid, "read side valid while the write side is in reset");
    end
  end

  always @(posedge clk_wr) begin
    if (en) begin
      rd_rst_age = rst_rd_n ? 0 : rd_rst_age + 1;
      if (rd_rst_age > 6) check(!wr_ready, "write side ready while the read side is in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Clocks, resets, watchdog

  int unsigned wr_hold = 0, rd_hold = 0, cycles = 0;

  task automatic pulse(bit wr_side, int unsigned dur);
    if (wr_side) begin
      wr_hold++;
      arst_wr_n = 1'b0;
      #(dur);
      wr_hold--;
      if (wr_hold == 0) arst_wr_n = 1'b1;
    end else begin
      rd_hold++;
      arst_rd_n = 1'b0;
      #(dur);
      rd_hold--;
      if (rd_hold == 0) arst_rd_n = 1'b1;
    end
  endtask

  function automatic int unsigned gap_ps();
    int unsigned slow = wr_ps > rd_ps ? wr_ps : rd_ps;
    return $urandom_range(600 * slow, 20 * slow);
  endfunction

  always @(posedge clk_wr) begin
    if (en) begin
      cycles++;
      if (cycles == max_cycles) begin
        check(1'b0, $sformatf("watchdog: not finished after %0d write cycles", max_cycles));
        wd_fired <= 1'b1;
      end
    end
  end

  initial begin
    wait (en);
    #1 arst_wr_n = 1'b0;  // power-up reset, as an edge
    arst_rd_n = 1'b0;
    void'($value$plusargs("wr_ps=%d", wr_ps));
    void'($value$plusargs("rd_ps=%d", rd_ps));
    void'($value$plusargs("words=%d", words));
    void'($value$plusargs("wr_resets=%d", wr_resets));
    void'($value$plusargs("rd_resets=%d", rd_resets));
    void'($value$plusargs("mixed_resets=%d", mixed_resets));
    void'($value$plusargs("wr_load=%d", wr_load));
    void'($value$plusargs("rd_load=%d", rd_load));
    max_cycles = 50 * words + 2000 * (wr_resets + rd_resets + mixed_resets) + 100000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("fifo depth %0d: wr %0d ps, rd %0d ps, %0d words, resets wr %0d rd %0d mixed %0d",
             DEPTH, wr_ps, rd_ps, words, wr_resets, rd_resets, mixed_resets);
    fork
      forever #(wr_ps / 2 + $urandom_range(wr_ps / 32)) clk_wr = ~clk_wr;
      begin
        #($urandom_range(rd_ps));
        forever #(rd_ps / 2 + $urandom_range(rd_ps / 32)) clk_rd = ~clk_rd;
      end
    join_none

    // Power-up: release the two sides in random order
    if ($urandom_range(1)) begin
      #($urandom_range(40 * wr_ps, wr_ps)) arst_wr_n = 1'b1;
      #($urandom_range(40 * rd_ps)) arst_rd_n = 1'b1;
    end else begin
      #($urandom_range(40 * rd_ps, rd_ps)) arst_rd_n = 1'b1;
      #($urandom_range(40 * wr_ps)) arst_wr_n = 1'b1;
    end

    repeat (wr_resets) begin
      #(gap_ps());
      pulse(1'b1, rand_pulse_ps(wr_ps));
    end
    repeat (rd_resets) begin
      #(gap_ps());
      pulse(1'b0, rand_pulse_ps(rd_ps));
    end
    repeat (mixed_resets) begin
      automatic bit side = 1'(($urandom_range(1)));
      automatic int unsigned dur = rand_pulse_ps(side ? wr_ps : rd_ps);
      #($urandom_range(30 * wr_ps + 30 * rd_ps));
      fork
        pulse(side, dur);
      join_none
    end
    wait (wr_hold == 0 && rd_hold == 0);
    resets_done = 1'b1;

    // Every word written after the last reset must arrive
    wait (stop_wr);
    wait (have_last && last_e == last_wr_e && last_s == last_wr_s);
    repeat (10) @(posedge clk_rd);
    repeat (10) @(posedge clk_wr);
    check(!rd_valid && rd_fill == 0, "read side not empty at the end");
    check(wr_fill == 0, "write side not empty at the end");
    $display("written %0d received %0d; flushes wr %0d rd %0d; first-cycle tries wr %0d rd %0d",
             written, received, wr_flushes, rd_flushes, wr_first_tries, rd_first_tries);
    $display("write blocked on full %0d cycles, read side empty %0d cycles", wr_full_cycles,
             rd_empty_cycles);
    main_done = 1'b1;
  end

endmodule
