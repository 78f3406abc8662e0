module vx_array_stores #(
    parameter int unsigned DEPTH = vx_pkg::BANK_DEPTH
) (
    input logic clk,
    input logic rst_n,
    // the load, unload, return and pass write ports reach no extrinsic copy,
    // and the pass read reaches no buffer
    /* verilator lint_off UNUSEDSIGNAL */
    input vx_pkg::bank_req_t load_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES*vx_pkg::LLR_W-1:0] load_llr_words,
    input logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES-1:0] load_hard_words,
    input vx_pkg::bank_req_t read_req,
    input vx_pkg::bank_req_t write_req,
    input logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES*vx_pkg::LLR_W-1:0] write_ext_words,
    input logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES-1:0] write_decision_words,
    /* verilator lint_off UNUSEDSIGNAL */
    input vx_pkg::bank_req_t pass_read_req,
    input vx_pkg::bank_req_t pass_write_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES*vx_pkg::LLR_W-1:0] pass_write_words,
    /* verilator lint_off UNUSEDSIGNAL */
    input vx_pkg::bank_req_t unload_req,
    input vx_pkg::bank_req_t return_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output vx_pkg::soft_rsp_t [vx_pkg::NUM_BUFFERS-1:0] llr_response,
    output vx_pkg::bit_rsp_t [vx_pkg::NUM_BUFFERS-1:0] decision_response,
    output vx_pkg::soft_rsp_t [vx_pkg::NUM_EXT_COPIES-1:0] ext_response
);

  import vx_pkg::*;

  // port to buffer routing
  logic [NUM_BUFFERS-1:0] load_hit;
  logic [NUM_BUFFERS-1:0] read_hit;
  logic [NUM_BUFFERS-1:0] write_hit;
  logic [NUM_BUFFERS-1:0] unload_hit;
  logic [NUM_BUFFERS-1:0] pass_write_hit;
  logic [NUM_BUFFERS-1:0] return_hit;
  logic [NUM_EXT_COPIES-1:0] ext_read_hit;
  logic [NUM_EXT_COPIES-1:0] ext_write_hit;
  logic [NUM_EXT_COPIES-1:0] pass_read_hit;

  for (genvar k = 0; k < NUM_BUFFERS; k++) begin : g_buffer_hit
    assign load_hit[k] = load_req.valid && (load_req.buffer == 2'(k));
    assign read_hit[k] = read_req.valid && (read_req.buffer == 2'(k));
    assign write_hit[k] = write_req.valid && (write_req.buffer == 2'(k));
    assign unload_hit[k] = unload_req.valid && (unload_req.buffer == 2'(k));
    assign pass_write_hit[k] = pass_write_req.valid && (pass_write_req.buffer == 2'(k));
    assign return_hit[k] = return_req.valid && (return_req.buffer == 2'(k));
  end

  for (genvar c = 0; c < NUM_EXT_COPIES; c++) begin : g_copy_hit
    assign ext_read_hit[c]  = read_req.valid && read_req.ext_copies[c];
    assign ext_write_hit[c] = write_req.valid && write_req.ext_copies[c];
    assign pass_read_hit[c] = pass_read_req.valid && pass_read_req.ext_copies[c];
  end

  // stores
  soft_req_t [NUM_BUFFERS-1:0] llr_request;
  bit_req_t [NUM_BUFFERS-1:0] decision_request;
  soft_req_t [NUM_EXT_COPIES-1:0] ext_request;

  for (genvar k = 0; k < NUM_BUFFERS; k++) begin : g_buffer
    always_comb begin
      llr_request[k].enable = (load_hit[k] ? load_req.enable : '0) |
          (read_hit[k] ? read_req.enable : '0) | (pass_write_hit[k] ? pass_write_req.enable : '0) |
          (return_hit[k] ? return_req.enable : '0);
      llr_request[k].write = load_hit[k] || pass_write_hit[k];
      if (load_hit[k]) begin
        llr_request[k].addr = load_req.addr;
      end else if (pass_write_hit[k]) begin
        llr_request[k].addr = pass_write_req.addr;
      end else if (return_hit[k]) begin
        llr_request[k].addr = return_req.addr;
      end else begin
        llr_request[k].addr = read_req.addr;
      end
      llr_request[k].wdata = load_hit[k] ? load_llr_words : pass_write_words;
    end

    always_comb begin
      decision_request[k].enable = (load_hit[k] ? load_req.enable : '0) |
          (write_hit[k] ? write_req.enable : '0) | (unload_hit[k] ? unload_req.enable : '0);
      decision_request[k].write = load_hit[k] || write_hit[k];
      if (load_hit[k]) begin
        decision_request[k].addr = load_req.addr;
      end else if (write_hit[k]) begin
        decision_request[k].addr = write_req.addr;
      end else begin
        decision_request[k].addr = unload_req.addr;
      end
      decision_request[k].wdata = load_hit[k] ? load_hard_words : write_decision_words;
    end

    vx_array_bank_group #(
        .req_t(soft_req_t),
        .rsp_t(soft_rsp_t),
        .DEPTH(DEPTH)
    ) llr_store (
        .clk(clk),
        .rst_n(rst_n),
        .request(llr_request[k]),
        .response(llr_response[k])
    );

    vx_array_bank_group #(
        .req_t(bit_req_t),
        .rsp_t(bit_rsp_t),
        .DEPTH(DEPTH)
    ) decision_store (
        .clk(clk),
        .rst_n(rst_n),
        .request(decision_request[k]),
        .response(decision_response[k])
    );
  end

  for (genvar c = 0; c < NUM_EXT_COPIES; c++) begin : g_copy
    always_comb begin
      ext_request[c].enable = (ext_read_hit[c] ? read_req.enable : '0) |
          (ext_write_hit[c] ? write_req.enable : '0) |
          (pass_read_hit[c] ? pass_read_req.enable : '0);
      ext_request[c].write = ext_write_hit[c];
      if (ext_write_hit[c]) begin
        ext_request[c].addr = write_req.addr;
      end else if (pass_read_hit[c]) begin
        ext_request[c].addr = pass_read_req.addr;
      end else begin
        ext_request[c].addr = read_req.addr;
      end
      ext_request[c].wdata = write_ext_words;
    end

    vx_array_bank_group #(
        .req_t(soft_req_t),
        .rsp_t(soft_rsp_t),
        .DEPTH(DEPTH)
    ) ext_store (
        .clk(clk),
        .rst_n(rst_n),
        .request(ext_request[c]),
        .response(ext_response[c])
    );
  end

`ifndef SYNTHESIS
  // Banks that each port requests in each store. A bank takes at most one
  // access per cycle. A store is never read and written in one cycle, and
  // never written by two ports, because its banks share one write flag and
  // one write word select.
  typedef logic [NUM_BANKS-1:0] bank_mask_t;
  typedef bank_mask_t [1:0] side_masks_t;
  typedef bank_mask_t [3:0] port_masks_t;

  function automatic logic bank_shared(port_masks_t masks);
    bank_mask_t seen;
    logic shared;
    seen   = '0;
    shared = 1'b0;
    for (int p = 0; p < 4; p++) begin
      shared |= |(seen & masks[p]);
      seen |= masks[p];
    end
    return shared;
  endfunction

  for (genvar k = 0; k < NUM_BUFFERS; k++) begin : g_buffer_check
    logic load_here;
    logic read_here;
    logic write_here;
    logic unload_here;
    logic pass_here;
    logic return_here;
    side_masks_t llr_reads;
    side_masks_t llr_writes;
    side_masks_t decision_reads;
    side_masks_t decision_writes;

    assign load_here = load_req.valid && load_req.buffer == 2'(k);
    assign read_here = read_req.valid && read_req.buffer == 2'(k);
    assign write_here = write_req.valid && write_req.buffer == 2'(k);
    assign unload_here = unload_req.valid && unload_req.buffer == 2'(k);
    assign pass_here = pass_write_req.valid && pass_write_req.buffer == 2'(k);
    assign return_here = return_req.valid && return_req.buffer == 2'(k);

    assign llr_reads = {read_here ? read_req.enable : '0, return_here ? return_req.enable : '0};
    assign llr_writes = {load_here ? load_req.enable : '0, pass_here ? pass_write_req.enable : '0};
    assign decision_reads = {bank_mask_t'(0), unload_here ? unload_req.enable : '0};
    assign decision_writes = {load_here ? load_req.enable : '0, write_here ? write_req.enable : '0};

    a_llr_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !bank_shared({llr_reads, llr_writes}))
    else $error("vx_array_stores: a bank of LLR store %0d takes two accesses", k);

    a_llr_read_or_write :
    assert property (@(posedge clk) disable iff (!rst_n) !(|llr_reads && |llr_writes))
    else $error("vx_array_stores: LLR store %0d is read and written in one cycle", k);

    a_llr_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n) !(|llr_writes[0] && |llr_writes[1]))
    else $error("vx_array_stores: LLR store %0d is written by two ports", k);

    a_llr_banks_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        llr_request[k].enable == (llr_reads[0] | llr_reads[1] | llr_writes[0] | llr_writes[1]))
    else $error("vx_array_stores: LLR store %0d enables banks %b", k, llr_request[k].enable);

    a_decision_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !bank_shared(
        {decision_reads, decision_writes}
    ))
    else $error("vx_array_stores: a bank of decision store %0d takes two accesses", k);

    a_decision_read_or_write :
    assert property (@(posedge clk) disable iff (!rst_n) !(|decision_reads && |decision_writes))
    else $error("vx_array_stores: decision store %0d is read and written in one cycle", k);

    a_decision_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(|decision_writes[0] && |decision_writes[1]))
    else $error("vx_array_stores: decision store %0d is written by two ports", k);

    a_decision_banks_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        decision_request[k].enable == (decision_reads[0] | decision_writes[0] | decision_writes[1]))
    else
      $error("vx_array_stores: decision store %0d enables banks %b", k, decision_request[k].enable);

    // checked from the second cycle of reset, which the port registers have reached
    a_idle_in_reset :
    assert property (@(posedge clk)
        !rst_n ##1 !rst_n |-> llr_request[k].enable == '0 && decision_request[k].enable == '0)
    else $error("vx_array_stores: a bank of buffer %0d is enabled in reset", k);
  end

  // the extrinsic read of half-iteration 0 and an unselected copy of the pass are not requested
  for (genvar c = 0; c < NUM_EXT_COPIES; c++) begin : g_copy_check
    logic read_here;
    logic write_here;
    side_masks_t ext_reads;
    side_masks_t ext_writes;

    assign read_here = read_req.valid && read_req.ext_copies[c];
    assign write_here = write_req.valid && write_req.ext_copies[c];
    assign ext_reads = {
      read_here ? read_req.enable : '0, pass_read_hit[c] ? pass_read_req.enable : '0
    };
    assign ext_writes = {bank_mask_t'(0), write_here ? write_req.enable : '0};

    a_ext_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !bank_shared({ext_reads, ext_writes}))
    else $error("vx_array_stores: a bank of extrinsic copy %0d takes two accesses", c);

    a_ext_read_or_write :
    assert property (@(posedge clk) disable iff (!rst_n) !(|ext_reads && |ext_writes))
    else $error("vx_array_stores: extrinsic copy %0d is read and written in one cycle", c);

    a_ext_banks_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        ext_request[c].enable == (ext_reads[0] | ext_reads[1] | ext_writes[0]))
    else $error("vx_array_stores: extrinsic copy %0d enables banks %b", c, ext_request[c].enable);

    a_ext_idle_in_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> ext_request[c].enable == '0)
    else $error("vx_array_stores: a bank of extrinsic copy %0d is enabled in reset", c);
  end
`endif

endmodule
