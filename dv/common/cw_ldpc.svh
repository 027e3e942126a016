// QC-LDPC (17280, 14592) encoder and parity check from the generated table

typedef bit [LDPC_Z-1:0] cw_block_t;

class cw_ldpc;

  static int unsigned base_shift[LDPC_ROWS][LDPC_COLS];
  static bit base_present[LDPC_ROWS][LDPC_COLS];
  static bit loaded;

  static function void load();
    if (loaded) return;
    for (int c = 0; c < LDPC_COLS; c++)
    for (int r = 0; r < LDPC_ROWS; r++) begin
      base_shift[r][c]   = LDPC_BASE_SHIFT[(c*LDPC_ROWS+r)*LDPC_SHIFT_W+:LDPC_SHIFT_W];
      base_present[r][c] = LDPC_BASE_MASK[c*LDPC_ROWS+r];
    end
    loaded = 1;
  endfunction

  // Check i of a circulant with shift s reads bit i + s of the block
  static function cw_block_t rotate(cw_block_t block, int unsigned shift);
    if (shift == 0) return block;
    return (block >> shift) | (block << (LDPC_Z - shift));
  endfunction

  // Block c holds code bits 384c..384c+383; bits go MSB first within a byte
  static function cw_block_t get_block(const ref u8 data[], input int offset, input int bytes,
                                       input int column);
    cw_block_t block = '0;
    for (int k = 0; k < LDPC_Z / 8; k++) begin
      int index = column * (LDPC_Z / 8) + k;
      if (index < bytes) begin
        u8 value = data[offset+index];
        for (int m = 0; m < 8; m++) block[8*k+m] = value[7-m];
      end
    end
    return block;
  endfunction

  static function void put_block(ref u8 data[], input int offset, input cw_block_t block);
    for (int k = 0; k < LDPC_Z / 8; k++) begin
      u8 value;
      for (int m = 0; m < 8; m++) value[7-m] = block[8*k+m];
      data[offset+k] = value;
    end
  endfunction

  // Parity of info bytes data[offset +: k_bytes]; missing info bits are zeros
  static function void parity(const ref u8 data[], input int offset, input int k_bytes,
                              ref u8 out[]);
    cw_block_t info[LDPC_INFO_COLS];
    cw_block_t lam[LDPC_ROWS];
    cw_block_t par[LDPC_ROWS];
    int unsigned edge_shift = LDPC_PAR0_SHIFT_EDGE;
    load();
    for (int c = 0; c < LDPC_INFO_COLS; c++) info[c] = get_block(data, offset, k_bytes, c);
    for (int r = 0; r < LDPC_ROWS; r++) begin
      lam[r] = '0;
      for (int c = 0; c < LDPC_INFO_COLS; c++)
      if (base_present[r][c]) lam[r] ^= rotate(info[c], base_shift[r][c]);
    end

    // dual-diagonal back-substitution
    par[0] = '0;
    for (int r = 0; r < LDPC_ROWS; r++) par[0] ^= lam[r];
    par[1] = lam[0] ^ rotate(par[0], edge_shift);
    for (int j = 2; j < LDPC_ROWS; j++) begin
      par[j] = lam[j-1] ^ par[j-1];
      if (j - 1 == LDPC_PAR0_MID_ROW) par[j] ^= par[0];
    end

    out = new[LDPC_ROWS * LDPC_Z / 8];
    for (int j = 0; j < LDPC_ROWS; j++) put_block(out, j * LDPC_Z / 8, par[j]);
  endfunction

  // H.c = 0 on line bytes: k_bytes info then 336 parity bytes
  static function bit check(const ref u8 data[], input int offset, input int k_bytes);
    cw_block_t column[LDPC_COLS];
    load();
    for (int c = 0; c < LDPC_INFO_COLS; c++) column[c] = get_block(data, offset, k_bytes, c);
    for (int j = 0; j < LDPC_ROWS; j++)
    column[LDPC_INFO_COLS+j] = get_block(data, offset + k_bytes + j * LDPC_Z / 8, LDPC_Z / 8, 0);
    for (int r = 0; r < LDPC_ROWS; r++) begin
      cw_block_t sum = '0;
      for (int c = 0; c < LDPC_COLS; c++)
      if (base_present[r][c]) sum ^= rotate(column[c], base_shift[r][c]);
      if (sum != 0) return 0;
    end
    return 1;
  endfunction

endclass
