// Encryption cover points: key writes that meet an armed or recent switch
module cw_aes_cover (
    input logic clk,
    input logic rst_n,
    input logic key_write,
    input logic onu_ok,
    input logic armed,
    input logic locked
);

  key_write_while_armed :
  cover property (@(posedge clk) disable iff (!rst_n) key_write && onu_ok && armed);
  key_write_while_locked :
  cover property (@(posedge clk) disable iff (!rst_n) key_write && onu_ok && !armed && locked);
endmodule

bind cw_aes_regs cw_aes_cover u_aes_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .key_write(cfg_take && aes_cfg_write && aes_cfg_addr == AES_REG_KEY_WRITE),
    .onu_ok   (cfg_onu_ok),
    .armed    (onu_armed),
    .locked   (onu_lock != '0)
);
