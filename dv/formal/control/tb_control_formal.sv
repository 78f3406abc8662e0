module tb_control_formal;

  import vx_pkg::*;

  localparam int unsigned CYCLES = 40000;

  string test_name;
  logic  clk;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ring
  logic ring_load_start;
  logic ring_load_done;
  logic ring_decide;
  logic ring_done;
  logic ring_unload_done;
  logic ring_return_en;
  logic ring_return_done;

  vx_control_ring_formal u_ring (
      .clk                (clk),
      .load_start_request (ring_load_start),
      .load_done_request  (ring_load_done),
      .decide_request     (ring_decide),
      .done_request       (ring_done),
      .unload_done_request(ring_unload_done),
      .return_en_request  (ring_return_en),
      .return_done_request(ring_return_done)
  );

  // success
  logic                        success_start;
  logic                        success_half_start;
  logic                        success_write;
  logic                        success_report;
  logic                        success_end;
  logic [HALF_ITER_W-1:0]      success_limit;
  logic                        success_early;
  logic                        success_overload;
  logic                        success_row_only;
  logic [           63:0]      success_map;
  logic [           63:0]      success_dead;
  logic [           63:0]      success_rows;
  logic [           63:0]      success_cols;
  logic [           15:0][7:0] success_decisions;
  logic [           15:0]      success_codewords;
  logic [           15:0][3:0] success_stages;

  vx_control_success_formal u_success (
      .clk               (clk),
      .start_request     (success_start),
      .half_start_request(success_half_start),
      .write_request     (success_write),
      .report_request    (success_report),
      .end_request       (success_end),
      .max_half_iters    (success_limit),
      .early_term_en     (success_early),
      .erasure_overload  (success_overload),
      .row_only          (success_row_only),
      .row_map           (success_map),
      .dead_rows         (success_dead),
      .load_rows         (success_rows),
      .load_cols         (success_cols),
      .decisions         (success_decisions),
      .codewords         (success_codewords),
      .stage_request     (success_stages)
  );

  // success of 3D blocks
  logic                        cube_start;
  logic                        cube_half_start;
  logic                        cube_write;
  logic                        cube_report;
  logic                        cube_narrow;
  logic                        cube_end;
  logic [HALF_ITER_W-1:0]      cube_limit;
  logic                        cube_early;
  logic                        cube_overload;
  line_count_t                 cube_fail_rows;
  line_count_t                 cube_fail_cols;
  line_count_t                 cube_fail_depth;
  logic [           15:0]      cube_codewords;
  logic [           15:0][3:0] cube_stages;

  vx_control_success_3d_formal u_success_3d (
      .clk               (clk),
      .start_request     (cube_start),
      .half_start_request(cube_half_start),
      .write_request     (cube_write),
      .report_request    (cube_report),
      .report_narrow     (cube_narrow),
      .end_request       (cube_end),
      .max_half_iters    (cube_limit),
      .early_term_en     (cube_early),
      .erasure_overload  (cube_overload),
      .load_fail_rows    (cube_fail_rows),
      .load_fail_cols    (cube_fail_cols),
      .load_fail_depth   (cube_fail_depth),
      .codewords         (cube_codewords),
      .stage_request     (cube_stages)
  );

  // completion
  logic                        completion_load_start;
  logic                        completion_load_done;
  logic                        completion_unload_done;
  logic                        completion_return_done;
  logic                        completion_return_en;
  logic                        completion_early;
  logic [HALF_ITER_W-1:0]      completion_limit;
  logic                        completion_row_only;
  logic [           63:0]      completion_map;
  logic [           63:0]      completion_rows;
  logic [           63:0]      completion_cols;
  logic [           15:0]      completion_codewords;
  logic [NUM_ENGINES-1:0][3:0] completion_stages;

  vx_control_completion_formal u_completion (
      .clk                (clk),
      .load_start_request (completion_load_start),
      .load_done_request  (completion_load_done),
      .unload_done_request(completion_unload_done),
      .return_done_request(completion_return_done),
      .return_en          (completion_return_en),
      .early_term_en      (completion_early),
      .max_half_iters     (completion_limit),
      .row_only           (completion_row_only),
      .row_map            (completion_map),
      .load_rows          (completion_rows),
      .load_cols          (completion_cols),
      .report_codeword    (completion_codewords),
      .stage_request      (completion_stages)
  );

  // enable counter
  logic                        enable_clear;
  logic [NUM_ENGINES-1:0][3:0] enable_stages;

  vx_control_enable_formal u_enable (
      .clk                (clk),
      .block_clear_request(enable_clear),
      .stage_enable       (enable_stages)
  );

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // a few rows of each group, or of some groups only
  function automatic logic [63:0] sparse_rows();
    logic [63:0] value;
    value = '0;
    while (value == '0) begin
      for (int g = 0; g < 4; g++) begin
        if (chance(60)) begin
          value[16*g+:16] = 16'($urandom) & 16'($urandom);
        end
      end
    end
    return value;
  endfunction

  function automatic logic [63:0] mostly_ones(int unsigned percent);
    logic [63:0] value;
    value = '1;
    if (chance(percent)) begin
      value[$urandom_range(63, 0)] = 1'b0;
    end
    return value;
  endfunction

  // free inputs, redrawn at every falling edge
  // Decisions are mostly zero and reports mostly codewords, so that blocks
  // converge often enough to report success.
  always @(negedge clk) begin
    logic row_only_draw;
    ring_load_start <= chance(40);
    ring_load_done <= chance(20);
    ring_decide <= chance(30);
    ring_done <= chance(30);
    ring_unload_done <= chance(20);
    ring_return_en <= chance(50);
    ring_return_done <= chance(20);

    success_start <= chance(20);
    success_half_start <= chance(50);
    success_write <= chance(80);
    success_report <= chance(50);
    success_end <= chance(30);
    row_only_draw = chance(30);
    success_row_only <= row_only_draw;
    success_limit <= HALF_ITER_W'($urandom_range(row_only_draw ? 1 : MAX_HALF_ITERS, 0));
    success_early <= chance(70);
    success_overload <= !row_only_draw && chance(5);
    success_map <= sparse_rows();
    success_dead <= chance(20) ? 64'(1) << $urandom_range(63, 0) : '0;
    success_rows <= mostly_ones(30);
    success_cols <= mostly_ones(30);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      success_decisions[e] <= chance(2) ? 8'($urandom) : 8'h00;
      success_stages[e] <= chance(60) ? 4'($urandom) : 4'h0;
    end
    success_codewords <= chance(80) ? 16'hffff : 16'($urandom);

    completion_load_start <= chance(30);
    completion_load_done <= chance(10);
    completion_unload_done <= chance(10);
    completion_return_done <= chance(10);
    row_only_draw = chance(20);
    completion_row_only <= row_only_draw;
    completion_return_en <= !row_only_draw && chance(50);
    completion_early <= chance(50);
    completion_limit <= HALF_ITER_W'($urandom_range(row_only_draw ? 1 : MAX_HALF_ITERS, 0));
    completion_map <= sparse_rows();
    completion_rows <= mostly_ones(50);
    completion_cols <= mostly_ones(50);
    completion_codewords <= chance(70) ? 16'hffff : 16'($urandom);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      completion_stages[e] <= 4'($urandom);
      enable_stages[e] <= 4'($urandom);
    end
    enable_clear <= chance(5);
  end

  // 3D blocks draw from their own process, so that the draws above keep their sequence
  always @(negedge clk) begin
    cube_start <= chance(20);
    cube_half_start <= chance(50);
    cube_write <= chance(90);
    cube_report <= chance(10);
    cube_narrow <= chance(20);
    cube_end <= chance(30);
    cube_limit <= HALF_ITER_W'($urandom_range(MAX_HALF_ITERS, 0));
    cube_early <= chance(70);
    cube_overload <= chance(5);
    cube_fail_rows <= chance(70) ? '0 : line_count_t'($urandom_range(40, 1));
    cube_fail_cols <= chance(70) ? '0 : line_count_t'($urandom_range(40, 1));
    cube_fail_depth <= chance(70) ? '0 : line_count_t'($urandom_range(40, 1));
    cube_codewords <= chance(99) ? 16'hffff : 16'($urandom);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      cube_stages[e] <= chance(60) ? 4'($urandom) : 4'h0;
    end
  end

  // activity counts, so that a run that exercised nothing fails
  int unsigned ring_unloads;
  int unsigned ring_returns;
  int unsigned completion_passes[4];
  int unsigned success_blocks;
  int unsigned success_seen;
  int unsigned success_halves;
  int unsigned success_row_only_blocks;
  int unsigned success_rows_valid;
  int unsigned cube_blocks;
  int unsigned cube_successes;
  int unsigned cube_late_successes;
  int unsigned cube_verdicts[3];
  int unsigned completion_blocks[MAX_HALF_ITERS+1];
  int unsigned completion_row_only_blocks;
  int unsigned completion_row_only_halves;

  initial begin
    ring_unloads = 0;
    ring_returns = 0;
    completion_passes = '{default: 0};
    success_blocks = 0;
    success_seen = 0;
    success_halves = 0;
    success_row_only_blocks = 0;
    success_rows_valid = 0;
    cube_blocks = 0;
    cube_successes = 0;
    cube_late_successes = 0;
    cube_verdicts = '{default: 0};
    completion_blocks = '{default: 0};
    completion_row_only_blocks = 0;
    completion_row_only_halves = 0;
  end

  always @(posedge clk) begin
    if (u_ring.unload_done) ring_unloads++;
    if (u_ring.return_done) ring_returns++;
    if (u_completion.pass_valid && u_completion.pass_region == '0) begin
      completion_passes[u_completion.pass_read_copy]++;
    end
    if (u_success.block_done) begin
      success_blocks++;
      if (u_success.block_status.success) success_seen++;
      if (u_success.block_status.row_only) success_row_only_blocks++;
      if (u_success.block_status.rows_valid) success_rows_valid++;
    end
    if (u_success.half_end) success_halves++;
    if (u_success_3d.block_done) begin
      cube_blocks++;
      if (u_success_3d.block_status.success) begin
        cube_successes++;
        if (u_success_3d.block_status.half_iters >= 3) cube_late_successes++;
      end
    end
    if (u_success_3d.verdict) cube_verdicts[u_success_3d.dimension]++;
    if (u_completion.block_done) completion_blocks[u_completion.limit]++;
    if (u_completion.block_done && u_completion.block_info.desc.row_only) begin
      completion_row_only_blocks++;
    end
    if (u_completion.half_end && u_completion.block_info.desc.row_only) begin
      completion_row_only_halves++;
    end
  end

  initial begin
    logic completion_idle;
    completion_idle = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "control_properties";
    repeat (CYCLES) @(posedge clk);
    $display("ring: %0d blocks unloaded, %0d frames returned", ring_unloads, ring_returns);
    $display("completion: return passes after 0, 1 and 2 or more half-iterations: %0d %0d %0d",
             completion_passes[0], completion_passes[1], completion_passes[3]);
    $display("success: %0d blocks, %0d with success, %0d half-iterations", success_blocks,
             success_seen, success_halves);
    $display("success: %0d row-only blocks, %0d with rows_valid", success_row_only_blocks,
             success_rows_valid);
    $display("success 3D: %0d blocks, %0d with success, %0d of them after 3 or more half-iterations",
             cube_blocks, cube_successes, cube_late_successes);
    $display("success 3D: verdicts after row, column and depth half-iterations: %0d %0d %0d",
             cube_verdicts[0], cube_verdicts[1], cube_verdicts[2]);
    $display("completion: %0d row-only blocks, %0d of them with a half-iteration",
             completion_row_only_blocks, completion_row_only_halves);
    for (int l = 0; l <= MAX_HALF_ITERS; l++) begin
      $display("completion: %0d blocks at limit %0d", completion_blocks[l], l);
      if (completion_blocks[l] == 0) completion_idle = 1'b1;
    end
    if (ring_unloads > 100 && ring_returns > 30 && completion_passes[0] > 0
        && completion_passes[1] > 0 && completion_passes[3] > 0 && completion_passes[2] == 0
        && success_blocks > 20 && success_seen > 0 && success_halves > 50
        && success_row_only_blocks > 5 && success_rows_valid > 0
        && success_rows_valid < success_row_only_blocks
        && completion_row_only_halves > 2
        && cube_blocks > 20 && cube_late_successes > 0 && cube_verdicts[0] > 0
        && cube_verdicts[1] > 0 && cube_verdicts[2] > 0
        && !completion_idle)
    begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s too little activity", test_name);
    end
    $finish;
  end

endmodule
