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
    input logic               [vx_pkg::NUM_BANKS-1:0] bank_enable,
    input vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] bank_addr
);

`ifndef SYNTHESIS
  import vx_pkg::*;

  localparam int unsigned MAX_WORDS = MAX_N / LANES;

  typedef struct packed {
    pos_t row;
    logic [4:0] word;
  } word_key_t;

  // block shape
  int unsigned row_words;
  int unsigned block_rows;
  int unsigned block_columns;

  assign row_words = line_words(row_code, row_short);
  assign block_rows = line_n(col_code, col_short);
  assign block_columns = line_n(row_code, row_short);

  // expected map of the region, from the position of every engine lane
  logic region_in_range;
  logic map_mismatch;
  logic bank_collision;
  logic [NUM_BANKS-1:0] bank_claimed;
  word_key_t [NUM_BANKS-1:0] bank_key;

  always_comb begin
    int unsigned row;
    int unsigned column;
    int unsigned bank;
    word_key_t   key;

    bank = 0;
    key = '0;
    region_in_range = region.column ?
        32'(region.group) < (row_words + 1) / 2 && 32'(region.step) < block_rows / LANES :
        32'(region.group) < (block_rows / LANES + 1) / 2 && 32'(region.step) < row_words;
    map_mismatch = 1'b0;
    bank_collision = 1'b0;
    bank_claimed = '0;
    bank_key = '0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      for (int unsigned i = 0; i < LANES; i++) begin
        if (region.column) begin
          row = LANES * region.step + i;
          column = NUM_ENGINES * region.group + e;
        end else begin
          row = NUM_ENGINES * region.group + e;
          column = LANES * region.step + i;
        end
        if (row < block_rows && column < block_columns && (region.column || lines[e])) begin
          bank = 32'(word_bank(row, column / LANES));
          key  = '{row: pos_t'(row), word: 5'(column / LANES)};
          if (bank_addr[bank] != word_addr(row, column / LANES, row_code, row_short)) begin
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
  word_key_t [NUM_BANKS-1:0] reached;
  logic outside;

  always_comb begin
    int unsigned word;
    int unsigned row;
    outside = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      word = 32'(bank_addr[b]) % row_words;
      row = NUM_BANKS * (32'(bank_addr[b]) / row_words) + (b + NUM_BANKS - 8 * (word % 2)) % NUM_BANKS;
      reached[b].word = 5'(word);
      reached[b].row = pos_t'(row);
      if (bank_enable[b] && row >= block_rows) begin
        outside = 1'b1;
      end
    end
  end

  // positions reached since the first region of the half-iteration
  // A half-iteration of a row map starts at its first listed group, which
  // can be past group 0, and visits its groups in increasing order. So a
  // region of step 0 whose group is not past the last one, or that changes
  // the buffer or the shape, starts a new half-iteration too.
  logic [MAX_N-1:0][MAX_WORDS-1:0] touched_q;
  logic [MAX_N-1:0] rows_named_q;
  logic open_q;
  logic column_q;
  logic partial_q;
  logic [1:0] buffer_q;
  logic [4:0] group_q;
  int unsigned row_words_q;
  code_e code_q;
  short_t short_q;
  int unsigned touched_count_q;
  int unsigned block_words_q;
  logic restart;
  logic duplicate;
  logic previous_complete;

  assign restart = valid && region.step == '0 && (region.group == '0 || region.group <= group_q
      || buffer != buffer_q || region.column != column_q || row_code != code_q
      || row_short != short_q);

  always_comb begin
    duplicate = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (bank_enable[b] && touched_q[reached[b].row][reached[b].word]) begin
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
      column_q <= 1'b0;
      partial_q <= 1'b0;
      buffer_q <= '0;
      group_q <= '0;
      row_words_q <= 0;
      code_q <= CODE_N64;
      short_q <= '0;
      touched_count_q <= 0;
      block_words_q <= 0;
    end else if (valid) begin
      logic [MAX_N-1:0][MAX_WORDS-1:0] touched;
      logic [MAX_N-1:0] rows_named;
      int unsigned count;
      int unsigned row;
      touched = restart ? '0 : touched_q;
      rows_named = restart ? '0 : rows_named_q;
      count = restart ? 0 : touched_count_q;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (bank_enable[b]) begin
          touched[reached[b].row][reached[b].word] = 1'b1;
          count++;
        end
      end
      if (!region.column) begin
        for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
          row = NUM_ENGINES * region.group + e;
          if (row < block_rows) begin
            if (lines[e]) begin
              rows_named[row] = 1'b1;
            end
          end
        end
      end
      touched_q <= touched;
      rows_named_q <= rows_named;
      buffer_q <= buffer;
      group_q <= region.group;
      touched_count_q <= count;
      if (restart) begin
        open_q <= 1'b1;
        column_q <= region.column;
        code_q <= row_code;
        short_q <= row_short;
        block_words_q <= block_rows * row_words;
        row_words_q <= row_words;
        partial_q <= row_only;
      end
    end
  end

  a_region_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> region_in_range);

  // a column region takes every column of the block, whatever its lines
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

  a_region_map :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !map_mismatch);

  a_region_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !bank_collision);

  a_region_banks_requested :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> bank_enable == bank_claimed)
  else $error("vx_array_region_check: banks %b requested, %b expected", bank_enable, bank_claimed);

  a_region_inside_block :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !outside)
  else $error("vx_array_region_check: region %p requests a word outside the block", region);

  a_position_once :
  assert property (@(posedge clk) disable iff (!rst_n) valid && open_q && !restart |-> !duplicate);

  a_half_iteration_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && open_q && !restart |-> region.column == column_q && row_code == code_q
      && row_short == short_q);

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
