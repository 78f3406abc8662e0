module vx_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic sync_rst_n
);

  logic [STAGES-1:0] stages_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stages_q <= '0;
    end else begin
      stages_q <= {stages_q[STAGES-2:0], 1'b1};
    end
  end

  assign sync_rst_n = stages_q[STAGES-1];

`ifndef SYNTHESIS
  held_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !sync_rst_n)
  else $error("vx_reset_sync: released while the reset input is asserted");
`endif

endmodule
