module vx_formal_reset (
    input  logic clk,
    output logic rst_n
);

  // reset in the first cycle, as an edge in simulation
`ifdef SYNTHESIS
  logic released = 1'b0;

  always_ff @(posedge clk) begin
    released <= 1'b1;
  end

  assign rst_n = released;
`else
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
  end
`endif

endmodule
