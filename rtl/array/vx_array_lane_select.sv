module vx_array_lane_select (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic                                                                read_valid,
    input  logic                                                                read_column,
    input  logic                                                                read_depth,
    input  logic                                                                read_plane_pairs,
    input  logic                [                       2:0]                    read_rotation,
    input  vx_pkg::ext_copies_t                                                 read_ext_copies,
    input  logic                [                       1:0]                    decode_buffer,
    input  logic                                                                unload_valid,
    input  logic                [                       1:0]                    unload_buffer,
    input  logic                [                       3:0]                    unload_bank,
    input  logic                                                                unload_single,
    input  logic                                                                return_valid,
    input  logic                [                       1:0]                    return_buffer,
    input  logic                [                       3:0]                    return_bank,
    input  logic                                                                return_single,
    input  vx_pkg::soft_rsp_t   [   vx_pkg::NUM_BUFFERS-1:0]                    llr_response,
    input  vx_pkg::bit_rsp_t    [   vx_pkg::NUM_BUFFERS-1:0]                    decision_response,
    input  vx_pkg::soft_rsp_t   [vx_pkg::NUM_EXT_COPIES-1:0]                    ext_response,
    output vx_pkg::engine_in_t  [   vx_pkg::NUM_ENGINES-1:0]                    read_data,
    output logic                [     vx_pkg::NUM_BANKS-1:0]                    unload_data,
    output logic                [     vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] return_data
);

  import vx_pkg::*;

  localparam int unsigned HALF = NUM_BANKS / 2;

  typedef logic [NUM_BANKS-1:0][LANES-1:0][LLR_W-1:0] soft_words_t;
  typedef logic [NUM_BANKS-1:0][LANES-1:0] bit_words_t;
  typedef logic [NUM_ENGINES-1:0][LANES-1:0][LLR_W-1:0] engine_soft_t;

  // read return selects, one stage per bank register and RAM
  typedef struct packed {
    logic        column;
    logic        depth;
    logic        plane_pairs;
    logic [2:0]  rotation;
    ext_copies_t ext_copies;
    logic [1:0]  buffer;
  } read_select_t;

  typedef struct packed {
    logic [1:0] buffer;
    logic [3:0] bank;
    logic       single;
  } beat_select_t;

  read_select_t read_select;
  read_select_t read_access_select;
  read_select_t read_return_select;
  beat_select_t unload_select;
  beat_select_t unload_access_select;
  beat_select_t unload_return_select;
  beat_select_t return_select;
  beat_select_t return_access_select;
  beat_select_t return_ram_select;
  logic         read_access_valid;
  logic         read_return_valid;
  logic         unload_access_valid;
  logic         unload_return_valid;
  logic         return_access_valid;
  logic         return_ram_valid;

  assign read_select = '{
          column: read_column,
          depth: read_depth,
          plane_pairs: read_plane_pairs,
          rotation: read_rotation,
          ext_copies: read_ext_copies,
          buffer: decode_buffer
      };
  assign unload_select = '{buffer: unload_buffer, bank: unload_bank, single: unload_single};
  assign return_select = '{buffer: return_buffer, bank: return_bank, single: return_single};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_access_valid <= 1'b0;
      read_return_valid <= 1'b0;
      unload_access_valid <= 1'b0;
      unload_return_valid <= 1'b0;
      read_access_select <= '0;
      read_return_select <= '0;
      unload_access_select <= '0;
      unload_return_select <= '0;
      return_access_valid <= 1'b0;
      return_ram_valid <= 1'b0;
      return_access_select <= '0;
      return_ram_select <= '0;
    end else begin
      read_access_valid   <= read_valid;
      read_return_valid   <= read_access_valid;
      unload_access_valid <= unload_valid;
      unload_return_valid <= unload_access_valid;
      if (read_valid) begin
        read_access_select <= read_select;
      end
      if (read_access_valid) begin
        read_return_select <= read_access_select;
      end
      if (unload_valid) begin
        unload_access_select <= unload_select;
      end
      if (unload_access_valid) begin
        unload_return_select <= unload_access_select;
      end
      return_access_valid <= return_valid;
      return_ram_valid <= return_access_valid;
      if (return_valid) begin
        return_access_select <= return_select;
      end
      if (return_access_valid) begin
        return_ram_select <= return_access_select;
      end
    end
  end

  soft_words_t  read_llr_words;
  soft_words_t  read_ext_words;
  bit_words_t   unload_words;
  soft_words_t  return_words;
  engine_soft_t read_llr_lanes;
  engine_soft_t read_ext_lanes;

  always_comb begin
    read_llr_words = '0;
    unload_words   = '0;
    return_words   = '0;
    for (int k = 0; k < NUM_BUFFERS; k++) begin
      if (read_return_select.buffer == 2'(k)) begin
        read_llr_words = llr_response[k].rdata;
      end
      if (unload_return_select.buffer == 2'(k)) begin
        unload_words = decision_response[k].rdata;
      end
      if (return_ram_select.buffer == 2'(k)) begin
        return_words = llr_response[k].rdata;
      end
    end
  end

  // half-iteration 0 reads no copy, so the read returns zero
  always_comb begin
    read_ext_words = '0;
    for (int c = 0; c < NUM_EXT_COPIES; c++) begin
      if (read_return_select.ext_copies[c]) begin
        read_ext_words = ext_response[c].rdata;
      end
    end
  end

  vx_array_gather #(
      .LANE_W(LLR_W)
  ) llr_gather (
      .column(read_return_select.column),
      .depth(read_return_select.depth),
      .plane_pairs(read_return_select.plane_pairs),
      .rotation(read_return_select.rotation),
      .bank_word(read_llr_words),
      .engine_word(read_llr_lanes)
  );

  vx_array_gather #(
      .LANE_W(LLR_W)
  ) ext_gather (
      .column(read_return_select.column),
      .depth(read_return_select.depth),
      .plane_pairs(read_return_select.plane_pairs),
      .rotation(read_return_select.rotation),
      .bank_word(read_ext_words),
      .engine_word(read_ext_lanes)
  );

  // output registers
  engine_in_t [NUM_ENGINES-1:0] read_output;

  always_ff @(posedge clk) begin
    if (read_return_valid) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        read_output[e].llr <= read_llr_lanes[e];
        read_output[e].ext <= read_ext_lanes[e];
      end
    end
    if (unload_return_valid) begin
      // the second word of a single-word beat was not read, so it is sent as zero
      unload_data <= {
        unload_return_select.single ? '0 : unload_words[unload_return_select.bank^4'(HALF)],
        unload_words[unload_return_select.bank]
      };
    end
    if (return_ram_valid) begin
      return_data <= {
        return_ram_select.single ? '0 : return_words[return_ram_select.bank^4'(HALF)],
        return_words[return_ram_select.bank]
      };
    end
  end

  // One more stage toward the engines, so that layout can place a register
  // on the way to each of them. It has no enable, to keep a select net from
  // spanning the engines, and repeats the stage before it one cycle later.
  always_ff @(posedge clk) begin
    read_data <= read_output;
  end

