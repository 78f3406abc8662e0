module vx_array_region_check (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       valid,
    input vx_pkg::region_t                            region,
    input vx_pkg::code_e                              row_code,
    input vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] bank_addr
);

`ifndef SYNTHESIS
  import vx_pkg::*;

  localparam int unsigned MAX_WORDS = MAX_N / LANES;

  typedef struct packed {
    pos_t row;
    logic [4:0] word;
  } word_key_t;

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

    region_in_range = region.column ? 32'(region.group) < code_n(row_code) / (2 * LANES) :
        32'(region.step) < code_n(row_code) / LANES;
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
        bank = 32'(word_bank(row, column / LANES));
        key  = '{row: pos_t'(row), word: 5'(column / LANES)};
        if (bank_addr[bank] != word_addr(row, column / LANES, row_code, '0)) begin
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

  // words that the bank addresses reach
  word_key_t [NUM_BANKS-1:0] reached;

  always_comb begin
    int unsigned words_per_row;
    int unsigned word;
    int unsigned row_block;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      words_per_row = code_n(row_code) / LANES;
      word = 32'(bank_addr[b]) % words_per_row;
      reached[b].word = 5'(word);
      row_block = 32'(bank_addr[b]) / words_per_row;
      reached[b].row = pos_t'(NUM_BANKS * row_block + (b + NUM_BANKS - 8 * (word % 2)) % NUM_BANKS);
    end
  end

  // positions reached since the first region of the half-iteration
  logic [MAX_N-1:0][MAX_WORDS-1:0] touched_q;
  logic open_q;
  logic column_q;
  code_e code_q;
  int unsigned touched_count_q;
  int unsigned row_limit_q;
  logic restart;
  logic duplicate;
  logic previous_complete;

  assign restart = valid && region.group == '0 && region.step == '0;

  always_comb begin
    duplicate = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (touched_q[reached[b].row][reached[b].word]) begin
        duplicate = 1'b1;
      end
    end
  end

  assign previous_complete = (row_limit_q == 64 || row_limit_q == 128 || row_limit_q == 256) &&
      touched_count_q == row_limit_q * (code_n(
      code_q
  ) / LANES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q <= '0;
      open_q <= 1'b0;
      column_q <= 1'b0;
      code_q <= CODE_N64;
      touched_count_q <= 0;
      row_limit_q <= 0;
    end else if (valid) begin
      logic [MAX_N-1:0][MAX_WORDS-1:0] touched;
      int unsigned count;
      int unsigned limit;
      touched = restart ? '0 : touched_q;
      count   = restart ? 0 : touched_count_q;
      limit   = restart ? 0 : row_limit_q;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        touched[reached[b].row][reached[b].word] = 1'b1;
        if (32'(reached[b].row) + 1 > limit) begin
          limit = 32'(reached[b].row) + 1;
        end
      end
      touched_q <= touched;
      touched_count_q <= count + NUM_BANKS;
      row_limit_q <= limit;
      if (restart) begin
        open_q   <= 1'b1;
        column_q <= region.column;
        code_q   <= row_code;
      end
    end
  end

  a_region_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> region_in_range);

  a_region_map :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !map_mismatch);

  a_region_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> !bank_collision && bank_claimed == '1);

  a_position_once :
  assert property (@(posedge clk) disable iff (!rst_n) valid && open_q && !restart |-> !duplicate);

  a_half_iteration_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && open_q && !restart |-> region.column == column_q && row_code == code_q);

  a_half_iteration_complete :
  assert property (@(posedge clk) disable iff (!rst_n) restart && open_q |-> previous_complete);
`endif

endmodule
