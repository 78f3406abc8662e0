module vx_convergence_maps
  import vx_pkg::*;
#(
    localparam int unsigned MAP_COUNT_W = $clog2(MAX_N + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   load,
    input  logic [      MAX_N-1:0] load_row_valid,
    input  logic [      MAX_N-1:0] load_col_valid,
    input  logic [      MAX_N-1:0] load_row_mask,
    input  logic [      MAX_N-1:0] load_col_mask,
    input  logic [      MAX_N-1:0] load_overload_rows,
    input  logic [      MAX_N-1:0] load_overload_cols,
    input  logic [      MAX_N-1:0] load_dead_rows,
    input  logic [      MAX_N-1:0] row_valid,
    input  logic [      MAX_N-1:0] col_valid,
    input  logic [      MAX_N-1:0] row_mask,
    input  logic [      MAX_N-1:0] col_mask,
    input  logic [      MAX_N-1:0] dead_rows,
    input  logic [      MAX_N-1:0] dead_cols,
    input  logic                   row_only,
    input  logic                   erasure_overload,
    output logic [      MAX_N-1:0] fail_rows,
    output logic [      MAX_N-1:0] fail_cols,
    output logic [MAP_COUNT_W-1:0] invalid_row_count,
    output logic [MAP_COUNT_W-1:0] invalid_col_count,
    output logic [MAP_COUNT_W-1:0] fail_row_count,
    output logic [MAP_COUNT_W-1:0] fail_col_count
);

  logic [MAX_N-1:0] invalid_rows;
  logic [MAX_N-1:0] invalid_cols;

  // At a block start the maps are formed from block_info directly, in the
  // cycle in which row_valid and col_valid load, so that the first decision
  // keeps its cycle after block_start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalid_rows <= '0;
      invalid_cols <= '0;
      fail_rows    <= '0;
      fail_cols    <= '0;
    end else if (load) begin
      invalid_rows <= (~load_row_valid | load_dead_rows) & load_row_mask;
      invalid_cols <= ~load_col_valid & load_col_mask;
      fail_rows    <= (~load_row_valid | load_overload_rows | load_dead_rows) & load_row_mask;
      fail_cols    <= (~load_col_valid | load_overload_cols) & load_col_mask;
    end else begin
      invalid_rows <= (~row_valid & row_mask) | (row_only ? dead_rows : '0);
      invalid_cols <= ~col_valid & col_mask;
      fail_rows    <= (~row_valid & row_mask) | (erasure_overload || row_only ? dead_rows : '0);
      fail_cols    <= (~col_valid & col_mask) | (erasure_overload ? dead_cols : '0);
    end
  end

  vx_convergence_popcount #(
      .WIDTH(MAX_N)
  ) u_invalid_row_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (invalid_rows),
      .count(invalid_row_count)
  );

  vx_convergence_popcount #(
      .WIDTH(MAX_N)
  ) u_invalid_col_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (invalid_cols),
      .count(invalid_col_count)
  );

  vx_convergence_popcount #(
      .WIDTH(MAX_N)
  ) u_fail_row_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (fail_rows),
      .count(fail_row_count)
  );

  vx_convergence_popcount #(
      .WIDTH(MAX_N)
  ) u_fail_col_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (fail_cols),
      .count(fail_col_count)
  );

`ifndef SYNTHESIS
  a_maps_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> invalid_rows == '0 && invalid_cols == '0
      && fail_rows == '0 && fail_cols == '0)
  else $error("vx_convergence_maps: maps not cleared in reset");

  a_loaded_within_masks :
  assert property (@(posedge clk) disable iff (!rst_n) load |=> (fail_rows & ~$past(
      load_row_mask
  )) == '0 && (fail_cols & ~$past(
      load_col_mask
  )) == '0)
  else $error("vx_convergence_maps: loaded maps past the block");

  // The load cycle is left out because col_mask takes the row-only shape
  // only at its end. The loaded column maps are covered by the check above.
  a_row_only_no_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      !load && row_only |=> fail_cols == '0 && invalid_cols == '0)
  else
    $error(
        "vx_convergence_maps: failing columns %h, invalid columns %h in a row-only block",
        $sampled(
            fail_cols
        ),
        $sampled(
            invalid_cols
        )
    );
`endif

endmodule
