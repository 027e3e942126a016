// One-port RAM wrapper, read data one cycle after the access, held until
// the next read. Arrays over 4,096 bits are tiled from the PDK's one-port
// macros in the shape of least area. The macro has no write mask, so every
// write covers a whole word, and the read picks its tile by a select
// register loaded with the read.
module cw_ram_sp #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 1024,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_write,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  localparam REGISTER_BITS = 4096;
  // Some callers size DEPTH; the product widens it to an integer.
  localparam integer WORDS = DEPTH * 1;

  // macro shapes
  // 0: fakeram7_256x256, 1: fakeram7_128x64, 2: fakeram7_256x32, 3: fakeram_512x8
  localparam SHAPES = 4;

  function integer shape_depth(input integer shape);
    case (shape)
      0: shape_depth = 256;
      1: shape_depth = 128;
      2: shape_depth = 256;
      default: shape_depth = 512;
    endcase
  endfunction

  function integer shape_width(input integer shape);
    case (shape)
      0: shape_width = 256;
      1: shape_width = 64;
      2: shape_width = 32;
      default: shape_width = 8;
    endcase
  endfunction

  // outline area from the LEF, in 0.01 um2
  function integer shape_area(input integer shape);
    case (shape)
      0: shape_area = 279300;
      1: shape_area = 36115;
      2: shape_area = 35112;
      default: shape_area = 17556;
    endcase
  endfunction

  function integer shape_slices(input integer shape);
    shape_slices = (WIDTH + shape_width(shape) - 1) / shape_width(shape);
  endfunction

  function integer shape_tiles(input integer shape);
    shape_tiles = (WORDS + shape_depth(shape) - 1) / shape_depth(shape);
  endfunction

  function integer best_shape(input integer shapes);
    integer shape;
    integer cost;
    integer best_cost;
    begin
      best_shape = 0;
      best_cost  = 0;
      for (shape = 0; shape < shapes; shape = shape + 1) begin
        cost = shape_tiles(shape) * shape_slices(shape) * shape_area(shape);
        if (shape == 0 || cost < best_cost) begin
          best_shape = shape;
          best_cost  = cost;
        end
      end
    end
  endfunction

  localparam SHAPE = best_shape(SHAPES);
  localparam MACRO_DEPTH = shape_depth(SHAPE);
  localparam MACRO_WIDTH = shape_width(SHAPE);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam SLICES = shape_slices(SHAPE);
  localparam TILES = shape_tiles(SHAPE);
  localparam LINE_W = SLICES * MACRO_WIDTH;
  localparam SPLIT_W = ADDR_W + MACRO_ADDR_W + 1;

  generate
    if (WIDTH * DEPTH <= REGISTER_BITS) begin : g_registers

      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_write) begin
            ram_mem[ram_addr] <= ram_wdata;
          end else begin
            rdata <= ram_mem[ram_addr];
          end
        end
      end

      assign ram_rdata = rdata;

    end else begin : g_macros

      // address split
      // The split is carried at a width that holds the row and the tile
      // whatever the shape, so its top bits are always zero.
      wire [SPLIT_W-1:0] split = {{(MACRO_ADDR_W + 1) {1'b0}}, ram_addr};
      wire [SPLIT_W-1:0] access_tile = split >> MACRO_ADDR_W;
      reg  [ LINE_W-1:0] write_line;

      always @(*) begin
        write_line = {LINE_W{1'b0}};
        write_line[WIDTH-1:0] = ram_wdata;
      end

      // read select
      reg [SPLIT_W-1:0] read_tile_q;

      always @(posedge clk) begin
        if (ram_en && !ram_write) begin
          read_tile_q <= access_tile;
        end
      end

      // macro array
      wire [TILES*LINE_W-1:0] tile_lines;
      genvar tile;
      genvar slice;

      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        localparam [SPLIT_W-1:0] TILE_ID = tile;
        wire enable_here = ram_en && access_tile == TILE_ID;

        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          localparam LOW = (tile * SLICES + slice) * MACRO_WIDTH;

          if (SHAPE == 0) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(enable_here),
                .we_in(ram_write),
                .addr_in(split[MACRO_ADDR_W-1:0]),
                .wd_in(write_line[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(tile_lines[LOW+:MACRO_WIDTH])
            );
          end else if (SHAPE == 1) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(enable_here),
                .we_in(ram_write),
                .addr_in(split[MACRO_ADDR_W-1:0]),
                .wd_in(write_line[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(tile_lines[LOW+:MACRO_WIDTH])
            );
          end else if (SHAPE == 2) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(enable_here),
                .we_in(ram_write),
                .addr_in(split[MACRO_ADDR_W-1:0]),
                .wd_in(write_line[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(tile_lines[LOW+:MACRO_WIDTH])
            );
          end else begin : g_512x8
            fakeram_512x8 u_macro (
                .clk(clk),
                .ce_in(enable_here),
                .we_in(ram_write),
                .addr_in(split[MACRO_ADDR_W-1:0]),
                .wd_in(write_line[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(tile_lines[LOW+:MACRO_WIDTH])
            );
          end
        end
      end

      // read mux
      reg [LINE_W-1:0] read_line;
      integer index;

      always @(*) begin
        read_line = {LINE_W{1'b0}};
        for (index = 0; index < TILES; index = index + 1) begin
          if (read_tile_q == index[SPLIT_W-1:0]) begin
            read_line = read_line | tile_lines[index*LINE_W+:LINE_W];
          end
        end
      end

      assign ram_rdata = read_line[WIDTH-1:0];

    end
  endgenerate

endmodule
