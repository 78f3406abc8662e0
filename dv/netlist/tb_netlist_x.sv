module tb_netlist_x;
  import vx_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CLOSED_EDGES = 2;
  localparam int unsigned PRE_RESET_EDGES = 3;
  localparam int unsigned IDLE_CYCLES = 64;
  localparam int unsigned DETAIL_ERRORS = 8;
  localparam int unsigned NUM_CONTROLS = 16;

  // register map of the interface description
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CONFIG = 12'h004;
  localparam logic [11:0] ADDR_UNMAPPED = 12'h008;
  localparam logic [11:0] ADDR_ENC_DESC0 = 12'h030;
  localparam logic [11:0] ADDR_ENC_PUSH = 12'h038;
  localparam logic [11:0] ADDR_ERROR = 12'h044;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h050;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h054;
  localparam logic [31:0] ID_VALUE = 32'h5658_0105;
  localparam logic [31:0] CONFIG_VALUE = 32'h0000_0410;
  localparam logic [31:0] ERROR_ENC_INVALID = 32'h0000_0008;
  localparam logic [31:0] IRQ_ERROR = 32'h0000_0008;

  logic clk;
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic s_llr_tvalid;
  logic s_llr_tready;
  logic [AXIS_IN_W-1:0] s_llr_tdata;
  logic s_llr_tuser;
  logic s_llr_tlast;

  logic s_hint_tvalid;
  logic s_hint_tready;
  logic [AXIS_HINT_W-1:0] s_hint_tdata;
  logic s_hint_tuser;
  logic s_hint_tlast;

  logic m_dec_tvalid;
  logic m_dec_tready;
  logic [AXIS_OUT_W-1:0] m_dec_tdata;
  logic [OUT_USER_W-1:0] m_dec_tuser;
  logic m_dec_tlast;

  logic m_ret_tvalid;
  logic m_ret_tready;
  logic [AXIS_RET_W-1:0] m_ret_tdata;
  logic m_ret_tuser;
  logic m_ret_tlast;

  logic s_enc_tvalid;
  logic s_enc_tready;
  logic [AXIS_OUT_W-1:0] s_enc_tdata;
  logic s_enc_tuser;
  logic s_enc_tlast;

  logic m_enc_tvalid;
  logic m_enc_tready;
  logic [AXIS_OUT_W-1:0] m_enc_tdata;
  logic m_enc_tuser;
  logic m_enc_tlast;

  vx_tpc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .s_llr_tvalid(s_llr_tvalid),
      .s_llr_tready(s_llr_tready),
      .s_llr_tdata(s_llr_tdata),
      .s_llr_tuser(s_llr_tuser),
      .s_llr_tlast(s_llr_tlast),
      .s_hint_tvalid(s_hint_tvalid),
      .s_hint_tready(s_hint_tready),
      .s_hint_tdata(s_hint_tdata),
      .s_hint_tuser(s_hint_tuser),
      .s_hint_tlast(s_hint_tlast),
      .m_dec_tvalid(m_dec_tvalid),
      .m_dec_tready(m_dec_tready),
      .m_dec_tdata(m_dec_tdata),
      .m_dec_tuser(m_dec_tuser),
      .m_dec_tlast(m_dec_tlast),
      .m_ret_tvalid(m_ret_tvalid),
      .m_ret_tready(m_ret_tready),
      .m_ret_tdata(m_ret_tdata),
      .m_ret_tuser(m_ret_tuser),
      .m_ret_tlast(m_ret_tlast),
      .s_enc_tvalid(s_enc_tvalid),
      .s_enc_tready(s_enc_tready),
      .s_enc_tdata(s_enc_tdata),
      .s_enc_tuser(s_enc_tuser),
      .s_enc_tlast(s_enc_tlast),
      .m_enc_tvalid(m_enc_tvalid),
      .m_enc_tready(m_enc_tready),
      .m_enc_tdata(m_enc_tdata),
      .m_enc_tuser(m_enc_tuser),
      .m_enc_tlast(m_enc_tlast)
  );

  // control outputs and the handshakes that must stay low while closed
  logic [NUM_CONTROLS-1:0] controls;
  logic [6:0] handshakes;

  assign controls = {
    s_llr_tready,
    s_hint_tready,
    m_dec_tvalid,
    m_dec_tuser,
    m_dec_tlast,
    m_ret_tvalid,
    m_ret_tuser,
    m_ret_tlast,
    s_enc_tready,
    m_enc_tvalid,
    m_enc_tuser,
    m_enc_tlast,
    pready,
    pslverr,
    irq
  };
  assign handshakes = {
    s_llr_tready, s_hint_tready, m_dec_tvalid, m_ret_tvalid, s_enc_tready, m_enc_tvalid, pready
  };

  string names[NUM_CONTROLS] = '{
      "s_llr_tready",
      "s_hint_tready",
      "m_dec_tvalid",
      "m_dec_tuser[1]",
      "m_dec_tuser[0]",
      "m_dec_tlast",
      "m_ret_tvalid",
      "m_ret_tuser",
      "m_ret_tlast",
      "s_enc_tready",
      "m_enc_tvalid",
      "m_enc_tuser",
      "m_enc_tlast",
      "pready",
      "pslverr",
      "irq"
  };

  logic checking;
  logic closed;
  int unsigned errors;
  int unsigned checked_edges;
  int unsigned closed_edges;
  int unsigned unknown_before_reset;
  logic [NUM_CONTROLS-1:0] unknown_closed;
  logic [NUM_CONTROLS-1:0] unknown_open;

  initial begin
    checking = 1'b0;
    closed = 1'b0;
    errors = 0;
    checked_edges = 0;
    closed_edges = 0;
    unknown_before_reset = 0;
    unknown_closed = '0;
    unknown_open = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    s_llr_tvalid = 1'b0;
    s_llr_tdata = '0;
    s_llr_tuser = 1'b0;
    s_llr_tlast = 1'b0;
    s_hint_tvalid = 1'b0;
    s_hint_tdata = '0;
    s_hint_tuser = 1'b0;
    s_hint_tlast = 1'b0;
    m_dec_tready = 1'b1;
    m_ret_tready = 1'b1;
    s_enc_tvalid = 1'b0;
    s_enc_tdata = '0;
    s_enc_tuser = 1'b0;
    s_enc_tlast = 1'b0;
    m_enc_tready = 1'b1;
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  task automatic fail_now(string reason);
    $display("TEST FAILED netlist_x %s", reason);
    $fatal(1);
  endtask

  function automatic string marked_names(logic [NUM_CONTROLS-1:0] marks);
    string text;
    text = "";
    for (int unsigned i = 0; i < NUM_CONTROLS; i++) begin
      if (marks[NUM_CONTROLS-1-i] === 1'b1) text = {text, " ", names[i]};
    end
    return (text == "") ? " none" : text;
  endfunction

  function automatic logic [NUM_CONTROLS-1:0] unknown_bits(logic [NUM_CONTROLS-1:0] value);
    for (int unsigned i = 0; i < NUM_CONTROLS; i++) unknown_bits[i] = $isunknown(value[i]);
  endfunction

  // every control output known while checking
  property controls_known;
    @(posedge clk) checking |-> !$isunknown(
        controls
    );
  endproperty

  // handshakes low in reset and for two edges after its release
  property ports_closed;
    @(posedge clk) closed |-> handshakes == '0;
  endproperty

  assert property (controls_known)
  else begin
    if (errors < DETAIL_ERRORS)
      $display("error: %0t unknown:%s", $time, marked_names(unknown_bits(controls)));
    errors++;
  end

  assert property (ports_closed)
  else begin
    $display("error: %0t handshake %b while the ports must be closed", $time, handshakes);
    errors++;
  end

  // the checks above must have run, and the start must really be unknown
  always @(posedge clk) begin
    if (checking) checked_edges <= checked_edges + 1;
    if (closed) closed_edges <= closed_edges + 1;
    if (checking && closed) unknown_closed <= unknown_closed | unknown_bits(controls);
    if (checking && !closed) unknown_open <= unknown_open | unknown_bits(controls);
    if (rst_n === 1'b1 && !checking && $isunknown(controls)) begin
      unknown_before_reset <= unknown_before_reset + 1;
    end
  end

  // reset asserted between edges, released at an edge as from the synchronizer's source
  task automatic reset_pulse();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    checking = 1'b1;
    closed   = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CLOSED_EDGES) @(posedge clk);
    #1;
    closed = 1'b0;
  endtask

  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    int unsigned waited;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < 100);
    if (pready !== 1'b1) fail_now($sformatf("pready missing for address %h", address));
    read_data = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_expect(input logic write, input logic [11:0] address, input logic [31:0] data,
                            input logic [31:0] expected, input logic expected_error);
    logic [31:0] read_data;
    logic error;
    apb_access(write, address, data, read_data, error);
    if (error !== expected_error || (!write && read_data !== expected)) begin
      $display("error: %s of %h gave data %h error %b, expected %h error %b",
               write ? "write" : "read", address, read_data, error, expected, expected_error);
      errors++;
    end
  endtask

  // register traffic that moves pready, pslverr and irq
  task automatic traffic();
    apb_expect(1'b0, ADDR_ID, '0, ID_VALUE, 1'b0);
    apb_expect(1'b0, ADDR_CONFIG, '0, CONFIG_VALUE, 1'b0);
    apb_expect(1'b0, ADDR_UNMAPPED, '0, '0, 1'b1);
    apb_expect(1'b1, ADDR_IRQ_ENABLE, IRQ_ERROR, '0, 1'b0);
    apb_expect(1'b1, ADDR_ENC_DESC0, 32'h0000_0003, '0, 1'b0);
    apb_expect(1'b1, ADDR_ENC_PUSH, '0, '0, 1'b0);
    apb_expect(1'b0, ADDR_ERROR, '0, ERROR_ENC_INVALID, 1'b0);
    apb_expect(1'b0, ADDR_IRQ_STATUS, '0, IRQ_ERROR, 1'b0);
    @(posedge clk);
    if (irq !== 1'b1) begin
      $display("error: irq %b with IRQ_STATUS.ERROR set and enabled", irq);
      errors++;
    end
  endtask

  initial begin
    rst_n = 1'b1;

    // the design runs from unknown state before the first reset
    repeat (PRE_RESET_EDGES) @(posedge clk);
    reset_pulse();
    repeat (IDLE_CYCLES) @(posedge clk);
    traffic();

    // a second reset with irq high
    reset_pulse();
    if (irq !== 1'b0) begin
      $display("error: irq %b after reset", irq);
      errors++;
    end
    traffic();
    repeat (IDLE_CYCLES) @(posedge clk);

    if (unknown_before_reset == 0) begin
      $display("error: no control output was unknown before the first reset");
      errors++;
    end
    $display("netlist_x: %0d edges checked, %0d closed, %0d edges unknown before reset",
             checked_edges, closed_edges, unknown_before_reset);
    $display("netlist_x: unknown while closed:%s", marked_names(unknown_closed));
    $display("netlist_x: unknown while open:%s", marked_names(unknown_open));
    if (checked_edges == 0 || closed_edges != 2 * (RESET_CYCLES + CLOSED_EDGES)) begin
      fail_now($sformatf("checks ran on %0d and %0d edges", checked_edges, closed_edges));
    end
    if (errors != 0) fail_now($sformatf("%0d errors", errors));
    $display("TEST PASSED netlist_x");
    $finish;
  end

  initial begin
    #1ms;
    fail_now("watchdog");
  end

endmodule
