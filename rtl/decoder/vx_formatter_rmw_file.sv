module vx_formatter_rmw_file #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              read_valid,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_valid,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data
);

  // written words since the clear
  // A word that has not been written since the clear reads as zero, so that
  // no block starts by clearing the file.
  logic [DEPTH-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (clear) begin
      written_q <= '0;
    end else if (write_valid) begin
      written_q[write_addr] <= 1'b1;
    end
  end

  logic [WIDTH-1:0] stored_data;

  vx_regfile_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_file (
      .clk(clk),
      .write_enable(write_valid),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_enable(read_valid),
      .read_addr(read_addr),
      .read_data(stored_data)
  );

  // forwarding
  // The file returns the old word when it is read in the cycle that writes
  // it, which happens when one word is updated in consecutive cycles. The
  // written word is taken from a register instead.
  logic written_sample_q;
  logic forward_q;
  logic [WIDTH-1:0] forward_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_sample_q <= 1'b0;
      forward_q <= 1'b0;
    end else if (read_valid) begin
      written_sample_q <= !clear && written_q[read_addr];
      forward_q <= !clear && write_valid && write_addr == read_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid && write_valid) begin
      forward_data_q <= write_data;
    end
  end

  always_comb begin
    if (forward_q) begin
      read_data = forward_data_q;
    end else if (written_sample_q) begin
      read_data = stored_data;
    end else begin
      read_data = '0;
    end
  end

`ifndef SYNTHESIS
  a_no_write_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !write_valid);

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> 32'(write_addr) < DEPTH);

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> 32'(read_addr) < DEPTH);
`endif

endmodule
