// Level-1 detector unit testbench

module tb_msd1;
  import qph_pkg::*;

  import "DPI-C" function void msd1_ref_reset();
  import "DPI-C" function int msd1_ref_symbol(
    input int z,
    input int restart
  );
  import "DPI-C" function int msd1_ref_bits(
    input int q_first,
    input int q_second
  );

  localparam int unsigned CW_PER_SB = CW_PER_SB_FULL;
  localparam int BLK_LEN = block_len(CW_PER_SB);
  localparam int SB_LEN = SMALL_LEN + CW_PER_SB * CW_SYMS;
  localparam int HB_LAT = 2;
  localparam int RD_LAT = 2;
  localparam int MAX_CW = 2048;

  // Clock, reset and watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint clock_count = 0;
  longint max_cycles = 1_000_000;

  always #5 clk = ~clk;

  // Give the asynchronous reset an edge at the start
  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > max_cycles) begin
      $display("watchdog: %0d cycles without finishing", clock_count);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // Device under test
  logic eq_valid;
  ffe_out_t eq_in;
  rx_tag_t eq_tag;
  logic hb_valid;
  logic [L1_BITS-1:0] hb_bits;
  logic hb_first;
  logic hb_last;
  cw_tag_t hb_tag;
  logic [1:0] hb_slot;
  logic hb_cut;
  logic rd_en;
  logic [1:0] rd_slot;
  logic [8:0] rd_point;
  l2_point_t rd_data;

  qph_msd1 #(
      .CW_PER_SB(CW_PER_SB)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .eq_valid_i   (eq_valid),
      .eq_i         (eq_in),
      .eq_tag_i     (eq_tag),
      .hb_valid_o   (hb_valid),
      .hb_bits_o    (hb_bits),
      .hb_first_o   (hb_first),
      .hb_last_o    (hb_last),
      .hb_tag_o     (hb_tag),
      .hb_slot_o    (hb_slot),
      .hb_cut_o     (hb_cut),
      .l2_rd_en_i   (rd_en),
      .l2_rd_slot_i (rd_slot),
      .l2_rd_point_i(rd_point),
      .l2_rd_data_o (rd_data)
  );

  // Expected decoder stream
  typedef struct {
    longint cycle;
    logic [3:0] bits;
    bit first;
    bit last;
    cw_tag_t tag;
    int slot;
  } hb_exp_t;

  hb_exp_t hb_queue[$];
  longint cut_queue[$];

  // Codewords waiting to be read back, as the decoder would release them
  l2_point_t cw_points[MAX_CW][CW_POINTS];
  int cw_slot[MAX_CW];
  longint cw_read_at[MAX_CW];
  int cw_written = 0;
  int cw_read = 0;
  int read_point = -1;
  int rd_delay_min = 650;
  int rd_delay_max = 1140;

  // Reads in flight, indexed by the cycle they were issued
  bit rd_pending[4];
  l2_point_t rd_expected[4];

  // Model of the pairing and codeword framing
  longint cyc = 0;
  int blk_pos;
  bit first_held;
  int first_point;
  int first_q;
  bit open;
  int next_slot;
  int cur_slot;
  int cur_cw;
  bit live;
  int last_sym;
  int last_cw;
  int last_sb;
  int prev_cw;
  int prev_sb;

  string mode = "random";
  int errors = 0;
  longint hb_checked = 0;
  longint rd_checked = 0;
  longint boundary_hits = 0;
  int cw_lost = 0;
  int cw_cut = 0;
  int breaks_seen = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cyc, msg);
    end
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

  // Uniform, with each end of the range drawn one time in eight
  function automatic int rand_edge(int lo, int hi);
    int pick;
    pick = rand_range(0, 7);
    if (pick == 0) return lo;
    if (pick == 1) return hi;
    return rand_range(lo, hi);
  endfunction

  function automatic rx_tag_t tag_at(int pos);
    rx_tag_t t;
    int sb;
    int off;
    t = '0;
    sb = pos / SB_LEN;
    off = pos % SB_LEN;
    t.blk_start = pos == 0;
    t.sb_index = 5'(sb);
    if (off < SMALL_LEN) begin
      if (sb == 0) begin
        t.kind = SB_S1;
      end else if (sb % 2 == 1) begin
        t.kind = SB_PHS;
        t.small_index = 4'((sb - 1) / 2);
      end else begin
        t.kind = SB_S2;
        t.small_index = 4'((sb - 2) / 2);
      end
      t.sym = 13'(off);
    end else begin
      t.kind = SB_DATA;
      t.sym = 13'(off - SMALL_LEN);
      t.cw = 3'((off - SMALL_LEN) / CW_SYMS);
      t.cw_sym = 10'((off - SMALL_LEN) % CW_SYMS);
    end
    return t;
  endfunction

  function automatic int wrap14(int v);
    return int'(ffe_out_t'(v));
  endfunction

  // Equalizer output for one symbol
  function automatic int eq_value();
    int x;
    case (mode)
      "boundaries": begin
        // Level-1 decision edges every 2 symbols, modulo wrap every 32
        if ($urandom_range(0, 3) == 0) begin
          return wrap14(4096 * rand_range(-2, 2) + rand_range(-6, 6));
        end
        return wrap14(256 * rand_range(-32, 31) + rand_range(-6, 6));
      end
      "noisy": begin
        // Odd PAM16 level, expanded by the THP modulo, plus noise up to a symbol
        x = 2 * rand_range(-8, 7) + 1 + 32 * rand_range(-1, 1);
        return wrap14(128 * x + rand_range(-128, 128));
      end
      default: begin
        return rand_edge(-8192, 8191);
      end
    endcase
  endfunction

  function automatic void model_reset();
    cw_lost += cw_written - cw_read + int'(open);
    msd1_ref_reset();
    hb_queue.delete();
    cut_queue.delete();
    first_held = 0;
    open = 0;
    live = 0;
    last_sym = -1;
    last_cw = -1;
    last_sb = -1;
    next_slot = 0;
    cur_slot = 0;
    for (int k = 0; k < 4; k++) rd_pending[k] = 0;
    cw_read = cw_written;
    read_point = -1;
  endfunction

  // Expected results of one input cycle
  function automatic void model_symbol(bit valid, int z, rx_tag_t t);
    int q;
    int point;
    bit restart;
    bit is_data;
    bit in_step;
    bit cut;
    bit held;
    hb_exp_t e;

    // A break drops the open codeword, gives its slot back and sends one cut
    is_data = valid && t.kind == SB_DATA;
    in_step = is_data && int'(t.cw_sym) == last_sym + 1 && int'(t.cw) == last_cw
        && int'(t.sb_index) == last_sb;
    cut = open && !in_step || live && !valid;

    // A codeword that does not follow the previous one is a break as well
    if (live && !open && is_data && first_held && t.cw_sym == 1 && first_point == 0) begin
      if (prev_cw != CW_PER_SB - 1) begin
        cut = int'(t.cw) != prev_cw + 1 || int'(t.sb_index) != prev_sb;
      end else begin
        cut = t.cw != 0 || int'(t.sb_index) != (prev_sb + 1) % NUM_SUBBLOCKS;
      end
    end
    held = first_held;
    first_held = 0;
    if (cut) begin
      cut_queue.push_back(cyc + HB_LAT);
      if (open) begin
        cw_cut++;
        next_slot = cur_slot;
      end
      open = 0;
      live = 0;
    end
    if (!is_data) return;
    last_sym = int'(t.cw_sym);
    last_cw = int'(t.cw);
    last_sb = int'(t.sb_index);

    restart = t.sb_index == 0 && t.cw == 0 && t.cw_sym == 0;
    q = msd1_ref_symbol(z, int'(restart));
    if (q % 64 == 0 || q % 64 == 63 || q % 64 == -1) boundary_hits++;
    if (cut) return;
    point = int'(t.cw_sym) / 2;
    if (t.cw_sym % 2 == 0) begin
      first_held = 1;
      first_point = point;
      first_q = q;
      return;
    end
    if (!held || first_point != point) begin
      // The stream began between the two coordinates of a point
      return;
    end
    if (point == 0) begin
      open = 1;
      live = 1;
      prev_cw = int'(t.cw);
      prev_sb = int'(t.sb_index);
      cur_slot = next_slot;
      next_slot = (next_slot + 1) % 3;
      cur_cw = cw_written;
    end
    if (!open) return;
    e.cycle = cyc + HB_LAT;
    e.bits = 4'(msd1_ref_bits(first_q, q));
    e.first = point == 0;
    e.last = point == CW_POINTS - 1;
    e.tag.blk_first = t.sb_index == 0 && t.cw == 0;
    e.tag.cw_num = 8'(int'(t.sb_index) * CW_PER_SB + int'(t.cw));
    e.slot = cur_slot;
    hb_queue.push_back(e);
    cw_points[cur_cw%MAX_CW][point] = '{c1: l2_coord_t'(q), c0: l2_coord_t'(first_q)};
    cw_slot[cur_cw%MAX_CW] = cur_slot;
    if (e.last) begin
      cw_read_at[cur_cw%MAX_CW] = cyc + HB_LAT + rand_range(rd_delay_min, rd_delay_max);
      cw_written++;
      open = 0;
    end
  endfunction

  function automatic void check_hb();
    hb_exp_t e;
    if (cut_queue.size() > 0 && cut_queue[0] < cyc) begin
      fail("cut missing");
      void'(cut_queue.pop_front());
    end
    if (hb_cut) begin
      if (cut_queue.size() == 0 || cut_queue[0] != cyc) begin
        fail("unexpected cut");
      end else begin
        void'(cut_queue.pop_front());
        breaks_seen++;
      end
    end
    if (!hb_valid) begin
      if (hb_queue.size() > 0 && hb_queue[0].cycle <= cyc) begin
        fail("hard bits missing");
        void'(hb_queue.pop_front());
      end
      return;
    end
    if (hb_queue.size() == 0) begin
      fail("unexpected hard bits");
      return;
    end
    e = hb_queue.pop_front();
    hb_checked++;
    if (e.cycle != cyc) fail($sformatf("hard bits at cycle %0d, expected %0d", cyc, e.cycle));
    if (hb_bits !== e.bits || hb_first !== e.first || hb_last !== e.last || hb_tag !== e.tag
        || hb_slot !== 2'(e.slot)) begin
      fail($sformatf(
           "hard bits %h first %b last %b tag %h slot %0d, expected %h %b %b %h %0d",
           hb_bits,
           hb_first,
           hb_last,
           hb_tag,
           hb_slot,
           e.bits,
           e.first,
           e.last,
           e.tag,
           e.slot
           ));
    end
  endfunction

  // Read the buffer as the level-2 detector does
  function automatic void check_read();
    int k;
    k = int'((cyc - RD_LAT) % 4);
    if (cyc < RD_LAT || !rd_pending[k]) return;
    rd_pending[k] = 0;
    rd_checked++;
    if (rd_data !== rd_expected[k]) begin
      fail($sformatf("level-2 read %h, expected %h", rd_data, rd_expected[k]));
    end
  endfunction

  function automatic void drive_read();
    int c;
    rd_en = 0;
    rd_slot = 'x;
    rd_point = 'x;
    if (read_point < 0 && cw_read < cw_written && cw_read_at[cw_read%MAX_CW] <= cyc) begin
      read_point = 0;
    end
    if (read_point < 0) return;
    c = cw_read % MAX_CW;
    rd_en = 1;
    rd_slot = 2'(cw_slot[c]);
    rd_point = 9'(read_point);
    rd_pending[cyc%4] = 1;
    rd_expected[cyc%4] = cw_points[c][read_point];
    read_point++;
    if (read_point == CW_POINTS) begin
      read_point = -1;
      cw_read++;
      if (cw_read % 50 == 0) begin
        $display("cycle %0d: %0d codewords read back, %0d hard-bit points checked", cyc, cw_read,
                 hb_checked);
      end
    end
  endfunction

  task automatic tick(bit valid);
    int z;
    rx_tag_t t;
    @(negedge clk);
    check_hb();
    check_read();
    z = eq_value();
    t = tag_at(blk_pos);
    model_symbol(valid, z, t);
    if (valid) begin
      blk_pos = (blk_pos + 1) % BLK_LEN;
    end
    eq_valid = valid;
    eq_in = ffe_out_t'(z);
    eq_tag = t;
    drive_read();
    cyc++;
  endtask

  task automatic run_to_empty();
    int guard;
    guard = 0;
    while ((cw_read < cw_written || hb_queue.size() > 0 || read_point >= 0) && guard < 5000) begin
      tick(0);
      guard++;
    end
    repeat (4) tick(0);
    if (cw_read != cw_written) fail("codewords left unread");
  endtask

  initial begin
    int blocks;
    int start_pos;
    int reset_at;
    int break_every;
    int break_syms[5] = '{1, 494, 900, CW_SYMS - 1, 0};
    int breaks;
    int break_cw;
    rx_tag_t here;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 2;
    if (!$value$plusargs("start=%d", start_pos)) start_pos = 5 * SB_LEN + SMALL_LEN + 301;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("break_every=%d", break_every)) break_every = 0;
    if ($value$plusargs("rd_delay=%d", rd_delay_min)) rd_delay_max = rd_delay_min;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1_000_000;
    $display("tb_msd1: mode %s, %0d blocks of %0d symbols from position %0d, read delay %0d to %0d",
             mode, blocks, BLK_LEN, start_pos, rd_delay_min, rd_delay_max);

    eq_valid = 0;
    eq_in = '0;
    eq_tag = '0;
    rd_en = 0;
    rd_slot = '0;
    rd_point = '0;
    blk_pos = start_pos;
    model_reset();
    cw_lost  = 0;
    breaks   = 0;
    break_cw = -1;
    repeat (3) @(negedge clk);
    rst_n = 1;

    for (longint n = 0; n < longint'(blocks) * BLK_LEN; n++) begin
      if (n == reset_at) begin
        // Reset the detector and the reader with it, then carry on in the same block
        $display("cycle %0d: reset at block position %0d", cyc, blk_pos);
        @(negedge clk);
        rst_n = 0;
        eq_valid = 0;
        rd_en = 0;
        repeat (3) @(negedge clk);
        model_reset();
        rst_n = 1;
      end
      // Break block timing in every few codewords, at one symbol of four in turn
      here = tag_at(blk_pos);
      if (break_every != 0 && here.kind == SB_DATA && cw_written % break_every == break_every - 1
          && cw_written != break_cw && int'(here.cw_sym) == break_syms[breaks%5]) begin
        break_cw = cw_written;
        if (breaks % 2 == 0) begin
          // Lose timing for a while and find the block start again
          $display("cycle %0d: timing lost at codeword symbol %0d", cyc, here.cw_sym);
          repeat (rand_range(1, 400)) tick(0);
          blk_pos = 0;
        end else begin
          // Jump to a new place without a gap
          $display("cycle %0d: tag jumps at codeword symbol %0d", cyc, here.cw_sym);
          blk_pos = (blk_pos + rand_range(1000, 20000)) % BLK_LEN;
        end
        breaks++;
      end
      tick(1);
      if (blk_pos == 0) begin
        $display("cycle %0d: block start, %0d codewords written, %0d read", cyc, cw_written,
                 cw_read);
      end
    end
    run_to_empty();

    if (hb_checked < 10 * CW_POINTS) fail($sformatf("only %0d points checked", hb_checked));
    if (rd_checked < 10 * CW_POINTS) fail($sformatf("only %0d reads checked", rd_checked));
    if (mode == "boundaries" && boundary_hits < 1000)
      fail("too few coordinates at a decision edge");
    $display("%0d points checked, %0d level-2 reads checked, %0d codewords, %0d lost to reset",
             hb_checked, rd_checked, cw_written, cw_lost);
    $display("%0d coordinates within one step of a level-1 decision edge", boundary_hits);
    if (break_every != 0) begin
      $display("%0d breaks, %0d cut pulses, %0d open codewords dropped", breaks, breaks_seen,
               cw_cut);
      if (cw_cut == 0) fail("no codeword was cut");
    end
    if (cut_queue.size() != 0) fail($sformatf("%0d cuts missing", cut_queue.size()));
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
