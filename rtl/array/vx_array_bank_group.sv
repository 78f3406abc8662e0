module vx_array_bank_group #(
    parameter type req_t = vx_pkg::soft_req_t,
    parameter type rsp_t = vx_pkg::soft_rsp_t,
    parameter int unsigned DEPTH = vx_pkg::BANK_DEPTH
) (
    input  logic clk,
    input  logic rst_n,
    input  req_t request,
    output rsp_t response
);

  import vx_pkg::*;

  localparam int unsigned WIDTH = $bits(rsp_t) / NUM_BANKS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // Every bank takes its request from registers of its own, so that no
  // request net reaches the pins of more than one bank, and the RAM sees each
  // access one cycle after the request. The registers are kept because banks
  // often share a request, and joined copies would drive every bank again.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    (* keep *)logic              enable_q;
    (* keep *)logic              write_q;
    (* keep *)logic [ADDR_W-1:0] addr_q;
    logic [ WIDTH-1:0] wdata_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q <= 1'b0;
      end else begin
        enable_q <= request.enable[b];
      end
    end

    always_ff @(posedge clk) begin
      if (request.enable[b]) begin
        write_q <= request.write;
        addr_q  <= ADDR_W'(request.addr[b]);
      end
      if (request.enable[b] && request.write) begin
        wdata_q <= request.wdata[b];
      end
    end

    vx_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) ram (
        .clk(clk),
        .enable(enable_q),
        .write(write_q),
        .addr(addr_q),
        .wdata(wdata_q),
        .rdata(response.rdata[b])
    );
  end

`ifndef SYNTHESIS
  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(request.enable));

  a_access_known :
  assert property (@(posedge clk) disable iff (!rst_n) |request.enable |-> !$isunknown(
      request.write
  ));

  // A bank's RAM is enabled exactly in the cycle after a request that names
  // the bank, and then takes that request's write, address and data. The
  // soft array checks that a bank is requested only when a port addresses it.
  // The checks compare with registered copies of the request, because the
  // same checks written with |=> and $past failed falsely in the coverage
  // simulator.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    logic requested_q;
    logic request_write_q;
    logic [ADDR_W-1:0] request_addr_q;
    logic [WIDTH-1:0] request_wdata_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        requested_q <= 1'b0;
      end else begin
        requested_q <= request.enable[b];
      end
    end

    always_ff @(posedge clk) begin
      request_write_q <= request.write;
      request_addr_q  <= ADDR_W'(request.addr[b]);
      request_wdata_q <= request.wdata[b];
    end

    a_enable_after_request :
    assert property (@(posedge clk) disable iff (!rst_n) g_bank[b].enable_q == requested_q)
    else
      $error(
          "vx_array_bank_group: bank %0d enable %b after a request of %b",
          b,
          g_bank[b].enable_q,
          requested_q
      );

    a_access_after_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_bank[b].enable_q |-> g_bank[b].write_q == request_write_q
        && g_bank[b].addr_q == request_addr_q)
    else $error("vx_array_bank_group: bank %0d access differs from its request", b);

    a_write_data_after_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_bank[b].enable_q && g_bank[b].write_q |-> g_bank[b].wdata_q == request_wdata_q)
    else $error("vx_array_bank_group: bank %0d write data differs from its request", b);

    // the same at the macro pins
    if (vx_macro_pkg::use_macro(DEPTH, WIDTH)) begin : g_macro_check
      logic macro_enable;

      assign macro_enable = |g_bank[b].ram.g_macro.row_enable;

      a_macro_enable_after_request :
      assert property (@(posedge clk) disable iff (!rst_n) macro_enable == requested_q)
      else
        $error(
            "vx_array_bank_group: bank %0d macro enable %b after a request of %b",
            b,
            macro_enable,
            requested_q
        );
    end
  end
`endif

endmodule
