module vx_metric_unit
  import vx_pkg::*;
  import vx_engine_pkg::*;
(
    input  logic                                                            clk,
    input  logic                                                            clk_b,
    input  logic                                                            clk_c,
    input  logic                                                            clk_d,
    input  logic                                                            rst_n,
    input  logic                                                            start_b,
    input  line_info_t                                                      info_b,
    input  intake_result_t                                                  intake_b,
    input  logic                                                            start_c,
    input  line_info_t                                                      info_c,
    input  intake_result_t                                                  intake_c,
    input  logic                                                            start_d,
    input  line_info_t                                                      info_d,
    output logic                                                            pattern_start,
    output code_e                                                           pattern_code,
    output logic            [               P_W-1:0]                        pattern_p,
    output short_t                                                          pattern_shortening,
    output syndrome_t                                                       pattern_base,
    output pos_t            [           MAX_LRP-1:0]                        pattern_lrp,
    input  logic                                                            result_valid,
    input  pattern_result_t                                                 result,
    output logic            [                   1:0]                        lookup_enable,
    output logic            [                   1:0][REL_RING_W-LANE_W-1:0] lookup_addr,
    input  logic            [                   1:0][      LANES*REL_W-1:0] lookup_data,
    output logic                                                            soft_read,
    output logic            [SOFT_RING_W-LANE_W-1:0]                        soft_addr,
    input  logic            [   LANES*(LLR_W+1)-1:0]                        soft_data,
    output logic                                                            out_valid,
    output engine_out_t                                                     out_beat,
    output logic                                                            report_valid,
    output line_report_t                                                    report
);

  // patterns, metrics and best candidate
  logic candidate_write;
  logic [CANDIDATE_RING_W-1:0] candidate_write_addr;
  candidate_t candidate_write_data;
  logic clear_valid;
  logic [GROUP_W-1:0] clear_group;
  words_t clear_words;
  logic [1:0] update_valid;
  logic [1:0][TABLE_ADDR_W-1:0] update_addr;
  metric_t update_metric;
  decision_t competitor_decision;
  decision_t output_decision;

  vx_metric_candidates u_candidates (
      .clk                (clk_b),
      .rst_n              (rst_n),
      .start              (start_b),
      .info               (info_b),
      .intake             (intake_b),
      .pattern_start      (pattern_start),
      .pattern_code       (pattern_code),
      .pattern_p          (pattern_p),
      .pattern_shortening (pattern_shortening),
      .pattern_base       (pattern_base),
      .pattern_lrp        (pattern_lrp),
      .result_valid       (result_valid),
      .result             (result),
      .lookup_enable      (lookup_enable),
      .lookup_addr        (lookup_addr),
      .lookup_data        (lookup_data),
      .candidate_write    (candidate_write),
      .candidate_addr     (candidate_write_addr),
      .candidate_data     (candidate_write_data),
      .clear_valid        (clear_valid),
      .clear_group        (clear_group),
      .clear_words        (clear_words),
      .update_valid       (update_valid),
      .update_addr        (update_addr),
      .update_metric      (update_metric),
      .competitor_tag     (info_c.tag[DECISION_TAG_W-1:0]),
      .competitor_decision(competitor_decision),
      .output_tag         (info_d.tag[DECISION_TAG_W-1:0]),
      .output_decision    (output_decision)
  );

  logic [GROUP_W-1:0] table_group;
  logic [GROUP_POS_W-LANE_W-1:0] table_word;
  metric_t [LANES-1:0] table_data;

  vx_metric_table u_table (
      .clk          (clk_b),
      .rst_n        (rst_n),
      .clear_valid  (clear_valid),
      .clear_group  (clear_group),
      .clear_words  (clear_words),
      .update_valid (update_valid),
      .update_addr  (update_addr),
      .update_metric(update_metric),
      .read_group   (table_group),
      .read_word    (table_word),
      .read_data    (table_data)
  );

  logic candidate_read;
  logic [CANDIDATE_RING_W-1:0] candidate_read_addr;
  candidate_t candidate_read_data;

  vx_regfile_1r1w #(
      .DEPTH(CANDIDATE_DEPTH),
      .WIDTH($bits(candidate_t))
  ) u_candidate_store (
      .clk         (clk),
      .write_enable(candidate_write),
      .write_addr  (candidate_write_addr),
      .write_data  (candidate_write_data),
      .read_enable (candidate_read),
      .read_addr   (candidate_read_addr),
      .read_data   (candidate_read_data)
  );

  // competitors
  logic ring_write;
  logic [COMPETITOR_RING_W-LANE_W-1:0] ring_write_addr;
  logic [LANES*METRIC_W-1:0] ring_write_data;
  scan_result_t output_scan;

  vx_metric_competitors u_competitors (
      .clk           (clk_c),
      .rst_n         (rst_n),
      .start         (start_c),
      .info          (info_c),
      .intake        (intake_c),
      .decision      (competitor_decision),
      .candidate_read(candidate_read),
      .candidate_addr(candidate_read_addr),
      .candidate_data(candidate_read_data),
      .table_group   (table_group),
      .table_word    (table_word),
      .table_data    (table_data),
      .ring_write    (ring_write),
      .ring_addr     (ring_write_addr),
      .ring_data     (ring_write_data),
      .output_tag    (info_d.tag[SCAN_TAG_W-1:0]),
      .output_scan   (output_scan)
  );

  logic ring_read;
  logic [COMPETITOR_RING_W-LANE_W-1:0] ring_read_addr;
  logic [LANES*METRIC_W-1:0] ring_read_data;

  vx_regfile_1r1w #(
      .DEPTH(COMPETITOR_WORDS),
      .WIDTH(LANES * METRIC_W)
  ) u_competitor_ring (
      .clk         (clk),
      .write_enable(ring_write),
      .write_addr  (ring_write_addr),
      .write_data  (ring_write_data),
      .read_enable (ring_read),
      .read_addr   (ring_read_addr),
      .read_data   (ring_read_data)
  );

  // decisions and extrinsics
  vx_metric_extrinsic u_extrinsic (
      .clk         (clk_d),
      .rst_n       (rst_n),
      .start       (start_d),
      .info        (info_d),
      .decision    (output_decision),
      .scan        (output_scan),
      .soft_read   (soft_read),
      .soft_addr   (soft_addr),
      .soft_data   (soft_data),
      .ring_read   (ring_read),
      .ring_addr   (ring_read_addr),
      .ring_data   (ring_read_data),
      .out_valid   (out_valid),
      .out_beat    (out_beat),
      .report_valid(report_valid),
      .report      (report)
  );

endmodule
