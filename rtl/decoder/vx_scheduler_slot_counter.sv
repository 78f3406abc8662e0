module vx_scheduler_slot_counter (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       start,
    input  logic [4:0] last_cycle,
    input  logic [4:0] last_step,
    input  logic [3:0] last_group,
    output logic       active,
    output logic       beat_valid,
    output logic [3:0] group,
    output logic [4:0] step,
    output logic       last_beat
);

  logic [4:0] cycle;

  assign beat_valid = active && cycle <= last_step;
  assign step = cycle;
  assign last_beat = beat_valid && group == last_group && cycle == last_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      cycle  <= '0;
      group  <= '0;
    end else if (start) begin
      active <= 1'b1;
      cycle  <= '0;
      group  <= '0;
    end else if (active) begin
      if (last_beat) begin
        active <= 1'b0;
      end else if (cycle == last_cycle) begin
        cycle <= '0;
        group <= group + 1'b1;
      end else begin
        cycle <= cycle + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active)
  else $error("vx_scheduler_slot_counter: start while a half-iteration runs");

  a_beats_fit_slot :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> last_step <= last_cycle)
  else $error("vx_scheduler_slot_counter: more beats than slot cycles");
`endif

endmodule
