module vx_array_count_formal #(
    parameter int unsigned N_R = 64,
    parameter int unsigned N_C = 64,
    parameter int unsigned ROW_SHORT = 0,
    parameter int unsigned COL_SHORT = 0,
    // parent length of the depth code, 0 for a 2D block
    parameter int unsigned N_D = 0,
    parameter int unsigned DEPTH_SHORT = 0
) (
    input logic clk
);

  import vx_pkg::*;

  localparam code_e ROW_CODE = N_R == 64 ? CODE_N64 : N_R == 128 ? CODE_N128 : CODE_N256;
  localparam code_e COL_CODE = N_C == 64 ? CODE_N64 : N_C == 128 ? CODE_N128 : CODE_N256;
  localparam code_e DEPTH_CODE = N_D == 128 ? CODE_N128 : N_D == 256 ? CODE_N256 : CODE_N64;
  localparam bit DEPTH = N_D != 0;
  localparam int unsigned COLUMNS = N_R - SHORT_UNIT * ROW_SHORT;
  localparam int unsigned ROWS = N_C - SHORT_UNIT * COL_SHORT;
  localparam int unsigned PLANES = DEPTH ? N_D - SHORT_UNIT * DEPTH_SHORT : 1;
  localparam int unsigned WORDS = COLUMNS / LANES;
  localparam int unsigned FLAT_ROWS = PLANES * ROWS;
  localparam int unsigned ROW_GROUPS = (ROWS + NUM_ENGINES - 1) / NUM_ENGINES;
  localparam int unsigned COLUMN_GROUPS = (COLUMNS + NUM_ENGINES - 1) / NUM_ENGINES;
  localparam int unsigned DEPTH_GROUPS = ROWS / 2;
  localparam int unsigned PLANE_GROUPS = PLANES / LANES;

  typedef enum logic [1:0] {
    ROW_HALF,
    COLUMN_HALF,
    DEPTH_HALF,
    DONE
  } phase_e;

  // Regions in schedule order: rows and columns plane by plane, group by
  // group and step by step, then depth lines group by group, step by step
  // and plane by plane.
  phase_e phase = ROW_HALF;
  logic [6:0] outer = '0;
  logic [5:0] middle = '0;
  logic [5:0] inner = '0;
  int unsigned outer_count;
  int unsigned middle_count;
  int unsigned inner_count;
  logic last_inner;
  logic last_middle;
  logic last_outer;
  logic half_end;
  region_t region;

  always_comb begin
    case (phase)
      COLUMN_HALF: begin
        outer_count = PLANES;
        middle_count = COLUMN_GROUPS;
        inner_count = ROWS / LANES;
        region = '{
            depth: 1'b0,
            column: 1'b1,
            plane: plane_t'(outer),
            group: 5'(middle),
            step: 5'(inner)
        };
      end
      DEPTH_HALF: begin
        outer_count = DEPTH_GROUPS;
        middle_count = WORDS;
        inner_count = PLANE_GROUPS;
        region = '{
            depth: 1'b1,
            column: 1'b0,
            plane: plane_t'(inner),
            group: 5'(outer),
            step: 5'(middle)
        };
      end
      default: begin
        outer_count = PLANES;
        middle_count = ROW_GROUPS;
        inner_count = WORDS;
        region = '{
            depth: 1'b0,
            column: 1'b0,
            plane: plane_t'(outer),
            group: 5'(middle),
            step: 5'(inner)
        };
      end
    endcase
  end

  assign last_inner = 32'(inner) == inner_count - 1;
  assign last_middle = 32'(middle) == middle_count - 1;
  assign last_outer = 32'(outer) == outer_count - 1;
  assign half_end = phase != DONE && last_inner && last_middle && last_outer;

  always_ff @(posedge clk) begin
    if (phase != DONE) begin
      inner <= last_inner ? '0 : inner + 1'b1;
      if (last_inner) begin
        middle <= last_middle ? '0 : middle + 1'b1;
      end
      if (last_inner && last_middle) begin
        outer <= last_outer ? '0 : outer + 1'b1;
      end
      if (half_end) begin
        phase <= phase == ROW_HALF ? COLUMN_HALF : phase == COLUMN_HALF && DEPTH ? DEPTH_HALF : DONE;
      end
    end
  end

  // depth offsets as the soft array registers them
  typedef bank_addr_t [7:0][1:0] depth_offsets_t;

  function automatic depth_offsets_t depth_offsets();
    depth_offsets_t offsets;
    for (int unsigned k = 0; k < 8; k++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        offsets[k][c] = BANK_ADDR_W'((k * ROWS / 16 + c * ((k * ROWS / 8) % 2)) * WORDS);
      end
    end
    return offsets;
  endfunction

  localparam depth_offsets_t DEPTH_OFFSET = depth_offsets();

  // per-block row bases and plane multiple, as the soft array registers them
  bank_addr_t [15:0] row_base;
  bank_addr_t [7:0] block_base;
  logic [3:0] plane_extra;

  for (genvar b = 0; b < 16; b++) begin : g_row_base
    vx_array_row_base row_base_table (
        .row_code(ROW_CODE),
        .row_short(short_t'(ROW_SHORT)),
        .row_block(7'(b)),
        .base(row_base[b])
    );
  end

  for (genvar b = 0; b < 8; b++) begin : g_block_base
    vx_array_row_base block_base_table (
        .row_code(ROW_CODE),
        .row_short(short_t'(ROW_SHORT)),
        .row_block(7'(16 * b)),
        .base(block_base[b])
    );
  end

  for (genvar m = 0; m < 4; m++) begin : g_plane_extra
    assign plane_extra[m] = 6'(ROWS / LANES) == 6'(5 + m);
  end

  logic [4:0] row_half_group;
  logic [4:0] column_half_group;
  logic [NUM_BANKS-1:0] bank_enable;
  bank_addr_t [NUM_BANKS-1:0] bank_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] rotation;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .lines('1),
      .row_words(6'(WORDS)),
      .plane_pairs(1'((ROWS / LANES) % 2)),
      .plane_extra(plane_extra),
      .row_base(row_base),
      .block_base(block_base),
      .row_half_group(row_half_group),
      .column_half_group(column_half_group),
      .depth_offset(DEPTH_OFFSET),
      .bank_enable(bank_enable),
      .bank_addr(bank_addr),
      .rotation(rotation)
  );

  // bank and address of word j of flat row R, and the bank words of the block
  function automatic logic [3:0] position_bank(int unsigned flat_row, int unsigned word);
    return flat_word_bank(flat_row, word,
                          plane_rotation(plane_t'(flat_row / ROWS), COL_CODE, short_t'(COL_SHORT)));
  endfunction

  typedef logic [NUM_BANKS-1:0][BANK_DEPTH-1:0] image_t;

  function automatic image_t block_image();
    image_t image;
    image = '0;
    for (int unsigned r = 0; r < FLAT_ROWS; r++) begin
      for (int unsigned j = 0; j < WORDS; j++) begin
        image[position_bank(r, j)][word_addr(r, j, ROW_CODE, short_t'(ROW_SHORT))] = 1'b1;
      end
    end
    return image;
  endfunction

  localparam image_t IMAGE = block_image();

  // Each bank address is decoded once, in a high and a low part, so that a
  // word ANDs two decoded lines instead of comparing all nine bits itself.
  localparam int unsigned LOW_W = 4;
  localparam int unsigned HIGH_W = BANK_ADDR_W - LOW_W;

  logic [NUM_BANKS-1:0][(1 << HIGH_W)-1:0] high_hit;
  logic [NUM_BANKS-1:0][ (1 << LOW_W)-1:0] low_hit;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_decode
    for (genvar h = 0; h < (1 << HIGH_W); h++) begin : g_high
      assign high_hit[b][h] = phase != DONE && bank_enable[b]
          && bank_addr[b][BANK_ADDR_W-1:LOW_W] == HIGH_W'(h);
    end
    for (genvar l = 0; l < (1 << LOW_W); l++) begin : g_low
      assign low_hit[b][l] = bank_addr[b][LOW_W-1:0] == LOW_W'(l);
    end
  end

  // Each (flat row, word) has two flags, set when it is reached for the
  // first and for the second time, and cleared after each half-iteration.
  logic [FLAT_ROWS-1:0][WORDS-1:0] seen = '0;
  logic [FLAT_ROWS-1:0][WORDS-1:0] twice = '0;
  logic [FLAT_ROWS-1:0][WORDS-1:0] high_reached;
  logic [FLAT_ROWS-1:0][WORDS-1:0] low_reached;
  logic [FLAT_ROWS-1:0][WORDS-1:0] reached;
  logic [FLAT_ROWS-1:0][WORDS-1:0] seen_next;
  logic [FLAT_ROWS-1:0][WORDS-1:0] twice_next;
  logic [FLAT_ROWS-1:0][WORDS-1:0] single;

  for (genvar r = 0; r < FLAT_ROWS; r++) begin : g_row
    for (genvar j = 0; j < WORDS; j++) begin : g_word
      localparam int unsigned BANK = position_bank(r, j);
      localparam bank_addr_t ADDRESS = word_addr(r, j, ROW_CODE, short_t'(ROW_SHORT));

      assign high_reached[r][j] = high_hit[BANK][ADDRESS[BANK_ADDR_W-1:LOW_W]];
      assign low_reached[r][j]  = low_hit[BANK][ADDRESS[LOW_W-1:0]];
    end
  end

  assign reached = high_reached & low_reached;
  assign seen_next = seen | reached;
  assign twice_next = twice | (seen & reached);
  assign single = seen_next & ~twice_next;

  always_ff @(posedge clk) begin
    seen  <= half_end ? '0 : seen_next;
    twice <= half_end ? '0 : twice_next;
  end

  // The requests of a half-iteration number exactly the words of the block,
  // so no request reaches two words.
  logic [15:0] requests = '0;
  logic [15:0] requests_next;

  assign requests_next = requests + 16'($countones(bank_enable));

  always_ff @(posedge clk) begin
    requests <= half_end ? '0 : requests_next;
  end

  always_comb begin
    if (half_end) begin
      assert (&single);
      assert (32'(requests_next) == FLAT_ROWS * WORDS);
    end
  end

  // every requested bank holds a word of the block
  always_comb begin
    if (phase != DONE) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_enable[b]) begin
          assert (IMAGE[b][bank_addr[b]]);
        end
      end
    end
  end

  // every half-iteration ends inside the depth of the proof
  localparam int unsigned SCHEDULE = PLANES * (ROW_GROUPS * WORDS + COLUMN_GROUPS * ROWS / LANES)
      + (DEPTH ? DEPTH_GROUPS * WORDS * PLANE_GROUPS : 0);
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
