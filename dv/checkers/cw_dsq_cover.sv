// Queue manager cover points: table accesses that meet the datapath's lookups
module cw_dsq_cover #(
    parameter int PORT_IDX_W = 12
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  port_write,
    input logic                  service_write,
    input logic [PORT_IDX_W-1:0] write_port,
    input logic                  lookup_read,
    input logic [PORT_IDX_W-1:0] lookup_port,
    input logic                  service_read,
    input logic [PORT_IDX_W-1:0] service_port,
    input logic                  read_waiting,
    input logic                  read_granted
);

  table_write_meets_lookup :
  cover property (@(posedge clk) disable iff (!rst_n)
      (port_write && lookup_read && lookup_port == write_port) ||
      (service_write && service_read && service_port == write_port));
  table_read_waits :
  cover property (@(posedge clk) disable iff (!rst_n) read_waiting && !read_granted);
endmodule

bind cw_dsq_cfg cw_dsq_cover #(
    .PORT_IDX_W(PORT_IDX_W)
) u_dsq_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_write   (cfg_table_write && !init_busy &&
                   (cfg_table_q == DSQ_TAB_PORT_LIMIT || cfg_table_q == DSQ_TAB_PORT_MAP)),
    .service_write(cfg_table_write && !init_busy && cfg_table_q == DSQ_TAB_PORT_SERVICE),
    .write_port   (cfg_port),
    .lookup_read  (in_lookup_read),
    .lookup_port  (in_lookup_port),
    .service_read (sv_read),
    .service_port (sv_port),
    .read_waiting (cfg_ram_read_req),
    .read_granted (cfg_grant)
);
