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

`ifndef SYNTHESIS
  // A read is in flight from the cycle after its issue through the cycle of
  // its capture. The users check their fifo credit against inflight.
  localparam int unsigned CAPACITY = STAGES + 1;
  localparam int unsigned SHADOW_W = $clog2(CAPACITY + 1);

  token_t [CAPACITY-1:0] shadow_token;
  logic [SHADOW_W-1:0] shadow_count;
  logic [SHADOW_W-1:0] shadow_kept;
  logic shadow_pop;
  logic shadow_push;

  assign shadow_pop  = capture_valid_q && shadow_count != '0;
  assign shadow_push = issue_req.valid && shadow_kept < SHADOW_W'(CAPACITY);
  assign shadow_kept = shadow_count - SHADOW_W'(shadow_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count <= '0;
    end else begin
      shadow_count <= shadow_kept + SHADOW_W'(shadow_push);
    end
  end

  always_ff @(posedge clk) begin
    if (shadow_pop) begin
      for (int i = 0; i < CAPACITY - 1; i++) begin
        shadow_token[i] <= shadow_token[i+1];
      end
    end
    if (shadow_push) begin
      shadow_token[shadow_kept] <= issue_token;
    end
  end

  // in-flight count
  a_inflight_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight) == 32'(shadow_count))
  else
    $error(
        "vx_read_pipeline: inflight %0d, %0d reads issued and not captured",
        $sampled(
            inflight
        ),
        $sampled(
            shadow_count
        )
    );

  a_capture_of_read :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid_q |-> shadow_count != '0)
  else $error("vx_read_pipeline: capture without a read in flight");

  // order and latency of the captures
  a_capture_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid_q && shadow_count != '0 |-> capture_token_q == shadow_token[0])
  else
    $error(
        "vx_read_pipeline: capture token %h, oldest read in flight has %h",
        $sampled(
            capture_token_q
        ),
        $sampled(
            shadow_token[0]
        )
    );

  a_capture_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_req.valid |-> ##CAPACITY capture_valid_q)
  else $error("vx_read_pipeline: read not captured %0d cycles after its issue", CAPACITY);

  // array request
  a_request_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_req.valid |-> {array_req.plane, array_req.row, array_req.beat}
      == $past(
      {issue_req.plane, issue_req.row, issue_req.beat}
  ))
  else
    $error(
        "vx_read_pipeline: read of row %0d beat %0d not the one issued",
        $sampled(
            array_req.row
        ),
        $sampled(
            array_req.beat
        )
    );

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !array_req.valid && !capture_valid_q
      && inflight == '0)
  else $error("vx_read_pipeline: read or capture valid in reset");
`endif

endmodule
