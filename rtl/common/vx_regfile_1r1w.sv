module vx_regfile_1r1w #(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned WIDTH     = 64,
    parameter  bit          USE_MACRO = vx_macro_pkg::use_macro(DEPTH, WIDTH),
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  import vx_macro_pkg::*;

  // a read of the word being written returns the old word
  if (USE_MACRO) begin : g_macro
    localparam int unsigned SHAPE = best_shape(MACRO_REGFILE, DEPTH, WIDTH);
    localparam shape_t MACRO = macro_shape(MACRO_REGFILE, SHAPE);
    localparam int unsigned MACRO_DEPTH = MACRO.depth;
    localparam int unsigned MACRO_WIDTH = MACRO.width;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned ROW_SLOTS = (TILE_ROWS > 1) ? (1 << ROW_W) : 1;
    localparam int unsigned PADDED_W = TILE_COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [PADDED_W-1:0] padded_write_data;
    logic [TILE_ROWS-1:0] row_write_enable;
    logic [TILE_ROWS-1:0] row_read_enable;
    logic [PADDED_W-1:0] tile_read_data[TILE_ROWS];
    logic [WIDTH-1:0] row_read_data[ROW_SLOTS];

    assign macro_write_addr  = MACRO_ADDR_W'(write_addr);
    assign macro_read_addr   = MACRO_ADDR_W'(read_addr);
    assign padded_write_data = PADDED_W'(write_data);

    // row select, with read_data held until the next read as in the flop array
    if (TILE_ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] write_row;
      logic [ROW_W-1:0] read_row;
      logic [ROW_W-1:0] read_row_q;

      assign write_row = ROW_W'(write_addr >> MACRO_ADDR_W);
      assign read_row  = ROW_W'(read_addr >> MACRO_ADDR_W);

      always_comb begin
        row_write_enable = '0;
        row_write_enable[write_row] = write_enable;
        row_read_enable = '0;
        row_read_enable[read_row] = read_enable;
      end

      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row_q <= read_row;
        end
      end

      for (genvar r = TILE_ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
        assign row_read_data[r] = '0;
      end

      assign read_data = row_read_data[read_row_q];
    end else begin : g_single_row
      assign row_write_enable = write_enable;
      assign row_read_enable = read_enable;
      assign read_data = row_read_data[0];
    end

    // macro array
    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      assign row_read_data[r] = tile_read_data[r][WIDTH-1:0];

      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] macro_write_data;
        logic [MACRO_WIDTH-1:0] macro_read_data;

        assign macro_write_data = padded_write_data[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_read_data;

        case (SHAPE)
          0: begin : g_32x46
            fakeregfile_32x46 macro (
                .wclk(clk),
                .wen_in(row_write_enable[r]),
                .waddr_in(macro_write_addr),
                .wdata_in(macro_write_data),
                .wmask_in({MACRO_WIDTH{1'b1}}),
                .rclk(clk),
                .ren_in(row_read_enable[r]),
                .raddr_in(macro_read_addr),
                .rdata_out(macro_read_data)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 macro (
                .wclk(clk),
                .wen_in(row_write_enable[r]),
                .waddr_in(macro_write_addr),
                .wdata_in(macro_write_data),
                .wmask_in({MACRO_WIDTH{1'b1}}),
                .rclk(clk),
                .ren_in(row_read_enable[r]),
                .raddr_in(macro_read_addr),
                .rdata_out(macro_read_data)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 macro (
                .wclk(clk),
                .wen_in(row_write_enable[r]),
                .waddr_in(macro_write_addr),
                .wdata_in(macro_write_data),
                .wmask_in({MACRO_WIDTH{1'b1}}),
                .rclk(clk),
                .ren_in(row_read_enable[r]),
                .raddr_in(macro_read_addr),
                .rdata_out(macro_read_data)
            );
          end
        endcase
      end
    end

  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_addr];
      end
    end
  end

`ifndef SYNTHESIS
  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    // The wrapper has no reset, so the checks start at the second clock edge.
    // At the first, the enables of a random start state are not yet reset.
    write_address_in_range :
    assert property (@(posedge clk) 1'b1 |=> !write_enable || write_addr < ADDR_W'(DEPTH))
    else $error("vx_regfile_1r1w: write address %0d beyond depth %0d", write_addr, DEPTH);

    read_address_in_range :
    assert property (@(posedge clk) 1'b1 |=> !read_enable || read_addr < ADDR_W'(DEPTH))
    else $error("vx_regfile_1r1w: read address %0d beyond depth %0d", read_addr, DEPTH);
  end
`endif

endmodule
