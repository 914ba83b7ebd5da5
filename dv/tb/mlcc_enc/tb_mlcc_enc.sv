// MLCC encoder unit testbench

module tb_mlcc_enc;
  import qph_pkg::*;

  localparam int POINT_BITS = L1_BITS + L2_BITS;
  localparam int PARITY_SYM = 2 * INFO_POINTS;

`ifdef QPH_TB_BUILD_DIR
  localparam string VECTOR_DIR = `QPH_TB_BUILD_DIR;
`else
  localparam string VECTOR_DIR = "";
`endif

  typedef struct {
    longint   due;
    pam_sym_t sym;
    tx_req_t  req;
  } expect_t;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         req_valid;
  tx_req_t                      req;
  logic        [POINT_BITS-1:0] pay_bits;
  logic                         pay_take;
  logic                         pay_take7;
  logic                         pay_blk_first;
  logic                         pay_sb_first;
  logic                         sym_valid;
  pam_sym_t                     sym;
  tx_req_t                      sym_req;

  // Case settings
  int unsigned                  seed;
  int                           first_cw;
  int                           codewords;
  int                           cw_per_sb;
  int                           sb_per_blk;
  int                           gap_min;
  int                           gap_max;
  int                           reset_at;
  int                           reset_len;

  // Vectors and the scrambler stand-in of the PCS
  bit                           stream_bits     [];
  int                           vector_syms     [];
  bit                           prbs            [];
  int                           num_cw;

  // PCS and run state
  longint                       ptr;
  longint                       restart_pos;
  longint                       blk_start;
  logic        [POINT_BITS-1:0] shown_cont;
  logic        [POINT_BITS-1:0] shown_restart;
  expect_t                      expect_q        [$ ];
  longint                       cycle;
  longint                       max_cycles;
  int                           errors;
  int                           driven;
  int                           checked;
  int                           blocks;
  int                           resets;
  bit                           reset_pending;
  bit                           release_pending;

  always #5 clk = ~clk;

  qph_mlcc_enc u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .pay_bits_i     (pay_bits),
      .pay_take_o     (pay_take),
      .pay_take7_o    (pay_take7),
      .pay_blk_first_o(pay_blk_first),
      .pay_sb_first_o (pay_sb_first),
      .sym_valid_o    (sym_valid),
      .sym_o          (sym),
      .sym_req_o      (sym_req)
  );

  // The PCS restarts its scrambler when the encoder flags a block's first point
  assign pay_bits = pay_blk_first ? shown_restart : shown_cont;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors >= 10) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  // Payload bit before the PCS scrambler, as the framer's block start implies
  function automatic bit raw_bit(longint pos);
    if (pos >= longint'(stream_bits.size()) || pos < blk_start) return 1'b0;
    return stream_bits[pos] ^ prbs[pos-blk_start];
  endfunction

  // Recompute both views of the next seven bits
  function automatic void update_shown();
    for (int j = 0; j < POINT_BITS; j++) begin
      shown_cont[j] = raw_bit(ptr + j) ^ prbs[ptr+j-restart_pos];
      shown_restart[j] = raw_bit(ptr + j) ^ prbs[j];
    end
  endfunction

  // Consume the bits taken at the last edge
  function automatic void pcs_take();
    if (!rst_n) begin
      if (pay_take) fail("pay_take_o asserted in reset");
      return;
    end
    if (pay_take !== (req_valid && !req.cw_sym[0])) fail("pay_take_o differs from the request");
    if (!pay_take) return;
    if (pay_take7 !== (int'(req.cw_sym) < PARITY_SYM)) fail("wrong bit count on pay_take7_o");
    if (pay_blk_first !== req.blk_first) fail("pay_blk_first_o differs from the request");
    if (pay_sb_first !== req.sb_first) fail("pay_sb_first_o differs from the request");
    if (pay_blk_first) restart_pos = ptr;
    ptr += pay_take7 ? POINT_BITS : L2_BITS;
  endfunction

  function automatic void check_outputs();
    expect_t item;
    if (!rst_n) begin
      if (sym_valid) fail("sym_valid_o asserted in reset");
      return;
    end
    if (expect_q.size() > 0 && expect_q[0].due < cycle) begin
      fail($sformatf("missing symbol due at cycle %0d", expect_q[0].due));
      void'(expect_q.pop_front());
    end
    if (sym_valid) begin
      if (expect_q.size() == 0 || expect_q[0].due != cycle) begin
        fail("unexpected sym_valid_o");
      end else begin
        item = expect_q.pop_front();
        if (sym !== item.sym) begin
          fail($sformatf(
               "sym_o %0d, expected %0d (sb %0d cw %0d sym %0d)",
               sym,
               item.sym,
               item.req.sb_index,
               item.req.cw,
               item.req.cw_sym
               ));
        end
        if (sym_req !== item.req) fail("sym_req_o differs from the request");
        checked++;
      end
    end
  endfunction

  task automatic tick();
    @(negedge clk);
    cycle++;
    pcs_take();
    check_outputs();
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  endtask

  function automatic int rand_between(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  task automatic idle_cycle();
    tick();
    req_valid = 1'b0;
    req = tx_req_t'($urandom);
    update_shown();
  endtask

  task automatic do_reset();
    tick();
    rst_n = 1'b0;
    req_valid = 1'b0;
    driven -= expect_q.size();
    expect_q.delete();
    resets++;
    $display("cycle %0d: reset for %0d cycles", cycle, reset_len);
    for (int i = 1; i < reset_len; i++) begin
      tick();
    end
    release_pending = 1'b1;
  endtask

  // Drive the request for one symbol of codeword cw_index
  task automatic drive_request(tx_req_t new_req, int cw_index);
    expect_t item;
    int sym_index;
    if (release_pending) begin
      @(negedge clk);
      cycle++;
      rst_n = 1'b1;
      release_pending = 1'b0;
    end else begin
      tick();
    end
    req_valid = 1'b1;
    req = new_req;
    if (new_req.blk_first) blk_start = longint'(cw_index) * CW_PAYLOAD_BITS;
    if (new_req.cw_sym == '0 && ptr != longint'(cw_index) * CW_PAYLOAD_BITS) begin
      fail($sformatf(
           "codeword %0d starts at bit %0d, expected %0d",
           cw_index,
           ptr,
           longint'(cw_index) * CW_PAYLOAD_BITS
           ));
    end
    update_shown();
    item.due  = cycle + ENC_LAT;
    sym_index = cw_index * CW_SYMS + int'(new_req.cw_sym);
    item.sym  = pam_sym_t'(vector_syms[sym_index]);
    item.req  = new_req;
    expect_q.push_back(item);
    driven++;
  endtask

  task automatic load_vectors();
    string path;
    int fd;
    int value;
    path = {VECTOR_DIR, "/vectors.txt"};
    if (VECTOR_DIR == "") begin
      $display("ERROR: no vector folder, build with QPH_TB_BUILD_DIR defined");
      $display("TEST FAILED");
      $fatal(1, "no vectors");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s, run make models", path);
      $display("TEST FAILED");
      $fatal(1, "no vectors");
    end
    if ($fscanf(fd, "%d", num_cw) != 1 || num_cw <= 0) begin
      $display("ERROR: bad vector file %s", path);
      $display("TEST FAILED");
      $fatal(1, "bad vectors");
    end
    stream_bits = new[num_cw * CW_PAYLOAD_BITS];
    vector_syms = new[num_cw * CW_SYMS];
    for (int cw = 0; cw < num_cw; cw++) begin
      for (int i = 0; i < CW_PAYLOAD_BITS; i++) begin
        if ($fscanf(fd, "%d", value) != 1) fail("vector file ends early");
        stream_bits[cw*CW_PAYLOAD_BITS+i] = value[0];
      end
      for (int i = 0; i < CW_SYMS; i++) begin
        if ($fscanf(fd, "%d", value) != 1) fail("vector file ends early");
        vector_syms[cw*CW_SYMS+i] = value;
      end
    end
    $fclose(fd);
    $display("tb_mlcc_enc: loaded %0d codewords from %s", num_cw, path);
  endtask

  initial begin
    int cw_index;
    int last_cw;
    bit cut;
    bit after_reset;
    bit tap_switch;
    tx_req_t new_req;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("first_cw=%d", first_cw)) first_cw = 0;
    if (!$value$plusargs("codewords=%d", codewords)) codewords = 32;
    if (!$value$plusargs("cw_per_sb=%d", cw_per_sb)) cw_per_sb = 1;
    if (!$value$plusargs("sb_per_blk=%d", sb_per_blk)) sb_per_blk = 4;
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = SMALL_LEN;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = SMALL_LEN;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_len=%d", reset_len)) reset_len = 3;
    void'($urandom(seed));

    cycle = 0;
    errors = 0;
    driven = 0;
    checked = 0;
    blocks = 0;
    resets = 0;
    reset_pending = reset_at > 0;
    release_pending = 1'b0;
    req_valid = 1'b0;
    req = '0;

    load_vectors();
    if (first_cw + codewords > num_cw) begin
      $display("ERROR: case needs codewords %0d to %0d, the file has %0d", first_cw,
               first_cw + codewords - 1, num_cw);
      $display("TEST FAILED");
      $fatal(1, "too few vectors");
    end
    prbs = new[stream_bits.size() + POINT_BITS];
    foreach (prbs[i]) prbs[i] = 1'($urandom);

    max_cycles = longint'(codewords) * (CW_SYMS + gap_max + 1) + 1000;
    $display("tb_mlcc_enc: seed %0d, codewords %0d to %0d, %0d a sub-block, %0d sub-blocks a block",
             seed, first_cw, first_cw + codewords - 1, cw_per_sb, sb_per_blk);

    ptr = longint'(first_cw) * CW_PAYLOAD_BITS;
    restart_pos = ptr;
    blk_start = ptr;
    update_shown();

    // Leave reset
    repeat (4) tick();
    @(negedge clk);
    cycle++;
    rst_n = 1'b1;

    cw_index = first_cw;
    last_cw = first_cw + codewords;
    after_reset = 1'b0;
    while (cw_index < last_cw) begin
      cut = 1'b0;
      tap_switch = $urandom_range(3) == 0;
      for (int sb = 0; sb < sb_per_blk && cw_index < last_cw && !cut; sb++) begin
        // Small sub-block
        if (!after_reset) begin
          repeat (rand_between(gap_min, gap_max)) idle_cycle();
        end
        after_reset = 1'b0;
        for (int cw = 0; cw < cw_per_sb && cw_index < last_cw && !cut; cw++) begin
          for (int s = 0; s < CW_SYMS; s++) begin
            if (reset_pending && s > 0 && cycle >= reset_at) begin
              reset_pending = 1'b0;
              do_reset();
              cut = 1'b1;
              break;
            end
            new_req = '0;
            new_req.blk_first = sb == 0 && cw == 0 && s == 0;
            new_req.sb_first = cw == 0 && s == 0;
            new_req.cw_first = s == 0;
            new_req.tap_switch = tap_switch && sb == 0 && cw == 0 && s == 0;
            new_req.sb_index = 5'(sb);
            new_req.cw = 3'(cw);
            new_req.cw_sym = 10'(s);
            drive_request(new_req, cw_index);
          end
          cw_index++;
          if (cw_index % 8 == 0) begin
            $display("cycle %0d: %0d codewords sent, %0d symbols checked", cycle,
                     cw_index - first_cw, checked);
          end
        end
      end
      blocks++;
      if (cut) begin
        // Restart at the new_req codeword in the first cycle after reset
        ptr = longint'(cw_index) * CW_PAYLOAD_BITS;
        after_reset = 1'b1;
      end
    end

    // Drain the pipeline
    repeat (ENC_LAT + 2) idle_cycle();

    if (ptr != longint'(last_cw) * CW_PAYLOAD_BITS) begin
      fail($sformatf(
           "stream ends at bit %0d, expected %0d", ptr, longint'(last_cw) * CW_PAYLOAD_BITS));
    end
    if (expect_q.size() != 0) fail($sformatf("%0d symbols never appeared", expect_q.size()));
    if (checked != driven) fail($sformatf("checked %0d of %0d symbols", checked, driven));
    if (checked == 0) fail("no symbol checked");
    if (reset_at > 0 && resets == 0) fail("the reset point was never reached");

    $display("tb_mlcc_enc: %0d symbols checked in %0d blocks, %0d resets", checked, blocks, resets);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
