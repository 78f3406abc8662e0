module vx_array_port_regs #(
    parameter type line_req_t   = vx_pkg::line_req_t,
    parameter type region_req_t = vx_pkg::region_req_t,
    parameter type shape_t      = vx_pkg::decode_shape_t
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  line_req_t                                                        load_req,
    input  logic                [  vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] load_llr,
    input  logic                [  vx_pkg::NUM_BANKS-1:0]                    load_hard,
    input  shape_t                                                           decode_shape,
    input  region_req_t                                                      read_req,
    input  region_req_t                                                      write_req,
    input  vx_pkg::engine_out_t [vx_pkg::NUM_ENGINES-1:0]                    write_data,
    input  region_req_t                                                      pass_req,
    input  line_req_t                                                        unload_req,
    input  line_req_t                                                        return_req,
    output line_req_t                                                        load_req_q,
    output logic                [  vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] load_llr_q,
    output logic                [  vx_pkg::NUM_BANKS-1:0]                    load_hard_q,
    output shape_t                                                           decode_shape_q,
    output region_req_t                                                      read_req_q,
    output region_req_t                                                      write_req_q,
    output vx_pkg::engine_out_t [vx_pkg::NUM_ENGINES-1:0]                    write_data_q,
    output region_req_t                                                      pass_req_q,
    output line_req_t                                                        unload_req_q,
    output line_req_t                                                        return_req_q
);

  // Every input is registered without an enable, so all requests are delayed
  // by the same cycle and keep their order. Only the region fields of the
  // read and write ports also feed logic ahead of the registers, where the
  // soft array forms the start of each region. Every field of a request and
  // of the block shape resets to zero, which is CODE_N64 for a code.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_req_q     <= '0;
      decode_shape_q <= '0;
      read_req_q     <= '0;
      write_req_q    <= '0;
      pass_req_q     <= '0;
      unload_req_q   <= '0;
      return_req_q   <= '0;
    end else begin
      load_req_q     <= load_req;
      decode_shape_q <= decode_shape;
      read_req_q     <= read_req;
      write_req_q    <= write_req;
      pass_req_q     <= pass_req;
      unload_req_q   <= unload_req;
      return_req_q   <= return_req;
    end
  end

  // data
  always_ff @(posedge clk) begin
    load_llr_q   <= load_llr;
    load_hard_q  <= load_hard;
    write_data_q <= write_data;
  end

`ifndef SYNTHESIS
  logic started;

  // the registers follow their inputs from the second cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  a_requests_idle_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !load_req_q.valid && !read_req_q.valid
      && !write_req_q.valid && !pass_req_q.valid && !unload_req_q.valid && !return_req_q.valid
      && decode_shape_q == '0)
  else $error("vx_array_port_regs: request valid or block shape set in reset");

  // every port one cycle late
  a_load_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> load_req_q == $past(load_req))
  else $error("vx_array_port_regs: load request not delayed by one cycle");

  a_shape_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> decode_shape_q == $past(
      decode_shape
  ))
  else $error("vx_array_port_regs: block shape not delayed by one cycle");

  a_read_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> read_req_q == $past(read_req))
  else $error("vx_array_port_regs: read request not delayed by one cycle");

  a_write_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> write_req_q == $past(write_req))
  else $error("vx_array_port_regs: write request not delayed by one cycle");

  a_pass_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> pass_req_q == $past(pass_req))
  else $error("vx_array_port_regs: pass request not delayed by one cycle");

  a_unload_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> unload_req_q == $past(
      unload_req
  ))
  else $error("vx_array_port_regs: unload request not delayed by one cycle");

  a_return_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> return_req_q == $past(
      return_req
  ))
  else $error("vx_array_port_regs: return request not delayed by one cycle");

  // data stays with its request
  a_load_data_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) load_req_q.valid |-> load_llr_q == $past(
      load_llr
  ) && load_hard_q == $past(
      load_hard
  ))
  else $error("vx_array_port_regs: load data of row %0d not aligned", $sampled(load_req_q.row));

  a_write_data_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) write_req_q.valid |-> write_data_q == $past(
      write_data
  ))
  else $error("vx_array_port_regs: write data not aligned with its region");
`endif

endmodule
