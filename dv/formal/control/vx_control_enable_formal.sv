module vx_control_enable_formal (
    input logic                                clk,
    input logic                                block_clear_request,
    input logic [vx_pkg::NUM_ENGINES-1:0][3:0] stage_enable
);

  import vx_pkg::*;

  // reset in the first cycle, as an edge in simulation
  logic rst_n;

  vx_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [ENABLE_COUNT_W-1:0] enable_count;
  logic [BLOCK_ENABLE_W-1:0] block_count;
  logic                      idle;
  logic                      block_clear;

  assign block_clear = block_clear_request && idle;

  vx_convergence_enable_counter u_counter (
      .clk         (clk),
      .rst_n       (rst_n),
      .block_clear (block_clear),
      .stage_enable(stage_enable),
      .enable_count(enable_count),
      .block_count (block_count),
      .idle        (idle)
  );

  // reference count, shown four cycles after the enables
  logic [ENABLE_COUNT_W-1:0] total = '0;
  logic [ENABLE_COUNT_W-1:0] total_delayed = '0;
  logic [ENABLE_COUNT_W-1:0] total_shown = '0;
  logic [ENABLE_COUNT_W-1:0] expected = '0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      total <= total + ENABLE_COUNT_W'($countones(stage_enable));
    end
    total_delayed <= total;
    total_shown   <= total_delayed;
    expected      <= total_shown;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (enable_count == expected);
    end
  end

`ifndef SYNTHESIS
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) enable_count == expected);
`endif

endmodule
