module vx_array_bank_group #(
    parameter type req_t = vx_pkg::soft_req_t,
    parameter type rsp_t = vx_pkg::soft_rsp_t,
    parameter int unsigned DEPTH = vx_pkg::BANK_DEPTH
) (
    input  logic clk,
    input  req_t request,
    output rsp_t response
);

  import vx_pkg::*;

  localparam int unsigned WIDTH = $bits(rsp_t) / NUM_BANKS;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    vx_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) ram (
        .clk(clk),
        .enable(request.enable[b]),
        .write(request.write),
        .addr(request.addr[b]),
        .wdata(request.wdata[b]),
        .rdata(response.rdata[b])
    );
  end

endmodule
