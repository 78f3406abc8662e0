module vx_array_region_check (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       valid,
    input vx_pkg::region_t                            region,
    input logic               [                 15:0] lines,
    input logic               [                  1:0] buffer,
    input logic                                       row_only,
    input vx_pkg::code_e                              row_code,
    input vx_pkg::short_t                             row_short,
    input vx_pkg::code_e                              col_code,
    input vx_pkg::short_t                             col_short,
    input logic                                       depth_en,
    input vx_pkg::code_e                              depth_code,
    input vx_pkg::short_t                             depth_short,
    input logic               [vx_pkg::NUM_BANKS-1:0] bank_enable,
    input vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] bank_addr
);

`ifndef SYNTHESIS
  import vx_pkg::*;

  typedef struct packed {
    code_e  row_code;
    short_t row_short;
    code_e  col_code;
    short_t col_short;
    logic   depth_en;
    code_e  depth_code;
    short_t depth_short;
  } shape_t;

  typedef enum logic [1:0] {
    KIND_ROW,
    KIND_COLUMN,
    KIND_DEPTH
  } kind_e;

  // block shape
  int unsigned row_words;
  int unsigned block_rows;
  int unsigned block_columns;
  int unsigned block_planes;
  int unsigned flat_rows;
  shape_t      shape;
  kind_e       kind;

  assign row_words = line_words(row_code, row_short);
  assign block_rows = line_n(col_code, col_short);
  assign block_columns = line_n(row_code, row_short);
  assign block_planes = depth_en ? line_n(depth_code, depth_short) : 1;
  assign flat_rows = block_planes * block_rows;
  assign shape = '{
          row_code: row_code,
          row_short: row_short,
          col_code: col_code,
          col_short: col_short,
          depth_en: depth_en,
          depth_code: depth_en ? depth_code : CODE_N64,
          depth_short: depth_en ? depth_short : '0
      };
  assign kind = region.depth ? KIND_DEPTH : region.column ? KIND_COLUMN : KIND_ROW;

  // flat row of a bank word, or no row when the word lies past the block
  function automatic logic word_inside(int unsigned bank, bank_addr_t addr, int unsigned words,
                                       int unsigned rows, int unsigned all_rows, code_e code,
                                       short_t shortening);
    int unsigned block;
    int unsigned word;
    int unsigned flat_row;
    block = 32'(addr) / words;
    word  = 32'(addr) % words;
    for (int unsigned x = 0; x < NUM_BANKS; x++) begin
      flat_row = NUM_BANKS * block + x;
      if (32'(flat_word_bank(
              flat_row, word, plane_rotation(plane_t'(flat_row / rows), code, shortening)
          )) == bank) begin
        return flat_row < all_rows;
      end
    end
    return 1'b0;
  endfunction

  // expected map of the region, from the position of every engine lane
  logic region_in_range;
  logic map_mismatch;
  logic bank_collision;
  logic [NUM_BANKS-1:0] bank_claimed;
  logic [NUM_BANKS-1:0][FLAT_ROW_W+4:0] bank_key;

  always_comb begin
    int unsigned plane;
    int unsigned row;
    int unsigned column;
    int unsigned flat_row;
    int unsigned bank;
    logic [FLAT_ROW_W+4:0] key;
    logic [3:0] rotation;

    case (kind)
      KIND_DEPTH:
      region_in_range = depth_en && 32'(region.plane) < block_planes / LANES
          && 32'(region.group) < block_rows / 2 && 32'(region.step) < row_words;
      KIND_COLUMN:
      region_in_range = 32'(region.plane) < block_planes && 32'(region.group) < (row_words + 1) / 2
          && 32'(region.step) < block_rows / LANES;
      default:
      region_in_range = 32'(region.plane) < block_planes
          && 32'(region.group) < (block_rows / LANES + 1) / 2 && 32'(region.step) < row_words;
    endcase
    region_in_range &= !(region.depth && region.column);
    map_mismatch = 1'b0;
    bank_collision = 1'b0;
    bank_claimed = '0;
    bank_key = '0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      for (int unsigned i = 0; i < LANES; i++) begin
        case (kind)
          KIND_DEPTH: begin
            plane  = LANES * region.plane + i;
            row    = 2 * region.group + e / LANES;
            column = LANES * region.step + e % LANES;
          end
          KIND_COLUMN: begin
            plane  = 32'(region.plane);
            row    = LANES * region.step + i;
            column = NUM_ENGINES * region.group + e;
          end
          default: begin
            plane  = 32'(region.plane);
            row    = NUM_ENGINES * region.group + e;
            column = LANES * region.step + i;
          end
        endcase
        if (plane < block_planes && row < block_rows && column < block_columns
            && (kind != KIND_ROW || lines[e])) begin
          flat_row = plane * block_rows + row;
          rotation = plane_rotation(plane_t'(plane), col_code, col_short);
          bank = 32'(flat_word_bank(flat_row, column / LANES, rotation));
          key = {FLAT_ROW_W'(flat_row), 5'(column / LANES)};
          if (bank_addr[bank] != word_addr(flat_row, column / LANES, row_code, row_short)) begin
            map_mismatch = 1'b1;
          end
          if (bank_claimed[bank] && bank_key[bank] != key) begin
            bank_collision = 1'b1;
          end
          bank_claimed[bank] = 1'b1;
          bank_key[bank] = key;
        end
      end
    end
  end

  // words that the requested banks reach
  logic outside;

  always_comb begin
    outside = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (bank_enable[b] && !word_inside(
              b, bank_addr[b], row_words, block_rows, flat_rows, col_code, col_short
          )) begin
        outside = 1'b1;
      end
    end
  end

  // Bank words reached since the first region of the half-iteration, which
  // the map proofs tie one to one to the positions of the block. Row and
  // column half-iterations run plane by plane and group by group, and a
  // half-iteration of a row map starts at its first listed group, which can
  // be past group 0. Depth half-iterations run group by group and step by
  // step, with the planes of one step in a row. So a region that starts a
  // slot and does not come after the last one, or that changes the buffer,
  // the kind or the shape, starts a new half-iteration.
  logic [NUM_BANKS-1:0][BANK_DEPTH-1:0] touched_q;
  logic [MAX_N-1:0] rows_named_q;
  logic open_q;
  kind_e kind_q;
  logic partial_q;
  logic [1:0] buffer_q;
  logic [10:0] order_q;
  shape_t shape_q;
  int unsigned row_words_q;
  int unsigned touched_count_q;
  int unsigned block_words_q;
  logic [10:0] order;
  logic slot_start;
  logic restart;
  logic duplicate;
  logic previous_complete;

  assign order = region.depth ? 11'({region.group, region.step}) : {region.plane, region.group};
  assign slot_start = region.depth ? region.plane == '0 : region.step == '0;
  assign restart = valid && slot_start && (order == '0 || order <= order_q || buffer != buffer_q
      || kind != kind_q || shape != shape_q);

  always_comb begin
    duplicate = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (bank_enable[b] && touched_q[b][bank_addr[b]]) begin
        duplicate = 1'b1;
      end
    end
  end

  // a row map leaves out rows and whole groups, and every row that a region
  // named must be complete
  assign previous_complete = touched_count_q == (partial_q ? $countones(
      rows_named_q
  ) * row_words_q : block_words_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q <= '0;
      rows_named_q <= '0;
      open_q <= 1'b0;
      kind_q <= KIND_ROW;
      partial_q <= 1'b0;
      buffer_q <= '0;
      order_q <= '0;
      shape_q <= '0;
      row_words_q <= 0;
      touched_count_q <= 0;
      block_words_q <= 0;
    end else if (valid) begin
      logic [NUM_BANKS-1:0][BANK_DEPTH-1:0] touched;
      logic [MAX_N-1:0] rows_named;
      int unsigned count;
      int unsigned row;
      touched = restart ? '0 : touched_q;
      rows_named = restart ? '0 : rows_named_q;
      count = restart ? 0 : touched_count_q;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (bank_enable[b]) begin
          touched[b][bank_addr[b]] = 1'b1;
          count++;
        end
      end
      if (kind == KIND_ROW) begin
        for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
          row = NUM_ENGINES * region.group + e;
          if (row < block_rows && lines[e]) begin
            rows_named[row] = 1'b1;
          end
        end
      end
      touched_q <= touched;
      rows_named_q <= rows_named;
      buffer_q <= buffer;
      order_q <= order;
      touched_count_q <= count;
      if (restart) begin
        open_q <= 1'b1;
        kind_q <= kind;
        shape_q <= shape;
        block_words_q <= flat_rows * row_words;
        row_words_q <= row_words;
        partial_q <= row_only;
      end
    end
  end

  a_region_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> region_in_range)
  else $error("vx_array_region_check: region %p outside the block", region);

  a_region_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && !depth_en |-> region.plane == '0 && !region.depth);

  a_row_only_flat :
  assert property (@(posedge clk) disable iff (!rst_n) valid && row_only |-> !depth_en);

  // column and depth regions take every line of the block, whatever their lines
  logic [NUM_ENGINES-1:0] block_engines;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      block_engines[e] = NUM_ENGINES * 32'(region.group) + e < block_columns;
    end
  end

  a_column_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && region.column |-> (block_engines & ~lines) == '0)
  else $error("vx_array_region_check: column region %p with lines %b left out", region, lines);

  a_depth_lines :
  assert property (@(posedge clk) disable iff (!rst_n) valid && region.depth |-> &lines)
  else $error("vx_array_region_check: depth region %p with lines %b left out", region, lines);

  a_region_map :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !map_mismatch)
  else $error("vx_array_region_check: region %p addresses a word off the map", region);

  a_region_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !bank_collision);

  a_region_banks_requested :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> bank_enable == bank_claimed)
  else $error("vx_array_region_check: banks %b requested, %b expected", bank_enable, bank_claimed);

  a_region_inside_block :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !outside)
  else $error("vx_array_region_check: region %p requests a word outside the block", region);

  a_position_once :
  assert property (@(posedge clk) disable iff (!rst_n) valid && open_q && !restart |-> !duplicate)
  else $error("vx_array_region_check: region %p reaches a word twice", region);

  a_half_iteration_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && open_q && !restart |-> kind == kind_q && shape == shape_q);

  a_half_iteration_complete :
  assert property (@(posedge clk) disable iff (!rst_n) restart && open_q |-> previous_complete)
  else
    $error(
        "vx_array_region_check: %0d words reached in the last half-iteration, row map %0d, %0d rows named",
        touched_count_q,
        partial_q,
        $countones(
            rows_named_q
        )
    );
`endif

endmodule
