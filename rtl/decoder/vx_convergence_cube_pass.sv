module vx_convergence_cube_pass
  import vx_pkg::*;
#(
    localparam int unsigned ROW_ENTRY_W = 8,
    localparam int unsigned WORD_W = LANES * ROW_ENTRY_W,
    localparam int unsigned ROW_ADDR_W = $clog2(MAX_FLAT_ROWS / NUM_BANKS),
    localparam int unsigned WORD_ADDR_W = $clog2(MAX_PLANES / NUM_BANKS) + 3
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           start,
    input  dim_e                                           dimension,
    input  logic        [            3:0]                  row_words,
    input  logic        [            3:0]                  col_words,
    input  logic        [            3:0]                  depth_words,
    output logic                                           row_read,
    output logic        [ ROW_ADDR_W-1:0]                  row_addr,
    input  logic        [  NUM_BANKS-1:0][ROW_ENTRY_W-1:0] row_data,
    output logic                                           col_read,
    output logic        [WORD_ADDR_W-1:0]                  col_addr,
    input  logic        [  NUM_BANKS-1:0][     WORD_W-1:0] col_data,
    output logic                                           depth_read,
    output logic        [WORD_ADDR_W-1:0]                  depth_addr,
    input  logic        [  NUM_BANKS-1:0][     WORD_W-1:0] depth_data,
    output logic                                           busy,
    output line_count_t                                    row_count,
    output line_count_t                                    col_count,
    output line_count_t                                    depth_count,
    output logic        [   MAX_3D_N-1:0]                  row_map,
    output logic        [   MAX_3D_N-1:0]                  col_map,
    output logic        [ MAX_PLANES-1:0]                  plane_map
);

  localparam int unsigned CHUNK_W = $clog2(LANES + 1);
  localparam int unsigned SUM_W = $clog2(NUM_BANKS * LANES + 1);

  logic [6:0] col_n;
  logic [6:0] depth_n;

  assign col_n   = {col_words, 3'b000};
  assign depth_n = {depth_words, 3'b000};

  // sequence of the row store: groups of sixteen flat rows, each starting at
  // row r of plane z, of which the upper eight can be rows 0 to 7 of plane z+1
  logic                  row_run;
  logic [ROW_ADDR_W-1:0] row_group;
  logic [           5:0] row_plane;
  logic [           5:0] row_first;
  logic [           6:0] row_next;
  logic                  row_wrap;

  assign row_next = 7'(row_first) + 7'd16;
  assign row_wrap = row_next >= col_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_run   <= 1'b0;
      row_group <= '0;
      row_plane <= '0;
      row_first <= '0;
    end else if (start) begin
      row_run   <= dimension != DIM_ROW;
      row_group <= '0;
      row_plane <= '0;
      row_first <= '0;
    end else if (row_run) begin
      row_group <= row_group + 1'b1;
      row_first <= row_wrap ? 6'(row_next - col_n) : 6'(row_next);
      if (row_wrap) begin
        row_plane <= row_plane + 1'b1;
        if (7'(row_plane) + 7'd1 >= depth_n) begin
          row_run <= 1'b0;
        end
      end
    end
  end

  assign row_read = row_run;
  assign row_addr = row_group;

  // sequences of the word stores: word j of quarter z div 16 or r div 16 lies
  // at quarter n_r'/8 + j, so the pass reads consecutive addresses
  logic                   col_run;
  logic [            1:0] col_quarter;
  logic [            2:0] col_word;
  logic [WORD_ADDR_W-1:0] col_index;
  logic                   depth_run;
  logic [            1:0] depth_quarter;
  logic [            2:0] depth_word;
  logic [WORD_ADDR_W-1:0] depth_index;
  logic [            1:0] plane_quarters;
  logic [            1:0] row_quarters;
  logic                   col_word_last;
  logic                   depth_word_last;

  assign plane_quarters = 2'((depth_words - 1'b1) >> 1);
  assign row_quarters = 2'((col_words - 1'b1) >> 1);
  assign col_word_last = 4'(col_word) + 1'b1 == row_words;
  assign depth_word_last = 4'(depth_word) + 1'b1 == row_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_run       <= 1'b0;
      col_quarter   <= '0;
      col_word      <= '0;
      col_index     <= '0;
      depth_run     <= 1'b0;
      depth_quarter <= '0;
      depth_word    <= '0;
      depth_index   <= '0;
    end else if (start) begin
      col_run       <= dimension != DIM_COLUMN;
      col_quarter   <= '0;
      col_word      <= '0;
      col_index     <= '0;
      depth_run     <= dimension != DIM_DEPTH;
      depth_quarter <= '0;
      depth_word    <= '0;
      depth_index   <= '0;
    end else begin
      if (col_run) begin
        col_index <= col_index + 1'b1;
        col_word  <= col_word_last ? '0 : col_word + 1'b1;
        if (col_word_last) begin
          col_quarter <= col_quarter + 1'b1;
          if (col_quarter == plane_quarters) begin
            col_run <= 1'b0;
          end
        end
      end
      if (depth_run) begin
        depth_index <= depth_index + 1'b1;
        depth_word  <= depth_word_last ? '0 : depth_word + 1'b1;
        if (depth_word_last) begin
          depth_quarter <= depth_quarter + 1'b1;
          if (depth_quarter == row_quarters) begin
            depth_run <= 1'b0;
          end
        end
      end
    end
  end

  assign col_read   = col_run;
  assign col_addr   = col_index;
  assign depth_read = depth_run;
  assign depth_addr = depth_index;

  // read stage context
  logic       row_read_q;
  logic [5:0] row_plane_q;
  logic [5:0] row_first_q;
  logic [3:0] row_rotation_q;
  logic       col_read_q;
  logic [1:0] col_quarter_q;
  logic [2:0] col_word_q;
  logic       depth_read_q;
  logic [1:0] depth_quarter_q;
  logic       depth_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_read_q   <= 1'b0;
      col_read_q   <= 1'b0;
      depth_read_q <= 1'b0;
    end else begin
      row_read_q   <= row_read;
      col_read_q   <= col_read;
      depth_read_q <= depth_read;
    end
  end

  always_ff @(posedge clk) begin
    row_plane_q     <= row_plane;
    row_first_q     <= row_first;
    row_rotation_q  <= col_words[0] ? {row_plane[3:1], 1'b0} : {row_plane[2:0], 1'b0};
    col_quarter_q   <= col_quarter;
    col_word_q      <= col_word;
    depth_quarter_q <= depth_quarter;
    depth_word_q    <= depth_word[0];
  end

  // failing lines of each read, ordered by row or plane
  logic                            row_fail_valid;
  logic [          7:0]            row_fail_low;
  logic [          7:0]            row_fail_high;
  logic                            row_high_same;
  logic [          5:0]            row_fail_plane;
  logic [          5:0]            row_fail_first;
  logic                            col_fail_valid;
  logic [NUM_BANKS-1:0][LANES-1:0] col_fail;
  logic [          1:0]            col_fail_quarter;
  logic [          2:0]            col_fail_word;
  logic                            depth_fail_valid;
  logic [NUM_BANKS-1:0][LANES-1:0] depth_fail;
  logic [NUM_BANKS-1:0]            row_bank_fail;
  logic [NUM_BANKS-1:0]            row_line_fail;
  logic [NUM_BANKS-1:0][LANES-1:0] col_line_fail;
  logic [NUM_BANKS-1:0][LANES-1:0] depth_line_fail;
  logic                            high_same;
  logic                            high_in_block;

  assign high_same = 7'(row_first_q) + 7'd8 < col_n;
  assign high_in_block = high_same || 7'(row_plane_q) + 7'd1 < depth_n;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      row_bank_fail[b] = row_data[b] != '0;
    end
    for (int i = 0; i < NUM_BANKS; i++) begin
      row_line_fail[i] = row_bank_fail[4'(i)+row_rotation_q];
      for (int l = 0; l < LANES; l++) begin
        col_line_fail[i][l] = col_data[4'(i)^{col_word_q[0], 3'b000}][ROW_ENTRY_W*l+:ROW_ENTRY_W]
            != '0 && 7'({col_quarter_q, 4'(i)}) < depth_n;
        depth_line_fail[i][l] = depth_data[4'(i)^{depth_word_q, 3'b000}][ROW_ENTRY_W*l+:ROW_ENTRY_W]
            != '0 && 7'({depth_quarter_q, 4'(i)}) < col_n;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_fail_valid   <= 1'b0;
      col_fail_valid   <= 1'b0;
      depth_fail_valid <= 1'b0;
    end else begin
      row_fail_valid   <= row_read_q;
      col_fail_valid   <= col_read_q;
      depth_fail_valid <= depth_read_q;
    end
  end

  always_ff @(posedge clk) begin
    row_fail_low     <= row_line_fail[7:0];
    row_fail_high    <= high_in_block ? row_line_fail[15:8] : '0;
    row_high_same    <= high_same;
    row_fail_plane   <= row_plane_q;
    row_fail_first   <= row_first_q;
    col_fail         <= col_line_fail;
    col_fail_quarter <= col_quarter_q;
    col_fail_word    <= col_word_q;
    depth_fail       <= depth_line_fail;
  end

  // counts of every plane or row of a word read
  logic                              col_chunk_valid;
  logic [NUM_BANKS-1:0][CHUNK_W-1:0] col_chunk;
  logic                              depth_chunk_valid;
  logic [NUM_BANKS-1:0][CHUNK_W-1:0] depth_chunk;
  logic [    SUM_W-1:0]              col_sum;
  logic [    SUM_W-1:0]              depth_sum;
  logic [    LANES-1:0]              col_lanes;
  logic [NUM_BANKS-1:0]              col_planes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_chunk_valid   <= 1'b0;
      depth_chunk_valid <= 1'b0;
    end else begin
      col_chunk_valid   <= col_fail_valid;
      depth_chunk_valid <= depth_fail_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_BANKS; i++) begin
      col_chunk[i]   <= CHUNK_W'($countones(col_fail[i]));
      depth_chunk[i] <= CHUNK_W'($countones(depth_fail[i]));
    end
  end

  always_comb begin
    col_sum    = '0;
    depth_sum  = '0;
    col_lanes  = '0;
    col_planes = '0;
    for (int i = 0; i < NUM_BANKS; i++) begin
      col_sum       = col_sum + SUM_W'(col_chunk[i]);
      depth_sum     = depth_sum + SUM_W'(depth_chunk[i]);
      col_lanes     = col_lanes | col_fail[i];
      col_planes[i] = col_fail[i] != '0;
    end
  end

  // counts and maps of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_count   <= '0;
      col_count   <= '0;
      depth_count <= '0;
      row_map     <= '0;
      col_map     <= '0;
      plane_map   <= '0;
    end else if (start) begin
      row_count   <= '0;
      col_count   <= '0;
      depth_count <= '0;
      row_map     <= '0;
      col_map     <= '0;
      plane_map   <= '0;
    end else begin
      if (row_fail_valid) begin
        row_count <= row_count + line_count_t'($countones({row_fail_low, row_fail_high}));
        row_map <= row_map | (MAX_3D_N'(row_fail_low) << row_fail_first)
            | (row_high_same ? MAX_3D_N'(row_fail_high) << (row_fail_first + 6'd8)
            : MAX_3D_N'(row_fail_high));
      end
      if (col_fail_valid) begin
        col_map <= col_map | (MAX_3D_N'(col_lanes) << {col_fail_word, 3'b000});
      end
      if (col_chunk_valid) begin
        col_count <= col_count + line_count_t'(col_sum);
      end
      if (depth_chunk_valid) begin
        depth_count <= depth_count + line_count_t'(depth_sum);
      end
      plane_map <= plane_map
          | (row_fail_valid ? MAX_PLANES'(row_fail_low != '0 || (row_high_same && row_fail_high != '0))
          << row_fail_plane : '0)
          | (row_fail_valid && !row_high_same && row_fail_high != '0 ?
          MAX_PLANES'(1) << (row_fail_plane + 1'b1) : '0)
          | (col_fail_valid ? MAX_PLANES'(col_planes) << {col_fail_quarter, 4'b0000} : '0);
    end
  end

  assign busy = row_run || col_run || depth_run || row_read_q || col_read_q || depth_read_q
      || row_fail_valid || col_fail_valid || depth_fail_valid || col_chunk_valid
      || depth_chunk_valid;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("vx_convergence_cube_pass: pass started while one runs");

  a_row_group_in_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_run |-> 32'(row_group) < MAX_FLAT_ROWS / NUM_BANKS)
  else $error("vx_convergence_cube_pass: row group %0d past the store", $sampled(row_group));

  a_col_addr_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_run |-> 32'(col_addr) == 32'(col_quarter) * 32'(row_words) + 32'(col_word))
  else $error("vx_convergence_cube_pass: column word address %0d", $sampled(col_addr));

  a_depth_addr_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      depth_run |-> 32'(depth_addr) == 32'(depth_quarter) * 32'(row_words) + 32'(depth_word))
  else $error("vx_convergence_cube_pass: depth word address %0d", $sampled(depth_addr));
`endif

endmodule
