module vx_ram_sp #(
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned WIDTH  = 48,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  import vx_macro_pkg::*;

  localparam bit USE_MACRO = use_macro(DEPTH, WIDTH);

  if (USE_MACRO) begin : g_macro
    localparam int unsigned SHAPE = best_shape(MACRO_RAM, DEPTH, WIDTH);
    localparam shape_t MACRO = macro_shape(MACRO_RAM, SHAPE);
    localparam int unsigned MACRO_DEPTH = MACRO.depth;
    localparam int unsigned MACRO_WIDTH = MACRO.width;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned ROW_SLOTS = (TILE_ROWS > 1) ? (1 << ROW_W) : 1;
    localparam int unsigned PADDED_W = TILE_COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [PADDED_W-1:0] padded_wdata;
    logic [TILE_ROWS-1:0] row_enable;
    logic [PADDED_W-1:0] tile_rdata[TILE_ROWS];
    logic [WIDTH-1:0] row_rdata[ROW_SLOTS];

    assign macro_addr   = MACRO_ADDR_W'(addr);
    assign padded_wdata = PADDED_W'(wdata);

    // row select, with rdata held until the next read as in the flop array
    if (TILE_ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] row;
      logic [ROW_W-1:0] read_row_q;

      assign row = ROW_W'(addr >> MACRO_ADDR_W);

      always_comb begin
        row_enable = '0;
        row_enable[row] = enable;
      end

      always_ff @(posedge clk) begin
        if (enable && !write) begin
          read_row_q <= row;
        end
      end

      for (genvar r = TILE_ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
        assign row_rdata[r] = '0;
      end

      assign rdata = row_rdata[read_row_q];
    end else begin : g_single_row
      assign row_enable = enable;
      assign rdata = row_rdata[0];
    end

    // macro array
    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      assign row_rdata[r] = tile_rdata[r][WIDTH-1:0];

      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        case (SHAPE)
          0: begin : g_512x8
            fakeram_512x8 macro (
                .clk(clk),
                .ce_in(row_enable[r]),
                .we_in(write),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
          1: begin : g_256x64
            fakeram_256x64 macro (
                .clk(clk),
                .ce_in(row_enable[r]),
                .we_in(write),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
          2: begin : g_256x128
            fakeram_256x128 macro (
                .clk(clk),
                .ce_in(row_enable[r]),
                .we_in(write),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
          3: begin : g_64x22
            fakeram_64x22 macro (
                .clk(clk),
                .ce_in(row_enable[r]),
                .we_in(write),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
          4: begin : g_32x46
            fakeram_32x46 macro (
                .clk(clk),
                .ce_in(row_enable[r]),
                .we_in(write),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
          5: begin : g_7_256x32
            fakeram7_256x32 macro (
                .clk(clk),
                .ce_in(row_enable[r]),
                .we_in(write),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
          6: begin : g_7_256x256
            fakeram7_256x256 macro (
                .clk(clk),
                .ce_in(row_enable[r]),
                .we_in(write),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
          default:
          begin : g_7_2048x39
            fakeram7_2048x39 macro (
                .clk(clk),
                .ce_in(row_enable[r]),
                .we_in(write),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
        endcase
      end
    end

  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory[addr] <= wdata;
        end else begin
          rdata <= memory[addr];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // one row of macros is enabled with the wrapper and none without it
  if (USE_MACRO) begin : g_enable_check
    a_macro_enable_with_wrapper :
    assert property (@(posedge clk) |g_macro.row_enable |-> enable)
    else $error("vx_ram_sp: macro enables %b without the wrapper enable", g_macro.row_enable);

    a_one_macro_row :
    assert property (@(posedge clk) enable |-> $onehot(g_macro.row_enable))
    else $error("vx_ram_sp: macro enables %b with the wrapper enable", g_macro.row_enable);
  end

  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    address_in_range :
    assert property (@(posedge clk) enable |-> addr < ADDR_W'(DEPTH))
    else $error("vx_ram_sp: address %0d beyond depth %0d", addr, DEPTH);
  end
`endif

endmodule
