// Line helpers: HEC, scrambler, structures and byte packing

typedef byte unsigned u8;
typedef u8 u8_q[$];
typedef u8 u8_da[];

class cw_util;

  // CRC-13 of bits 63:13, bit 63 first
  static function bit [12:0] hec(bit [50:0] fields);
    bit [12:0] crc = '0;
    for (int i = 50; i >= 0; i--) begin
      bit feedback = crc[12] ^ fields[i];
      crc = crc << 1;
      if (feedback) crc ^= 13'h001b;
    end
    return crc;
  endfunction

  static function bit [63:0] make_struct(bit [50:0] fields);
    return {fields, hec(fields)};
  endfunction

  static function bit [12:0] syndrome(bit [63:0] value);
    return hec(value[63:13]) ^ value[12:0];
  endfunction

  // Single-bit errors are corrected, as a receiver does. Returns 0 for a bad structure.
  static function bit check_struct(ref bit [63:0] value, output bit corrected);
    bit [12:0] syn = syndrome(value);
    corrected = 0;
    if (syn == 0) return 1;
    for (int i = 0; i < 64; i++) begin
      bit [63:0] flip = 64'd1 << i;
      if (syndrome(flip) == syn) begin
        value ^= flip;
        corrected = 1;
        return 1;
      end
    end
    return 0;
  endfunction

  // Eight scrambler bits at once. The taps are 19 apart, so a byte never
  // feeds back into itself.
  static function u8 scramble_byte(ref bit [57:0] state);
    u8 key = state[57:50] ^ state[38:31];
    state = {state[49:0], key};
    return key;
  endfunction

  static function bit [63:0] get_u64(const ref u8 data[], input int offset);
    bit [63:0] value = '0;
    for (int i = 0; i < 8; i++) value = {value[55:0], data[offset+i]};
    return value;
  endfunction

  static function void put_u64(ref u8 data[], input int offset, input bit [63:0] value);
    for (int i = 0; i < 8; i++) data[offset+i] = value[63-8*i-:8];
  endfunction

  static function void push_u64(ref u8_q data, input bit [63:0] value);
    for (int i = 0; i < 8; i++) data.push_back(value[63-8*i-:8]);
  endfunction

  static function int round_up8(int value);
    return (value + 7) / 8 * 8;
  endfunction

endclass
