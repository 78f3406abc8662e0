// Stands in for the RTL top in netlist runs. The testbench compares the engine
// outputs inside the top, so they are taken from the kept engine instances.
module vx_tpc
  import vx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    input  logic                 s_llr_tvalid,
    output logic                 s_llr_tready,
    input  logic [AXIS_IN_W-1:0] s_llr_tdata,
    input  logic                 s_llr_tuser,
    input  logic                 s_llr_tlast,

    input  logic                   s_hint_tvalid,
    output logic                   s_hint_tready,
    input  logic [AXIS_HINT_W-1:0] s_hint_tdata,
    input  logic                   s_hint_tuser,
    input  logic                   s_hint_tlast,

    output logic                  m_dec_tvalid,
    input  logic                  m_dec_tready,
    output logic [AXIS_OUT_W-1:0] m_dec_tdata,
    output logic [OUT_USER_W-1:0] m_dec_tuser,
    output logic                  m_dec_tlast,

    output logic                  m_ret_tvalid,
    input  logic                  m_ret_tready,
    output logic [AXIS_RET_W-1:0] m_ret_tdata,
    output logic                  m_ret_tuser,
    output logic                  m_ret_tlast,

    input  logic                  s_enc_tvalid,
    output logic                  s_enc_tready,
    input  logic [AXIS_OUT_W-1:0] s_enc_tdata,
    input  logic                  s_enc_tuser,
    input  logic                  s_enc_tlast,

    output logic                  m_enc_tvalid,
    input  logic                  m_enc_tready,
    output logic [AXIS_OUT_W-1:0] m_enc_tdata,
    output logic                  m_enc_tuser,
    output logic                  m_enc_tlast
);

  logic        [NUM_ENGINES-1:0] engine_out_valid;
  engine_out_t [NUM_ENGINES-1:0] engine_out;

  vx_tpc_gates u_gates (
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

  // Nothing at the top reads the engines' out_valid, so synthesis ties that
  // port low. The flag is read from the engine's output register instead.
  assign engine_out_valid[0] = !u_gates.\g_engine[0].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[1] = !u_gates.\g_engine[1].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[2] = !u_gates.\g_engine[2].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[3] = !u_gates.\g_engine[3].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[4] = !u_gates.\g_engine[4].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[5] = !u_gates.\g_engine[5].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[6] = !u_gates.\g_engine[6].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[7] = !u_gates.\g_engine[7].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[8] = !u_gates.\g_engine[8].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[9] = !u_gates.\g_engine[9].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[10] = !u_gates.\g_engine[10].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[11] = !u_gates.\g_engine[11].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[12] = !u_gates.\g_engine[12].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[13] = !u_gates.\g_engine[13].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[14] = !u_gates.\g_engine[14].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;
  assign engine_out_valid[15] = !u_gates.\g_engine[15].u_engine .\u_metric.u_extrinsic.out_valid$_DFF_PN0_ .QN;

  assign engine_out[0] = u_gates.\g_engine[0].u_engine .out_beat;
  assign engine_out[1] = u_gates.\g_engine[1].u_engine .out_beat;
  assign engine_out[2] = u_gates.\g_engine[2].u_engine .out_beat;
  assign engine_out[3] = u_gates.\g_engine[3].u_engine .out_beat;
  assign engine_out[4] = u_gates.\g_engine[4].u_engine .out_beat;
  assign engine_out[5] = u_gates.\g_engine[5].u_engine .out_beat;
  assign engine_out[6] = u_gates.\g_engine[6].u_engine .out_beat;
  assign engine_out[7] = u_gates.\g_engine[7].u_engine .out_beat;
  assign engine_out[8] = u_gates.\g_engine[8].u_engine .out_beat;
  assign engine_out[9] = u_gates.\g_engine[9].u_engine .out_beat;
  assign engine_out[10] = u_gates.\g_engine[10].u_engine .out_beat;
  assign engine_out[11] = u_gates.\g_engine[11].u_engine .out_beat;
  assign engine_out[12] = u_gates.\g_engine[12].u_engine .out_beat;
  assign engine_out[13] = u_gates.\g_engine[13].u_engine .out_beat;
  assign engine_out[14] = u_gates.\g_engine[14].u_engine .out_beat;
  assign engine_out[15] = u_gates.\g_engine[15].u_engine .out_beat;

endmodule
