// Ethernet frame and codeword dump

class cw_eth_frame;
  rand int unsigned length;
  rand bit [11:0] port;
  int unsigned min_length = 64;
  int unsigned max_length = 9600;
  int unsigned id;
  bit errored;
  bit at_risk;
  bit doomed;
  longint unsigned sent_cycle;
  longint unsigned due_cycle;
  u8 data[];

  constraint c_length {length inside {[min_length : max_length]};}

  // Bytes 0..3 carry the id so that a mismatch names the frame
  function void post_randomize();
    data = new[length];
    for (int i = 0; i < length; i++) data[i] = u8'($urandom);
    for (int i = 0; i < 4 && i < length; i++) data[i] = id[31-8*i-:8];
  endfunction

  function void fill(int unsigned frame_length, bit [11:0] frame_port);
    length = frame_length;
    port   = frame_port;
    post_randomize();
  endfunction

  function bit same(cw_eth_frame other);
    if (other.data.size() != data.size()) return 0;
    foreach (data[i]) if (data[i] != other.data[i]) return 0;
    return 1;
  endfunction

  function string describe();
    return $sformatf("port %0d length %0d id %0d", port, data.size(), id);
  endfunction
endclass

// One line per codeword: information length, then the line bytes in hex
class cw_cw_dump;
  int fd;
  int count;
  string path;

  function new(string file_path);
    path = file_path;
    fd   = $fopen(file_path, "w");
    if (fd == 0) $fatal(1, "cannot open codeword dump %s", file_path);
  endfunction

  function void write(const ref u8 data[], input int offset, input int k_bytes, input string kind);
    int total = k_bytes + CW_PARITY_BYTES;
    $fwrite(fd, "%s %0d ", kind, k_bytes);
    for (int i = 0; i < total; i++) $fwrite(fd, "%02x", data[offset+i]);
    $fwrite(fd, "\n");
    count++;
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass
