module vx_scheduler_slot_counter #(
    parameter int unsigned STEP_W  = 5,
    parameter int unsigned GROUP_W = 4,
    parameter int unsigned MAJOR_W = vx_pkg::PLANE_W
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic [ STEP_W-1:0] last_cycle,
    input  logic [ STEP_W-1:0] last_step,
    input  logic [GROUP_W-1:0] last_group,
    input  logic [MAJOR_W-1:0] last_major,
    output logic               active,
    output logic               beat_valid,
    output logic [MAJOR_W-1:0] major,
    output logic [GROUP_W-1:0] group,
    output logic [ STEP_W-1:0] step,
    output logic               last_beat
);

  logic [STEP_W-1:0] cycle;
  logic              last_slot;

  assign beat_valid = active && cycle <= last_step;
  assign step = cycle;
  assign last_slot = major == last_major && group == last_group;
  assign last_beat = beat_valid && last_slot && cycle == last_step;

  // slots run group inner, major outer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      cycle  <= '0;
      group  <= '0;
      major  <= '0;
    end else if (start) begin
      active <= 1'b1;
      cycle  <= '0;
      group  <= '0;
      major  <= '0;
    end else if (active) begin
      if (last_beat) begin
        active <= 1'b0;
      end else if (cycle == last_cycle) begin
        cycle <= '0;
        if (group == last_group) begin
          group <= '0;
          major <= major + 1'b1;
        end else begin
          group <= group + 1'b1;
        end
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

  a_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      active |-> group <= last_group && major <= last_major)
  else $error("vx_scheduler_slot_counter: slot %0d of major %0d past the last", group, major);
`endif

endmodule
