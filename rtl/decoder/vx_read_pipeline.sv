module vx_read_pipeline #(
    parameter type req_t = vx_pkg::line_req_t,
    parameter type token_t = logic,
    parameter type data_t = logic [vx_pkg::NUM_BANKS-1:0],
    parameter int unsigned LATENCY = vx_pkg::ARRAY_UNLOAD_LATENCY,
    localparam int unsigned STAGES = LATENCY + 1,
    localparam int unsigned INFLIGHT_W = $clog2(STAGES + 2)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  req_t                    issue_req,
    input  token_t                  issue_token,
    output req_t                    array_req,
    input  data_t                   array_data,
    output logic   [    STAGES-1:0] stage_valid,
    output token_t [    STAGES-1:0] stage_token,
    output logic                    capture_valid,
    output token_t                  capture_token,
    output data_t                   capture_data,
    output logic   [INFLIGHT_W-1:0] inflight
);

  logic [STAGES-1:0] stage_valid_q;
  token_t [STAGES-1:0] stage_token_q;
  logic [$bits(issue_req.plane)-1:0] request_plane_q;
  logic [$bits(issue_req.row)-1:0] request_row_q;
  logic [$bits(issue_req.beat)-1:0] request_beat_q;
  logic capture_valid_q;
  token_t capture_token_q;
  data_t capture_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q   <= '0;
      capture_valid_q <= 1'b0;
    end else begin
      stage_valid_q   <= {stage_valid_q[STAGES-2:0], issue_req.valid};
      capture_valid_q <= stage_valid_q[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    stage_token_q <= {stage_token_q[STAGES-2:0], issue_token};
    if (issue_req.valid) begin
      request_plane_q <= issue_req.plane;
      request_row_q   <= issue_req.row;
      request_beat_q  <= issue_req.beat;
    end
    if (stage_valid_q[STAGES-1]) begin
      capture_token_q <= stage_token_q[STAGES-1];
      capture_data_q  <= array_data;
    end
  end

  // The plane, row and beat of a read are registered at its issue. The other
  // fields come from registers of the unit that hold through the block.
  always_comb begin
    array_req       = issue_req;
    array_req.valid = stage_valid_q[0];
    array_req.plane = request_plane_q;
    array_req.row   = request_row_q;
    array_req.beat  = request_beat_q;
  end

  always_comb begin
    inflight = INFLIGHT_W'(capture_valid_q);
    for (int s = 0; s < STAGES; s++) begin
      inflight = inflight + INFLIGHT_W'(stage_valid_q[s]);
    end
  end

  assign stage_valid   = stage_valid_q;
  assign stage_token   = stage_token_q;
  assign capture_valid = capture_valid_q;
  assign capture_token = capture_token_q;
  assign capture_data  = capture_data_q;

endmodule
