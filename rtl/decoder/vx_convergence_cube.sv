module vx_convergence_cube
  import vx_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          block_start,
    input  code_e                         row_code_in,
    input  short_t                        row_short,
    input  code_e                         col_code_in,
    input  short_t                        col_short,
    input  code_e                         depth_code_in,
    input  short_t                        depth_short,
    input  logic                          half_start,
    input  dim_e                          start_dim,
    input  logic                          half_end,
    input  logic                          write_valid,
    input  region_t                       write_region,
    input  engine_out_t [NUM_ENGINES-1:0] write_data,
    output logic                          busy,
    output line_count_t                   row_count,
    output line_count_t                   col_count,
    output line_count_t                   depth_count,
    output logic        [   MAX_3D_N-1:0] row_map,
    output logic        [   MAX_3D_N-1:0] col_map,
    output logic        [ MAX_PLANES-1:0] plane_map
);

  localparam int unsigned ROW_ENTRY_W = 8;
  localparam int unsigned WORD_W = LANES * ROW_ENTRY_W;
  localparam int unsigned MIN_3D_N = line_n(CODE_N64, short_t'(short_max(CODE_N64)));

  // A word store bank holds ceil(n/16) n_r'/8 words, where n is n_d' for the
  // column store and n_c' for the depth store. The largest count over the
  // legal shapes (every line 32 to 64 long, at most 65,536 positions) is 18,
  // from 48 x 32 x 40 and 48 x 40 x 32.
  function automatic int unsigned word_store_depth();
    int unsigned depth;
    int unsigned words;
    depth = 0;
    for (int unsigned outer = MIN_3D_N; outer <= MAX_3D_N; outer += LANES) begin
      for (int unsigned row = MIN_3D_N; row <= MAX_3D_N; row += LANES) begin
        words = ((outer + NUM_BANKS - 1) / NUM_BANKS) * (row / LANES);
        if (outer * row * MIN_3D_N <= BLOCK_POSITIONS && words > depth) begin
          depth = words;
        end
      end
    end
    return depth;
  endfunction

  localparam int unsigned ROW_DEPTH = MAX_FLAT_ROWS / NUM_BANKS;
  localparam int unsigned WORD_DEPTH = word_store_depth();
  localparam int unsigned ROW_ADDR_W = $clog2(ROW_DEPTH);
  localparam int unsigned WORD_ADDR_W = $clog2(WORD_DEPTH);

  // block geometry
  code_e       row_code;
  code_e       col_code;
  code_e       depth_code;
  logic  [3:0] row_words;
  logic  [3:0] col_words;
  logic  [3:0] depth_words;
  logic  [5:0] row_last;
  logic  [5:0] col_last;
  logic  [5:0] depth_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_code    <= CODE_N64;
      col_code    <= CODE_N64;
      depth_code  <= CODE_N64;
      row_words   <= '0;
      col_words   <= '0;
      depth_words <= '0;
      row_last    <= '0;
      col_last    <= '0;
      depth_last  <= '0;
    end else if (block_start) begin
      row_code    <= row_code_in;
      col_code    <= col_code_in;
      depth_code  <= depth_code_in;
      row_words   <= 4'(line_words(row_code_in, row_short));
      col_words   <= 4'(line_words(col_code_in, col_short));
      depth_words <= 4'(line_words(depth_code_in, depth_short));
      row_last    <= 6'(line_n(row_code_in, row_short) - 1);
      col_last    <= 6'(line_n(col_code_in, col_short) - 1);
      depth_last  <= 6'(line_n(depth_code_in, depth_short) - 1);
    end
  end

  // dimension of the half-iteration
  dim_e dimension;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dimension <= DIM_ROW;
    end else if (half_start) begin
      dimension <= start_dim;
    end
  end

  // update terms
  logic                                    terms_busy;
  logic [NUM_ENGINES-1:0]                  row_valid;
  logic [NUM_ENGINES-1:0][            3:0] row_bank;
  logic [NUM_ENGINES-1:0][ ROW_ADDR_W-1:0] row_addr;
  logic [NUM_ENGINES-1:0][ROW_ENTRY_W-1:0] row_data;
  logic [NUM_ENGINES-1:0]                  row_fresh;
  logic [NUM_ENGINES-1:0]                  col_valid;
  logic [NUM_ENGINES-1:0][            3:0] col_bank;
  logic [NUM_ENGINES-1:0][WORD_ADDR_W-1:0] col_addr;
  logic [NUM_ENGINES-1:0][     WORD_W-1:0] col_data;
  logic [NUM_ENGINES-1:0]                  col_fresh;
  logic [NUM_ENGINES-1:0]                  depth_valid;
  logic [NUM_ENGINES-1:0][            3:0] depth_bank;
  logic [NUM_ENGINES-1:0][WORD_ADDR_W-1:0] depth_addr;
  logic [NUM_ENGINES-1:0][     WORD_W-1:0] depth_data;
  logic [NUM_ENGINES-1:0]                  depth_fresh;

  vx_convergence_cube_terms u_terms (
      .clk         (clk),
      .rst_n       (rst_n),
      .dimension   (dimension),
      .row_code    (row_code),
      .col_code    (col_code),
      .depth_code  (depth_code),
      .row_last    (row_last),
      .col_last    (col_last),
      .depth_last  (depth_last),
      .row_words   (row_words),
      .col_words   (col_words),
      .write_valid (write_valid),
      .write_region(write_region),
      .write_data  (write_data),
      .busy        (terms_busy),
      .row_valid   (row_valid),
      .row_bank    (row_bank),
      .row_addr    (row_addr),
      .row_data    (row_data),
      .row_fresh   (row_fresh),
      .col_valid   (col_valid),
      .col_bank    (col_bank),
      .col_addr    (col_addr),
      .col_data    (col_data),
      .col_fresh   (col_fresh),
      .depth_valid (depth_valid),
      .depth_bank  (depth_bank),
      .depth_addr  (depth_addr),
      .depth_data  (depth_data),
      .depth_fresh (depth_fresh)
  );

  // stores of the row, column and depth lines
  logic                                    row_read;
  logic [ ROW_ADDR_W-1:0]                  row_read_addr;
  logic [  NUM_BANKS-1:0][ROW_ENTRY_W-1:0] row_read_data;
  logic                                    col_read;
  logic [WORD_ADDR_W-1:0]                  col_read_addr;
  logic [  NUM_BANKS-1:0][     WORD_W-1:0] col_read_data;
  logic                                    depth_read;
  logic [WORD_ADDR_W-1:0]                  depth_read_addr;
  logic [  NUM_BANKS-1:0][     WORD_W-1:0] depth_read_data;
  logic                                    row_store_busy;
  logic                                    col_store_busy;
  logic                                    depth_store_busy;

  vx_convergence_cube_store #(
      .DEPTH(ROW_DEPTH),
      .WIDTH(ROW_ENTRY_W)
  ) u_row_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .update_valid(row_valid),
      .update_bank (row_bank),
      .update_addr (row_addr),
      .update_data (row_data),
      .update_fresh(row_fresh),
      .pass_read   (row_read),
      .pass_addr   (row_read_addr),
      .pass_data   (row_read_data),
      .busy        (row_store_busy)
  );

  vx_convergence_cube_store #(
      .DEPTH(WORD_DEPTH),
      .WIDTH(WORD_W)
  ) u_col_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .update_valid(col_valid),
      .update_bank (col_bank),
      .update_addr (col_addr),
      .update_data (col_data),
      .update_fresh(col_fresh),
      .pass_read   (col_read),
      .pass_addr   (col_read_addr),
      .pass_data   (col_read_data),
      .busy        (col_store_busy)
  );

  vx_convergence_cube_store #(
      .DEPTH(WORD_DEPTH),
      .WIDTH(WORD_W)
  ) u_depth_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .update_valid(depth_valid),
      .update_bank (depth_bank),
      .update_addr (depth_addr),
      .update_data (depth_data),
      .update_fresh(depth_fresh),
      .pass_read   (depth_read),
      .pass_addr   (depth_read_addr),
      .pass_data   (depth_read_data),
      .busy        (depth_store_busy)
  );

  // pass over the crossing lines once the last update has landed
  logic updates_busy;
  logic pass_pending;
  logic pass_start;
  logic pass_busy;

  assign updates_busy = terms_busy || row_store_busy || col_store_busy || depth_store_busy;
  assign pass_start   = pass_pending && !updates_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_pending <= 1'b0;
    end else if (half_end) begin
      pass_pending <= 1'b1;
    end else if (pass_start) begin
      pass_pending <= 1'b0;
    end
  end

  vx_convergence_cube_pass u_pass (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (pass_start),
      .dimension  (dimension),
      .row_words  (row_words),
      .col_words  (col_words),
      .depth_words(depth_words),
      .row_read   (row_read),
      .row_addr   (row_read_addr),
      .row_data   (row_read_data),
      .col_read   (col_read),
      .col_addr   (col_read_addr),
      .col_data   (col_read_data),
      .depth_read (depth_read),
      .depth_addr (depth_read_addr),
      .depth_data (depth_read_data),
      .busy       (pass_busy),
      .row_count  (row_count),
      .col_count  (col_count),
      .depth_count(depth_count),
      .row_map    (row_map),
      .col_map    (col_map),
      .plane_map  (plane_map)
  );

  assign busy = pass_pending || pass_busy || updates_busy;

`ifndef SYNTHESIS
  a_no_write_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !pass_pending && !pass_busy)
  else $error("vx_convergence_cube: write during the pass of a half-iteration");

  a_half_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) half_start |-> !busy)
  else $error("vx_convergence_cube: half-iteration started before the pass ended");
`endif

endmodule
