module tb_tpc;
  import vx_pkg::*;

  `include "tb_tpc_defs.svh"
  `include "tb_tpc_records.svh"

  logic clk;
  logic rst_n;

  // every check and every driver of the testbench waits for the first edge in reset
  logic started;
  logic tb_rst_n;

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
  logic [RET_W-1:0] m_ret_tdata;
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

  // The bench keeps its blocks in this order and the cases come after it,
  // because the simulator seeds every initial and always block from its place
  // in the module. A block moved or added ahead of another changes its draws.
  `include "tb_tpc_state.svh"
  `include "tb_tpc_vectors.svh"
  `include "tb_tpc_reset.svh"
  `include "tb_tpc_apb.svh"
  `include "tb_tpc_streams.svh"
  `include "tb_tpc_registers.svh"
  `include "tb_tpc_inputs.svh"
  `include "tb_tpc_sequence.svh"
  `include "tb_tpc_cover.svh"
  `include "tb_tpc_protocol.svh"
  `include "tb_tpc_summary.svh"

  // cases, one file per feature
  `include "tb_case_release.svh"
  `include "tb_case_short.svh"
  `include "tb_case_return.svh"
  `include "tb_case_hint.svh"
  `include "tb_case_random.svh"
  `include "tb_case_row.svh"
  `include "tb_case_cube.svh"

  // processor time of every cycle
  `include "tb_tpc_budget.svh"

endmodule
