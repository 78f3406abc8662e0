module vx_array_stores #(
    parameter int unsigned DEPTH = vx_pkg::BANK_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic load_valid,
    input logic [1:0] load_buffer,
    input logic [vx_pkg::NUM_BANKS-1:0] load_enable,
    input vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] load_addr,
    input logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES*vx_pkg::LLR_W-1:0] load_llr_words,
    input logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES-1:0] load_hard_words,
    input logic [1:0] decode_buffer,
    input logic read_valid,
    input logic read_ext_enable,
    input logic read_ext_copy,
    input logic [vx_pkg::NUM_BANKS-1:0] read_enable,
    input vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] read_addr,
    input logic write_valid,
    input logic write_ext_enable,
    input logic write_ext_copy,
    input logic [vx_pkg::NUM_BANKS-1:0] write_enable,
    input vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] write_addr,
    input logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES*vx_pkg::LLR_W-1:0] write_ext_words,
    input logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LANES-1:0] write_decision_words,
    input logic unload_valid,
    input logic [1:0] unload_buffer,
    input logic [vx_pkg::NUM_BANKS-1:0] unload_enable,
    input vx_pkg::bank_addr_t [vx_pkg::NUM_BANKS-1:0] unload_addr,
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
  logic [NUM_EXT_COPIES-1:0] ext_read_hit;
  logic [NUM_EXT_COPIES-1:0] ext_write_hit;

  for (genvar k = 0; k < NUM_BUFFERS; k++) begin : g_buffer_hit
    assign load_hit[k]   = load_valid && (load_buffer == 2'(k));
    assign read_hit[k]   = read_valid && (decode_buffer == 2'(k));
    assign write_hit[k]  = write_valid && (decode_buffer == 2'(k));
    assign unload_hit[k] = unload_valid && (unload_buffer == 2'(k));
  end

  for (genvar c = 0; c < NUM_EXT_COPIES; c++) begin : g_copy_hit
    assign ext_read_hit[c]  = read_valid && read_ext_enable && (read_ext_copy == 1'(c));
    assign ext_write_hit[c] = write_valid && write_ext_enable && (write_ext_copy == 1'(c));
  end

  // stores
  soft_req_t [NUM_BUFFERS-1:0] llr_request;
  bit_req_t [NUM_BUFFERS-1:0] decision_request;
  soft_req_t [NUM_EXT_COPIES-1:0] ext_request;

  for (genvar k = 0; k < NUM_BUFFERS; k++) begin : g_buffer
    always_comb begin
      llr_request[k].enable = (load_hit[k] ? load_enable : '0) | (read_hit[k] ? read_enable : '0);
      llr_request[k].write  = load_hit[k];
      llr_request[k].addr   = load_hit[k] ? load_addr : read_addr;
      llr_request[k].wdata  = load_llr_words;
    end

    always_comb begin
      decision_request[k].enable = (load_hit[k] ? load_enable : '0) |
          (write_hit[k] ? write_enable : '0) | (unload_hit[k] ? unload_enable : '0);
      decision_request[k].write = load_hit[k] || write_hit[k];
      if (load_hit[k]) begin
        decision_request[k].addr = load_addr;
      end else if (write_hit[k]) begin
        decision_request[k].addr = write_addr;
      end else begin
        decision_request[k].addr = unload_addr;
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
      ext_request[c].enable = (ext_read_hit[c] ? read_enable : '0) |
          (ext_write_hit[c] ? write_enable : '0);
      ext_request[c].write = ext_write_hit[c];
      ext_request[c].addr = ext_write_hit[c] ? write_addr : read_addr;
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
  // port contention
  logic [NUM_BUFFERS-1:0][NUM_BANKS-1:0] llr_read_banks;
  logic [NUM_BUFFERS-1:0][NUM_BANKS-1:0] llr_write_banks;
  logic [NUM_BUFFERS-1:0][NUM_BANKS-1:0] decision_read_banks;
  logic [NUM_BUFFERS-1:0][NUM_BANKS-1:0] decision_load_banks;
  logic [NUM_BUFFERS-1:0][NUM_BANKS-1:0] decision_write_banks;
  logic [NUM_EXT_COPIES-1:0][NUM_BANKS-1:0] ext_read_banks;
  logic [NUM_EXT_COPIES-1:0][NUM_BANKS-1:0] ext_write_banks;
  logic bank_conflict;

  always_comb begin
    bank_conflict = 1'b0;
    for (int k = 0; k < NUM_BUFFERS; k++) begin
      llr_read_banks[k] = {NUM_BANKS{read_hit[k]}};
      llr_write_banks[k] = load_hit[k] ? load_enable : '0;
      decision_read_banks[k] = unload_hit[k] ? unload_enable : '0;
      decision_load_banks[k] = load_hit[k] ? load_enable : '0;
      decision_write_banks[k] = {NUM_BANKS{write_hit[k]}};
      bank_conflict |= |(llr_read_banks[k] & llr_write_banks[k]);
      bank_conflict |= |(decision_read_banks[k] & (decision_load_banks[k] | decision_write_banks[k]));
      bank_conflict |= |(decision_load_banks[k] & decision_write_banks[k]);
    end
    for (int c = 0; c < NUM_EXT_COPIES; c++) begin
      ext_read_banks[c]  = {NUM_BANKS{ext_read_hit[c]}};
      ext_write_banks[c] = {NUM_BANKS{ext_write_hit[c]}};
      bank_conflict |= |(ext_read_banks[c] & ext_write_banks[c]);
    end
  end

  a_no_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_conflict);

  // bank enables of every store against the banks that the ports address
  for (genvar k = 0; k < NUM_BUFFERS; k++) begin : g_buffer_enable_check
    logic load_here;
    logic read_here;
    logic write_here;
    logic unload_here;

    assign load_here   = load_valid && load_buffer == 2'(k);
    assign read_here   = read_valid && decode_buffer == 2'(k);
    assign write_here  = write_valid && decode_buffer == 2'(k);
    assign unload_here = unload_valid && unload_buffer == 2'(k);

    a_llr_banks_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        llr_request[k].enable == ((load_here ? load_enable : '0) | (read_here ? read_enable : '0)))
    else $error("vx_array_stores: LLR store %0d enables banks %b", k, llr_request[k].enable);

    a_decision_banks_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        decision_request[k].enable == ((load_here ? load_enable : '0)
        | (write_here ? write_enable : '0) | (unload_here ? unload_enable : '0)))
    else
      $error("vx_array_stores: decision store %0d enables banks %b", k, decision_request[k].enable);
  end

  // the extrinsic read of half-iteration 0 is not requested
  for (genvar c = 0; c < NUM_EXT_COPIES; c++) begin : g_copy_enable_check
    logic read_here;
    logic write_here;

    assign read_here  = read_valid && read_ext_enable && read_ext_copy == 1'(c);
    assign write_here = write_valid && write_ext_enable && write_ext_copy == 1'(c);

    a_ext_banks_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        ext_request[c].enable == ((read_here ? read_enable : '0) | (write_here ? write_enable : '0)))
    else $error("vx_array_stores: extrinsic copy %0d enables banks %b", c, ext_request[c].enable);
  end
`endif

endmodule
