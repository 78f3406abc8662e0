module vx_array_count_formal #(
    parameter int unsigned N_R = 64,
    parameter int unsigned N_C = 64
) (
    input logic clk
);

  import vx_pkg::*;

  localparam code_e ROW_CODE = N_R == 64 ? CODE_N64 : N_R == 128 ? CODE_N128 : CODE_N256;
  localparam int unsigned WORDS = N_R / LANES;

  typedef enum logic [1:0] {
    ROWS,
    COLUMNS,
    DONE
  } phase_e;

  // regions in schedule order, rows first and then columns
  phase_e phase = ROWS;
  logic [3:0] group = '0;
  logic [4:0] step = '0;
  logic last_step;
  logic last_group;
  logic half_end;
  region_t region;
  bank_addr_t [NUM_BANKS-1:0] bank_addr;

  assign region = '{column: phase == COLUMNS, group: group, step: step};
  assign last_step = phase == COLUMNS ? 32'(step) == N_C / 8 - 1 : 32'(step) == WORDS - 1;
  assign last_group = phase == COLUMNS ? 32'(group) == N_R / 16 - 1 : 32'(group) == N_C / 16 - 1;
  assign half_end = phase != DONE && last_step && last_group;

  always_ff @(posedge clk) begin
    if (phase != DONE) begin
      step <= last_step ? '0 : step + 1'b1;
      if (last_step) begin
        group <= last_group ? '0 : group + 1'b1;
      end
      if (half_end) begin
        phase <= phase == ROWS ? COLUMNS : DONE;
      end
    end
  end

  vx_array_region_map map (
      .region(region),
      .row_code(ROW_CODE),
      .bank_addr(bank_addr)
  );

  // one counter per (row, word), cleared after each half-iteration
  logic [N_C-1:0][WORDS-1:0][1:0] count = '0;
  logic [N_C-1:0][WORDS-1:0][1:0] count_next;
  logic [N_C-1:0][WORDS-1:0] reached;
  logic [N_C-1:0][WORDS-1:0] single;

  for (genvar r = 0; r < N_C; r++) begin : g_row
    for (genvar j = 0; j < WORDS; j++) begin : g_word
      localparam int unsigned BANK = word_bank(r, j);
      localparam bank_addr_t ADDRESS = word_addr(r, j, ROW_CODE, '0);

      assign reached[r][j] = phase != DONE && bank_addr[BANK] == ADDRESS;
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

  // both half-iterations end inside the depth of the proof
  localparam int unsigned SCHEDULE = 2 * N_C * N_R / (NUM_BANKS * LANES);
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
