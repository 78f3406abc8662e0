module vx_encoder_buffer (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             fill_buffer,
    input  vx_pkg::bit_req_t fill_req,
    input  logic             back_buffer,
    input  vx_pkg::bit_req_t back_req,
    output vx_pkg::bit_rsp_t back_rsp
);

  localparam int unsigned NUM_TRANSPOSE_BUFFERS = 2;

  logic back_buffer_q;
  logic [NUM_TRANSPOSE_BUFFERS-1:0][vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES-1:0] rdata;

  for (genvar buffer = 0; buffer < NUM_TRANSPOSE_BUFFERS; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < vx_pkg::NUM_BANKS; bank++) begin : g_bank
      logic fill_hit;
      logic back_hit;
      logic enable;
      logic write;
      vx_pkg::bank_addr_t addr;
      logic [vx_pkg::LANES-1:0] wdata;

      assign fill_hit = (fill_buffer == 1'(buffer)) && fill_req.enable[bank];
      assign back_hit = (back_buffer == 1'(buffer)) && back_req.enable[bank];
      assign enable = fill_hit || back_hit;
      assign write = fill_hit || back_req.write;
      assign addr = fill_hit ? fill_req.addr[bank] : back_req.addr[bank];
      assign wdata = fill_hit ? fill_req.wdata[bank] : back_req.wdata[bank];

      vx_ram_sp #(
          .DEPTH(vx_pkg::BANK_DEPTH),
          .WIDTH(vx_pkg::LANES)
      ) bank_ram (
          .clk(clk),
          .enable(enable),
          .write(write),
          .addr(addr),
          .wdata(wdata),
          .rdata(rdata[buffer][bank])
      );

`ifndef SYNTHESIS
      one_port_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n) !(fill_hit && back_hit))
      else
        $error("vx_encoder_buffer: fill and back ports meet on buffer %0d bank %0d", buffer, bank);
`endif
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_buffer_q <= 1'b0;
    end else if (|back_req.enable) begin
      back_buffer_q <= back_buffer;
    end
  end

  assign back_rsp.rdata = rdata[back_buffer_q];

`ifndef SYNTHESIS
  fill_writes_only :
  assert property (@(posedge clk) disable iff (!rst_n) |fill_req.enable |-> fill_req.write)
  else $error("vx_encoder_buffer: read request on the fill port");
`endif

endmodule
