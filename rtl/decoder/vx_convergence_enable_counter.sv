module vx_convergence_enable_counter
  import vx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           block_clear,
    input  logic [   NUM_ENGINES-1:0][3:0] stage_enable,
    output logic [ENABLE_COUNT_W-1:0]      enable_count,
    output logic [BLOCK_ENABLE_W-1:0]      block_count,
    output logic                           idle
);

  localparam int unsigned NUM_STAGES = 4 * NUM_ENGINES;
  localparam int unsigned STAGE_COUNT_W = $clog2(NUM_STAGES + 1);
  localparam int unsigned HALF_W = ENABLE_COUNT_W / 2;

  // input register and registered popcount of the stage enables
  logic [NUM_ENGINES-1:0][3:0] stage_enable_q;
  logic [STAGE_COUNT_W-1:0] stage_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_enable_q <= '0;
      stage_count    <= '0;
    end else begin
      stage_enable_q <= stage_enable;
      stage_count    <= STAGE_COUNT_W'($countones(stage_enable_q));
    end
  end

  // global counter, split into halves with a registered carry
  // The low half is delayed by one cycle on the output so that both halves
  // show the same cycle.
  logic [HALF_W-1:0] count_low;
  logic [HALF_W-1:0] count_low_shown;
  logic [HALF_W-1:0] count_high;
  logic              low_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_low       <= '0;
      count_low_shown <= '0;
      count_high      <= '0;
      low_carry       <= 1'b0;
    end else begin
      {low_carry, count_low} <= {1'b0, count_low} + (HALF_W + 1)'(stage_count);
      count_high             <= count_high + HALF_W'(low_carry);
      count_low_shown        <= count_low;
    end
  end

  assign enable_count = {count_high, count_low_shown};

  // count of the block in the decode role
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count <= '0;
    end else if (block_clear) begin
      block_count <= '0;
    end else begin
      block_count <= block_count + BLOCK_ENABLE_W'(stage_count);
    end
  end

  // The engines raise no enable between a stop decision and the next block
  // start, so the registered enables are enough to find the count settled.
  assign idle = stage_enable_q == '0 && stage_count == '0;

`ifndef SYNTHESIS
  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) block_clear |-> idle)
  else $error("vx_convergence_enable_counter: block count cleared with enables in flight");
`endif

endmodule
