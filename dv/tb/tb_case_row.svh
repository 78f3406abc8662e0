  // row map reads of the row-only tests
  int unsigned row_map_clear_checks;
  int unsigned row_map_readbacks;

  initial begin
    row_map_clear_checks = 0;
    row_map_readbacks = 0;
  end

  // a test with a row-only descriptor among its blocks or its refused pushes
  function automatic logic row_only_test();
    for (int unsigned b = 0; b < num_dec_blocks; b++) begin
      if (dec_desc[b].desc0.row_only) return 1'b1;
    end
    for (int unsigned r = 0; r < num_refused; r++) begin
      if (refused_rows[r].kind == REFUSED_DECODER && refused_rows[r].dec.desc0.row_only) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a reset clears the staging map, and no push has written it since
  task automatic row_maps_cleared();
    for (int unsigned w = 0; w < ROW_MAP_WORDS; w++) begin
      apb_check(ADDR_DEC_ROW_MAP + 12'(4 * w), '0, $sformatf("DEC_ROW_MAP%0d after reset", w));
      if (apb_aborted) return;
    end
    row_map_clear_checks++;
  endtask

  task automatic row_map_readback(input logic [ROW_MAP_W-1:0] map);
    for (int unsigned w = 0; w < ROW_MAP_WORDS; w++) begin
      apb_check(ADDR_DEC_ROW_MAP + 12'(4 * w), map[32*w+:32], $sformatf(
                "DEC_ROW_MAP%0d read back", w));
      if (apb_aborted) return;
    end
    row_map_readbacks++;
  endtask

  // end checks of the row-only tests
  task automatic row_end_checks(inout int unsigned errors, inout int unsigned checks);
    if (!row_only_test()) return;
    $display("%s: row map read as 0 after %0d of %0d resets, read back after %0d row-only pushes",
             test_name, row_map_clear_checks, num_resets + 1, row_map_readbacks);
    checks++;
    if (row_map_clear_checks == 0 || row_map_readbacks == 0) begin
      $display("error: the row map registers were not checked after a reset and after a push");
      errors++;
    end
  endtask
