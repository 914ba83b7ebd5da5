// Register reset case, included in tb_top

  // Case selection and the register table it reads
  bit regs_case;
  string regs_csv = "sw/qph_regs.csv";
  string regs_kinds[2] = '{"tx,rx,client,sw", "tx,rx,client,sw"};

  initial begin
    regs_case = $test$plusargs("regs_case");
    void'($value$plusargs("regs_csv=%s", regs_csv));
    void'($value$plusargs("regs_a=%s", regs_kinds[0]));
    void'($value$plusargs("regs_b=%s", regs_kinds[1]));
  end

  localparam int REGS_EXT = 'h10000;
  localparam string REGS_COLUMNS = "space,address,count,register,field,msb,lsb,access,reset,description";

  // One address of the map with its fields
  class tb_reg_entry;
    string name;
    int key;
    logic [15:0] reset;
    logic [15:0] rw_mask;
    logic [15:0] command_mask;
    logic [15:0] field_mask;
    bit window;
    string field_names[$];
    int field_msb[$];
    int field_lsb[$];
  endclass

  // Register map of one instance as the table gives it, and the values a read must return
  class tb_reg_model;
    tb_reg_entry entries[int];
    logic [15:0] written[int];
    logic [15:0] status[int];
    logic [15:0] ignored[int];
    string ignore_reason[int];
    string load_error = "";
    int rows;

    static function automatic int parse_number(string text, output bit ok);
      int value = 0;
      int start = 0;
      int base = 10;
      ok = text.len() > 0;
      if (text.len() > 2 && text.getc(0) == "0" && (text.getc(1) == "x" || text.getc(1) == "X")) begin
        base = 16;
        start = 2;
      end
      if (start >= text.len()) ok = 1'b0;
      for (int i = start; i < text.len(); i++) begin
        byte c = text.getc(i);
        int digit;
        if (c >= "0" && c <= "9") digit = c - "0";
        else if (c >= "a" && c <= "f") digit = c - "a" + 10;
        else if (c >= "A" && c <= "F") digit = c - "A" + 10;
        else digit = 99;
        if (digit >= base) ok = 1'b0;
        value = value * base + digit;
      end
      return value;
    endfunction

    static function automatic void split(string text, output string cells[$]);
      int start = 0;
      cells = {};
      for (int i = 0; i < text.len(); i++) begin
        if (text.getc(i) == ",") begin
          cells.push_back(i > start ? text.substr(start, i - 1) : "");
          start = i + 1;
        end
      end
      cells.push_back(start < text.len() ? text.substr(start, text.len() - 1) : "");
    endfunction

    static function automatic string strip(string text);
      int last = text.len() - 1;
      while (last >= 0 && (text.getc(last) == "\n" || text.getc(last) == "\r" || text.getc(last) == " ")) last--;
      return last >= 0 ? text.substr(0, last) : "";
    endfunction

    // Read the table, taking the shortened reset value where one is given
    function automatic bit load(string path, bit short_blocks);
      int fd;
      string text;
      int line_no = 0;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        load_error = $sformatf("cannot open %s", path);
        return 1'b0;
      end
      while ($fgets(text, fd) > 0) begin
        string cells[$];
        string reset_text;
        int slash;
        bit ok[6];
        int address;
        int count;
        int msb;
        int lsb;
        int reset_full;
        int reset_short;
        int value;
        logic [15:0] mask;
        line_no++;
        text = strip(text);
        if (line_no == 1) begin
          if (text != REGS_COLUMNS) begin
            load_error = $sformatf("%s:1: unexpected header row", path);
            break;
          end
          continue;
        end
        if (text.len() == 0) continue;
        split(text, cells);
        if (cells.size() < 10) begin
          load_error = $sformatf("%s:%0d: %0d columns", path, line_no, cells.size());
          break;
        end
        reset_text = cells[8];
        slash = -1;
        for (int i = 0; i < reset_text.len(); i++) if (reset_text.getc(i) == "/") slash = i;
        address = parse_number(cells[1], ok[0]);
        count = parse_number(cells[2], ok[1]);
        msb = parse_number(cells[5], ok[2]);
        lsb = parse_number(cells[6], ok[3]);
        if (cells[7] == "win") begin
          // A window names the register that it shows after a reset, which the
          // case checks through IND_ADDR
          reset_full = 0;
          reset_short = 0;
          ok[4] = 1'b1;
          ok[5] = 1'b1;
        end else if (slash < 0) begin
          reset_full = parse_number(reset_text, ok[4]);
          reset_short = reset_full;
          ok[5] = 1'b1;
        end else begin
          reset_full = parse_number(reset_text.substr(0, slash - 1), ok[4]);
          reset_short = parse_number(reset_text.substr(slash + 1, reset_text.len() - 1), ok[5]);
        end
        if (!(ok[0] && ok[1] && ok[2] && ok[3] && ok[4] && ok[5]) || !(cells[0] == "c22" || cells[0] == "ext") ||
            !(cells[7] == "rw" || cells[7] == "ro" || cells[7] == "sc" || cells[7] == "cmd" || cells[7] == "ll" ||
              cells[7] == "win") || lsb > msb || msb > 15 || count < 1) begin
          load_error = $sformatf("%s:%0d: cannot parse '%s'", path, line_no, text);
          break;
        end
        value = short_blocks ? reset_short : reset_full;
        mask = 16'(((1 << (msb - lsb + 1)) - 1) << lsb);
        if ((value << lsb) & ~int'(mask)) begin
          load_error = $sformatf("%s:%0d: reset value wider than its field", path, line_no);
          break;
        end

        // Every address of a register with several addresses carries the same fields
        for (int i = 0; i < count; i++) begin
          int key = (cells[0] == "ext" ? REGS_EXT : 0) + address + i;
          tb_reg_entry entry;
          if (!entries.exists(key)) begin
            entry = new();
            entry.key = key;
            entry.name = count > 1 ? $sformatf("%s%0d", cells[3], i) : cells[3];
            entry.reset = '0;
            entry.rw_mask = '0;
            entry.command_mask = '0;
            entry.field_mask = '0;
            entries[key] = entry;
          end
          entry = entries[key];
          if (entry.field_mask & mask) begin
            load_error = $sformatf("%s:%0d: field %s overlaps another", path, line_no, cells[4]);
            break;
          end
          entry.field_mask |= mask;
          entry.reset |= 16'(value << lsb);
          if (cells[7] == "rw") entry.rw_mask |= mask;
          if (cells[7] == "cmd" || cells[7] == "sc") entry.command_mask |= mask;
          if (cells[7] == "win") entry.window = 1'b1;
          entry.field_names.push_back(cells[4]);
          entry.field_msb.push_back(msb);
          entry.field_lsb.push_back(lsb);
        end
        if (load_error != "") break;
        rows++;
      end
      $fclose(fd);
      if (load_error == "" && rows == 0) load_error = $sformatf("%s holds no register", path);
      return load_error == "";
    endfunction

    // Return every register to the value the table gives
    function automatic void reset_all();
      foreach (entries[key]) begin
        written[key] = entries[key].reset & entries[key].rw_mask;
        status[key] = entries[key].reset & ~entries[key].rw_mask;
      end
    endfunction

    function automatic int find(string name);
      foreach (entries[key]) if (entries[key].name == name) return key;
      return -1;
    endfunction

    function automatic logic [15:0] field_bits(int key, string field);
      tb_reg_entry entry = entries[key];
      foreach (entry.field_names[i])
        if (entry.field_names[i] == field) return 16'(((1 << (entry.field_msb[i] - entry.field_lsb[i] + 1)) - 1)
                                                      << entry.field_lsb[i]);
      return '0;
    endfunction

    // Value a read of the address must return, 0 for an address that is not listed
    function automatic logic [15:0] expected(int key);
      if (!entries.exists(key)) return '0;
      return (written[key] & entries[key].rw_mask) | (status[key] & ~entries[key].rw_mask);
    endfunction

    // A write takes the rw bits and leaves every other bit alone
    function automatic void write(int key, logic [15:0] data);
      if (!entries.exists(key)) return;
      written[key] = data & entries[key].rw_mask;
    endfunction

    function automatic string key_name(int key);
      if (entries.exists(key)) return $sformatf("%s (%s 0x%04h)", entries[key].name, key >= REGS_EXT ? "ext" : "c22",
                                                key % REGS_EXT);
      return $sformatf("unlisted %s 0x%04h", key >= REGS_EXT ? "ext" : "c22", key % REGS_EXT);
    endfunction

    // Name every field that differs, and any bit without a field
    function automatic string explain(int key, logic [15:0] value, logic [15:0] want, logic [15:0] care);
      string text = "";
      logic [15:0] loose;
      tb_reg_entry entry;
      if (!entries.exists(key)) return "";
      entry = entries[key];
      foreach (entry.field_names[i]) begin
        int msb = entry.field_msb[i];
        int lsb = entry.field_lsb[i];
        logic [15:0] mask = 16'(((1 << (msb - lsb + 1)) - 1) << lsb);
        if ((value ^ want) & mask & care)
          text = {text, $sformatf(" %s reads 0x%0h, expected 0x%0h;", entry.field_names[i], (value & mask) >> lsb,
                                  (want & mask) >> lsb)};
      end
      loose = value & ~entry.field_mask & care;
      if (loose != 0) text = {text, $sformatf(" bits without a field read 0x%04h;", loose)};
      return text;
    endfunction
  endclass

  tb_reg_model regs[2];
  bit regs_ffe_live[2];
  realtime regs_tx_start[2];
  int regs_reads[2];
  int regs_mismatches[2];
  string regs_report[$];

  for (genvar i = 0; i < 2; i++) begin : g_regs_tx_start
    always @(posedge rst_tx_n[i]) regs_tx_start[i] = $realtime;
  end

  // Bits of a word for the written pattern that differ from the reset value in
  // every rw field and change from address to address
  function automatic logic [15:0] regs_pattern(int inst, int key);
    tb_reg_entry entry = regs[inst].entries[key];
    logic [15:0] spread = 16'((key * 40503 + inst * 9973) ^ 16'h5A3C);
    logic [15:0] word = '0;
    foreach (entry.field_names[i]) begin
      int msb = entry.field_msb[i];
      int lsb = entry.field_lsb[i];
      logic [15:0] mask = 16'(((1 << (msb - lsb + 1)) - 1) << lsb);
      logic [15:0] flip = spread & mask;
      if (!(entry.rw_mask & mask)) continue;
      if (flip == 0) flip = 16'(1 << lsb);

      // Keep forced Data and the held loop off, which would move LINK_STATUS and TIM_FREQ, and
      // make the THP countdown 15 blocks, so that no switch goes live before the tx reset drops it
      if (entry.name == "MODE" && (entry.field_names[i] == "FORCE_DATA" || entry.field_names[i] == "LOOP_HOLD"))
        flip = '0;
      if (entry.name == "MODE" && entry.field_names[i] == "COUNTDOWN_LEN") flip = (entry.reset ^ 16'h0F00) & mask;
      word |= (entry.reset ^ flip) & mask;
    end
    return word;
  endfunction

  // Word written to an address: the pattern in rw fields, ones in read-only
  // fields and in bits without a field, and no command
  function automatic logic [15:0] regs_word(int inst, int key);
    tb_reg_entry entry;
    if (!regs[inst].entries.exists(key)) return 16'hFFFF;
    entry = regs[inst].entries[key];
    return regs_pattern(inst, key) | (~entry.rw_mask & ~entry.command_mask);
  endfunction

  // Set a field of the status that a read must return
  function automatic void regs_set_status(int inst, int key, string field, int value);
    logic [15:0] mask = regs[inst].field_bits(key, field);
    int lsb = 0;
    while (lsb < 15 && !mask[lsb]) lsb++;
    if (mask == 0) fail($sformatf("the table has no field %s in %s", field, regs[inst].key_name(key)));
    regs[inst].status[key] = (regs[inst].status[key] & ~mask) | (16'(value << lsb) & mask);
  endfunction
