// Register table and checks for the management testbench

package tb_mgmt_pkg;

  int unsigned errors = 0;

  function automatic void check(bit cond, string msg);
    if (!cond) begin
      errors++;
      if (errors <= 30) $display("ERROR %0t ps: %s", $time, msg);
    end
  endfunction

  // One register of the table; arrays are expanded into their elements
  typedef struct {
    string       name;
    string       base;
    bit          c22;
    int unsigned addr;
    logic [15:0] reset;
    logic [15:0] rw;
    logic [15:0] ro;
    logic [15:0] cmd;
    logic [15:0] sc;
    logic [15:0] ll;
    bit          window;
  } reg_t;

  // Class methods are kept out of line by the simulator, which keeps the
  // generated model small however often the tests call them
  class reg_table;

    static reg_t regs[$];
    static int unsigned reg_of_name[string];
    static int unsigned field_msb[string];
    static int unsigned field_lsb[string];

    static function int unsigned parse_num(string text);
      if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X"))
        return text.substr(2, text.len() - 1).atohex();
      return text.atoi();
    endfunction

    // Split a line at its first limit-1 commas; the last column keeps the rest
    static function void split(string line, int limit, ref string cols[$]);
      int start = 0;
      cols = {};
      for (int i = 0; i < line.len(); i++) begin
        if (line.getc(i) == "," && cols.size() < limit - 1) begin
          cols.push_back(line.substr(start, i - 1));
          start = i + 1;
        end
      end
      cols.push_back(start < line.len() ? line.substr(start, line.len() - 1) : "");
    endfunction

    static function string strip(string text);
      int first = 0;
      int last = text.len() - 1;
      while (first <= last && (text.getc(first) == " " || text.getc(first) == "\t")) first++;
      while (last >= first && (text.getc(last) inside {" ", "\t", "\n", "\r"})) last--;
      return last >= first ? text.substr(first, last) : "";
    endfunction

    // Read sw/qph_regs.csv into regs, one entry per register or array element
    static function void load_table(string path);
      int fd;
      string line;
      string cols[$];
      int lines = 0;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        check(1'b0, $sformatf("cannot open the register table %s", path));
        return;
      end
      void'($fgets(line, fd));
      while ($fgets(
          line, fd
      )) begin
        string space, name, field, access;
        int unsigned addr, count, msb, lsb, reset;
        logic [15:0] mask;
        line = strip(line);
        if (line.len() == 0) continue;
        split(line, 10, cols);
        if (cols.size() != 10) begin
          check(1'b0, $sformatf("register table line has %0d columns: %s", cols.size(), line));
          continue;
        end
        space  = strip(cols[0]);
        addr   = parse_num(strip(cols[1]));
        count  = parse_num(strip(cols[2]));
        name   = strip(cols[3]);
        field  = strip(cols[4]);
        msb    = parse_num(strip(cols[5]));
        lsb    = parse_num(strip(cols[6]));
        access = strip(cols[7]);
        reset  = parse_num(strip(cols[8]));
        mask   = 16'(((1 << (msb - lsb + 1)) - 1) << lsb);
        field_msb[{name, ".", field}] = msb;
        field_lsb[{name, ".", field}] = lsb;
        for (int i = 0; i < count; i++) begin
          string elem;
          elem = count > 1 ? $sformatf("%s%0d", name, i) : name;
          if (!reg_of_name.exists(elem)) begin
            reg_t r;
            r.name            = elem;
            r.base            = name;
            r.c22             = space == "c22";
            r.addr            = addr + i;
            r.reset           = '0;
            r.rw              = '0;
            r.ro              = '0;
            r.cmd             = '0;
            r.sc              = '0;
            r.ll              = '0;
            r.window          = 1'b0;
            reg_of_name[elem] = regs.size();
            regs.push_back(r);
          end
          begin
            int unsigned k = reg_of_name[elem];
            regs[k].reset |= 16'(reset << lsb);
            case (access)
              "rw": regs[k].rw |= mask;
              "ro": regs[k].ro |= mask;
              "cmd": regs[k].cmd |= mask;
              "sc": regs[k].sc |= mask;
              "ll": regs[k].ll |= mask;
              "win": regs[k].window = 1'b1;
              default: check(1'b0, $sformatf("unknown access %s in the register table", access));
            endcase
          end
        end
        lines++;
      end
      $fclose(fd);
      $display("register table: %0d fields, %0d registers", lines, regs.size());
    endfunction

    static function reg_t reg_named(string name);
      if (!reg_of_name.exists(name)) begin
        reg_t none;
        check(1'b0, $sformatf("register %s is not in the table", name));
        none.name = name;
        return none;
      end
      return regs[reg_of_name[name]];
    endfunction

    static function int unsigned addr_of(string name);
      return reg_named(name).addr;
    endfunction

    static function logic [15:0] mask_of(string name, string field);
      string key = {name, ".", field};
      if (!field_lsb.exists(key)) begin
        check(1'b0, $sformatf("field %s is not in the table", key));
        return '0;
      end
      return 16'(((1 << (field_msb[key] - field_lsb[key] + 1)) - 1) << field_lsb[key]);
    endfunction

    // Place a value into a field, or take it out of a register word
    static function logic [15:0] put(string name, string field, int unsigned value);
      return 16'(value << field_lsb[{name, ".", field}]) & mask_of(name, field);
    endfunction

    static function int unsigned get(string name, string field, logic [15:0] word);
      return int'((word & mask_of(name, field)) >> field_lsb[{name, ".", field}]);
    endfunction

    static function logic [15:0] reset_field(string name, string field);
      return 16'(get(name, field, reg_named(name).reset));
    endfunction

  endclass

  function automatic reg_t reg_named(string name);
    return reg_table::reg_named(name);
  endfunction

  function automatic int unsigned addr_of(string name);
    return reg_table::addr_of(name);
  endfunction

  function automatic logic [15:0] mask_of(string name, string field);
    return reg_table::mask_of(name, field);
  endfunction

  function automatic logic [15:0] put(string name, string field, int unsigned value);
    return reg_table::put(name, field, value);
  endfunction

  function automatic int unsigned get(string name, string field, logic [15:0] word);
    return reg_table::get(name, field, word);
  endfunction

  function automatic void load_table(string path);
    reg_table::load_table(path);
  endfunction

endpackage