`ifndef SYNTHESIS
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !read_access_valid && !read_return_valid
      && !unload_access_valid && !unload_return_valid && !return_access_valid && !return_ram_valid)
  else $error("vx_array_lane_select: read, unload or return valid in reset");

  // a response is selected by the request two cycles before it
  a_read_select_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) read_return_valid |-> $past(
      read_valid, 2
  ) && read_return_select == $past(
      read_select, 2
  ))
  else $error("vx_array_lane_select: read response selected by another request");

  a_unload_select_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) unload_return_valid |-> $past(
      unload_valid, 2
  ) && unload_return_select == $past(
      unload_select, 2
  ))
  else $error("vx_array_lane_select: unload response selected by another request");

  a_return_select_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) return_ram_valid |-> $past(
      return_valid, 2
  ) && return_ram_select == $past(
      return_select, 2
  ))
  else $error("vx_array_lane_select: return response selected by another request");

  // The response muxes give zero for a buffer out of range and the last of
  // two selected copies, so neither may reach them.
  a_read_select_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_return_valid |-> read_return_select.buffer < 2'(NUM_BUFFERS)
      && $onehot0(
      read_return_select.ext_copies
  ))
  else
    $error(
        "vx_array_lane_select: read of buffer %0d with copies %b",
        $sampled(
            read_return_select.buffer
        ),
        $sampled(
            read_return_select.ext_copies
        )
    );

  a_unload_buffer_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_return_valid |-> unload_return_select.buffer < 2'(NUM_BUFFERS))
  else $error("vx_array_lane_select: unload of buffer %0d", $sampled(unload_return_select.buffer));

  a_return_buffer_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_ram_valid |-> return_ram_select.buffer < 2'(NUM_BUFFERS))
  else $error("vx_array_lane_select: return of buffer %0d", $sampled(return_ram_select.buffer));

  // single-word beats
  a_unload_single_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_return_valid && unload_return_select.single |=> unload_data[NUM_BANKS-1:HALF] == '0)
  else $error("vx_array_lane_select: second word of a single unload beat not zero");

  a_return_single_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_ram_valid && return_ram_select.single |=> return_data[NUM_BANKS-1:HALF] == '0)
  else $error("vx_array_lane_select: second word of a single return beat not zero");
`endif

endmodule
