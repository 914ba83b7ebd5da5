// Line model for the level-2 detector and receive PCS testbench

package tb_msd2_pkg;

  localparam int BLK_BITS = 65;
  localparam int CW_BITS = 3150;
  localparam int CW_POINT_COUNT = 494;
  localparam int INFO_POINT_COUNT = 417;
  localparam int PREAMBLE_LEN = 8;
  localparam int MIN_FRAME = 64;
  localparam int MAX_FRAME = 1522;

  // Seeded xorshift generator, so that a case replays exactly
  class Rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32] ^ state[31:0];
    endfunction

    // Uniform in [lo, hi]
    function int range(int lo, int hi);
      return lo + int'(next() % unsigned'(hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  typedef enum int {
    INJ_NONE,
    INJ_CORRUPT_START,
    INJ_CORRUPT_TERM,
    INJ_BAD_START,
    INJ_BAD_TERM,
    INJ_ERROR_BLOCK
  } inject_e;

  // One frame as the client sends it, with what the receiver may make of it
  class Frame;
    int seq;
    byte unsigned data[$];
    inject_e inject = INJ_NONE;
    bit may_good = 1'b1;
    bit may_bad = 1'b0;
    bit may_drop = 1'b0;
    bit check_bytes = 1'b0;
    bit check_len = 1'b0;
    longint start_blk = -1;
    longint end_blk = -1;
    int blk_count = 0;
  endclass

  // Level-1 coordinate of a Gray pair
  function automatic int gray_coord(bit g1, bit g0);
    int index;
    index = 2 * int'(g1) + int'(g1 ^ g0);
    return 2 * index - 3;
  endfunction

  // Level-2 coordinates of three level-2 bits
  function automatic void l2_coords(bit [2:0] bits, output int wx, output int wy);
    int ax;
    int ay;
    ax = 2 * int'(bits[0]) + int'(bits[0] ^ bits[1]);
    ay = 2 * int'(bits[2]) + (ax % 2);
    wx = 8 * ax - 12;
    wy = 8 * ay - 12;
  endfunction

  // Value modulo 32 symbols in [-16, 16), in units of 1/32
  function automatic int wrap_q(int value);
    int v;
    v = (value + 512) % 1024;
    if (v < 0) v += 1024;
    return v - 512;
  endfunction

  function automatic int mod4(int value);
    int v;
    v = value % 4;
    return v < 0 ? v + 4 : v;
  endfunction

  // Level-2 detection as the specification states it, in real arithmetic
  function automatic bit [2:0] l2_detect(int q0, int q1, int u0, int u1);
    real t0;
    real t1;
    real e0;
    real e1;
    int r0;
    int r1;
    int ax;
    int ay;
    bit [2:0] bits;
    t0 = (real'(q0) / 32.0 - real'(u0) + 12.0) / 8.0;
    t1 = (real'(q1) / 32.0 - real'(u1) + 12.0) / 8.0;
    r0 = int'($floor(t0 + 0.5));
    r1 = int'($floor(t1 + 0.5));
    e0 = t0 - real'(r0);
    e1 = t1 - real'(r1);
    if (((r0 + r1) & 1) != 0) begin
      if ((e0 < 0.0 ? -e0 : e0) >= (e1 < 0.0 ? -e1 : e1)) begin
        r0 += e0 >= 0.0 ? 1 : -1;
      end else begin
        r1 += e1 >= 0.0 ? 1 : -1;
      end
    end
    ax = mod4(r0);
    ay = mod4(r1);
    bits[0] = ax[1];
    bits[1] = ax[1] ^ ax[0];
    bits[2] = ay[1];
    return bits;
  endfunction

  // Binary scrambler in the register form of the specification
  class Scrambler;
    bit r[23];

    function void restart();
      bit [22:0] seed;
      seed = 23'h2F4A1D;
      for (int i = 0; i < 23; i++) r[i] = seed[22-i];
    endfunction

    function bit step();
      bit out;
      bit feedback;
      out = r[0];
      feedback = r[17] ^ r[22];
      for (int i = 22; i > 0; i--) r[i] = r[i-1];
      r[0] = feedback;
      return out;
    endfunction
  endclass

  // Client frames, 64B/65B encoder and the continuous bit stream
  class LineGen;
    Rng rng;
    Frame frames[$];
    string traffic = "random";
    bit inject_errors = 1'b0;
    bit may_cut = 1'b0;
    int idle_corrupt_pct = 0;
    int corrupted_idle = 0;

    // Byte source
    longint byte_pos = 0;
    int cur = -1;
    int cur_pos = 0;
    int gap_left = 0;
    int pending_len = -1;
    int next_gap = 0;
    bit next_long = 1'b0;
    longint quiet_lo[$];
    longint quiet_hi[$];
    longint stop_blk = -1;
    longint busy_blk = -1;

    // Block encoder
    longint blk_idx = 0;
    bit prev_en = 1'b0;
    int prev_owner = -1;
    int blk_owner[longint];
    bit [64:0] blk_value[longint];

    // Stream bits with their block and position in the block
    bit bits[$];
    longint bit_blk[$];
    int bit_pos[$];

    function new(Rng rng_in);
      rng = rng_in;
    endfunction

    function int draw_len();
      if (traffic == "b2b") begin
        next_long = !next_long;
        return next_long ? MAX_FRAME : MIN_FRAME;
      end
      case (rng.range(
          0, 9
      ))
        0, 1, 2, 3, 4: return rng.range(MIN_FRAME, 128);
        5, 6, 7: return rng.range(129, 600);
        default: return rng.range(601, MAX_FRAME);
      endcase
    endfunction

    function int draw_gap();
      if (traffic == "b2b") return 12;
      if (busy_blk >= 0 && byte_pos / 8 >= busy_blk - 400 && byte_pos / 8 <= busy_blk) return 12;
      case (rng.range(
          0, 9
      ))
        0, 1, 2, 3: return 12;
        4, 5, 6, 7: return rng.range(8, 20);
        default: return rng.range(21, 400);
      endcase
    endfunction

    // Keep a block range free of frames
    function void add_quiet(longint lo, longint hi);
      quiet_lo.push_back(lo);
      quiet_hi.push_back(hi);
    endfunction

    function void new_frame(int len);
      Frame f;
      f = new();
      f.seq = frames.size();
      if (inject_errors) begin
        case (rng.range(
            0, 19
        ))
          0: f.inject = INJ_CORRUPT_START;
          1: f.inject = INJ_CORRUPT_TERM;
          2: f.inject = INJ_BAD_START;
          3: f.inject = INJ_BAD_TERM;
          4: f.inject = INJ_ERROR_BLOCK;
          default: f.inject = INJ_NONE;
        endcase
      end

      // Half of the frames with a broken terminate end on a block boundary
      // and are followed by a start in lane 0, a start inside the frame
      if (f.inject == INJ_CORRUPT_TERM && rng.chance(50)) begin
        len += (8 - int'((byte_pos + len + PREAMBLE_LEN) % 8)) % 8;
        if (len > MAX_FRAME) len -= 8;
        next_gap = 8;
      end
      for (int i = 0; i < 7; i++) f.data.push_back(8'h55);
      f.data.push_back(8'hD5);
      for (int i = 0; i < 4; i++) f.data.push_back(8'(f.seq >> (8 * i)));
      f.data.push_back(8'(len));
      f.data.push_back(8'(len >> 8));
      while (f.data.size() < len + PREAMBLE_LEN) f.data.push_back(8'(rng.next()));
      case (f.inject)
        INJ_CORRUPT_START: begin
          f.may_good = 1'b0;
          f.may_bad  = 1'b1;
          f.may_drop = 1'b1;
        end
        INJ_CORRUPT_TERM: begin
          f.may_good = 1'b0;
          f.may_bad  = 1'b1;
        end
        INJ_BAD_START, INJ_BAD_TERM: begin
          f.may_good = 1'b0;
          f.may_bad = 1'b1;
          f.check_bytes = 1'b1;
        end
        INJ_ERROR_BLOCK: begin
          f.may_good  = 1'b0;
          f.may_bad   = 1'b1;
          f.check_len = 1'b1;
        end
        default: ;
      endcase
      if (may_cut) begin
        f.may_bad  = 1'b1;
        f.may_drop = 1'b1;
      end
      frames.push_back(f);
      cur = f.seq;
      cur_pos = 0;
    endfunction

    // Start a frame only where neither it nor its terminate touches a quiet
    // range, and cover the busy block with a long frame
    function void try_start();
      longint first_blk;
      longint last_blk;
      if (pending_len < 0) pending_len = draw_len();
      first_blk = byte_pos / 8;
      if (busy_blk >= 0 && first_blk >= busy_blk - 180 && first_blk <= busy_blk - 6) begin
        pending_len = MAX_FRAME;
      end
      last_blk = (byte_pos + pending_len + PREAMBLE_LEN) / 8;
      if (stop_blk >= 0 && last_blk + 2 >= stop_blk) return;
      foreach (quiet_lo[i]) begin
        if (last_blk + 1 >= quiet_lo[i] && first_blk <= quiet_hi[i] + 1) return;
      end
      new_frame(pending_len);
      pending_len = -1;
    endfunction

    function void next_byte(output bit en, output byte unsigned data, output int owner);
      en = 1'b0;
      data = 8'h00;
      owner = -1;
      if (cur < 0 && gap_left == 0) try_start();
      if (cur >= 0) begin
        en = 1'b1;
        data = frames[cur].data[cur_pos];
        owner = cur;
        cur_pos++;
        if (cur_pos == frames[cur].data.size()) begin
          cur = -1;
          gap_left = next_gap > 0 ? next_gap : draw_gap();
          next_gap = 0;
        end
      end else if (gap_left > 0) begin
        gap_left--;
      end
      byte_pos++;
    endfunction

    function bit [7:0] type_byte(int kind, int lane, bit bad);
      bit [7:0] t;
      t[2:0] = 3'(lane);
      t[5:3] = 3'(kind);
      t[6]   = bad;
      t[7]   = ^t[6:0];
      return t;
    endfunction

    // Encode the next eight bytes
    function void encode_block();
      bit en[8];
      byte unsigned data[8];
      int own[8];
      bit [64:0] blk;
      bit [7:0] tb;
      int start_lane;
      int term_lane;
      int owner;
      bit prev;
      Frame f;
      start_lane = -1;
      term_lane = -1;
      owner = -1;
      prev = prev_en;
      for (int lane = 0; lane < 8; lane++) begin
        next_byte(en[lane], data[lane], own[lane]);
        if (en[lane] && !prev && start_lane < 0) start_lane = lane;
        if (!en[lane] && prev && term_lane < 0) term_lane = lane;
        if (own[lane] >= 0) owner = own[lane];
        prev = en[lane];
      end
      if (start_lane >= 0 && term_lane >= 0)
        $fatal(1, "line model: start and terminate share a block");
      if (term_lane >= 0) owner = prev_owner;
      f   = owner >= 0 ? frames[owner] : null;
      blk = '0;
      if (start_lane >= 0) begin
        tb = type_byte(1, start_lane, f.inject == INJ_BAD_START);
        if (f.inject == INJ_CORRUPT_START) tb[7] = !tb[7];
        blk[0]   = 1'b1;
        blk[8:1] = tb;
        for (int lane = start_lane + 1; lane < 8; lane++) begin
          blk[8*(lane-start_lane)+1+:8] = data[lane];
        end
        f.start_blk = blk_idx;
      end else if (term_lane >= 0) begin
        tb = type_byte(2, term_lane, f.inject == INJ_BAD_TERM);
        if (f.inject == INJ_CORRUPT_TERM) tb[7] = !tb[7];
        blk[0]   = 1'b1;
        blk[8:1] = tb;
        for (int lane = 0; lane < term_lane; lane++) blk[8*(lane+1)+1+:8] = data[lane];
        f.end_blk = blk_idx;
      end else if (en[0]) begin
        for (int lane = 0; lane < 8; lane++) blk[8*lane+1+:8] = data[lane];
        if (f.inject == INJ_ERROR_BLOCK && f.blk_count == 3) begin
          blk = '0;
          blk[0] = 1'b1;
          blk[8:1] = type_byte(3, 0, 1'b0);
        end
      end else begin
        blk[0]   = 1'b1;
        blk[8:1] = type_byte(0, 0, 1'b0);
        if (idle_corrupt_pct > 0 && rng.chance(idle_corrupt_pct)) begin
          blk[8] = !blk[8];
          corrupted_idle++;
        end
      end
      if (f != null) f.blk_count++;
      blk_owner[blk_idx] = owner;
      blk_value[blk_idx] = blk;
      for (int i = 0; i < BLK_BITS; i++) begin
        bits.push_back(blk[i]);
        bit_blk.push_back(blk_idx);
        bit_pos.push_back(i);
      end
      prev_en = en[7];
      prev_owner = en[7] ? own[7] : -1;
      blk_idx++;
    endfunction

    function void fill_bits(int count);
      while (bits.size() < count) encode_block();
    endfunction

    function void drop_bit();
      fill_bits(1);
      void'(bits.pop_front());
      void'(bit_blk.pop_front());
      void'(bit_pos.pop_front());
    endfunction

    // Start a new 65-bit framing whose first bit sits at this phase
    function void reframe(int phase);
      fill_bits(1);
      while (bit_pos[0] != 0) drop_bit();
      repeat (phase) drop_bit();
    endfunction

    function bit pop_bit(output longint blk, output int pos);
      fill_bits(1);
      blk = bit_blk.pop_front();
      pos = bit_pos.pop_front();
      return bits.pop_front();
    endfunction
  endclass

endpackage
