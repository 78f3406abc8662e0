module vx_sync_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  T                   in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output T                   out_data,
    output logic [LEVEL_W-1:0] level
);

  T entries[DEPTH];
  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [LEVEL_W-1:0] level_q;
  logic push;
  logic pop;

  // in_ready does not look at out_ready, so a depth of 1 passes a beat only
  // every other cycle
  assign in_ready = level_q != LEVEL_W'(DEPTH);
  assign out_valid = level_q != '0;
  assign out_data = entries[read_pointer_q];
  assign level = level_q;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      level_q <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == POINTER_W'(DEPTH - 1)) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == POINTER_W'(DEPTH - 1)) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (pop && !push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_pointer_q] <= in_data;
    end
  end

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> level_q < LEVEL_W'(DEPTH))
  else $error("vx_sync_fifo: push into a full fifo");

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> level_q != '0)
  else $error("vx_sync_fifo: pop from an empty fifo");

  level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) level_q <= LEVEL_W'(DEPTH))
  else $error("vx_sync_fifo: level %0d above depth %0d", level_q, DEPTH);

  input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && (in_data === $past(
      in_data
  )))
  else $error("vx_sync_fifo: input withdrawn or changed while stalled");

  output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && (out_data === $past(
      out_data
  )))
  else $error("vx_sync_fifo: output withdrawn or changed while stalled");
`endif

endmodule
