  task automatic fail_now(string reason);
    $display("TEST FAILED %s %s", test_name, reason);
    $fatal(1);
  endtask

  // end of test and watchdog
  always @(posedge clk) begin
    int unsigned all_errors;
    int unsigned all_checks;
    string target_missed;
    all_errors = apb_errors + out_errors + engine_errors + enc_errors + irq_errors +
        assert_errors + queue_errors + stream_errors[0] + stream_errors[1] + stream_errors[2] +
        stream_errors[3] + stream_errors[4] + stream_errors[5] + ret_errors + loop_errors +
        hint_errors;
    all_checks = apb_checks + out_checks + engine_checks + enc_checks + irq_checks + ret_checks +
        hint_checks;
    if (all_errors > max_errors) begin
      cover_summary();
      fail_now($sformatf("%0d errors, stopped early", all_errors));
    end
    if (cycle > watchdog_cycles) begin
      if (plan[PLAN_MEASURE_FIRST] != NONE) void'(throughput_met());
      $display("watchdog: llr beat %0d, %0d decoder and %0d encoder descriptors pushed, hint beat %0d of limit %0d",
               llr_pointer, dec_pushed, enc_pushed, hint_pointer, hint_limit);
      cover_summary();
      fail_now($sformatf(
               "watchdog at cycle %0d: %0d of %0d decoded beats, %0d of %0d engine beats, %0d of %0d encoder beats, %0d of %0d return beats, %0d of %0d hint beats",
               cycle,
               out_pointer,
               num_out,
               engine_pointer,
               num_engine,
               enc_out_pointer,
               num_enc_out,
               ret_pointer,
               num_ret,
               hint_pointer,
               num_hint
               ));
    end
    if (finished) begin
      random_end_checks(all_errors, all_checks);
      short_end_checks(all_errors, all_checks);
      release_end_checks(all_errors, all_checks, target_missed);
      if (reset_index != num_resets) begin
        $display("error: %0d of %0d resets taken", reset_index, num_resets);
        all_errors++;
      end
      cover_summary();
      return_end_checks(all_errors);
      hint_end_checks(all_errors, all_checks);
      row_end_checks(all_errors, all_checks);
      cube_end_checks(all_errors, all_checks);
      if (no_drain_checks != no_drain_blocks()) begin
        $display("error: %0d of %0d marked blocks seen starting", no_drain_checks, no_drain_blocks());
        all_errors++;
      end
      all_checks += no_drain_checks;
      $display("%s: %0d checks, %0d decoded beats, %0d engine beats, %0d encoder beats, %0d return beats, %0d hint beats, %0d cycles",
               test_name, all_checks, out_pointer, engine_pointer, enc_out_pointer, ret_pointer,
               hint_pointer, cycle);
      if (all_errors == 0 && all_checks != 0 && target_missed == "") begin
        $display("TEST PASSED %s", test_name);
        $finish;
      end else if (all_errors == 0 && all_checks != 0) begin
        fail_now({"target missed: ", target_missed});
      end else begin
        fail_now($sformatf("%0d errors", all_errors));
      end
    end
  end
