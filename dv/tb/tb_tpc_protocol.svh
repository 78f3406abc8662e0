  // protocol checks at the ports
  tb_axis_check #(
      .DATA_W(AXIS_IN_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b0),
      .NAME("s_llr")
  ) u_llr_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(s_llr_tvalid),
      .tready(s_llr_tready),
      .tdata(s_llr_tdata),
      .tuser(s_llr_tuser),
      .tlast(s_llr_tlast),
      .errors(stream_errors[0])
  );

  tb_axis_check #(
      .DATA_W(AXIS_OUT_W),
      .USER_W(OUT_USER_W),
      .DUT_DRIVES_VALID(1'b1),
      .NAME("m_dec")
  ) u_dec_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(m_dec_tvalid),
      .tready(m_dec_tready),
      .tdata(m_dec_tdata),
      .tuser(m_dec_tuser),
      .tlast(m_dec_tlast),
      .errors(stream_errors[1])
  );

  tb_axis_check #(
      .DATA_W(AXIS_OUT_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b0),
      .NAME("s_enc")
  ) u_enc_in_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(s_enc_tvalid),
      .tready(s_enc_tready),
      .tdata(s_enc_tdata),
      .tuser(s_enc_tuser),
      .tlast(s_enc_tlast),
      .errors(stream_errors[2])
  );

  tb_axis_check #(
      .DATA_W(AXIS_OUT_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b1),
      .NAME("m_enc")
  ) u_enc_out_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(m_enc_tvalid),
      .tready(m_enc_tready),
      .tdata(m_enc_tdata),
      .tuser(m_enc_tuser),
      .tlast(m_enc_tlast),
      .errors(stream_errors[3])
  );

  tb_axis_check #(
      .DATA_W(RET_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b1),
      .NAME("m_ret")
  ) u_ret_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(m_ret_tvalid),
      .tready(m_ret_tready),
      .tdata(m_ret_tdata),
      .tuser(m_ret_tuser),
      .tlast(m_ret_tlast),
      .errors(stream_errors[4])
  );

  tb_axis_check #(
      .DATA_W(AXIS_HINT_W),
      .USER_W(1),
      .DUT_DRIVES_VALID(1'b0),
      .NAME("s_hint")
  ) u_hint_check (
      .clk(clk),
      .rst_n(tb_rst_n),
      .closed(ports_closed && started),
      .tvalid(s_hint_tvalid),
      .tready(s_hint_tready),
      .tdata(s_hint_tdata),
      .tuser(s_hint_tuser),
      .tlast(s_hint_tlast),
      .errors(stream_errors[5])
  );

  property apb_closed;
    @(posedge clk) ports_closed && started |-> !pready;
  endproperty

  property apb_known_read;
    @(posedge clk) disable iff (!tb_rst_n) psel && penable && pready |-> !$isunknown(
        {prdata, pslverr}
    );
  endproperty

  property irq_known;
    @(posedge clk) disable iff (!tb_rst_n) !$isunknown(
        irq
    );
  endproperty

  property engine_valid_known;
    @(posedge clk) disable iff (!tb_rst_n) !$isunknown(
        u_dut.engine_out_valid
    );
  endproperty

  assert property (apb_closed)
  else begin
    $display("error: pready high while the port must be closed");
    assert_errors++;
  end

  assert property (apb_known_read)
  else begin
    $display("error: prdata or pslverr unknown");
    assert_errors++;
  end

  assert property (irq_known)
  else begin
    $display("error: irq unknown");
    assert_errors++;
  end

  assert property (engine_valid_known)
  else begin
    $display("error: engine_out_valid unknown");
    assert_errors++;
  end
