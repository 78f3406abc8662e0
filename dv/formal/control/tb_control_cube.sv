module tb_control_cube;

  import vx_pkg::*;

  localparam int unsigned MAX_LINE = MAX_3D_N;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          block_start = 1'b0;
  logic                          half_start = 1'b0;
  logic                          half_end = 1'b0;
  logic                          write_valid = 1'b0;
  dim_e                          start_dim = DIM_ROW;
  region_t                       write_region = '0;
  engine_out_t [NUM_ENGINES-1:0] write_data = '0;
  code_e                         row_code = CODE_N64;
  code_e                         col_code = CODE_N64;
  code_e                         depth_code = CODE_N64;
  short_t                        row_short = '0;
  short_t                        col_short = '0;
  short_t                        depth_short = '0;
  logic                          busy;
  line_count_t                   row_count;
  line_count_t                   col_count;
  line_count_t                   depth_count;
  logic        [   MAX_3D_N-1:0] row_map;
  logic        [   MAX_3D_N-1:0] col_map;
  logic        [ MAX_PLANES-1:0] plane_map;

  always #5 clk = ~clk;

  vx_convergence_cube u_cube (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_start  (block_start),
      .row_code_in  (row_code),
      .row_short    (row_short),
      .col_code_in  (col_code),
      .col_short    (col_short),
      .depth_code_in(depth_code),
      .depth_short  (depth_short),
      .half_start   (half_start),
      .start_dim    (start_dim),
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

  // crossing-line harnesses, one for a line of each dimension, from random
  // inputs, with a third of the half-iterations at zero decisions so that
  // failing counts of zero occur
  localparam int unsigned HARNESSES = 3;
  localparam string LINE_NAMES[HARNESSES] = '{"row", "column", "depth"};

  logic        [HARNESSES-1:0]           lines_start;
  logic        [HARNESSES-1:0]           lines_half_start;
  logic        [HARNESSES-1:0][     1:0] lines_dimension;
  logic        [HARNESSES-1:0]           lines_write;
  logic        [HARNESSES-1:0]           lines_end;
  logic        [HARNESSES-1:0][15:0][7:0] lines_decisions;
  logic        [HARNESSES-1:0][     5:0] lines_high;
  logic        [HARNESSES-1:0][     5:0] lines_low;
  logic        [HARNESSES-1:0]           lines_quiet;
  logic        [HARNESSES-1:0]           lines_done;
  logic        [HARNESSES-1:0]           lines_done_q;
  int unsigned                           lines_passes  [HARNESSES];
  int unsigned                           lines_failing [HARNESSES];
  int unsigned                           lines_zero    [HARNESSES];

  for (genvar h = 0; h < HARNESSES; h++) begin : g_lines
    vx_control_cube_lines_formal #(.LINE(h)) u_lines (
        .clk               (clk),
        .start_request     (lines_start[h]),
        .half_start_request(lines_half_start[h]),
        .half_dimension    (lines_dimension[h]),
        .write_request     (lines_write[h]),
        .end_request       (lines_end[h]),
        .decisions         (lines_decisions[h]),
        .line_high         (lines_high[h]),
        .line_low          (lines_low[h])
    );

    initial begin
      lines_high[h] = 6'($urandom_range(31));
      lines_low[h] = 6'($urandom_range(31));
      lines_quiet[h] = 1'b0;
      lines_done_q[h] = 1'b0;
      lines_passes[h] = 0;
      lines_failing[h] = 0;
      lines_zero[h] = 0;
    end

    always @(negedge clk) begin
      lines_start[h] <= $urandom_range(19) == 0;
      lines_half_start[h] <= $urandom_range(1) == 0;
      lines_dimension[h] <= 2'($urandom);
      lines_write[h] <= $urandom_range(4) != 0;
      lines_end[h] <= $urandom_range(1) == 0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        lines_decisions[h][e] <= !lines_quiet[h] && $urandom_range(29) == 0 ? 8'($urandom) : 8'h00;
      end
    end

    assign lines_done[h] = u_lines.ended && !u_lines.busy && u_lines.dimension != dim_e'(h);

    always @(posedge clk) begin
      if (u_lines.half_start) lines_quiet[h] <= $urandom_range(2) == 0;
      lines_done_q[h] <= lines_done[h];
      if (lines_done[h] && !lines_done_q[h]) begin
        lines_passes[h]++;
        if (u_lines.line_fails) lines_failing[h]++;
        if (u_lines.line_count == '0) lines_zero[h]++;
      end
    end
  end

  // decisions of the block, indexed by plane, row and column
  bit          decisions        [MAX_PLANES][MAX_LINE][MAX_LINE];
  int unsigned row_n;
  int unsigned col_n;
  int unsigned depth_n;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned failing_seen = 0;
  string       test_name;

  // a small store alone, to update words in consecutive cycles
  localparam int unsigned STORE_DEPTH = 4;
  localparam int unsigned STORE_WIDTH = 8;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);

  logic [ NUM_ENGINES-1:0]                   store_valid = '0;
  logic [ NUM_ENGINES-1:0][             3:0] store_bank = '0;
  logic [ NUM_ENGINES-1:0][STORE_ADDR_W-1:0] store_addr = '0;
  logic [ NUM_ENGINES-1:0][ STORE_WIDTH-1:0] store_data = '0;
  logic [ NUM_ENGINES-1:0]                   store_fresh = '0;
  logic                                      store_read = 1'b0;
  logic [STORE_ADDR_W-1:0]                   store_read_addr = '0;
  logic [   NUM_BANKS-1:0][ STORE_WIDTH-1:0] store_read_data;
  logic                                      store_busy;

  vx_convergence_cube_store #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_WIDTH)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .update_valid(store_valid),
      .update_bank (store_bank),
      .update_addr (store_addr),
      .update_data (store_data),
      .update_fresh(store_fresh),
      .pass_read   (store_read),
      .pass_addr   (store_read_addr),
      .pass_data   (store_read_data),
      .busy        (store_busy)
  );

  logic [STORE_WIDTH-1:0] store_reference[NUM_BANKS][STORE_DEPTH];
  int unsigned store_words_checked = 0;
  int unsigned store_back_to_back = 0;

  // every engine to a bank of its own, each word fresh first, then random
  // updates of few words with and without gaps
  task automatic run_store(int unsigned cycles);
    int unsigned bank_of   [NUM_ENGINES];
    int          last_cycle[  NUM_BANKS] [STORE_DEPTH];
    int unsigned swap;
    int unsigned other;
    int          now;
    now = 0;
    foreach (last_cycle[b, a]) last_cycle[b][a] = -2;
    for (int c = 0; c < int'(STORE_DEPTH + cycles); c++) begin
      for (int unsigned e = 0; e < NUM_ENGINES; e++) bank_of[e] = e;
      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        other = $urandom_range(NUM_ENGINES - 1);
        swap = bank_of[e];
        bank_of[e] = bank_of[other];
        bank_of[other] = swap;
      end
      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        store_valid[e] = c < STORE_DEPTH || $urandom_range(3) != 0;
        store_bank[e]  = 4'(bank_of[e]);
        store_addr[e]  = c < STORE_DEPTH ? STORE_ADDR_W'(c) : STORE_ADDR_W'($urandom_range(1));
        store_data[e]  = STORE_WIDTH'($urandom);
        store_fresh[e] = c < STORE_DEPTH || $urandom_range(7) == 0;
        if (store_valid[e]) begin
          if (last_cycle[bank_of[e]][store_addr[e]] == now - 1) store_back_to_back++;
          last_cycle[bank_of[e]][store_addr[e]] = now;
          store_reference[bank_of[e]][store_addr[e]] = store_fresh[e] ? store_data[e]
              : store_reference[bank_of[e]][store_addr[e]] ^ store_data[e];
        end
      end
      @(negedge clk);
      now++;
      if (c >= int'(STORE_DEPTH) && $urandom_range(7) == 0) begin
        store_valid = '0;
        @(negedge clk);
        now++;
        if ($urandom_range(1) == 0) begin
          @(negedge clk);
          now++;
        end
      end
    end
    store_valid = '0;
    @(negedge clk);
    while (store_busy) @(negedge clk);

    for (int unsigned a = 0; a < STORE_DEPTH; a++) begin
      store_read = 1'b1;
      store_read_addr = STORE_ADDR_W'(a);
      @(negedge clk);
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        store_words_checked++;
        if (store_read_data[b] !== store_reference[b][a]) begin
          errors++;
          $display("error: store bank %0d word %0d is %h, expected %h", b, a, store_read_data[b],
                   store_reference[b][a]);
        end
      end
    end
    store_read = 1'b0;
    @(negedge clk);
  endtask

  // every harness has seen passes with its line failing and with a count of zero
  function automatic bit lines_active();
    for (int h = 0; h < HARNESSES; h++) begin
      if (lines_passes[h] < 8 || lines_failing[h] == 0 || lines_zero[h] == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit decision(dim_e dimension, int unsigned index_a, int unsigned index_b,
                                  int unsigned pos);
    case (dimension)
      DIM_ROW: return decisions[index_a][index_b][pos];
      DIM_COLUMN: return decisions[index_a][pos][index_b];
      default: return decisions[pos][index_a][index_b];
    endcase
  endfunction

  // reference: S1 by the field element of every position and the parity
  function automatic bit line_fails(dim_e dimension, int unsigned index_a, int unsigned index_b);
    code_e             code;
    short_t            shortening;
    int unsigned       length;
    logic        [7:0] s1;
    bit                parity;
    bit                value;
    code = dimension == DIM_ROW ? row_code : dimension == DIM_COLUMN ? col_code : depth_code;
    shortening = dimension == DIM_ROW ? row_short : dimension == DIM_COLUMN ? col_short
        : depth_short;
    length = line_n(code, shortening);
    s1 = '0;
    parity = 1'b0;
    for (int unsigned p = 0; p < length; p++) begin
      value  = decision(dimension, index_a, index_b, p);
      parity = parity ^ value;
      if (value && p < length - 1) begin
        s1 = s1 ^ pos_element(p, code, shortening);
      end
    end
    return s1 != '0 || parity;
  endfunction

  task automatic write_region_beat(logic depth, logic column, int unsigned plane,
                                   int unsigned group, int unsigned step);
    write_region = '{
        depth: depth,
        column: column,
        plane: plane_t'(plane),
        group: 5'(group),
        step: 5'(step)
    };
    write_valid = 1'b1;
    @(negedge clk);
    write_valid = 1'b0;
    if ($urandom_range(2) == 0) begin
      @(negedge clk);
    end
  endtask

  // regions in schedule order, engines past the block with random decisions
  task automatic write_half(dim_e dimension);
    case (dimension)
      DIM_ROW: begin
        for (int unsigned z = 0; z < depth_n; z++) begin
          for (int unsigned g = 0; g < (col_n + 15) / 16; g++) begin
            for (int unsigned j = 0; j < row_n / 8; j++) begin
              for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
                for (int unsigned k = 0; k < LANES; k++) begin
                  write_data[e].decision[k] = 16 * g + e < col_n
                      ? decisions[z][16*g+e][8*j+k] : 1'($urandom);
                end
              end
              write_region_beat(1'b0, 1'b0, z, g, j);
            end
          end
        end
      end
      DIM_COLUMN: begin
        for (int unsigned z = 0; z < depth_n; z++) begin
          for (int unsigned g = 0; g < (row_n + 15) / 16; g++) begin
            for (int unsigned s = 0; s < col_n / 8; s++) begin
              for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
                for (int unsigned k = 0; k < LANES; k++) begin
                  write_data[e].decision[k] = 16 * g + e < row_n
                      ? decisions[z][8*s+k][16*g+e] : 1'($urandom);
                end
              end
              write_region_beat(1'b0, 1'b1, z, g, s);
            end
          end
        end
      end
      default: begin
        for (int unsigned g = 0; g < col_n / 2; g++) begin
          for (int unsigned s = 0; s < row_n / 8; s++) begin
            for (int unsigned p = 0; p < depth_n / 8; p++) begin
              for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
                for (int unsigned k = 0; k < LANES; k++) begin
                  write_data[e].decision[k] = decisions[8*p+k][2*g+e/8][8*s+e%8];
                end
              end
              write_region_beat(1'b1, 1'b0, p, g, s);
            end
          end
        end
      end
    endcase
  endtask

  // one half-iteration, then the crossing lines against the reference
  task automatic run_half(dim_e dimension);
    int unsigned                  expected_rows;
    int unsigned                  expected_cols;
    int unsigned                  expected_depth;
    logic        [  MAX_3D_N-1:0] expected_row_map;
    logic        [  MAX_3D_N-1:0] expected_col_map;
    logic        [MAX_PLANES-1:0] expected_planes;

    @(negedge clk);
    half_start = 1'b1;
    start_dim  = dimension;
    @(negedge clk);
    half_start = 1'b0;
    repeat (3) @(negedge clk);
    write_half(dimension);
    half_end = 1'b1;
    @(negedge clk);
    half_end = 1'b0;
    while (busy) begin
      @(negedge clk);
    end

    expected_rows = 0;
    expected_cols = 0;
    expected_depth = 0;
    expected_row_map = '0;
    expected_col_map = '0;
    expected_planes = '0;
    for (int unsigned z = 0; z < depth_n; z++) begin
      for (int unsigned r = 0; r < col_n; r++) begin
        if (line_fails(DIM_ROW, z, r)) begin
          expected_rows++;
          expected_row_map[r] = 1'b1;
          expected_planes[z]  = expected_planes[z] || dimension != DIM_ROW;
        end
      end
      for (int unsigned c = 0; c < row_n; c++) begin
        if (line_fails(DIM_COLUMN, z, c)) begin
          expected_cols++;
          expected_col_map[c] = 1'b1;
          expected_planes[z]  = expected_planes[z] || dimension != DIM_COLUMN;
        end
      end
    end
    for (int unsigned r = 0; r < col_n; r++) begin
      for (int unsigned c = 0; c < row_n; c++) begin
        if (line_fails(DIM_DEPTH, r, c)) begin
          expected_depth++;
        end
      end
    end

    checks++;
    failing_seen += expected_rows + expected_cols + expected_depth;
    if (dimension != DIM_ROW && (32'(row_count) != expected_rows || row_map != expected_row_map))
    begin
      errors++;
      $display("error: %s rows %0d map %h, expected %0d map %h", dimension.name(), row_count,
               row_map, expected_rows, expected_row_map);
    end
    if (dimension != DIM_COLUMN && (32'(col_count) != expected_cols
        || col_map != expected_col_map)) begin
      errors++;
      $display("error: %s columns %0d map %h, expected %0d map %h", dimension.name(), col_count,
               col_map, expected_cols, expected_col_map);
    end
    if (dimension != DIM_DEPTH && 32'(depth_count) != expected_depth) begin
      errors++;
      $display("error: %s depth lines %0d, expected %0d", dimension.name(), depth_count,
               expected_depth);
    end
    if (plane_map != expected_planes) begin
      errors++;
      $display("error: %s planes %h, expected %h", dimension.name(), plane_map, expected_planes);
    end
  endtask

  // a codeword (all zero) with flipped positions, among them extension positions
  task automatic run_block(code_e row_code_value, short_t row_short_value, code_e col_code_value,
                           short_t col_short_value, code_e depth_code_value,
                           short_t depth_short_value, int unsigned flips);
    row_code = row_code_value;
    row_short = row_short_value;
    col_code = col_code_value;
    col_short = col_short_value;
    depth_code = depth_code_value;
    depth_short = depth_short_value;
    row_n = line_n(row_code, row_short);
    col_n = line_n(col_code, col_short);
    depth_n = line_n(depth_code, depth_short);
    foreach (decisions[z, r, c]) begin
      decisions[z][r][c] = 1'b0;
    end
    for (int unsigned f = 0; f < flips; f++) begin
      decisions[$urandom_range(depth_n-1)][$urandom_range(col_n-1)][$urandom_range(row_n-1)] ^=
          1'b1;
    end
    if (flips != 0) begin
      decisions[depth_n-1][col_n-1][row_n-1] ^= 1'b1;
      decisions[0][col_n-1][3] ^= 1'b1;
      decisions[depth_n-1][2][row_n-1] ^= 1'b1;
    end
    $display("block %0d x %0d x %0d with %0d flips", row_n, col_n, depth_n, flips);
    @(negedge clk);
    block_start = 1'b1;
    @(negedge clk);
    block_start = 1'b0;
    run_half(DIM_ROW);
    run_half(DIM_COLUMN);
    run_half(DIM_DEPTH);
    run_half(DIM_ROW);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "control_cube";
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_block(CODE_N64, 5'd2, CODE_N64, 5'd3, CODE_N64, 5'd4, 5);
    run_block(CODE_N128, 5'd8, CODE_N64, 5'd4, CODE_N64, 5'd4, 12);
    run_block(CODE_N64, 5'd3, CODE_N64, 5'd3, CODE_N64, 5'd3, 0);
    run_block(CODE_N64, 5'd4, CODE_N128, 5'd8, CODE_N64, 5'd4, 40);
    for (int unsigned r = 0; r < 8; r++) run_store(200);
    for (int c = 0; c < 40000 && !lines_active(); c++) @(negedge clk);
    $display("%0d half-iterations checked, %0d failing lines expected", checks, failing_seen);
    $display("%0d store words checked after %0d updates of a word in consecutive cycles",
             store_words_checked, store_back_to_back);
    for (int h = 0; h < HARNESSES; h++) begin
      $display("%s lines: %0d passes, %0d with the line failing, %0d with a count of zero",
               LINE_NAMES[h], lines_passes[h], lines_failing[h], lines_zero[h]);
    end
    if (errors == 0 && checks == 16 && failing_seen > 0
        && store_words_checked == 8 * NUM_BANKS * STORE_DEPTH && store_back_to_back > 100
        && lines_active()) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
