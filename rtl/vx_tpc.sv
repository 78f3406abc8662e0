module vx_tpc
  import vx_pkg::*;
#(
    parameter vx_cfg_t CFG = VX_CFG
) (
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

  // reset release
  logic core_rst_n;

  vx_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .sync_rst_n(core_rst_n)
  );

  // descriptor queues
  logic                     dec_push;
  dec_desc_t                dec_push_desc;
  logic                     dec_full;
  logic [QUEUE_LEVEL_W-1:0] dec_level;
  logic                     dec_valid;
  dec_desc_t                dec_head;
  logic                     dec_pop;

  logic                     enc_push;
  enc_desc_t                enc_push_desc;
  logic                     enc_full;
  logic [QUEUE_LEVEL_W-1:0] enc_level;
  logic                     enc_valid;
  enc_desc_t                enc_head;
  logic                     enc_pop;

  vx_job_queue #(
      .T    (dec_desc_t),
      .DEPTH(CFG.queue_depth)
  ) u_dec_queue (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .push     (dec_push),
      .push_data(dec_push_desc),
      .full     (dec_full),
      .level    (dec_level),
      .valid    (dec_valid),
      .head     (dec_head),
      .pop      (dec_pop)
  );

  vx_job_queue #(
      .T    (enc_desc_t),
      .DEPTH(CFG.queue_depth)
  ) u_enc_queue (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .push     (enc_push),
      .push_data(enc_push_desc),
      .full     (enc_full),
      .level    (enc_level),
      .valid    (enc_valid),
      .head     (enc_head),
      .pop      (enc_pop)
  );

  // registers
  logic                      status_sent;
  status_t                   sent_status;
  logic                      return_done;
  logic                      enc_block_sent;
  logic                      enc_framing_error;
  tag_t                      enc_framing_tag;
  logic [ENABLE_COUNT_W-1:0] enable_count;

  vx_apb_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .ready            (core_rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .dec_push         (dec_push),
      .dec_push_desc    (dec_push_desc),
      .dec_full         (dec_full),
      .dec_level        (dec_level),
      .enc_push         (enc_push),
      .enc_push_desc    (enc_push_desc),
      .enc_full         (enc_full),
      .enc_level        (enc_level),
      .status_sent      (status_sent),
      .sent_status      (sent_status),
      .return_done      (return_done),
      .enc_block_sent   (enc_block_sent),
      .enc_framing_error(enc_framing_error),
      .enc_framing_tag  (enc_framing_tag),
      .enable_count     (enable_count)
  );

  // input unit
  logic                              load_ready;
  logic       [        BUFFER_W-1:0] load_buffer;
  logic                              load_start;
  logic                              load_done;
  load_info_t                        load_info;
  line_req_t                         array_load_req;
  logic       [   NUM_BANKS-1:0][LLR_W-1:0] array_load_llr;
  logic       [       NUM_BANKS-1:0] array_load_hard;

  vx_input_formatter #(
      .CFG(CFG)
  ) u_formatter (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .s_llr_tvalid        (s_llr_tvalid),
      .s_llr_tready        (s_llr_tready),
      .s_llr_tdata         (s_llr_tdata),
      .s_llr_tuser         (s_llr_tuser),
      .s_llr_tlast         (s_llr_tlast),
      .s_hint_tvalid       (s_hint_tvalid),
      .s_hint_tready       (s_hint_tready),
      .s_hint_tdata        (s_hint_tdata),
      .s_hint_tuser        (s_hint_tuser),
      .s_hint_tlast        (s_hint_tlast),
      .desc_valid          (dec_valid),
      .desc                (dec_head),
      .desc_pop            (dec_pop),
      .load_ready          (load_ready),
      .load_buffer         (load_buffer),
      .load_start          (load_start),
      .load_done           (load_done),
      .load_info           (load_info),
      .array_load_req      (array_load_req),
      .array_load_llr      (array_load_llr),
      .array_load_hard     (array_load_hard)
  );

  // decode control
  logic                                  unload_ready;
  logic         [          BUFFER_W-1:0] unload_buffer;
  dec_desc_t                             unload_desc;
  status_t                               unload_status;
  logic                                  unload_done;
  decode_shape_t                         decode_shape;
  region_req_t                           read_req;
  region_req_t                           write_req;
  logic         [       NUM_ENGINES-1:0] line_start;
  half_cfg_t                             line_cfg;
  logic         [       NUM_ENGINES-1:0] engine_in_valid;
  logic         [       NUM_ENGINES-1:0] engine_out_valid;
  logic         [       NUM_ENGINES-1:0] report_valid;
  line_report_t [       NUM_ENGINES-1:0] report;
  logic         [       NUM_ENGINES-1:0][3:0] stage_enable;
  engine_in_t   [       NUM_ENGINES-1:0] engine_in;
  engine_out_t  [       NUM_ENGINES-1:0] engine_out;
  logic                                  block_start;
  load_info_t                            block_info;
  logic                                  half_start;
  logic         [       HALF_ITER_W-1:0] half_index;
  logic                                  half_end;
  logic                                  decision_valid;
  logic                                  decision_stop;
  logic                                  decision_reduced;
  logic                                  block_done;
  status_t                               block_status;
  region_req_t                           pass_req;
  logic                                  return_ready;

  vx_iteration_scheduler #(
      .CFG(CFG)
  ) u_scheduler (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .load_ready      (load_ready),
      .load_buffer     (load_buffer),
      .load_start      (load_start),
      .load_done       (load_done),
      .load_info       (load_info),
      .unload_ready    (unload_ready),
      .unload_buffer   (unload_buffer),
      .unload_desc     (unload_desc),
      .unload_status   (unload_status),
      .unload_done     (unload_done),
      .decode_shape    (decode_shape),
      .read_req        (read_req),
      .write_req       (write_req),
      .line_start      (line_start),
      .line_cfg        (line_cfg),
      .engine_in_valid (engine_in_valid),
      .engine_out_valid(engine_out_valid[0]),
      .report_valid    (report_valid),
      .block_start     (block_start),
      .block_info      (block_info),
      .half_start      (half_start),
      .half_index      (half_index),
      .half_end        (half_end),
      .decision_valid  (decision_valid),
      .decision_stop   (decision_stop),
      .decision_reduced(decision_reduced),
      .block_done      (block_done),
      .block_status    (block_status),
      .pass_req        (pass_req),
      .return_ready    (return_ready),
      .return_done     (return_done)
  );

  vx_convergence_ctrl #(
      .CFG(CFG)
  ) u_convergence (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .block_start     (block_start),
      .block_info      (block_info),
      .half_start      (half_start),
      .half_index      (half_index),
      .half_end        (half_end),
      .decision_valid  (decision_valid),
      .decision_stop   (decision_stop),
      .decision_reduced(decision_reduced),
      .block_done      (block_done),
      .block_status    (block_status),
      .report_valid    (report_valid),
      .report          (report),
      .write_valid     (write_req.valid),
      .write_region    (write_req.region),
      .write_data      (engine_out),
      .stage_enable    (stage_enable),
      .enable_count    (enable_count)
  );

  // engines
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    vx_engine #(
        .CFG(CFG)
    ) u_engine (
        .clk         (clk),
        .rst_n       (core_rst_n),
        .line_start  (line_start[engine]),
        .line_cfg    (line_cfg),
        .in_valid    (engine_in_valid[engine]),
        .in_beat     (engine_in[engine]),
        .out_valid   (engine_out_valid[engine]),
        .out_beat    (engine_out[engine]),
        .report_valid(report_valid[engine]),
        .report      (report[engine]),
        .stage_enable(stage_enable[engine])
    );
  end

  // soft array
  line_req_t                 array_unload_req;
  logic       [NUM_BANKS-1:0] array_unload_data;
  line_req_t                 array_return_req;
  logic       [NUM_BANKS-1:0][LLR_W-1:0] array_return_data;

  vx_soft_array #(
      .CFG(CFG)
  ) u_array (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .load_req        (array_load_req),
      .load_llr        (array_load_llr),
      .load_hard       (array_load_hard),
      .decode_shape    (decode_shape),
      .read_req        (read_req),
      .read_data       (engine_in),
      .write_req       (write_req),
      .write_data      (engine_out),
      .pass_req        (pass_req),
      .unload_req      (array_unload_req),
      .unload_data     (array_unload_data),
      .return_req      (array_return_req),
      .return_data     (array_return_data)
  );

  // output unit
  vx_output_unit #(
      .CFG(CFG)
  ) u_output (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .unload_ready         (unload_ready),
      .unload_buffer        (unload_buffer),
      .unload_desc          (unload_desc),
      .unload_status        (unload_status),
      .unload_done          (unload_done),
      .array_unload_req     (array_unload_req),
      .array_unload_data    (array_unload_data),
      .m_dec_tvalid         (m_dec_tvalid),
      .m_dec_tready         (m_dec_tready),
      .m_dec_tdata          (m_dec_tdata),
      .m_dec_tuser          (m_dec_tuser),
      .m_dec_tlast          (m_dec_tlast),
      .status_sent          (status_sent),
      .sent_status          (sent_status)
  );

  // return unit
  vx_return_unit #(
      .CFG(CFG)
  ) u_return (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .return_ready          (return_ready),
      .unload_buffer         (unload_buffer),
      .unload_desc           (unload_desc),
      .return_done           (return_done),
      .array_return_req      (array_return_req),
      .array_return_data     (array_return_data),
      .m_ret_tvalid          (m_ret_tvalid),
      .m_ret_tready          (m_ret_tready),
      .m_ret_tdata           (m_ret_tdata),
      .m_ret_tuser           (m_ret_tuser),
      .m_ret_tlast           (m_ret_tlast)
  );

  // encoder
  vx_product_encoder #(
      .CFG(CFG)
  ) u_encoder (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .s_enc_tvalid (s_enc_tvalid),
      .s_enc_tready (s_enc_tready),
      .s_enc_tdata  (s_enc_tdata),
      .s_enc_tuser  (s_enc_tuser),
      .s_enc_tlast  (s_enc_tlast),
      .m_enc_tvalid (m_enc_tvalid),
      .m_enc_tready (m_enc_tready),
      .m_enc_tdata  (m_enc_tdata),
      .m_enc_tuser  (m_enc_tuser),
      .m_enc_tlast  (m_enc_tlast),
      .desc_valid   (enc_valid),
      .desc         (enc_head),
      .desc_pop     (enc_pop),
      .block_sent   (enc_block_sent),
      .framing_error(enc_framing_error),
      .framing_tag  (enc_framing_tag)
  );

`ifndef SYNTHESIS
  // Checked from the second cycle of reset, because a reset that is already
  // low when simulation starts reaches the flops only at the first clock.
  assert property (@(posedge clk) !core_rst_n ##1 !core_rst_n |-> !s_llr_tready && !s_enc_tready)
  else $error("input accepted in reset");
  assert property (@(posedge clk) !core_rst_n ##1 !core_rst_n |-> !m_dec_tvalid && !m_enc_tvalid)
  else $error("output valid in reset");
  assert property (@(posedge clk) !core_rst_n ##1 !core_rst_n |-> !m_ret_tvalid)
  else $error("return output valid in reset");
  assert property (@(posedge clk) !core_rst_n ##1 !core_rst_n |-> !pready)
  else $error("apb ready in reset");

  // engines run in lockstep, and those without a line in the written region idle
  assert property (@(posedge clk) disable iff (!core_rst_n)
      engine_out_valid == (write_req.valid ? write_req.lines : '0))
  else $error("engines out of lockstep");
`endif

endmodule
