  // interrupt status, enable and error bits as the testbench expects them
  logic apb_write_done;
  logic refused_push;
  logic [4:0] error_set;
  logic dec_done_event;
  logic dec_fail_event;
  logic enc_done_event;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  assign apb_write_done = psel && penable && pready && pwrite;
  assign dec_done_event = m_dec_tvalid && m_dec_tready && m_dec_tlast;
  assign dec_fail_event = dec_done_event && out_block < num_dec_blocks &&
      status_failed(status_beat0(out_block));
  assign enc_done_event = m_enc_tvalid && m_enc_tready && m_enc_tlast;
  assign refused_push = apb_write_done && expected_refusal != '0 &&
      (paddr[11:2] == ADDR_DEC_PUSH[11:2] || paddr[11:2] == ADDR_ENC_PUSH[11:2]);

  // stream events are set one edge after their beat, a refused push at its own edge
  assign error_set = (refused_push ? expected_refusal : '0) |
      (framing_previous ? 5'(1 << ERROR_ENC_FRAMING) : '0);
  assign irq_set = {refused_push || framing_previous, block_done_previous};
  assign irq_clear = (apb_write_done && paddr[11:2] == ADDR_IRQ_STATUS[11:2]) ?
      pwdata[IRQ_W-1:0] : '0;
  assign irq_expected = |(irq_status_model & irq_enable_model);

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      irq_status_model <= '0;
      block_done_previous <= '0;
      framing_previous <= 1'b0;
      irq_enable_model <= '0;
      error_model <= '0;
    end else begin
      irq_status_model <= (irq_status_model & ~irq_clear) | irq_set;
      block_done_previous <= {enc_done_event, dec_fail_event, dec_done_event};
      framing_previous <= enc_framing_event;
      if (irq_clear != '0) irq_cleared <= 1'b1;
      if (apb_write_done && paddr[11:2] == ADDR_IRQ_ENABLE[11:2]) begin
        irq_enable_model <= pwdata[IRQ_W-1:0];
      end
      if (apb_write_done && paddr[11:2] == ADDR_ERROR[11:2]) begin
        error_model <= (error_model & ~pwdata[4:0]) | error_set;
      end else begin
        error_model <= error_model | error_set;
      end
    end
  end

  // descriptor queue levels, from accepted pushes and first beats taken
  logic dec_push_done;
  logic enc_push_done;
  int unsigned dec_taken;

  assign dec_push_done = apb_write_done && expected_refusal == '0 &&
      paddr[11:2] == ADDR_DEC_PUSH[11:2];
  assign enc_push_done = apb_write_done && expected_refusal == '0 &&
      paddr[11:2] == ADDR_ENC_PUSH[11:2];
  assign dec_taken = 32'(llr_first_taken && !llr_marker_cuts) + 32'(dec_late_take);

  always @(posedge clk) begin
    if (!tb_rst_n) begin
      dec_queue_model  <= 0;
      enc_queue_model  <= 0;
      enc_stall_cycles <= 0;
    end else begin
      dec_queue_model  <= dec_queue_model + 32'(dec_push_done) - dec_taken;
      enc_queue_model  <= enc_queue_model + 32'(enc_push_done) - 32'(enc_first_taken);
      enc_stall_cycles <= s_enc_tvalid && !s_enc_tready ? enc_stall_cycles + 1 : 0;
    end
  end

  // block counters and queue levels as the registers hold them
  always @(posedge clk) begin
    if (!tb_rst_n) begin
      dec_push_queued <= 1'b0;
      enc_push_queued <= 1'b0;
      dec_level_register <= 0;
      enc_level_register <= 0;
    end else begin
      dec_push_queued <= dec_push_done;
      enc_push_queued <= enc_push_done;
      dec_level_register <= dec_level_register + 32'(dec_push_queued) - dec_taken;
      enc_level_register <= enc_level_register + 32'(enc_push_queued) - 32'(enc_first_taken);
    end
    dec_done_register <= dec_blocks_done;
    enc_done_register <= enc_blocks_done;
  end

  // irq pin against IRQ_STATUS and IRQ_ENABLE of the same cycle
  always @(posedge clk) begin
    if (tb_rst_n && !ports_closed) begin
      irq_checks <= irq_checks + 1;
      if (irq !== irq_expected) begin
        $display("error: cycle %0d irq %b with IRQ_STATUS %b and IRQ_ENABLE %b", cycle, irq,
                 irq_status_model, irq_enable_model);
        irq_errors <= irq_errors + 1;
      end
    end
  end
