module vx_array_count_formal #(
    parameter int unsigned N_R = 64,
    parameter int unsigned N_C = 64,
    parameter int unsigned ROW_SHORT = 0,
    parameter int unsigned COL_SHORT = 0
) (
    input logic clk
);

  import vx_pkg::*;

  localparam code_e ROW_CODE = N_R == 64 ? CODE_N64 : N_R == 128 ? CODE_N128 : CODE_N256;
  localparam code_e COL_CODE = N_C == 64 ? CODE_N64 : N_C == 128 ? CODE_N128 : CODE_N256;
  localparam int unsigned COLUMNS = N_R - SHORT_UNIT * ROW_SHORT;
  localparam int unsigned ROWS = N_C - SHORT_UNIT * COL_SHORT;
  localparam int unsigned WORDS = COLUMNS / LANES;
  localparam int unsigned ROW_GROUPS = (ROWS + NUM_ENGINES - 1) / NUM_ENGINES;
  localparam int unsigned COLUMN_GROUPS = (COLUMNS + NUM_ENGINES - 1) / NUM_ENGINES;

  typedef enum logic [1:0] {
    ROW_HALF,
    COLUMN_HALF,
    DONE
  } phase_e;

  // regions in schedule order, rows first and then columns
  phase_e phase = ROW_HALF;
  logic [3:0] group = '0;
  logic [4:0] step = '0;
  logic last_step;
  logic last_group;
  logic half_end;
  region_t region;
  logic [NUM_BANKS-1:0] bank_enable;
  bank_addr_t [NUM_BANKS-1:0] bank_addr;

  assign region = '{column: phase == COLUMN_HALF, group: group, step: step};
  assign last_step = phase == COLUMN_HALF ? 32'(step) == ROWS / 8 - 1 : 32'(step) == WORDS - 1;
  assign last_group = phase == COLUMN_HALF ?
      32'(group) == COLUMN_GROUPS - 1 : 32'(group) == ROW_GROUPS - 1;
  assign half_end = phase != DONE && last_step && last_group;

  always_ff @(posedge clk) begin
    if (phase != DONE) begin
      step <= last_step ? '0 : step + 1'b1;
      if (last_step) begin
        group <= last_group ? '0 : group + 1'b1;
      end
      if (half_end) begin
        phase <= phase == ROW_HALF ? COLUMN_HALF : DONE;
      end
    end
  end

  logic [4:0] row_half_group;
  logic [4:0] column_half_group;

  vx_array_half_group row_half (
      .code(COL_CODE),
      .shortening(short_t'(COL_SHORT)),
      .group(row_half_group)
  );

  vx_array_half_group column_half (
      .code(ROW_CODE),
      .shortening(short_t'(ROW_SHORT)),
      .group(column_half_group)
  );

  vx_array_region_map map (
      .region(region),
      .row_code(ROW_CODE),
      .row_short(short_t'(ROW_SHORT)),
      .row_half_group(row_half_group),
      .column_half_group(column_half_group),
      .bank_enable(bank_enable),
      .bank_addr(bank_addr)
  );

  // one counter per (row, word), cleared after each half-iteration
  logic [ROWS-1:0][WORDS-1:0][1:0] count = '0;
  logic [ROWS-1:0][WORDS-1:0][1:0] count_next;
  logic [ROWS-1:0][WORDS-1:0] reached;
  logic [ROWS-1:0][WORDS-1:0] single;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar j = 0; j < WORDS; j++) begin : g_word
      localparam int unsigned BANK = word_bank(r, j);
      localparam bank_addr_t ADDRESS = word_addr(r, j, ROW_CODE, short_t'(ROW_SHORT));

      assign reached[r][j] = phase != DONE && bank_enable[BANK] && bank_addr[BANK] == ADDRESS;
      assign single[r][j] = count_next[r][j] == 2'd1;
      assign count_next[r][j] = count[r][j] + {1'b0, reached[r][j] && count[r][j] != 2'd3};
    end
  end

  always_ff @(posedge clk) begin
    count <= half_end ? '0 : count_next;
  end

  always_comb begin
    if (half_end) begin
      assert (&single);
    end
  end

  // every requested bank holds a word of the block, found back from its address
  logic [NUM_BANKS-1:0] bank_inside;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    int unsigned word;
    int unsigned row;

    assign word = 32'(bank_addr[b]) % WORDS;
    assign row = NUM_BANKS * (32'(bank_addr[b]) / WORDS) + (b + NUM_BANKS - 8 * (word % 2)) % NUM_BANKS;
    assign bank_inside[b] = row < ROWS;
  end

  always_comb begin
    if (phase != DONE) begin
      assert ((bank_enable & ~bank_inside) == '0);
    end
  end

  // both half-iterations end inside the depth of the proof
  localparam int unsigned SCHEDULE = ROW_GROUPS * WORDS + COLUMN_GROUPS * ROWS / LANES;
  logic [11:0] cycle = '0;

  always_ff @(posedge clk) begin
    if (cycle != '1) cycle <= cycle + 1'b1;
  end

  always_comb begin
    if (32'(cycle) >= SCHEDULE) begin
      assert (phase == DONE);
    end
  end

endmodule
