module vx_engine_intake
  import vx_pkg::*;
  import vx_engine_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    line_start,
    // only the settings that the intake needs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_info_t                              info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    in_valid,
    input  engine_in_t                              in_beat,
    output logic                                    feed_valid,
    output logic                                    feed_first,
    output logic                                    feed_last,
    output logic           [            BEAT_W-1:0] feed_beat,
    output code_e                                   feed_code,
    output rel_t           [             LANES-1:0] feed_rel,
    output logic           [             LANES-1:0] feed_hard,
    output logic                                    soft_write,
    output logic           [SOFT_RING_W-LANE_W-1:0] soft_addr,
    output logic           [   LANES*(LLR_W+1)-1:0] soft_data,
    output logic                                    rel_write,
    output logic           [ REL_RING_W-LANE_W-1:0] rel_addr,
    output logic           [       LANES*REL_W-1:0] rel_data,
    input  logic                                    sorter_valid,
    input  pos_t           [           MAX_LRP-1:0] sorter_pos,
    input  rel_t           [           MAX_LRP-1:0] sorter_rel,
    input  logic                                    base_valid,
    input  syndrome_t                               base_syndrome,
    input  line_tag_t                               skip_tag,
    output intake_result_t                          skip_result,
    input  line_tag_t                               issue_tag,
    output intake_result_t                          issue_result,
    input  line_tag_t                               scan_tag,
    output intake_result_t                          scan_result
);

  // line in intake
  logic first_half_q;
  code_e code_q;
  words_t words_q;
  line_tag_t tag_q;
  logic [SOFT_RING_W-LANE_W-1:0] word_base_q;
  logic [BEAT_W-1:0] beat_q;

  logic first_half;
  code_e code;
  words_t words;
  line_tag_t tag;
  logic [SOFT_RING_W-LANE_W-1:0] word_base;
  logic [BEAT_W-1:0] beat;
  logic last_beat;

  assign first_half = line_start ? info.cfg.first_half : first_half_q;
  assign code = line_start ? info.cfg.code : code_q;
  assign words = line_start ? info.words : words_q;
  assign tag = line_start ? info.tag : tag_q;
  assign word_base = line_start ? info.pos_base[SOFT_RING_W-1:LANE_W] : word_base_q;
  assign beat = line_start ? '0 : beat_q;
  assign last_beat = beat == BEAT_W'(words - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (in_valid) begin
      beat_q <= beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (line_start) begin
      first_half_q <= info.cfg.first_half;
      code_q <= info.cfg.code;
      words_q <= info.words;
      tag_q <= info.tag;
      word_base_q <= info.pos_base[SOFT_RING_W-1:LANE_W];
    end
  end

  // input register
  logic raw_valid;
  logic raw_first;
  logic raw_last;
  logic [BEAT_W-1:0] raw_beat;
  code_e raw_code;
  line_tag_t raw_tag;
  logic raw_first_half;
  logic [SOFT_RING_W-LANE_W-1:0] raw_word;
  engine_in_t raw_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_valid <= 1'b0;
    end else begin
      raw_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      raw_first <= line_start;
      raw_last <= last_beat;
      raw_beat <= beat;
      raw_code <= code;
      raw_tag <= tag;
      raw_first_half <= first_half;
      raw_word <= word_base + (SOFT_RING_W - LANE_W)'(beat);
      raw_data <= in_beat;
    end
  end

  // soft input
  llr_t [LANES-1:0] soft_value;
  rel_t [LANES-1:0] rel;
  logic [LANES-1:0] hard;
  logic [LANES-1:0] channel_hard;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [LLR_W:0] sum;
      sum = {raw_data.llr[l][LLR_W-1], raw_data.llr[l]}
          + (raw_first_half ? '0 : {raw_data.ext[l][LLR_W-1], raw_data.ext[l]});
      soft_value[l] = sat_llr(10'(sum));
      hard[l] = soft_value[l][LLR_W-1];
      channel_hard[l] = raw_data.llr[l][LLR_W-1];
      rel[l] = hard[l] ? rel_t'(-soft_value[l]) : rel_t'(soft_value[l]);
    end
  end

  // intake register
  logic intake_valid;
  logic intake_first;
  logic intake_last;
  logic [BEAT_W-1:0] intake_beat;
  code_e intake_code;
  line_tag_t intake_tag;
  llr_t [LANES-1:0] intake_soft_value;
  rel_t [LANES-1:0] intake_rel;
  logic [LANES-1:0] intake_hard;
  logic [LANES-1:0] intake_channel_hard;
  logic [SOFT_RING_W-LANE_W-1:0] intake_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid <= 1'b0;
    end else begin
      intake_valid <= raw_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (raw_valid) begin
      intake_first <= raw_first;
      intake_last <= raw_last;
      intake_beat <= raw_beat;
      intake_code <= raw_code;
      intake_tag <= raw_tag;
      intake_soft_value <= soft_value;
      intake_rel <= rel;
      intake_hard <= hard;
      intake_channel_hard <= channel_hard;
      intake_word <= raw_word;
    end
  end

  // sorter, base syndrome and line buffers
  assign feed_valid = intake_valid;
  assign feed_first = intake_first;
  assign feed_last  = intake_last;
  assign feed_beat  = intake_beat;
  assign feed_code  = intake_code;
  assign feed_rel   = intake_rel;
  assign feed_hard  = intake_hard;

  assign soft_write = intake_valid;
  assign soft_addr  = intake_word;
  assign soft_data  = {intake_channel_hard, intake_soft_value};
  assign rel_write  = intake_valid;
  assign rel_addr   = intake_word[REL_RING_W-LANE_W-1:0];
  assign rel_data   = intake_rel;

  // line results
  line_tag_t sorter_tag;
  line_tag_t base_tag;
  pos_t [MAX_LRP-1:0] lrp_pos_table[NUM_LINE_TAGS];
  rel_t [MAX_LRP-1:0] lrp_rel_table[NUM_LINE_TAGS];
  syndrome_t syndrome_table[NUM_LINE_TAGS];
  rel_t ext_rel_table[NUM_LINE_TAGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sorter_tag <= '0;
      base_tag   <= '0;
    end else begin
      if (sorter_valid) begin
        sorter_tag <= sorter_tag + 1'b1;
      end
      if (base_valid) begin
        base_tag <= base_tag + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sorter_valid) begin
      lrp_pos_table[sorter_tag] <= sorter_pos;
      lrp_rel_table[sorter_tag] <= sorter_rel;
    end
    if (base_valid) begin
      syndrome_table[base_tag] <= base_syndrome;
    end
    if (intake_valid && intake_last) begin
      ext_rel_table[intake_tag] <= intake_rel[LANES-1];
    end
  end

  line_tag_t [2:0] read_tag;
  intake_result_t [2:0] read_result;

  assign read_tag = {scan_tag, issue_tag, skip_tag};

  always_comb begin
    for (int r = 0; r < 3; r++) begin
      read_result[r].lrp_pos  = lrp_pos_table[read_tag[r]];
      read_result[r].lrp_rel  = lrp_rel_table[read_tag[r]];
      read_result[r].syndrome = syndrome_table[read_tag[r]];
      read_result[r].ext_rel  = ext_rel_table[read_tag[r]];
    end
  end

  assign skip_result  = read_result[0];
  assign issue_result = read_result[1];
  assign scan_result  = read_result[2];

`ifndef SYNTHESIS
  logic in_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_line <= 1'b0;
    end else if (in_valid) begin
      in_line <= !last_beat;
    end
  end

  a_beats_of_line :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> line_start == !in_line)
  else $error("vx_engine: intake beat outside a line or line start inside one");

  a_line_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) in_line |-> in_valid)
  else $error("vx_engine: gap in the intake beats of a line");
`endif

endmodule
