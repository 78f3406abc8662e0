module tb_axis_check #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned USER_W = 1,
    parameter bit DUT_DRIVES_VALID = 1'b1,
    parameter string NAME = "stream"
) (
    input logic clk,
    input logic rst_n,
    input logic closed,
    input logic tvalid,
    input logic tready,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser,
    input logic tlast,
    output int unsigned errors
);

  initial errors = 0;

  // the side driven by the design stays low in reset and until the port opens
  logic dut_handshake;
  assign dut_handshake = DUT_DRIVES_VALID ? tvalid : tready;

  property closed_port;
    @(posedge clk) closed |-> !dut_handshake;
  endproperty

  property valid_held;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid;
  endproperty

  property payload_held;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
        tdata
    ) && $stable(
        tuser
    ) && $stable(
        tlast
    );
  endproperty

  property known_handshake;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        tvalid
    ) && !$isunknown(
        tready
    );
  endproperty

  property known_payload;
    @(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
        {tdata, tuser, tlast}
    );
  endproperty

  assert property (closed_port)
  else begin
    $display("error: %0t %s %s high while the port must be closed", $time, NAME,
             DUT_DRIVES_VALID ? "tvalid" : "tready");
    errors++;
  end

  assert property (valid_held)
  else begin
    $display("error: %s tvalid dropped before its beat transferred", NAME);
    errors++;
  end

  assert property (payload_held)
  else begin
    $display("error: %s payload changed while tvalid waited for tready", NAME);
    errors++;
  end

  assert property (known_handshake)
  else begin
    $display("error: %s tvalid or tready unknown", NAME);
    errors++;
  end

  assert property (known_payload)
  else begin
    $display("error: %s payload unknown in a valid beat", NAME);
    errors++;
  end

endmodule
