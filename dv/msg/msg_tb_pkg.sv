// Message engine testbench: ONU model and scoreboard, written from the
// message protocol of the interface specification
package msg_tb_pkg;

  typedef enum int {
    TAKE_DELIVERED,
    TAKE_DUPLICATE,
    TAKE_IGNORED,
    TAKE_ERROR
  } take_t;

  // ONU side of the protocol
  class msg_onu;
    bit synced;
    byte unsigned last;
    int delivered_ids[$];
    int errors;

    function void restart();
      synced = 1'b0;
      last = 0;
    endfunction

    function take_t take(byte unsigned seq, bit restart_flag, int id);
      if (restart_flag) begin
        if (synced && seq == last) return TAKE_DUPLICATE;
      end else if (!synced) begin
        return TAKE_IGNORED;
      end else if (seq == last) begin
        return TAKE_DUPLICATE;
      end else if (seq != byte'(last + 1)) begin
        errors++;
        return TAKE_ERROR;
      end
      synced = 1'b1;
      last = seq;
      delivered_ids.push_back(id);
      return TAKE_DELIVERED;
    endfunction
  endclass

  // one downstream message offered by the CPU or ranging
  class msg_item;
    int id;
    int onu;
    bit ranging;
    bit bcast;
    byte unsigned bytes[48];
    int transmissions;
    int last_frame;
    int seq;
    bit restart_flag;
    int fate;  // 0 open, 0x83, 0x84, 0x85
    int line_position;
    bit delivered;

    function new(int id, int onu);
      this.id = id;
      this.onu = onu;
      seq = -1;
      foreach (bytes[i]) bytes[i] = $urandom_range(0, 255);
      bytes[1] = $urandom_range(1, 255);
      {bytes[7], bytes[6], bytes[5], bytes[4]} = id;
    endfunction
  endclass

  // a transfer seen on m_cpu
  class msg_transfer;
    logic [63:0] beats[7];

    function int kind();
      return beats[0][63:56];
    endfunction
    function int onu();
      return beats[0][55:48];
    endfunction
    function int seq();
      return beats[0][47:40];
    endfunction
    function int status();
      return beats[0][39:32];
    endfunction
  endclass

endpackage
