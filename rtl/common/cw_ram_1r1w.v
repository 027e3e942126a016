// Two-port RAM wrapper, one read port and one write port, read data one
// cycle after the read. A read of the address written in the same cycle
// returns the old word; callers forward the new one where they need it.
// Arrays over 4,096 bits are tiled from the PDK's register-file macros, in
// the shape of least area. Narrow words are packed several to a macro row
// and written under its bit mask, and the read picks the tile and the word
// by select registers loaded with the read.
module cw_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              ram_read,
    input  wire [ADDR_W-1:0] ram_raddr,
    output wire [ WIDTH-1:0] ram_rdata,
    input  wire              ram_write,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata
);

  localparam REGISTER_BITS = 4096;
  // Some callers size DEPTH; the product widens it to an integer.
  localparam integer WORDS = DEPTH * 1;

  // macro shapes
  // 0: fakeregfile_128x64, 1: fakeregfile_64x64, 2: fakeregfile_32x46
  localparam SHAPES = 3;

  function integer shape_depth(input integer shape);
    case (shape)
      0: shape_depth = 128;
      1: shape_depth = 64;
      default: shape_depth = 32;
    endcase
  endfunction

  function integer shape_width(input integer shape);
    case (shape)
      0: shape_width = 64;
      1: shape_width = 64;
      default: shape_width = 46;
    endcase
  endfunction

  // outline area from the LEF, in 0.01 um2
  function integer shape_area(input integer shape);
    case (shape)
      0: shape_area = 28090;
      1: shape_area = 23408;
      default: shape_area = 10214;
    endcase
  endfunction

  // words per row, a power of two so that the address splits by bits
  function integer shape_pack(input integer shape);
    integer count;
    begin
      shape_pack = 1;
      for (count = 2; count <= 64; count = count * 2) begin
        if (count * WIDTH <= shape_width(shape)) begin
          shape_pack = count;
        end
      end
    end
  endfunction

  function integer shape_slices(input integer shape);
    shape_slices = (shape_pack(shape) * WIDTH + shape_width(shape) - 1) / shape_width(shape);
  endfunction

  function integer shape_tiles(input integer shape);
    integer rows;
    begin
      rows = (WORDS + shape_pack(shape) - 1) / shape_pack(shape);
      shape_tiles = (rows + shape_depth(shape) - 1) / shape_depth(shape);
    end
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
  localparam PACK = shape_pack(SHAPE);
  localparam PACK_W = $clog2(PACK);
  localparam SLICES = shape_slices(SHAPE);
  localparam TILES = shape_tiles(SHAPE);
  localparam LINE_W = SLICES * MACRO_WIDTH;
  localparam SPLIT_W = ADDR_W + MACRO_ADDR_W + 1;
  localparam [SPLIT_W-1:0] WORD_MASK = ~({SPLIT_W{1'b1}} << PACK_W);

  generate
    if (WIDTH * DEPTH <= REGISTER_BITS) begin : g_registers

      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata;

      always @(posedge clk) begin
        if (ram_read) begin
          rdata <= ram_mem[ram_raddr];
        end
      end

      always @(posedge clk) begin
        if (ram_write) begin
          ram_mem[ram_waddr] <= ram_wdata;
        end
      end

      assign ram_rdata = rdata;

    end else begin : g_macros

      // address split
      // An address is word, then macro row, then tile, from the low bits up.
      // The split is carried at a width that holds every field whatever the
      // shape, so its top bits are always zero.
      wire [SPLIT_W-1:0] read_split = {{(MACRO_ADDR_W + 1) {1'b0}}, ram_raddr};
      wire [SPLIT_W-1:0] write_split = {{(MACRO_ADDR_W + 1) {1'b0}}, ram_waddr};
      wire [SPLIT_W-1:0] read_row = read_split >> PACK_W;
      wire [SPLIT_W-1:0] write_row = write_split >> PACK_W;
      wire [SPLIT_W-1:0] read_tile = read_row >> MACRO_ADDR_W;
      wire [SPLIT_W-1:0] write_tile = write_row >> MACRO_ADDR_W;
      wire [SPLIT_W-1:0] write_word = write_split & WORD_MASK;

      // write row and mask
      reg [LINE_W-1:0] write_line;
      reg [LINE_W-1:0] write_mask;
      integer word;

      always @(*) begin
        write_line = {LINE_W{1'b0}};
        write_mask = {LINE_W{1'b0}};
        for (word = 0; word < PACK; word = word + 1) begin
          write_line[word*WIDTH+:WIDTH] = ram_wdata;
          if (write_word == word[SPLIT_W-1:0]) begin
            write_mask[word*WIDTH+:WIDTH] = {WIDTH{1'b1}};
          end
        end
      end

      // read selects
      reg [SPLIT_W-1:0] read_tile_q;
      reg [SPLIT_W-1:0] read_word_q;

      always @(posedge clk) begin
        if (ram_read) begin
          read_tile_q <= read_tile;
          read_word_q <= read_split & WORD_MASK;
        end
      end

      // macro array
      wire [TILES*LINE_W-1:0] tile_lines;
      genvar tile;
      genvar slice;

      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        localparam [SPLIT_W-1:0] TILE_ID = tile;
        wire read_here = ram_read && read_tile == TILE_ID;
        wire write_here = ram_write && write_tile == TILE_ID;

        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          localparam LOW = (tile * SLICES + slice) * MACRO_WIDTH;

          if (SHAPE == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(read_here),
                .raddr_in(read_row[MACRO_ADDR_W-1:0]),
                .rdata_out(tile_lines[LOW+:MACRO_WIDTH]),
                .wclk(clk),
                .wen_in(write_here),
                .waddr_in(write_row[MACRO_ADDR_W-1:0]),
                .wdata_in(write_line[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in(write_mask[slice*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (SHAPE == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(read_here),
                .raddr_in(read_row[MACRO_ADDR_W-1:0]),
                .rdata_out(tile_lines[LOW+:MACRO_WIDTH]),
                .wclk(clk),
                .wen_in(write_here),
                .waddr_in(write_row[MACRO_ADDR_W-1:0]),
                .wdata_in(write_line[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in(write_mask[slice*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(read_here),
                .raddr_in(read_row[MACRO_ADDR_W-1:0]),
                .rdata_out(tile_lines[LOW+:MACRO_WIDTH]),
                .wclk(clk),
                .wen_in(write_here),
                .waddr_in(write_row[MACRO_ADDR_W-1:0]),
                .wdata_in(write_line[slice*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in(write_mask[slice*MACRO_WIDTH+:MACRO_WIDTH])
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

      // word select
      reg [WIDTH-1:0] read_word;

      always @(*) begin
        read_word = {WIDTH{1'b0}};
        for (word = 0; word < PACK; word = word + 1) begin
          if (read_word_q == word[SPLIT_W-1:0]) begin
            read_word = read_line[word*WIDTH+:WIDTH];
          end
        end
      end

      assign ram_rdata = read_word;

    end
  endgenerate

endmodule
