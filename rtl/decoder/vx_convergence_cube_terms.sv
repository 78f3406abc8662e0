module vx_convergence_cube_terms
  import vx_pkg::*;
#(
    localparam int unsigned ROW_ENTRY_W = 8,
    localparam int unsigned WORD_W = LANES * ROW_ENTRY_W,
    localparam int unsigned ROW_ADDR_W = $clog2(MAX_FLAT_ROWS / NUM_BANKS),
    localparam int unsigned WORD_ADDR_W = $clog2(MAX_PLANES / NUM_BANKS) + 3
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  dim_e                                           dimension,
    input  code_e                                          row_code,
    input  code_e                                          col_code,
    input  code_e                                          depth_code,
    input  logic        [            5:0]                  row_last,
    input  logic        [            5:0]                  col_last,
    input  logic        [            5:0]                  depth_last,
    input  logic        [            3:0]                  row_words,
    input  logic        [            3:0]                  col_words,
    input  logic                                           write_valid,
    input  region_t                                        write_region,
    // the extrinsics of a write are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  engine_out_t [NUM_ENGINES-1:0]                  write_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                           busy,
    output logic        [NUM_ENGINES-1:0]                  row_valid,
    output logic        [NUM_ENGINES-1:0][            3:0] row_bank,
    output logic        [NUM_ENGINES-1:0][ ROW_ADDR_W-1:0] row_addr,
    output logic        [NUM_ENGINES-1:0][ROW_ENTRY_W-1:0] row_data,
    output logic        [NUM_ENGINES-1:0]                  row_fresh,
    output logic        [NUM_ENGINES-1:0]                  col_valid,
    output logic        [NUM_ENGINES-1:0][            3:0] col_bank,
    output logic        [NUM_ENGINES-1:0][WORD_ADDR_W-1:0] col_addr,
    output logic        [NUM_ENGINES-1:0][     WORD_W-1:0] col_data,
    output logic        [NUM_ENGINES-1:0]                  col_fresh,
    output logic        [NUM_ENGINES-1:0]                  depth_valid,
    output logic        [NUM_ENGINES-1:0][            3:0] depth_bank,
    output logic        [NUM_ENGINES-1:0][WORD_ADDR_W-1:0] depth_addr,
    output logic        [NUM_ENGINES-1:0][     WORD_W-1:0] depth_data,
    output logic        [NUM_ENGINES-1:0]                  depth_fresh
);

  localparam int unsigned GF_W = ROW_ENTRY_W - 1;
  localparam int unsigned NUM_FIELDS = 3;
  localparam int unsigned TABLE_ENTRIES = 4;
  localparam int unsigned NUM_POSITIONS = MAX_3D_N;

  typedef logic [GF_W-1:0] element_t;
  typedef logic [ROW_ENTRY_W-1:0] entry_t;
  typedef element_t [TABLE_ENTRIES-1:0][NUM_POSITIONS-1:0] weight_table_t;

  // alpha^-pos of every field weights a line position like alpha^(n'-2-pos)
  // up to a constant factor, and the reserved code selects an empty entry
  function automatic weight_table_t build_weights();
    weight_table_t table_out;
    int unsigned   m;
    table_out = '0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      m = code_m(code_e'(f));
      for (int unsigned p = 0; p < NUM_POSITIONS; p++) begin
        table_out[f][p] = element_t'(gf_alpha_pow(2 * ((1 << m) - 1) - p, m));
      end
    end
    return table_out;
  endfunction

  localparam weight_table_t WEIGHTS = build_weights();

  // the extension position stays out of S1 and only enters the parity
  function automatic element_t weight(code_e code, logic [5:0] last, logic [5:0] pos);
    if (pos == last) begin
      return '0;
    end
    return WEIGHTS[code][pos];
  endfunction

  function automatic entry_t bit_entry(logic value, element_t element);
    return {value, value ? element : element_t'(0)};
  endfunction

  // write capture
  logic                              capture_valid;
  dim_e                              capture_dim;
  logic [            5:0]            capture_plane;
  logic [            4:0]            capture_group;
  logic [            2:0]            capture_step;
  logic [NUM_ENGINES-1:0][LANES-1:0] capture_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      capture_dim   <= dimension;
      capture_plane <= write_region.plane;
      capture_group <= write_region.group;
      capture_step  <= write_region.step[2:0];
      for (int e = 0; e < NUM_ENGINES; e++) begin
        capture_bits[e] <= write_data[e].decision;
      end
    end
  end

  // region fields
  logic [5:0] plane;
  logic [4:0] group;
  logic [2:0] step;

  assign plane = capture_plane;
  assign group = capture_group;
  assign step  = capture_step;

  // flat row, bank and address of row (z, r) under the plane rotation
  function automatic logic [3:0] rotation(logic [3:0] z, logic odd);
    return odd ? {z[3:1], 1'b0} : {z[2:0], 1'b0};
  endfunction

  function automatic logic [ROW_ADDR_W+3:0] flat_row(logic [5:0] z, logic [5:0] r,
                                                     logic [3:0] words);
    return ((ROW_ADDR_W + 4)'(z) * (ROW_ADDR_W + 4)'(words) << 3) + (ROW_ADDR_W + 4)'(r);
  endfunction

  // word j of the lines of quarter q (planes or rows 16q to 16q+15), packed
  // as q n_r'/8 + j
  function automatic logic [WORD_ADDR_W-1:0] word_addr(logic [1:0] quarter, logic [2:0] word,
                                                       logic [3:0] words);
    return WORD_ADDR_W'(quarter) * WORD_ADDR_W'(words) + WORD_ADDR_W'(word);
  endfunction

  // terms of every store
  logic   [NUM_ENGINES-1:0]                  next_row_valid;
  logic   [NUM_ENGINES-1:0][            3:0] next_row_bank;
  logic   [NUM_ENGINES-1:0][ ROW_ADDR_W-1:0] next_row_addr;
  entry_t [NUM_ENGINES-1:0]                  next_row_data;
  logic   [NUM_ENGINES-1:0]                  next_col_valid;
  logic   [NUM_ENGINES-1:0][            3:0] next_col_bank;
  logic   [NUM_ENGINES-1:0][WORD_ADDR_W-1:0] next_col_addr;
  entry_t [NUM_ENGINES-1:0][      LANES-1:0] next_col_data;
  logic   [NUM_ENGINES-1:0]                  next_col_fresh;
  logic   [NUM_ENGINES-1:0]                  next_depth_valid;
  logic   [NUM_ENGINES-1:0][            3:0] next_depth_bank;
  logic   [NUM_ENGINES-1:0][WORD_ADDR_W-1:0] next_depth_addr;
  entry_t [NUM_ENGINES-1:0][      LANES-1:0] next_depth_data;
  logic   [NUM_ENGINES-1:0]                  next_row_fresh;
  logic   [NUM_ENGINES-1:0]                  next_depth_fresh;
  logic   [NUM_ENGINES-1:0]                  engine_line;
  logic   [ ROW_ADDR_W+3:0]                  row_flat;
  logic   [            5:0]                  line_row;
  logic   [            5:0]                  line_plane;
  logic   [            5:0]                  line_pos;
  logic   [            2:0]                  line_word;
  entry_t                                    entry;

  always_comb begin
    next_row_valid   = '0;
    next_row_bank    = '0;
    next_row_addr    = '0;
    next_row_data    = '0;
    next_row_fresh   = '0;
    next_col_valid   = '0;
    next_col_bank    = '0;
    next_col_addr    = '0;
    next_col_data    = '0;
    next_col_fresh   = '0;
    next_depth_valid = '0;
    next_depth_bank  = '0;
    next_depth_addr  = '0;
    next_depth_data  = '0;
    next_depth_fresh = '0;
    row_flat         = '0;
    line_row         = '0;
    line_plane       = '0;
    line_pos         = '0;
    line_word        = '0;
    entry            = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      engine_line[e] = 1'b1;
    end

    unique case (capture_dim)
      // rows 16g+e of plane z, columns 8j+k: one column word and sixteen depth words
      DIM_ROW: begin
        for (int e = 0; e < NUM_ENGINES; e++) begin
          line_pos = {group[1:0], 4'(e)};
          engine_line[e] = line_pos <= col_last;
        end
        next_col_valid[0] = 1'b1;
        next_col_bank[0]  = plane[3:0] + {step[0], 3'b000};
        next_col_addr[0]  = word_addr(plane[5:4], step, row_words);
        next_col_fresh[0] = group == '0;
        for (int k = 0; k < LANES; k++) begin
          for (int e = 0; e < NUM_ENGINES; e++) begin
            line_pos = {group[1:0], 4'(e)};
            if (engine_line[e]) begin
              next_col_data[0][k] ^=
                  bit_entry(capture_bits[e][k], weight(col_code, col_last, line_pos));
            end
          end
        end
        for (int e = 0; e < NUM_ENGINES; e++) begin
          line_row = {group[1:0], 4'(e)};
          next_depth_valid[e] = engine_line[e];
          next_depth_bank[e] = line_row[3:0] + {step[0], 3'b000};
          next_depth_addr[e] = word_addr(line_row[5:4], step, row_words);
          next_depth_fresh[e] = plane == '0;
          for (int k = 0; k < LANES; k++) begin
            next_depth_data[e][k] =
                bit_entry(capture_bits[e][k], weight(depth_code, depth_last, plane));
          end
        end
      end

      // columns 16g+e of plane z, rows 8s+k: eight row lines and sixteen depth words
      DIM_COLUMN: begin
        for (int e = 0; e < NUM_ENGINES; e++) begin
          line_pos = {group[1:0], 4'(e)};
          engine_line[e] = line_pos <= row_last;
        end
        for (int k = 0; k < LANES; k++) begin
          line_row = {step, 3'(k)};
          row_flat = flat_row(plane, line_row, col_words);
          next_row_valid[k] = 1'b1;
          next_row_bank[k] = row_flat[3:0] + rotation(plane[3:0], col_words[0]);
          next_row_addr[k] = row_flat[ROW_ADDR_W+3:4];
          next_row_fresh[k] = group == '0;
          entry = '0;
          for (int e = 0; e < NUM_ENGINES; e++) begin
            line_pos = {group[1:0], 4'(e)};
            if (engine_line[e]) begin
              entry ^= bit_entry(capture_bits[e][k], weight(row_code, row_last, line_pos));
            end
          end
          next_row_data[k] = entry;
        end
        for (int h = 0; h < 2; h++) begin
          for (int k = 0; k < LANES; k++) begin
            line_row = {step, 3'(k)};
            line_word = {group[1:0], 1'(h)};
            next_depth_valid[LANES*h+k] = engine_line[LANES*h];
            next_depth_bank[LANES*h+k] = line_row[3:0] + {line_word[0], 3'b000};
            next_depth_addr[LANES*h+k] = word_addr(line_row[5:4], line_word, row_words);
            next_depth_fresh[LANES*h+k] = plane == '0;
            for (int l = 0; l < LANES; l++) begin
              next_depth_data[LANES*h+k][l] =
                  bit_entry(capture_bits[LANES*h+l][k], weight(depth_code, depth_last, plane));
            end
          end
        end
      end

      // planes 8p+k, rows 2g+h, columns 8s+l: sixteen row lines and eight column words
      DIM_DEPTH: begin
        for (int h = 0; h < 2; h++) begin
          for (int k = 0; k < LANES; k++) begin
            line_plane = {plane[2:0], 3'(k)};
            line_row = {group, 1'(h)};
            row_flat = flat_row(line_plane, line_row, col_words);
            next_row_valid[LANES*h+k] = 1'b1;
            next_row_bank[LANES*h+k] = row_flat[3:0] + rotation(line_plane[3:0], col_words[0]);
            next_row_addr[LANES*h+k] = row_flat[ROW_ADDR_W+3:4];
            next_row_fresh[LANES*h+k] = step == '0;
            entry = '0;
            for (int l = 0; l < LANES; l++) begin
              line_pos = {step, 3'(l)};
              entry ^= bit_entry(capture_bits[LANES*h+l][k], weight(row_code, row_last, line_pos));
            end
            next_row_data[LANES*h+k] = entry;
          end
        end
        for (int k = 0; k < LANES; k++) begin
          line_plane = {plane[2:0], 3'(k)};
          next_col_valid[k] = 1'b1;
          next_col_bank[k] = line_plane[3:0] + {step[0], 3'b000};
          next_col_addr[k] = word_addr(line_plane[5:4], step, row_words);
          next_col_fresh[k] = group == '0;
          for (int l = 0; l < LANES; l++) begin
            next_col_data[k][l] =
                bit_entry(capture_bits[l][k], weight(col_code, col_last, {group, 1'b0})) ^
                bit_entry(capture_bits[LANES+l][k], weight(col_code, col_last, {group, 1'b1}));
          end
        end
      end

      default: begin
      end
    endcase
  end

  // update requests
  logic term_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid  <= 1'b0;
      row_valid   <= '0;
      col_valid   <= '0;
      depth_valid <= '0;
    end else begin
      term_valid  <= capture_valid;
      row_valid   <= capture_valid ? next_row_valid : '0;
      col_valid   <= capture_valid ? next_col_valid : '0;
      depth_valid <= capture_valid ? next_depth_valid : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      row_bank    <= next_row_bank;
      row_addr    <= next_row_addr;
      row_data    <= next_row_data;
      row_fresh   <= next_row_fresh;
      col_bank    <= next_col_bank;
      col_addr    <= next_col_addr;
      col_data    <= next_col_data;
      col_fresh   <= next_col_fresh;
      depth_bank  <= next_depth_bank;
      depth_addr  <= next_depth_addr;
      depth_data  <= next_depth_data;
      depth_fresh <= next_depth_fresh;
    end
  end

  assign busy = capture_valid || term_valid;

`ifndef SYNTHESIS
  a_region_dimension :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_region.depth == (dimension == DIM_DEPTH)
      && write_region.column == (dimension == DIM_COLUMN))
  else $error("vx_convergence_cube_terms: region of another dimension in the half-iteration");

  a_single_error_codes :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> code_t(
      row_code
  ) == 1 && code_t(
      col_code
  ) == 1 && code_t(
      depth_code
  ) == 1)
  else $error("vx_convergence_cube_terms: 3D block with a two-error code");

  a_region_in_cube :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_region.step < 5'd8
      && (write_region.depth || write_region.group < 5'd4))
  else $error("vx_convergence_cube_terms: region past a 64-position line");
`endif

endmodule
