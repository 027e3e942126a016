// AES-128 and the counter-mode keystream of the line format
`ifndef CW_AES_SVH
`define CW_AES_SVH

class cw_aes;
  typedef bit [127:0] block_t;

  static const u8 SBOX[256] = '{
      8'h63, 8'h7c, 8'h77, 8'h7b, 8'hf2, 8'h6b, 8'h6f, 8'hc5, 8'h30, 8'h01, 8'h67, 8'h2b,
      8'hfe, 8'hd7, 8'hab, 8'h76, 8'hca, 8'h82, 8'hc9, 8'h7d, 8'hfa, 8'h59, 8'h47, 8'hf0,
      8'had, 8'hd4, 8'ha2, 8'haf, 8'h9c, 8'ha4, 8'h72, 8'hc0, 8'hb7, 8'hfd, 8'h93, 8'h26,
      8'h36, 8'h3f, 8'hf7, 8'hcc, 8'h34, 8'ha5, 8'he5, 8'hf1, 8'h71, 8'hd8, 8'h31, 8'h15,
      8'h04, 8'hc7, 8'h23, 8'hc3, 8'h18, 8'h96, 8'h05, 8'h9a, 8'h07, 8'h12, 8'h80, 8'he2,
      8'heb, 8'h27, 8'hb2, 8'h75, 8'h09, 8'h83, 8'h2c, 8'h1a, 8'h1b, 8'h6e, 8'h5a, 8'ha0,
      8'h52, 8'h3b, 8'hd6, 8'hb3, 8'h29, 8'he3, 8'h2f, 8'h84, 8'h53, 8'hd1, 8'h00, 8'hed,
      8'h20, 8'hfc, 8'hb1, 8'h5b, 8'h6a, 8'hcb, 8'hbe, 8'h39, 8'h4a, 8'h4c, 8'h58, 8'hcf,
      8'hd0, 8'hef, 8'haa, 8'hfb, 8'h43, 8'h4d, 8'h33, 8'h85, 8'h45, 8'hf9, 8'h02, 8'h7f,
      8'h50, 8'h3c, 8'h9f, 8'ha8, 8'h51, 8'ha3, 8'h40, 8'h8f, 8'h92, 8'h9d, 8'h38, 8'hf5,
      8'hbc, 8'hb6, 8'hda, 8'h21, 8'h10, 8'hff, 8'hf3, 8'hd2, 8'hcd, 8'h0c, 8'h13, 8'hec,
      8'h5f, 8'h97, 8'h44, 8'h17, 8'hc4, 8'ha7, 8'h7e, 8'h3d, 8'h64, 8'h5d, 8'h19, 8'h73,
      8'h60, 8'h81, 8'h4f, 8'hdc, 8'h22, 8'h2a, 8'h90, 8'h88, 8'h46, 8'hee, 8'hb8, 8'h14,
      8'hde, 8'h5e, 8'h0b, 8'hdb, 8'he0, 8'h32, 8'h3a, 8'h0a, 8'h49, 8'h06, 8'h24, 8'h5c,
      8'hc2, 8'hd3, 8'hac, 8'h62, 8'h91, 8'h95, 8'he4, 8'h79, 8'he7, 8'hc8, 8'h37, 8'h6d,
      8'h8d, 8'hd5, 8'h4e, 8'ha9, 8'h6c, 8'h56, 8'hf4, 8'hea, 8'h65, 8'h7a, 8'hae, 8'h08,
      8'hba, 8'h78, 8'h25, 8'h2e, 8'h1c, 8'ha6, 8'hb4, 8'hc6, 8'he8, 8'hdd, 8'h74, 8'h1f,
      8'h4b, 8'hbd, 8'h8b, 8'h8a, 8'h70, 8'h3e, 8'hb5, 8'h66, 8'h48, 8'h03, 8'hf6, 8'h0e,
      8'h61, 8'h35, 8'h57, 8'hb9, 8'h86, 8'hc1, 8'h1d, 8'h9e, 8'he1, 8'hf8, 8'h98, 8'h11,
      8'h69, 8'hd9, 8'h8e, 8'h94, 8'h9b, 8'h1e, 8'h87, 8'he9, 8'hce, 8'h55, 8'h28, 8'hdf,
      8'h8c, 8'ha1, 8'h89, 8'h0d, 8'hbf, 8'he6, 8'h42, 8'h68, 8'h41, 8'h99, 8'h2d, 8'h0f,
      8'hb0, 8'h54, 8'hbb, 8'h16
  };

  static function u8 xtime(u8 value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // Bytes of a block go most significant first, as the counter block is sent
  static function block_t encrypt(block_t key, block_t plain);
    u8 round_key[11][16];
    u8 state[16];
    u8 rcon = 8'h01;

    // key expansion
    for (int i = 0; i < 16; i++) round_key[0][i] = key[127-8*i-:8];
    for (int r = 1; r <= 10; r++) begin
      u8 temp[4];
      for (int i = 0; i < 4; i++) temp[i] = SBOX[round_key[r-1][12+(i+1)%4]];
      temp[0] ^= rcon;
      rcon = xtime(rcon);
      for (int w = 0; w < 4; w++)
      for (int i = 0; i < 4; i++) begin
        u8 previous = w == 0 ? temp[i] : round_key[r][4*(w-1)+i];
        round_key[r][4*w+i] = round_key[r-1][4*w+i] ^ previous;
      end
    end

    for (int i = 0; i < 16; i++) state[i] = plain[127-8*i-:8] ^ round_key[0][i];
    for (int r = 1; r <= 10; r++) begin
      u8 shifted[16];

      // sub bytes and shift rows, state held column by column
      for (int c = 0; c < 4; c++)
      for (int row = 0; row < 4; row++) shifted[4*c+row] = SBOX[state[4*((c+row)%4)+row]];

      // mix columns
      if (r != 10)
        for (int c = 0; c < 4; c++) begin
          u8 a0 = shifted[4*c], a1 = shifted[4*c+1], a2 = shifted[4*c+2], a3 = shifted[4*c+3];
          u8 all = a0 ^ a1 ^ a2 ^ a3;
          shifted[4*c]   = a0 ^ all ^ xtime(a0 ^ a1);
          shifted[4*c+1] = a1 ^ all ^ xtime(a1 ^ a2);
          shifted[4*c+2] = a2 ^ all ^ xtime(a2 ^ a3);
          shifted[4*c+3] = a3 ^ all ^ xtime(a3 ^ a0);
        end

      for (int i = 0; i < 16; i++) state[i] = shifted[i] ^ round_key[r][i];
    end

    encrypt = '0;
    for (int i = 0; i < 16; i++) encrypt[127-8*i-:8] = state[i];
  endfunction

  static function block_t counter_block(bit upstream, longint unsigned frame, int unsigned start,
                                        int unsigned block);
    bit [50:0] frame_bits = frame;
    bit [16:0] start_bits = upstream ? start : 0;
    return {upstream, frame_bits, start_bits, 27'd0, block[31:0]};
  endfunction
endclass

// Every keystream block used on either side of the line goes to a dump,
// which the Python check recomputes with the cryptography package and
// searches for a counter block used twice under one key.
class cw_keystream;
  int fd;
  string path;
  int unsigned blocks;
  cw_aes::block_t cache_key;
  cw_aes::block_t cache_counter;
  cw_aes::block_t cache_stream;
  bit cache_valid;

  function new(string file_path);
    path = file_path;
    fd = 0;
    if (path != "") begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot open keystream dump %s", path);
    end
  endfunction

  // The same block is asked for once per 8-byte lane, so the last is kept
  function cw_aes::block_t stream(string side, cw_aes::block_t key, cw_aes::block_t counter,
                                  string place);
    if (cache_valid && cache_key == key && cache_counter == counter) return cache_stream;
    cache_key = key;
    cache_counter = counter;
    cache_stream = cw_aes::encrypt(key, counter);
    cache_valid = 1;
    blocks++;
    if (fd != 0) $fwrite(fd, "%s %032h %032h %032h %s\n", side, key, counter, cache_stream, place);
    return cache_stream;
  endfunction

  // XOR the keystream onto bytes [first, last) of a buffer whose byte
  // base is byte 0 of block 0. The place names the burst or frame on the
  // line, so that the check can tell two uses of one counter block apart.
  function void apply(string side, cw_aes::block_t key, bit upstream, longint unsigned frame,
                      int unsigned start, ref u8 data[], input int first, input int last,
                      input int base, input string place);
    for (int i = first; i < last; i++) begin
      int position = i - base;
      cw_aes::block_t counter = cw_aes::counter_block(upstream, frame, start, position / 16);
      cw_aes::block_t key_stream = stream(side, key, counter, $sformatf(
          "%s/%0d", place, position / 16));
      data[i] ^= key_stream[127-8*(position%16)-:8];
    end
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass
`endif
