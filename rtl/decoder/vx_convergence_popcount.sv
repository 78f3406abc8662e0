module vx_convergence_popcount #(
    parameter  int unsigned WIDTH   = 256,
    parameter  int unsigned CHUNK   = 16,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  WIDTH-1:0] bits,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned NUM_CHUNKS = WIDTH / CHUNK;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK + 1);

  // counts of every chunk
  logic [NUM_CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_count <= '0;
    end else begin
      for (int c = 0; c < NUM_CHUNKS; c++) begin
        chunk_count[c] <= CHUNK_COUNT_W'($countones(bits[CHUNK*c+:CHUNK]));
      end
    end
  end

  // sum of the chunk counts
  logic [COUNT_W-1:0] total;

  always_comb begin
    total = '0;
    for (int c = 0; c < NUM_CHUNKS; c++) begin
      total = total + COUNT_W'(chunk_count[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= total;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH % CHUNK == 0)
    else $error("vx_convergence_popcount: width %0d not a multiple of %0d", WIDTH, CHUNK);
  end

  // two cycles from bits to count
  logic [1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[0], 1'b1};
    end
  end

  a_count_of_bits :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q[1] |-> 32'(count) == $past(
      $countones(bits), 2
  ))
  else
    $error(
        "vx_convergence_popcount: count %0d, %0d bits set two cycles ago",
        $sampled(
            count
        ),
        $past(
            $countones(bits), 2
        )
    );
`endif

endmodule
