module vx_output_packer #(
    parameter type token_t = logic,
    parameter type beat_t = logic,
    parameter int unsigned READ_W = 16,
    parameter int unsigned STATUS_INDEX_W = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         idle,
    input  vx_pkg::status_t              status,
    input  logic                         pack_valid,
    input  token_t                       pack_token,
    input  logic            [READ_W-1:0] pack_data,
    input  logic                         next_valid,
    // only the kind and bit count of the next token are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  token_t                       next_token,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         push,
    output beat_t                        push_beat,
    output logic                         fifo_write
);

  import vx_pkg::*;

  localparam int unsigned FILL_W = 7;
  localparam int unsigned ACCUMULATOR_W = AXIS_OUT_W + READ_W;

  if ((1 << STATUS_INDEX_W) < STATUS_BEATS) begin : g_index_check
    $error(
        "vx_output_packer: status index of %0d bits cannot count the status beats", STATUS_INDEX_W
    );
  end

  // status beats, padded to a power of two for the select
  logic [(1<<STATUS_INDEX_W)-1:0][AXIS_OUT_W-1:0] status_beat;

  assign status_beat = $bits(status_beat)'(status_beats(status));

  // bit packing
  // bits above the fill level of the accumulator are kept at zero, so new
  // bits are merged with an OR and the last data beat comes out padded
  logic [ACCUMULATOR_W-1:0] accumulator_q;
  logic [FILL_W-1:0] fill_q;
  logic first_data_q;
  logic [READ_W-1:0] read_bits;
  logic [ACCUMULATOR_W-1:0] merged;
  logic [FILL_W-1:0] fill_sum;
  logic [ACCUMULATOR_W-1:0] accumulator_next;
  logic [FILL_W-1:0] fill_next;

  always_comb begin
    read_bits = pack_data & READ_W'((32'd1 << pack_token.bits) - 1);
    merged = accumulator_q | (ACCUMULATOR_W'(read_bits) << fill_q);
    fill_sum = fill_q + FILL_W'(pack_token.bits);

    push = 1'b0;
    push_beat.data = merged[AXIS_OUT_W-1:0];
    push_beat.user = {1'b0, first_data_q};
    push_beat.last = 1'b0;
    accumulator_next = accumulator_q;
    fill_next = fill_q;

    if (pack_valid) begin
      if (pack_token.read) begin
        if (fill_sum >= FILL_W'(AXIS_OUT_W)) begin
          push = 1'b1;
          accumulator_next = merged >> AXIS_OUT_W;
          fill_next = fill_sum - FILL_W'(AXIS_OUT_W);
        end else begin
          accumulator_next = merged;
          fill_next = fill_sum;
        end
      end else if (pack_token.status) begin
        push = 1'b1;
        push_beat.data = status_beat[pack_token.status_index];
        // a block without data beats marks its first status beat
        push_beat.user = {1'b1, first_data_q};
        push_beat.last = pack_token.last;
      end else begin
        push = fill_q != '0;
        push_beat.data = accumulator_q[AXIS_OUT_W-1:0];
        accumulator_next = '0;
        fill_next = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      first_data_q <= 1'b0;
    end else if (start) begin
      fill_q <= '0;
      first_data_q <= 1'b1;
    end else begin
      fill_q <= fill_next;
      if (push) begin
        first_data_q <= 1'b0;
      end
    end
  end

  // The accumulator is cleared in every idle cycle, not only at the start, to
  // keep unload_ready off its flops. No token reads it before the start.
  always_ff @(posedge clk) begin
    if (idle) begin
      accumulator_q <= '0;
    end else begin
      accumulator_q <= accumulator_next;
    end
  end

  // fifo write decided a cycle ahead
  // The write enable of every fifo entry comes from a flop, because the fill
  // sum behind push arrives too late for that fan-out. The flop repeats the
  // packing decision on the token and fill level of the next cycle. A block
  // starts only with the read pipeline empty, so the clear of the fill level
  // at a start is left out to keep unload_ready off this flop.
  logic [FILL_W-1:0] next_fill_sum;
  logic push_next;
  logic push_q;

  assign next_fill_sum = fill_next + FILL_W'(next_token.bits);

  always_comb begin
    push_next = 1'b0;
    if (next_valid) begin
      if (next_token.read) begin
        push_next = next_fill_sum >= FILL_W'(AXIS_OUT_W);
      end else if (next_token.status) begin
        push_next = 1'b1;
      end else begin
        push_next = fill_next != '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= push_next;
    end
  end

  assign fifo_write = push_q;

`ifndef SYNTHESIS
  a_push_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) push_q == push)
  else $error("vx_output_packer: fifo write flop differs from the packing decision");

  a_fill_below_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q < FILL_W'(AXIS_OUT_W));

  a_token_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_valid |-> !(pack_token.read && pack_token.status))
  else $error("vx_output_packer: token marked both as a read and as a status beat");

  a_read_bits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_valid && pack_token.read |-> pack_token.bits != '0 && 32'(pack_token.bits) <= READ_W)
  else $error("vx_output_packer: read of %0d bits", $sampled(pack_token.bits));

  a_last_is_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && push_beat.last |-> pack_token.status);

  a_status_index_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_valid && pack_token.status |-> 32'(pack_token.status_index) < STATUS_BEATS)
  else $error("vx_output_packer: status beat %0d requested", $sampled(pack_token.status_index));
`endif

endmodule
