// AXI4-Stream adapter testbench records

package tb_axis_pkg;

  // Packet offered by the source
  class axis_packet;
    int id;
    byte unsigned data[$];
    bit user_beat[$];
    bit user;
    int pause_beat = -1;
    int pause_len;
    longint accepted;
    bit complete;
    bit dry;
    int dry_len;
    bit line_cut;
    bit delivered;
    bit dropped;
    bit excused;

    function new(int id);
      this.id = id;
    endfunction

    function int beats();
      return (data.size() + 7) / 8;
    endfunction
  endclass

  // Frame as the receive adapter sees it, tag -1 for an inserted runt
  class loop_frame;
    int tag;
    byte unsigned bytes[$];
    bit er[$];
    bit er_any;
    bit injected;
    int body_bytes;
    int full_beats;
    bit last_beat;
    bit sfd_seen;
    bit pre_bad;
    bit ended;
    bit cut;
    bit drop;
    bit empty;

    function new(int tag);
      this.tag = tag;
    endfunction

    // Bytes after the first SFD
    function void body(ref byte unsigned out[$]);
      int start;
      out   = {};
      start = -1;
      foreach (bytes[i]) begin
        if (bytes[i] == 8'hD5) begin
          start = i + 1;
          break;
        end
      end
      if (start < 0) return;
      for (int i = start; i < bytes.size(); i++) out.push_back(bytes[i]);
    endfunction
  endclass

  // Element of the byte loop between the adapters
  typedef enum {
    LOOP_START,
    LOOP_BYTE,
    LOOP_END
  } loop_kind_e;

  typedef struct {
    loop_kind_e   kind;
    byte unsigned data;
    bit           er;
    int           tag;
  } loop_item_t;

  function automatic int popcount8(logic [7:0] value);
    int count = 0;
    for (int i = 0; i < 8; i++) count += int'(value[i]);
    return count;
  endfunction

endpackage
