module vx_job_queue #(
    parameter type T = vx_pkg::dec_desc_t,
    parameter int unsigned DEPTH = vx_pkg::QUEUE_DEPTH
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       push,
    input  T           push_data,
    output logic       full,
    output logic [2:0] level,
    output logic       valid,
    output T           head,
    input  logic       pop
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic fifo_ready;
  logic [LEVEL_W-1:0] fifo_level;

  // full is taken from the level before this cycle's pop
  assign full = !fifo_ready;

  vx_sync_fifo #(
      .T(T),
      .DEPTH(DEPTH)
  ) storage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push && !full),
      .in_ready(fifo_ready),
      .in_data(push_data),
      .out_valid(valid),
      .out_ready(pop),
      .out_data(head),
      .level(fifo_level)
  );

  assign level = 3'(fifo_level);

`ifndef SYNTHESIS
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("vx_job_queue: push into a full queue");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid)
  else $error("vx_job_queue: pop from an empty queue");

  full_matches_level :
  assert property (@(posedge clk) disable iff (!rst_n) full == (32'(level) == DEPTH))
  else $error("vx_job_queue: full flag and level disagree");
`endif

endmodule
