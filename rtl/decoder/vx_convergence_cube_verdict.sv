module vx_convergence_cube_verdict
  import vx_pkg::*;
#(
    localparam int unsigned FAILING_W = LINE_COUNT_W + 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         load,
    input  line_count_t                  load_fail_rows,
    input  line_count_t                  load_fail_cols,
    input  line_count_t                  load_fail_depth,
    input  logic        [  MAX_3D_N-1:0] load_row_map,
    input  logic        [  MAX_3D_N-1:0] load_col_map,
    input  logic        [MAX_PLANES-1:0] load_fail_planes,
    input  line_count_t                  load_dead_row_count,
    input  line_count_t                  load_dead_col_count,
    input  line_count_t                  load_dead_depth_count,
    input  logic        [MAX_PLANES-1:0] load_dead_planes,
    input  logic                         settle,
    input  dim_e                         dimension,
    input  line_count_t                  report_fail_count,
    input  logic        [  MAX_3D_N-1:0] report_fail_map,
    input  logic        [MAX_PLANES-1:0] report_fail_planes,
    input  line_count_t                  cross_row_count,
    input  line_count_t                  cross_col_count,
    input  line_count_t                  cross_depth_count,
    input  logic        [  MAX_3D_N-1:0] cross_row_map,
    input  logic        [  MAX_3D_N-1:0] cross_col_map,
    input  logic        [MAX_PLANES-1:0] cross_plane_map,
    input  logic                         erasure_overload,
    input  logic        [  MAX_3D_N-1:0] dead_row_map,
    input  logic        [  MAX_3D_N-1:0] dead_col_map,
    output logic        [ FAILING_W-1:0] failing,
    output line_count_t                  status_row_count,
    output line_count_t                  status_col_count,
    output line_count_t                  status_depth_count,
    output logic        [  MAX_3D_N-1:0] status_row_map,
    output logic        [  MAX_3D_N-1:0] status_col_map,
    output logic        [MAX_PLANES-1:0] status_plane_map
);

  line_count_t                  cube_fail_rows;
  line_count_t                  cube_fail_cols;
  line_count_t                  cube_fail_depth;
  logic        [  MAX_3D_N-1:0] cube_fail_row_map;
  logic        [  MAX_3D_N-1:0] cube_fail_col_map;
  logic        [MAX_PLANES-1:0] cube_fail_planes;
  line_count_t                  dead_row_count;
  line_count_t                  dead_col_count;
  line_count_t                  dead_depth_count;
  logic        [MAX_PLANES-1:0] dead_planes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cube_fail_rows    <= '0;
      cube_fail_cols    <= '0;
      cube_fail_depth   <= '0;
      cube_fail_row_map <= '0;
      cube_fail_col_map <= '0;
      cube_fail_planes  <= '0;
      dead_row_count    <= '0;
      dead_col_count    <= '0;
      dead_depth_count  <= '0;
      dead_planes       <= '0;
    end else if (load) begin
      cube_fail_rows    <= load_fail_rows;
      cube_fail_cols    <= load_fail_cols;
      cube_fail_depth   <= load_fail_depth;
      cube_fail_row_map <= load_row_map;
      cube_fail_col_map <= load_col_map;
      cube_fail_planes  <= load_fail_planes;
      dead_row_count    <= load_dead_row_count;
      dead_col_count    <= load_dead_col_count;
      dead_depth_count  <= load_dead_depth_count;
      dead_planes       <= load_dead_planes;
    end else if (settle) begin
      unique case (dimension)
        DIM_ROW: begin
          cube_fail_rows    <= report_fail_count;
          cube_fail_cols    <= cross_col_count;
          cube_fail_depth   <= cross_depth_count;
          cube_fail_row_map <= report_fail_map;
          cube_fail_col_map <= cross_col_map;
          cube_fail_planes  <= report_fail_planes | cross_plane_map;
        end
        DIM_COLUMN: begin
          cube_fail_rows    <= cross_row_count;
          cube_fail_cols    <= report_fail_count;
          cube_fail_depth   <= cross_depth_count;
          cube_fail_row_map <= cross_row_map;
          cube_fail_col_map <= report_fail_map;
          cube_fail_planes  <= report_fail_planes | cross_plane_map;
        end
        default: begin
          cube_fail_rows    <= cross_row_count;
          cube_fail_cols    <= cross_col_count;
          cube_fail_depth   <= report_fail_count;
          cube_fail_row_map <= cross_row_map;
          cube_fail_col_map <= cross_col_map;
          cube_fail_planes  <= cross_plane_map;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failing <= '0;
    end else begin
      failing <= FAILING_W'(cube_fail_rows) + FAILING_W'(cube_fail_cols)
          + FAILING_W'(cube_fail_depth);
    end
  end

  // an overloaded block reports its dead lines
  assign status_row_count   = erasure_overload ? dead_row_count : cube_fail_rows;
  assign status_col_count   = erasure_overload ? dead_col_count : cube_fail_cols;
  assign status_depth_count = erasure_overload ? dead_depth_count : cube_fail_depth;
  assign status_row_map     = erasure_overload ? dead_row_map : cube_fail_row_map;
  assign status_col_map     = erasure_overload ? dead_col_map : cube_fail_col_map;
  assign status_plane_map   = erasure_overload ? dead_planes : cube_fail_planes;

`ifndef SYNTHESIS
  a_failing_sum :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      !load && !settle
  ) |-> 32'(failing) == 32'(cube_fail_rows) + 32'(cube_fail_cols) + 32'(cube_fail_depth))
  else $error("vx_convergence_cube_verdict: failing count behind the line counts");
`endif

endmodule
