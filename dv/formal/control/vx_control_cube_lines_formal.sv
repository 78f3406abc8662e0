module vx_control_cube_lines_formal #(
    parameter int unsigned    LINE        = 0,
    parameter vx_pkg::short_t ROW_SHORT   = 5'd4,
    parameter vx_pkg::short_t COL_SHORT   = 5'd4,
    parameter vx_pkg::short_t DEPTH_SHORT = 5'd4
) (
    input logic                  clk,
    input logic                  start_request,
    input logic                  half_start_request,
    input logic [      1:0]      half_dimension,
    input logic                  write_request,
    input logic                  end_request,
    input logic [     15:0][7:0] decisions,
    input logic [      5:0]      line_high,
    input logic [      5:0]      line_low
);

  import vx_pkg::*;

  localparam dim_e LINE_DIM = dim_e'(LINE);
  localparam code_e CODE = CODE_N64;
  localparam int unsigned M = code_m(CODE);
  localparam int unsigned ORDER = (1 << M) - 1;
  localparam int unsigned ROW_N = line_n(CODE, ROW_SHORT);
  localparam int unsigned COL_N = line_n(CODE, COL_SHORT);
  localparam int unsigned DEPTH_N = line_n(CODE, DEPTH_SHORT);
  localparam int unsigned ROW_WORDS = ROW_N / LANES;
  localparam int unsigned COL_WORDS = COL_N / LANES;
  localparam int unsigned DEPTH_WORDS = DEPTH_N / LANES;
  localparam int unsigned LINE_N = LINE_DIM == DIM_ROW ? ROW_N
      : LINE_DIM == DIM_COLUMN ? COL_N : DEPTH_N;

  // The pass invariants below take row groups that stay within a plane.
  if (COL_N % 16 != 0) begin : g_shape_check
    $error("vx_control_cube_lines_formal: n_c' of %0d is not a multiple of 16", COL_N);
  end

  // reset in the first cycle, as an edge in simulation
  logic rst_n;

  vx_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // scheduler side
  logic                                 block_start;
  logic                                 half_start;
  logic                                 half_end;
  logic                                 write_valid;
  region_t                              write_region;
  engine_out_t [NUM_ENGINES-1:0]        write_data;
  logic                                 busy;
  line_count_t                          row_count;
  line_count_t                          col_count;
  line_count_t                          depth_count;
  logic        [   MAX_3D_N-1:0]        row_map;
  logic        [   MAX_3D_N-1:0]        col_map;
  logic        [ MAX_PLANES-1:0]        plane_map;

  logic                                 started = 1'b0;
  logic                                 running = 1'b0;
  logic                                 ended = 1'b0;
  dim_e                                 dimension = DIM_ROW;
  logic        [            6:0]        outer = '0;
  logic        [            4:0]        middle = '0;
  logic        [            2:0]        inner = '0;
  logic        [            6:0]        outer_count;
  logic        [            4:0]        middle_count;
  logic        [            2:0]        inner_last;
  logic                                 writes_done;
  logic                                 idle;

  // schedule of each dimension: planes, groups and steps of rows and
  // columns, and groups, steps and planes of depth lines
  always_comb begin
    unique case (dimension)
      DIM_ROW: begin
        outer_count  = 7'(DEPTH_N);
        middle_count = 5'((COL_N + 15) / 16);
        inner_last   = 3'(ROW_WORDS - 1);
      end
      DIM_COLUMN: begin
        outer_count  = 7'(DEPTH_N);
        middle_count = 5'((ROW_N + 15) / 16);
        inner_last   = 3'(COL_WORDS - 1);
      end
      default: begin
        outer_count  = 7'(COL_N / 2);
        middle_count = 5'(ROW_WORDS);
        inner_last   = 3'(DEPTH_WORDS - 1);
      end
    endcase
  end

  assign writes_done = outer == outer_count;
  assign idle = rst_n && !running && !busy;
  assign block_start = idle && start_request;
  assign half_start = idle && started && !start_request && half_start_request
      && half_dimension != 2'd3;
  assign write_valid = running && write_request && !writes_done;
  assign half_end = running && end_request && writes_done;

  always_comb begin
    unique case (dimension)
      DIM_ROW: write_region = '{
          depth: 1'b0,
          column: 1'b0,
          plane: plane_t'(outer),
          group: middle,
          step: 5'(inner)
      };
      DIM_COLUMN: write_region = '{
          depth: 1'b0,
          column: 1'b1,
          plane: plane_t'(outer),
          group: middle,
          step: 5'(inner)
      };
      default: write_region = '{
          depth: 1'b1,
          column: 1'b0,
          plane: plane_t'(inner),
          group: 5'(outer),
          step: 5'(middle)
      };
    endcase
    for (int e = 0; e < NUM_ENGINES; e++) begin
      write_data[e] = '0;
      write_data[e].decision = decisions[e];
    end
  end

  always_ff @(posedge clk) begin
    if (block_start) begin
      started <= 1'b1;
    end
    if (half_start) begin
      running   <= 1'b1;
      ended     <= 1'b0;
      dimension <= dim_e'(half_dimension);
      outer     <= '0;
      middle    <= '0;
      inner     <= '0;
    end
    if (write_valid) begin
      inner <= inner == inner_last ? '0 : inner + 1'b1;
      if (inner == inner_last) begin
        middle <= middle + 1'b1 == middle_count ? '0 : middle + 1'b1;
        if (middle + 1'b1 == middle_count) begin
          outer <= outer + 1'b1;
        end
      end
    end
    if (half_end) begin
      running <= 1'b0;
      ended   <= 1'b1;
    end
  end

  vx_convergence_cube u_cube (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_start  (block_start),
      .row_code_in  (CODE),
      .row_short    (ROW_SHORT),
      .col_code_in  (CODE),
      .col_short    (COL_SHORT),
      .depth_code_in(CODE),
      .depth_short  (DEPTH_SHORT),
      .half_start   (half_start),
      .start_dim    (dim_e'(half_dimension)),
      .half_end     (half_end),
      .write_valid  (write_valid),
      .write_region (write_region),
      .write_data   (write_data),
      .busy         (busy),
      .row_count    (row_count),
      .col_count    (col_count),
      .depth_count  (depth_count),
      .row_map      (row_map),
      .col_map      (col_map),
      .plane_map    (plane_map)
  );

  // the line under watch, fixed for the run
  logic [5:0] held_high;
  logic [5:0] held_low;
  logic [6:0] line_plane;
  logic [6:0] line_row;
  logic [6:0] line_column;

  always_ff @(posedge clk) begin
    held_high <= line_high;
    held_low  <= line_low;
  end

  always_comb begin
    line_plane  = '0;
    line_row    = '0;
    line_column = '0;
    unique case (LINE_DIM)
      DIM_ROW: begin
        line_plane = 7'(line_high);
        line_row   = 7'(line_low);
      end
      DIM_COLUMN: begin
        line_plane  = 7'(line_high);
        line_column = 7'(line_low);
      end
      default: begin
        line_row    = 7'(line_high);
        line_column = 7'(line_low);
      end
    endcase
  end

  // reference S1 and parity of the line, summed position by position
  typedef logic [63:0][M-1:0] element_table_t;

  function automatic element_table_t build_elements();
    element_table_t table_out;
    table_out = '0;
    for (int j = 0; j < int'(LINE_N) - 1; j++) begin
      table_out[j] = M'(gf_alpha_pow(LINE_N - 2 - j, M));
    end
    return table_out;
  endfunction

  localparam element_table_t ELEMENT = build_elements();

  logic                       tracked;
  logic [NUM_ENGINES-1:0][LANES-1:0] on_line;
  logic [NUM_ENGINES-1:0][LANES-1:0][5:0] bit_pos;
  logic [M-1:0]               term_s1;
  logic                       term_parity;
  logic [63:0]                term_seen;
  logic                       touch;
  logic [M-1:0]               ref_s1 = '0;
  logic                       ref_parity = 1'b0;
  logic [63:0]                ref_seen = '0;

  assign tracked = (running || ended) && dimension != LINE_DIM;

  // position (z, r, c) of bit k of engine e in the region being written
  always_comb begin
    term_s1     = '0;
    term_parity = 1'b0;
    term_seen   = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int k = 0; k < LANES; k++) begin
        logic [6:0] z;
        logic [6:0] r;
        logic [6:0] c;
        logic       in_block;
        unique case (dimension)
          DIM_ROW: begin
            z = outer;
            r = 7'(16 * 32'(middle) + e);
            c = 7'(8 * 32'(inner) + k);
            in_block = r < 7'(COL_N);
          end
          DIM_COLUMN: begin
            z = outer;
            r = 7'(8 * 32'(inner) + k);
            c = 7'(16 * 32'(middle) + e);
            in_block = c < 7'(ROW_N);
          end
          default: begin
            z = 7'(8 * 32'(inner) + k);
            r = 7'(2 * 32'(outer) + e / 8);
            c = 7'(8 * 32'(middle) + e % 8);
            in_block = 1'b1;
          end
        endcase
        unique case (LINE_DIM)
          DIM_ROW: begin
            on_line[e][k] = in_block && z == line_plane && r == line_row;
            bit_pos[e][k] = 6'(c);
          end
          DIM_COLUMN: begin
            on_line[e][k] = in_block && z == line_plane && c == line_column;
            bit_pos[e][k] = 6'(r);
          end
          default: begin
            on_line[e][k] = in_block && r == line_row && c == line_column;
            bit_pos[e][k] = 6'(z);
          end
        endcase
        if (on_line[e][k]) begin
          term_seen[bit_pos[e][k]] = 1'b1;
          if (decisions[e][k]) begin
            term_parity = !term_parity;
            if (32'(bit_pos[e][k]) < LINE_N - 1) begin
              term_s1 = term_s1 ^ ELEMENT[bit_pos[e][k]];
            end
          end
        end
      end
    end
  end

  assign touch = write_valid && dimension != LINE_DIM && term_seen != '0;

  always_ff @(posedge clk) begin
    if (half_start) begin
      ref_s1     <= '0;
      ref_parity <= 1'b0;
      ref_seen   <= '0;
    end else if (touch) begin
      ref_s1     <= ref_s1 ^ term_s1;
      ref_parity <= ref_parity ^ term_parity;
      ref_seen   <= ref_seen | term_seen;
    end
  end

  logic line_fails;
  logic [63:0] line_positions;

  assign line_fails = ref_s1 != '0 || ref_parity;
  assign line_positions = 64'((65'(1) << LINE_N) - 1);

  // terms of the line on their way to the store: capture, update request,
  // bank select and read-modify-write
  localparam int unsigned STAGES = 4;

  logic                             copy_valid = 1'b0;
  region_t                          copy_region;
  logic [NUM_ENGINES-1:0][LANES-1:0] copy_bits;
  logic [STAGES-1:0]                flight = '0;
  logic [STAGES-1:0][M-1:0]         flight_s1;
  logic [STAGES-1:0]                flight_parity;
  logic                             landed = 1'b0;
  logic [M-1:0]                     landed_s1;
  logic                             landed_parity;
  logic [STAGES-1:0]                flight_fresh;

  always_ff @(posedge clk) begin
    copy_valid <= write_valid;
    if (write_valid) begin
      copy_region <= write_region;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        copy_bits[e] <= decisions[e];
      end
    end
    flight           <= {flight[STAGES-2:0], touch};
    flight_s1        <= {flight_s1[STAGES-2:0], term_s1};
    flight_parity    <= {flight_parity[STAGES-2:0], term_parity};
    if (half_start) begin
      landed <= 1'b0;
    end else if (flight[STAGES-1]) begin
      landed <= 1'b1;
    end
  end

  // the sums already in the store, and the first term of a half-iteration,
  // which overwrites the stale word
  always_comb begin
    landed_s1     = ref_s1;
    landed_parity = ref_parity;
    for (int s = 0; s < STAGES; s++) begin
      if (flight[s]) begin
        landed_s1     = landed_s1 ^ flight_s1[s];
        landed_parity = landed_parity ^ flight_parity[s];
      end
    end
    for (int s = 0; s < STAGES; s++) begin
      flight_fresh[s] = !landed;
      for (int later = s + 1; later < STAGES; later++) begin
        if (flight[later]) begin
          flight_fresh[s] = 1'b0;
        end
      end
    end
  end

  // The stores weight position j by alpha^-j and the code by alpha^(n'-2-j),
  // so the stored S1 is the reference S1 times alpha^-(n'-2).
  localparam logic [7:0] UNWEIGHT = gf_alpha_pow((ORDER - (LINE_N - 2) % ORDER) % ORDER, M);

  function automatic logic [7:0] stored_entry(logic [M-1:0] s1, logic parity);
    return {parity, 7'(gf_mul(8'(s1), UNWEIGHT, M))};
  endfunction

  // word of the line: bank, address and lane
  localparam int unsigned STORE_W = LINE_DIM == DIM_ROW ? 8 : LANES * 8;
  localparam int unsigned ADDR_W = LINE_DIM == DIM_ROW ? $clog2(MAX_FLAT_ROWS / NUM_BANKS)
      : $clog2(MAX_PLANES / NUM_BANKS) + 3;

  logic [         10:0] flat_row;
  logic [          3:0] rotation;
  logic [          3:0] word_bank;
  logic [   ADDR_W-1:0] word_addr;
  logic [          2:0] word_lane;

  always_comb begin
    flat_row  = 11'(32'(line_plane) * COL_N + 32'(line_row));
    rotation  = COL_WORDS % 2 == 1 ? {line_plane[3:1], 1'b0} : {line_plane[2:0], 1'b0};
    word_bank = '0;
    word_addr = '0;
    word_lane = '0;
    unique case (LINE_DIM)
      DIM_ROW: begin
        word_bank = flat_row[3:0] + rotation;
        word_addr = ADDR_W'(flat_row >> 4);
      end
      DIM_COLUMN: begin
        word_bank = line_plane[3:0] + {line_column[3], 3'b000};
        word_addr = ADDR_W'(32'(line_plane[5:4]) * ROW_WORDS + 32'(line_column[5:3]));
        word_lane = line_column[2:0];
      end
      default: begin
        word_bank = line_row[3:0] + {line_column[3], 3'b000};
        word_addr = ADDR_W'(32'(line_row[5:4]) * ROW_WORDS + 32'(line_column[5:3]));
        word_lane = line_column[2:0];
      end
    endcase
  end

  function automatic logic [7:0] lane_entry(logic [STORE_W-1:0] word, logic [2:0] lane);
    return word[8*lane+:8];
  endfunction

  // store of the line's dimension
  logic [NUM_ENGINES-1:0]                  update_valid;
  logic [NUM_ENGINES-1:0][            3:0] update_bank;
  logic [NUM_ENGINES-1:0][     ADDR_W-1:0] update_addr;
  logic [NUM_ENGINES-1:0][    STORE_W-1:0] update_data;
  logic [NUM_ENGINES-1:0]                  update_fresh;
  logic [  NUM_BANKS-1:0][NUM_ENGINES-1:0] bank_hit;
  logic [  NUM_BANKS-1:0]                  select_valid;
  logic [  NUM_BANKS-1:0][     ADDR_W-1:0] select_addr;
  logic [  NUM_BANKS-1:0][    STORE_W-1:0] select_data;
  logic [  NUM_BANKS-1:0]                  select_fresh;
  logic [  NUM_BANKS-1:0]                  stage_valid;
  logic [  NUM_BANKS-1:0][     ADDR_W-1:0] stage_addr;
  logic [  NUM_BANKS-1:0][    STORE_W-1:0] stage_data;
  logic [  NUM_BANKS-1:0]                  stage_fresh;
  logic [  NUM_BANKS-1:0]                  last_valid;
  logic [  NUM_BANKS-1:0][     ADDR_W-1:0] last_addr;
  logic [  NUM_BANKS-1:0][    STORE_W-1:0] last_data;
  logic [  NUM_BANKS-1:0][    STORE_W-1:0] old_data;
  logic [  NUM_BANKS-1:0][    STORE_W-1:0] read_data;
  logic [  NUM_BANKS-1:0][    STORE_W-1:0] bank_word;
  logic                                    read_strobe;

  if (LINE_DIM == DIM_ROW) begin : g_row_store
    assign update_valid = u_cube.row_valid;
    assign update_bank  = u_cube.row_bank;
    assign update_addr  = u_cube.row_addr;
    assign update_data  = u_cube.row_data;
    assign update_fresh = u_cube.row_fresh;
    assign bank_hit     = u_cube.u_row_store.hit;
    assign select_valid = u_cube.u_row_store.select_valid;
    assign select_addr  = u_cube.u_row_store.select_addr;
    assign select_data  = u_cube.u_row_store.select_data;
    assign select_fresh = u_cube.u_row_store.select_fresh;
    assign stage_valid  = u_cube.u_row_store.stage_valid;
    assign stage_addr   = u_cube.u_row_store.stage_addr;
    assign stage_data   = u_cube.u_row_store.stage_data;
    assign stage_fresh  = u_cube.u_row_store.stage_fresh;
    assign last_valid   = u_cube.u_row_store.last_valid;
    assign last_addr    = u_cube.u_row_store.last_addr;
    assign last_data    = u_cube.u_row_store.last_data;
    assign old_data     = u_cube.u_row_store.old_data;
    assign read_data    = u_cube.u_row_store.read_data;
    assign read_strobe  = u_cube.u_pass.row_read;
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      assign bank_word[b] = u_cube.u_row_store.g_bank[b].u_bank.g_macro.g_row[0].g_col[0]
          .g_128x64.macro.model.memory[word_addr][STORE_W-1:0];
    end
  end else if (LINE_DIM == DIM_COLUMN) begin : g_col_store
    assign update_valid = u_cube.col_valid;
    assign update_bank  = u_cube.col_bank;
    assign update_addr  = u_cube.col_addr;
    assign update_data  = u_cube.col_data;
    assign update_fresh = u_cube.col_fresh;
    assign bank_hit     = u_cube.u_col_store.hit;
    assign select_valid = u_cube.u_col_store.select_valid;
    assign select_addr  = u_cube.u_col_store.select_addr;
    assign select_data  = u_cube.u_col_store.select_data;
    assign select_fresh = u_cube.u_col_store.select_fresh;
    assign stage_valid  = u_cube.u_col_store.stage_valid;
    assign stage_addr   = u_cube.u_col_store.stage_addr;
    assign stage_data   = u_cube.u_col_store.stage_data;
    assign stage_fresh  = u_cube.u_col_store.stage_fresh;
    assign last_valid   = u_cube.u_col_store.last_valid;
    assign last_addr    = u_cube.u_col_store.last_addr;
    assign last_data    = u_cube.u_col_store.last_data;
    assign old_data     = u_cube.u_col_store.old_data;
    assign read_data    = u_cube.u_col_store.read_data;
    assign read_strobe  = u_cube.u_pass.col_read;
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      assign bank_word[b] = u_cube.u_col_store.g_bank[b].u_bank.g_macro.g_row[0].g_col[0]
          .g_64x64.macro.model.memory[word_addr][STORE_W-1:0];
    end
  end else begin : g_depth_store
    assign update_valid = u_cube.depth_valid;
    assign update_bank  = u_cube.depth_bank;
    assign update_addr  = u_cube.depth_addr;
    assign update_data  = u_cube.depth_data;
    assign update_fresh = u_cube.depth_fresh;
    assign bank_hit     = u_cube.u_depth_store.hit;
    assign select_valid = u_cube.u_depth_store.select_valid;
    assign select_addr  = u_cube.u_depth_store.select_addr;
    assign select_data  = u_cube.u_depth_store.select_data;
    assign select_fresh = u_cube.u_depth_store.select_fresh;
    assign stage_valid  = u_cube.u_depth_store.stage_valid;
    assign stage_addr   = u_cube.u_depth_store.stage_addr;
    assign stage_data   = u_cube.u_depth_store.stage_data;
    assign stage_fresh  = u_cube.u_depth_store.stage_fresh;
    assign last_valid   = u_cube.u_depth_store.last_valid;
    assign last_addr    = u_cube.u_depth_store.last_addr;
    assign last_data    = u_cube.u_depth_store.last_data;
    assign old_data     = u_cube.u_depth_store.old_data;
    assign read_data    = u_cube.u_depth_store.read_data;
    assign read_strobe  = u_cube.u_pass.depth_read;
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      assign bank_word[b] = u_cube.u_depth_store.g_bank[b].u_bank.g_macro.g_row[0].g_col[0]
          .g_64x64.macro.model.memory[word_addr][STORE_W-1:0];
    end
  end

  logic [7:0] line_entry;
  logic [7:0] landed_entry;
  logic [NUM_ENGINES-1:0] line_updates;

  assign line_entry = lane_entry(bank_word[word_bank], word_lane);
  assign landed_entry = stored_entry(landed_s1, landed_parity);

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_line_update
    assign line_updates[e] = update_valid[e] && update_bank[e] == word_bank
        && update_addr[e] == word_addr;
  end

  // the pass, counted in reads of the line's store
  logic       pass_started = 1'b0;
  logic [7:0] issued = '0;

  always_ff @(posedge clk) begin
    if (half_start) begin
      pass_started <= 1'b0;
    end else if (u_cube.pass_start) begin
      pass_started <= 1'b1;
    end
    if (u_cube.pass_start) begin
      issued <= '0;
    end else if (read_strobe) begin
      issued <= issued + 1'b1;
    end
  end

  // schedule index of every position of the line, against the writes so far
  logic [10:0] written;
  logic [63:0] seen_expected;

  assign written = 11'((32'(outer) * 32'(middle_count) + 32'(middle)) * (32'(inner_last) + 1)
      + 32'(inner));

  always_comb begin
    for (int p = 0; p < 64; p++) begin
      logic [6:0] z;
      logic [6:0] r;
      logic [6:0] c;
      logic [10:0] index;
      z = line_plane;
      r = line_row;
      c = line_column;
      unique case (LINE_DIM)
        DIM_ROW: c = 7'(p);
        DIM_COLUMN: r = 7'(p);
        default: z = 7'(p);
      endcase
      unique case (dimension)
        DIM_ROW: index = 11'((32'(z) * 32'(middle_count) + 32'(r) / 16) * (32'(inner_last) + 1)
            + 32'(c) / 8);
        DIM_COLUMN: index = 11'((32'(z) * 32'(middle_count) + 32'(c) / 16) * (32'(inner_last) + 1)
            + 32'(r) / 8);
        default: index = 11'((32'(r) / 2 * 32'(middle_count) + 32'(c) / 8) * (32'(inner_last) + 1)
            + 32'(z) / 8);
      endcase
      seen_expected[p] = p < int'(LINE_N) && dimension != LINE_DIM && index < written;
    end
  end

  // pass stages of the line's store and the counts they feed
  localparam int unsigned ROW_READS = DEPTH_N * COL_N / 16;
  localparam int unsigned PLANE_QUARTERS = (DEPTH_WORDS - 1) / 2 + 1;
  localparam int unsigned ROW_QUARTERS = (COL_WORDS - 1) / 2 + 1;
  localparam int unsigned PASS_READS = LINE_DIM == DIM_ROW ? ROW_READS
      : LINE_DIM == DIM_COLUMN ? PLANE_QUARTERS * ROW_WORDS : ROW_QUARTERS * ROW_WORDS;
  localparam int unsigned READ_LINES = LINE_DIM == DIM_ROW ? 16 : NUM_BANKS * LANES;

  logic [7:0]  line_read;
  logic [7:0]  read_stage;
  logic [7:0]  fail_stage;
  logic [7:0]  chunk_stage;
  logic [7:0]  counted;
  logic        read_q;
  logic        fail_valid;
  logic        chunk_valid;
  line_count_t line_count;
  logic [3:0]  line_slot;
  logic        stage_fail;
  logic        chunk_nonzero;

  assign line_slot = LINE_DIM == DIM_ROW ? 4'(flat_row) : LINE_DIM == DIM_COLUMN
      ? line_plane[3:0] : line_row[3:0];

  if (LINE_DIM == DIM_ROW) begin : g_row_pass
    assign line_read   = 8'(word_addr);
    assign read_q      = u_cube.u_pass.row_read_q;
    assign fail_valid  = u_cube.u_pass.row_fail_valid;
    assign chunk_valid = 1'b0;
    assign line_count  = row_count;
    assign stage_fail  = line_slot < 4'd8 ? u_cube.u_pass.row_fail_low[line_slot[2:0]]
        : u_cube.u_pass.row_fail_high[line_slot[2:0]];
    assign chunk_nonzero = 1'b0;
  end else if (LINE_DIM == DIM_COLUMN) begin : g_col_pass
    assign line_read   = 8'(word_addr);
    assign read_q      = u_cube.u_pass.col_read_q;
    assign fail_valid  = u_cube.u_pass.col_fail_valid;
    assign chunk_valid = u_cube.u_pass.col_chunk_valid;
    assign line_count  = col_count;
    assign stage_fail  = u_cube.u_pass.col_fail[line_slot][word_lane];
    assign chunk_nonzero = u_cube.u_pass.col_chunk[line_slot] != '0;
  end else begin : g_depth_pass
    assign line_read   = 8'(word_addr);
    assign read_q      = u_cube.u_pass.depth_read_q;
    assign fail_valid  = u_cube.u_pass.depth_fail_valid;
    assign chunk_valid = u_cube.u_pass.depth_chunk_valid;
    assign line_count  = depth_count;
    assign stage_fail  = u_cube.u_pass.depth_fail[line_slot][word_lane];
    assign chunk_nonzero = u_cube.u_pass.depth_chunk[line_slot] != '0;
  end

  assign read_stage  = issued - 8'd1;
  assign fail_stage  = read_stage - 8'(read_q);
  assign chunk_stage = fail_stage - 8'(fail_valid);
  assign counted     = chunk_stage + 8'd1 - 8'(chunk_valid);

  // read index of the pass counters of the line's store
  logic [7:0] run_index;
  logic       run;
  logic       run_legal;

  if (LINE_DIM == DIM_ROW) begin : g_row_run
    assign run = u_cube.u_pass.row_run;
    assign run_index = 8'(32'(u_cube.u_pass.row_plane) * (COL_N / 16)
        + 32'(u_cube.u_pass.row_first) / 16);
    assign run_legal = 8'(u_cube.u_pass.row_group) == run_index
        && u_cube.u_pass.row_first[3:0] == '0
        && 32'(u_cube.u_pass.row_first) < COL_N && 32'(u_cube.u_pass.row_plane) < DEPTH_N;
  end else if (LINE_DIM == DIM_COLUMN) begin : g_col_run
    assign run = u_cube.u_pass.col_run;
    assign run_index = 8'(32'(u_cube.u_pass.col_quarter) * ROW_WORDS
        + 32'(u_cube.u_pass.col_word));
    assign run_legal = 32'(u_cube.u_pass.col_word) < ROW_WORDS
        && 32'(u_cube.u_pass.col_quarter) < PLANE_QUARTERS
        && 8'(u_cube.col_read_addr) == run_index;
  end else begin : g_depth_run
    assign run = u_cube.u_pass.depth_run;
    assign run_index = 8'(32'(u_cube.u_pass.depth_quarter) * ROW_WORDS
        + 32'(u_cube.u_pass.depth_word));
    assign run_legal = 32'(u_cube.u_pass.depth_word) < ROW_WORDS
        && 32'(u_cube.u_pass.depth_quarter) < ROW_QUARTERS
        && 8'(u_cube.depth_read_addr) == run_index;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // the line stays fixed and lies in the block
      assume (line_high == held_high && line_low == held_low);
      unique case (LINE_DIM)
        DIM_ROW: assume (line_plane < 7'(DEPTH_N) && line_row < 7'(COL_N));
        DIM_COLUMN: assume (line_plane < 7'(DEPTH_N) && line_column < 7'(ROW_N));
        default: assume (line_row < 7'(COL_N) && line_column < 7'(ROW_N));
      endcase

      // a failing count of zero after the pass: the line is a codeword of the
      // decisions of the half-iteration, and every position of it was written
      if (ended && !busy && dimension != LINE_DIM) begin
        assert (line_count != '0 || !line_fails);
        assert (ref_seen == line_positions);
      end

      // harness
      assert (!(running && ended) && 2'(dimension) != 2'd3);
      assert (started || !(running || ended));
      assert (!touch || (ref_seen & term_seen) == '0);
      assert (32'(inner) <= 32'(inner_last) && middle < middle_count && outer <= outer_count);
      assert (!writes_done || (middle == '0 && inner == '0));
      assert (!ended || writes_done);
      assert (ref_seen == seen_expected);
      assert (ref_seen != '0 || (ref_s1 == '0 && !ref_parity && flight == '0 && !landed));
      assert (ref_seen == '0 || flight != '0 || landed);
      assert (landed || (landed_s1 == '0 && !landed_parity));
      assert (dimension != LINE_DIM || (flight == '0 && !landed));

      // block geometry and dimension of the cube
      if (started) begin
        assert (u_cube.row_code == CODE && u_cube.col_code == CODE && u_cube.depth_code == CODE);
        assert (u_cube.row_words == 4'(ROW_WORDS) && u_cube.col_words == 4'(COL_WORDS)
            && u_cube.depth_words == 4'(DEPTH_WORDS));
        assert (u_cube.row_last == 6'(ROW_N - 1) && u_cube.col_last == 6'(COL_N - 1)
            && u_cube.depth_last == 6'(DEPTH_N - 1));
      end
      if (running || ended) begin
        assert (u_cube.dimension == dimension);
      end

      // capture stage
      assert (u_cube.u_terms.capture_valid == copy_valid);
      assert (copy_valid || !flight[0]);
      if (copy_valid) begin
        assert (running && u_cube.u_terms.capture_dim == dimension);
        assert (u_cube.u_terms.capture_plane == copy_region.plane);
        assert (u_cube.u_terms.capture_group == copy_region.group);
        assert (u_cube.u_terms.capture_step == copy_region.step[2:0]);
        assert (u_cube.u_terms.capture_bits == copy_bits);
      end
      assert (!u_cube.u_terms.term_valid || running || ended);

      // every update lies among the words that the shape fills
      for (int e = 0; e < NUM_ENGINES; e++) begin
        assert (!update_valid[e] || 32'(update_addr[e]) < PASS_READS);
      end

      // updates of the line's word, one per bank and cycle
      assert ((bank_hit[word_bank] & (bank_hit[word_bank] - 1'b1)) == '0);
      assert ((line_updates != '0) == flight[1]);
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (line_updates[e]) begin
          assert (lane_entry(update_data[e], word_lane)
              == stored_entry(flight_s1[1], flight_parity[1]));
          assert (update_fresh[e] == flight_fresh[1]);
        end
      end
      assert ((select_valid[word_bank] && select_addr[word_bank] == word_addr) == flight[2]);
      if (flight[2]) begin
        assert (lane_entry(select_data[word_bank], word_lane)
            == stored_entry(flight_s1[2], flight_parity[2]));
        assert (select_fresh[word_bank] == flight_fresh[2]);
      end
      assert ((stage_valid[word_bank] && stage_addr[word_bank] == word_addr) == flight[3]);
      if (flight[3]) begin
        assert (lane_entry(stage_data[word_bank], word_lane)
            == stored_entry(flight_s1[3], flight_parity[3]));
        assert (stage_fresh[word_bank] == flight_fresh[3]);
        assert (old_data[word_bank] == bank_word[word_bank]);
      end
      if (last_valid[word_bank] && last_addr[word_bank] == word_addr) begin
        assert (last_data[word_bank] == bank_word[word_bank]);
      end

      // the line's word holds the sums of the terms that have landed
      if (tracked && landed) begin
        assert (line_entry == landed_entry);
      end

      // the pass starts once every update has landed and reads the line's
      // word once
      if (running || !ended) begin
        assert (!u_cube.pass_pending && !u_cube.u_pass.busy && !pass_started);
      end
      if (ended) begin
        assert (u_cube.pass_pending != pass_started);
        assert (pass_started || !u_cube.u_pass.busy);
      end
      if (pass_started) begin
        assert (!u_cube.updates_busy && flight == '0);
        assert (!u_cube.u_pass.start);
      end
      if (pass_started && dimension != LINE_DIM) begin
        assert (32'(issued) <= PASS_READS);
        assert (run ? (issued == run_index && run_legal && 32'(issued) < PASS_READS)
            : 32'(issued) == PASS_READS);
        assert (!read_q || issued >= 8'd1);
        assert (!fail_valid || 32'(issued) >= 1 + 32'(read_q));
        assert (!chunk_valid || 32'(issued) >= 1 + 32'(read_q) + 32'(fail_valid));
        assert (32'(line_count) <= READ_LINES * 32'(counted));
        if (read_q && read_stage == line_read) begin
          assert (read_data[word_bank] == bank_word[word_bank]);
        end
        if (fail_valid && fail_stage == line_read) begin
          assert (stage_fail == line_fails);
        end
        if (chunk_valid && chunk_stage == line_read) begin
          assert (chunk_nonzero || !line_fails);
        end
        if (counted > line_read && line_fails) begin
          assert (line_count != '0);
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_line_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ended && !busy && dimension != LINE_DIM |-> (line_count != '0 || !line_fails)
      && ref_seen == line_positions);

  a_line_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked && landed |-> line_entry == landed_entry);

  a_pass_after_updates :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_started |-> !u_cube.updates_busy && flight == '0);
`endif

endmodule
