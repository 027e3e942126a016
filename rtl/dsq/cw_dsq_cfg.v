// Queue manager registers and configuration tables behind the config port.
// The tables sit in RAMs whose read ports belong to the datapath; a register
// read waits for a cycle in which the datapath does not read that RAM, which
// the datapath's access pattern guarantees within two cycles. Writes come only
// from this port and the reset clearing, so they never wait. Each table has
// two banks: in direct mode a write goes to both, in shadow mode to the one
// the datapath does not read, and a commit swaps them at the next frame sync.
module cw_dsq_cfg #(
    parameter PORT_COUNT = 4096,
    parameter ONU_COUNT = 128,
    parameter PORT_IDX_W = $clog2(PORT_COUNT),
    parameter ONU_IDX_W = $clog2(ONU_COUNT),
    parameter FREE_W = 14
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  init_busy,
    input  wire [PORT_IDX_W-1:0] init_index,
    input  wire                  init_done,
    input  wire [    FREE_W-1:0] free_cells,
    input  wire                  dsf_sync,
    output reg                   cfg_hold,

    // config port
    input  wire        cfg_req,
    input  wire        cfg_write,
    // bits 1:0 select a byte inside the word and are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [19:0] cfg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] cfg_wdata,
    output reg         cfg_ack,
    output reg  [31:0] cfg_rdata,
    output reg         cfg_error,

    // ingress lookup, data one cycle after the read
    input  wire                  in_lookup_read,
    input  wire [PORT_IDX_W-1:0] in_lookup_port,
    output wire                  in_lookup_enable,
    output wire [          19:0] in_lookup_thresh,
    output wire [ ONU_IDX_W-1:0] in_lookup_onu,
    output wire [           1:0] in_lookup_class,

    // scheduler lookups, data one cycle after the read
    input  wire                  sv_read,
    input  wire [PORT_IDX_W-1:0] sv_port,
    output wire [          19:0] sv_quantum,
    output wire                  sv_crypt,
    input  wire                  oq_read,
    input  wire [ ONU_IDX_W-1:0] oq_onu,
    output wire [          19:0] oq_quantum,

    // frame events from ingress
    input wire                  ev_drop,
    input wire                  ev_length_error,
    input wire [PORT_IDX_W-1:0] ev_port,
    input wire                  ev_accept
);

  `include "cw_dsq_defs.vh"

  localparam [2:0] CFG_IDLE = 3'd0;
  localparam [2:0] CFG_BUSY = 3'd1;
  localparam [2:0] CFG_WAIT = 3'd2;
  localparam [2:0] CFG_DATA = 3'd3;
  localparam [2:0] CFG_COUNT = 3'd4;
  localparam [2:0] CFG_COUNT_DATA = 3'd5;

  localparam LIMIT_W = 1 + DSQ_THRESH_W;
  localparam MAP_W = DSQ_CLASS_W + ONU_IDX_W;
  localparam SERVICE_W = 1 + DSQ_QUANTUM_W;
  localparam [DSQ_INDEX_W-1:0] PORT_LIMIT = PORT_COUNT[DSQ_INDEX_W-1:0];
  localparam [DSQ_INDEX_W-1:0] ONU_LIMIT = ONU_COUNT[DSQ_INDEX_W-1:0];
  localparam [8:0] ONU_FIELD_LIMIT = ONU_COUNT[8:0];
  localparam [PORT_IDX_W:0] ONU_INIT_LIMIT = ONU_COUNT[PORT_IDX_W:0];

  reg  [              2:0] cfg_state;
  reg                      cfg_write_q;
  reg  [              3:0] cfg_table_q;
  reg  [  DSQ_INDEX_W-1:0] cfg_index_q;
  reg  [             31:0] cfg_wdata_q;
  reg  [  DSQ_COUNT_W-1:0] cfg_accepted;
  reg                      cfg_shadow;
  reg                      bank_active;
  reg                      commit_pending;
  wire                     commit_now;
  wire                     cfg_bank;
  wire                     write_bank0;
  wire                     write_bank1;
  reg                      limit_bank_q;
  reg                      service_bank_q;
  reg                      onu_bank_q;

  wire                     cfg_start;
  wire                     cfg_port_ok;
  wire                     cfg_onu_ok;
  wire                     cfg_map_onu_ok;
  wire                     cfg_is_port_tab;
  wire                     cfg_is_count_tab;
  wire                     cfg_bad;
  wire                     cfg_ram_read_req;
  wire                     cfg_grant;
  wire                     cfg_cnt_grant;
  wire [   PORT_IDX_W-1:0] cfg_port;
  wire [    ONU_IDX_W-1:0] cfg_onu;

  // limit, map, service and ONU quantum RAM ports
  wire                     limit_read;
  wire [   PORT_IDX_W-1:0] limit_raddr;
  wire [      LIMIT_W-1:0] limit_rdata;
  wire [      LIMIT_W-1:0] limit_rdata0;
  wire [      LIMIT_W-1:0] limit_rdata1;
  wire                     limit_write;
  wire [   PORT_IDX_W-1:0] limit_waddr;
  wire [      LIMIT_W-1:0] limit_wdata;
  wire [        MAP_W-1:0] map_rdata;
  wire [        MAP_W-1:0] map_rdata0;
  wire [        MAP_W-1:0] map_rdata1;
  wire                     map_write;
  wire [        MAP_W-1:0] map_wdata;
  wire                     service_read;
  wire [   PORT_IDX_W-1:0] service_raddr;
  wire [    SERVICE_W-1:0] service_rdata;
  wire [    SERVICE_W-1:0] service_rdata0;
  wire [    SERVICE_W-1:0] service_rdata1;
  wire                     service_write;
  wire [    SERVICE_W-1:0] service_wdata;
  wire                     onu_read;
  wire [    ONU_IDX_W-1:0] onu_raddr;
  wire [DSQ_QUANTUM_W-1:0] onu_rdata;
  wire [DSQ_QUANTUM_W-1:0] onu_rdata0;
  wire [DSQ_QUANTUM_W-1:0] onu_rdata1;
  wire                     onu_write;
  wire [    ONU_IDX_W-1:0] onu_waddr;
  wire [DSQ_QUANTUM_W-1:0] onu_wdata;

  // counters
  wire                     drop_rd_grant;
  wire                     drop_rd_valid;
  wire [  DSQ_COUNT_W-1:0] drop_rd_data;
  wire                     lerr_rd_grant;
  wire                     lerr_rd_valid;
  wire [  DSQ_COUNT_W-1:0] lerr_rd_data;
  wire                     drop_rd_req;
  wire                     lerr_rd_req;

  // decode
  assign cfg_start = (cfg_state == CFG_IDLE) && cfg_req && !cfg_ack;
  assign cfg_port = cfg_index_q[PORT_IDX_W-1:0];
  assign cfg_onu = cfg_index_q[ONU_IDX_W-1:0];
  assign cfg_port_ok = cfg_index_q < PORT_LIMIT;
  assign cfg_onu_ok = cfg_index_q < ONU_LIMIT;
  assign cfg_map_onu_ok = {1'b0, cfg_wdata_q[7:0]} < ONU_FIELD_LIMIT;
  assign cfg_is_port_tab = (cfg_table_q == DSQ_TAB_PORT_LIMIT) ||
      (cfg_table_q == DSQ_TAB_PORT_MAP) || (cfg_table_q == DSQ_TAB_PORT_SERVICE);
  assign cfg_is_count_tab = (cfg_table_q == DSQ_TAB_DROPS) ||
      (cfg_table_q == DSQ_TAB_LENGTH_ERRORS);

  assign cfg_bad = !init_done ||
      (cfg_table_q == DSQ_TAB_REGS && ((cfg_index_q > DSQ_REG_ACCEPTED && cfg_index_q != DSQ_REG_COMMIT) ||
      (cfg_write_q && cfg_index_q != DSQ_REG_CONTROL && cfg_index_q != DSQ_REG_COMMIT))) ||
      (commit_pending && (cfg_is_port_tab || cfg_table_q == DSQ_TAB_ONU_QUANTUM)) ||
      ((cfg_is_port_tab || cfg_is_count_tab) && !cfg_port_ok) ||
      (cfg_table_q == DSQ_TAB_ONU_QUANTUM && !cfg_onu_ok) ||
      (cfg_is_count_tab && cfg_write_q) ||
      (cfg_table_q == DSQ_TAB_PORT_MAP && cfg_write_q && !cfg_map_onu_ok) ||
      (cfg_table_q > DSQ_TAB_LENGTH_ERRORS);

  // read slots: the datapath read of the same RAM goes first
  assign cfg_ram_read_req = (cfg_state == CFG_WAIT);
  assign cfg_grant = cfg_ram_read_req && (
      ((cfg_table_q == DSQ_TAB_PORT_LIMIT || cfg_table_q == DSQ_TAB_PORT_MAP) &&
      !in_lookup_read) || (cfg_table_q == DSQ_TAB_PORT_SERVICE && !sv_read) ||
      (cfg_table_q == DSQ_TAB_ONU_QUANTUM && !oq_read));
  assign drop_rd_req = (cfg_state == CFG_COUNT) && (cfg_table_q == DSQ_TAB_DROPS);
  assign lerr_rd_req = (cfg_state == CFG_COUNT) && (cfg_table_q == DSQ_TAB_LENGTH_ERRORS);
  assign cfg_cnt_grant = drop_rd_grant || lerr_rd_grant;

  // request handling
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state <= CFG_IDLE;
      cfg_write_q <= 1'b0;
      cfg_table_q <= 4'd0;
      cfg_index_q <= {DSQ_INDEX_W{1'b0}};
      cfg_wdata_q <= 32'd0;
      cfg_ack <= 1'b0;
      cfg_rdata <= 32'd0;
      cfg_error <= 1'b0;
      cfg_hold <= 1'b0;
      cfg_shadow <= 1'b0;
    end else begin
      cfg_ack <= 1'b0;
      case (cfg_state)
        CFG_IDLE: begin
          if (cfg_start) begin
            cfg_write_q <= cfg_write;
            cfg_table_q <= cfg_addr[19:16];
            cfg_index_q <= cfg_addr[15:2];
            cfg_wdata_q <= cfg_wdata;
            cfg_state   <= CFG_BUSY;
          end
        end
        CFG_BUSY: begin
          if (cfg_bad) begin
            cfg_ack   <= 1'b1;
            cfg_error <= 1'b1;
            cfg_rdata <= 32'd0;
            cfg_state <= CFG_IDLE;
          end else if (cfg_table_q == DSQ_TAB_REGS) begin
            cfg_ack   <= 1'b1;
            cfg_error <= 1'b0;
            cfg_state <= CFG_IDLE;
            if (cfg_write_q) begin
              if (cfg_index_q == DSQ_REG_CONTROL) begin
                cfg_hold   <= cfg_wdata_q[DSQ_CONTROL_HOLD];
                cfg_shadow <= cfg_wdata_q[DSQ_CONTROL_SHADOW];
              end
              cfg_rdata <= 32'd0;
            end else begin
              case (cfg_index_q)
                DSQ_REG_CONTROL: cfg_rdata <= {30'd0, cfg_shadow, cfg_hold};
                DSQ_REG_STATUS: cfg_rdata <= {29'd0, bank_active, commit_pending, init_done};
                DSQ_REG_FREE_CELLS: cfg_rdata <= {{(32 - FREE_W) {1'b0}}, free_cells};
                DSQ_REG_COMMIT: cfg_rdata <= {31'd0, commit_pending};
                default: cfg_rdata <= cfg_accepted;
              endcase
            end
          end else if (cfg_write_q) begin
            cfg_ack   <= 1'b1;
            cfg_error <= 1'b0;
            cfg_rdata <= 32'd0;
            cfg_state <= CFG_IDLE;
          end else if (cfg_is_count_tab) begin
            cfg_state <= CFG_COUNT;
          end else begin
            cfg_state <= CFG_WAIT;
          end
        end
        CFG_WAIT: begin
          if (cfg_grant) begin
            cfg_state <= CFG_DATA;
          end
        end
        CFG_DATA: begin
          cfg_ack   <= 1'b1;
          cfg_error <= 1'b0;
          cfg_state <= CFG_IDLE;
          case (cfg_table_q)
            DSQ_TAB_PORT_LIMIT:
            cfg_rdata <= {limit_rdata[DSQ_THRESH_W], 11'd0, limit_rdata[DSQ_THRESH_W-1:0]};
            DSQ_TAB_PORT_MAP:
            cfg_rdata <= {
              22'd0,
              map_rdata[MAP_W-1-:DSQ_CLASS_W],
              {(8 - ONU_IDX_W) {1'b0}},
              map_rdata[ONU_IDX_W-1:0]
            };
            DSQ_TAB_PORT_SERVICE:
            cfg_rdata <= {service_rdata[DSQ_QUANTUM_W], 11'd0, service_rdata[DSQ_QUANTUM_W-1:0]};
            default: cfg_rdata <= {12'd0, onu_rdata};
          endcase
        end
        CFG_COUNT: begin
          if (cfg_cnt_grant) begin
            cfg_state <= CFG_COUNT_DATA;
          end
        end
        CFG_COUNT_DATA: begin
          if (drop_rd_valid || lerr_rd_valid) begin
            cfg_ack   <= 1'b1;
            cfg_error <= 1'b0;
            cfg_rdata <= drop_rd_valid ? drop_rd_data : lerr_rd_data;
            cfg_state <= CFG_IDLE;
          end
        end
        default: cfg_state <= CFG_IDLE;
      endcase
    end
  end

  // Bank swap. A commit counts in the cycle its request arrives, so one that
  // arrives in the cycle of a frame sync waits for the next sync.
  assign commit_now = cfg_start && cfg_write && init_done && (cfg_addr[19:16] == DSQ_TAB_REGS) &&
      (cfg_addr[15:2] == DSQ_REG_COMMIT) && cfg_wdata[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active <= 1'b0;
      commit_pending <= 1'b0;
    end else begin
      if (dsf_sync && commit_pending) begin
        bank_active <= !bank_active;
      end
      commit_pending <= commit_now || (commit_pending && !dsf_sync);
    end
  end

  // accepted frames
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_accepted <= {DSQ_COUNT_W{1'b0}};
    end else if (ev_accept) begin
      cfg_accepted <= cfg_accepted + 1'b1;
    end
  end

  // table writes: reset clearing, then the config port
  wire cfg_table_write = (cfg_state == CFG_BUSY) && cfg_write_q && !cfg_bad;

  assign limit_write = init_busy || (cfg_table_write && cfg_table_q == DSQ_TAB_PORT_LIMIT);
  assign map_write = init_busy || (cfg_table_write && cfg_table_q == DSQ_TAB_PORT_MAP);
  assign service_write = init_busy || (cfg_table_write && cfg_table_q == DSQ_TAB_PORT_SERVICE);
  assign limit_waddr = init_busy ? init_index : cfg_port;
  assign limit_wdata = init_busy ? {1'b1, DSQ_THRESH_RESET} :
      {cfg_wdata_q[DSQ_LIMIT_ENABLE], cfg_wdata_q[DSQ_THRESH_W-1:0]};
  assign map_wdata = init_busy ? {{DSQ_CLASS_W{1'b0}}, init_index[ONU_IDX_W-1:0]} :
      {cfg_wdata_q[DSQ_MAP_CLASS_LO+:DSQ_CLASS_W], cfg_wdata_q[ONU_IDX_W-1:0]};
  assign service_wdata = init_busy ? {1'b0, DSQ_QUANTUM_RESET} :
      {cfg_wdata_q[DSQ_SERVICE_CRYPT], cfg_wdata_q[DSQ_QUANTUM_W-1:0]};

  assign onu_write = (init_busy && ({1'b0, init_index} < ONU_INIT_LIMIT)) ||
      (cfg_table_write && cfg_table_q == DSQ_TAB_ONU_QUANTUM);
  assign onu_waddr = init_busy ? init_index[ONU_IDX_W-1:0] : cfg_onu;
  assign onu_wdata = init_busy ? DSQ_QUANTUM_RESET : cfg_wdata_q[DSQ_QUANTUM_W-1:0];

  // banks: clearing and direct mode write both, shadow mode the inactive one
  assign write_bank0 = init_busy || !cfg_shadow || bank_active;
  assign write_bank1 = init_busy || !cfg_shadow || !bank_active;
  assign cfg_bank = cfg_shadow ? !bank_active : bank_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_bank_q <= 1'b0;
      service_bank_q <= 1'b0;
      onu_bank_q <= 1'b0;
    end else begin
      if (limit_read) begin
        limit_bank_q <= in_lookup_read ? bank_active : cfg_bank;
      end
      if (service_read) begin
        service_bank_q <= sv_read ? bank_active : cfg_bank;
      end
      if (onu_read) begin
        onu_bank_q <= oq_read ? bank_active : cfg_bank;
      end
    end
  end

  assign limit_rdata = limit_bank_q ? limit_rdata1 : limit_rdata0;
  assign map_rdata = limit_bank_q ? map_rdata1 : map_rdata0;
  assign service_rdata = service_bank_q ? service_rdata1 : service_rdata0;
  assign onu_rdata = onu_bank_q ? onu_rdata1 : onu_rdata0;

  // table reads
  assign limit_read = in_lookup_read || cfg_grant;
  assign limit_raddr = in_lookup_read ? in_lookup_port : cfg_port;
  assign service_read = sv_read || cfg_grant;
  assign service_raddr = sv_read ? sv_port : cfg_port;
  assign onu_read = oq_read || cfg_grant;
  assign onu_raddr = oq_read ? oq_onu : cfg_onu;

  assign in_lookup_enable = limit_rdata[DSQ_THRESH_W];
  assign in_lookup_thresh = limit_rdata[DSQ_THRESH_W-1:0];
  assign in_lookup_onu = map_rdata[ONU_IDX_W-1:0];
  assign in_lookup_class = map_rdata[MAP_W-1-:DSQ_CLASS_W];
  assign sv_quantum = service_rdata[DSQ_QUANTUM_W-1:0];
  assign sv_crypt = service_rdata[DSQ_QUANTUM_W];
  assign oq_quantum = onu_rdata;

  cw_ram_1r1w #(
      .WIDTH(LIMIT_W),
      .DEPTH(PORT_COUNT)
  ) u_limit0 (
      .clk      (clk),
      .ram_read (limit_read),
      .ram_raddr(limit_raddr),
      .ram_rdata(limit_rdata0),
      .ram_write(limit_write && write_bank0),
      .ram_waddr(limit_waddr),
      .ram_wdata(limit_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(LIMIT_W),
      .DEPTH(PORT_COUNT)
  ) u_limit1 (
      .clk      (clk),
      .ram_read (limit_read),
      .ram_raddr(limit_raddr),
      .ram_rdata(limit_rdata1),
      .ram_write(limit_write && write_bank1),
      .ram_waddr(limit_waddr),
      .ram_wdata(limit_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(MAP_W),
      .DEPTH(PORT_COUNT)
  ) u_map0 (
      .clk      (clk),
      .ram_read (limit_read),
      .ram_raddr(limit_raddr),
      .ram_rdata(map_rdata0),
      .ram_write(map_write && write_bank0),
      .ram_waddr(limit_waddr),
      .ram_wdata(map_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(MAP_W),
      .DEPTH(PORT_COUNT)
  ) u_map1 (
      .clk      (clk),
      .ram_read (limit_read),
      .ram_raddr(limit_raddr),
      .ram_rdata(map_rdata1),
      .ram_write(map_write && write_bank1),
      .ram_waddr(limit_waddr),
      .ram_wdata(map_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(SERVICE_W),
      .DEPTH(PORT_COUNT)
  ) u_service0 (
      .clk      (clk),
      .ram_read (service_read),
      .ram_raddr(service_raddr),
      .ram_rdata(service_rdata0),
      .ram_write(service_write && write_bank0),
      .ram_waddr(limit_waddr),
      .ram_wdata(service_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(SERVICE_W),
      .DEPTH(PORT_COUNT)
  ) u_service1 (
      .clk      (clk),
      .ram_read (service_read),
      .ram_raddr(service_raddr),
      .ram_rdata(service_rdata1),
      .ram_write(service_write && write_bank1),
      .ram_waddr(limit_waddr),
      .ram_wdata(service_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(DSQ_QUANTUM_W),
      .DEPTH(ONU_COUNT)
  ) u_onu_quantum0 (
      .clk      (clk),
      .ram_read (onu_read),
      .ram_raddr(onu_raddr),
      .ram_rdata(onu_rdata0),
      .ram_write(onu_write && write_bank0),
      .ram_waddr(onu_waddr),
      .ram_wdata(onu_wdata)
  );

  cw_ram_1r1w #(
      .WIDTH(DSQ_QUANTUM_W),
      .DEPTH(ONU_COUNT)
  ) u_onu_quantum1 (
      .clk      (clk),
      .ram_read (onu_read),
      .ram_raddr(onu_raddr),
      .ram_rdata(onu_rdata1),
      .ram_write(onu_write && write_bank1),
      .ram_waddr(onu_waddr),
      .ram_wdata(onu_wdata)
  );

  cw_dsq_counter #(
      .DEPTH(PORT_COUNT),
      .WIDTH(DSQ_COUNT_W)
  ) u_drops (
      .clk           (clk),
      .rst_n         (rst_n),
      .cnt_init      (init_busy),
      .cnt_init_index(init_index),
      .cnt_inc       (ev_drop),
      .cnt_inc_index (ev_port),
      .cnt_rd_req    (drop_rd_req),
      .cnt_rd_index  (cfg_port),
      .cnt_rd_grant  (drop_rd_grant),
      .cnt_rd_valid  (drop_rd_valid),
      .cnt_rd_data   (drop_rd_data)
  );

  cw_dsq_counter #(
      .DEPTH(PORT_COUNT),
      .WIDTH(DSQ_COUNT_W)
  ) u_length_errors (
      .clk           (clk),
      .rst_n         (rst_n),
      .cnt_init      (init_busy),
      .cnt_init_index(init_index),
      .cnt_inc       (ev_length_error),
      .cnt_inc_index (ev_port),
      .cnt_rd_req    (lerr_rd_req),
      .cnt_rd_index  (cfg_port),
      .cnt_rd_grant  (lerr_rd_grant),
      .cnt_rd_valid  (lerr_rd_valid),
      .cnt_rd_data   (lerr_rd_data)
  );

endmodule
