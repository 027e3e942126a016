// Statistics cover points: a software read that meets updates of its own counter, a lost event
module cw_stat_cover #(
    parameter int INDEX_W = 12
) (
    input logic               clk,
    input logic               rst_n,
    input logic               read_take,
    input logic [INDEX_W-1:0] read_index,
    input logic               valid_s1,
    input logic               read_s1,
    input logic [INDEX_W-1:0] index_s1,
    input logic               valid_s2,
    input logic               read_s2,
    input logic [INDEX_W-1:0] index_s2,
    input logic               write_s3,
    input logic [INDEX_W-1:0] index_s3,
    input logic               lost
);

  read_meets_update_s1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_take && valid_s1 && !read_s1 && index_s1 == read_index);
  read_meets_update_s2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_take && valid_s2 && !read_s2 && index_s2 == read_index);
  read_meets_update_s3 :
  cover property (@(posedge clk) disable iff (!rst_n) read_take && write_s3 && index_s3 == read_index);
  event_lost :
  cover property (@(posedge clk) disable iff (!rst_n) lost);
endmodule

bind cw_stat_bank cw_stat_cover #(
    .INDEX_W(INDEX_W)
) u_stat_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_take (read_take),
    .read_index(read_index),
    .valid_s1  (op_valid_s1),
    .read_s1   (op_read_s1),
    .index_s1  (op_index_s1),
    .valid_s2  (op_valid_s2),
    .read_s2   (op_read_s2),
    .index_s2  (op_index_s2),
    .write_s3  (write_s3),
    .index_s3  (index_s3),
    .lost      (bank_lost)
);
