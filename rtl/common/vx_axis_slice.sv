module vx_axis_slice #(
    parameter type T = logic [63:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  T main_q;
  T skid_q;
  logic main_valid_q;
  logic skid_valid_q;
  logic main_load;

  // The skid register takes the beat accepted in the cycle the output stalls,
  // so in_ready comes from a flop and still allows one beat per cycle.
  assign in_ready  = !skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_q;
  assign main_load = out_ready || !main_valid_q;

  // valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (main_load) begin
      main_valid_q <= skid_valid_q || in_valid;
      skid_valid_q <= 1'b0;
    end else if (in_valid && in_ready) begin
      skid_valid_q <= 1'b1;
    end
  end

  // data registers
  always_ff @(posedge clk) begin
    if (main_load) begin
      if (skid_valid_q) begin
        main_q <= skid_q;
      end else if (in_valid) begin
        main_q <= in_data;
      end
    end else if (in_valid && in_ready) begin
      skid_q <= in_data;
    end
  end

`ifndef SYNTHESIS
  skid_behind_main :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> main_valid_q)
  else $error("vx_axis_slice: skid register full while the output register is empty");

  input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && (in_data === $past(
      in_data
  )))
  else $error("vx_axis_slice: input withdrawn or changed while stalled");

  output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && (out_data === $past(
      out_data
  )))
  else $error("vx_axis_slice: output withdrawn or changed while stalled");
`endif

endmodule
