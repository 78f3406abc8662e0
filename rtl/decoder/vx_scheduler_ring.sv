module vx_scheduler_ring
  import vx_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    output logic             load_ready,
    output logic       [1:0] load_buffer,
    input  logic             load_start,
    input  logic             load_done,
    input  load_info_t       load_info,
    output logic             unload_ready,
    output logic       [1:0] unload_buffer,
    output dec_desc_t        unload_desc,
    output status_t          unload_status,
    input  logic             unload_done,
    output logic             return_ready,
    input  logic             return_done,
    output logic       [1:0] decode_buffer,
    output logic             decode_loaded,
    output logic             decode_active,
    output load_info_t       decode_info,
    input  logic             block_begin,
    input  logic             decode_done,
    input  status_t          block_status
);


  typedef enum logic [2:0] {
    BUFFER_FREE,
    BUFFER_LOADING,
    BUFFER_LOADED,
    BUFFER_DECODING,
    BUFFER_DECODED,
    BUFFER_UNLOADING
  } buffer_state_e;

  function automatic logic [BUFFER_W-1:0] ring_next(logic [BUFFER_W-1:0] buffer);
    return (buffer == BUFFER_W'(NUM_BUFFERS - 1)) ? '0 : buffer + 1'b1;
  endfunction

  buffer_state_e                buffer_state         [NUM_BUFFERS];
  load_info_t                   buffer_info          [NUM_BUFFERS];
  status_t                      buffer_status        [NUM_BUFFERS];
  logic          [BUFFER_W-1:0] load_pointer;
  logic          [BUFFER_W-1:0] decode_pointer;
  logic          [BUFFER_W-1:0] unload_pointer;

  // decode_buffer has a copy of the pointer of its own, because
  // decode_pointer selects the wide load information
  (* keep *) logic          [BUFFER_W-1:0] decode_buffer_q;

  // the pointers never reach 3, which reads as the last buffer
  buffer_state_e                load_state;
  buffer_state_e                load_next_state;
  buffer_state_e                decode_pointer_state;
  buffer_state_e                unload_state;
  dec_desc_t                    unload_descriptor;
  status_t                      unload_record;

  always_comb begin
    unique case (load_pointer)
      2'd0: begin
        load_state      = buffer_state[0];
        load_next_state = buffer_state[1];
      end
      2'd1: begin
        load_state      = buffer_state[1];
        load_next_state = buffer_state[2];
      end
      default: begin
        load_state      = buffer_state[2];
        load_next_state = buffer_state[0];
      end
    endcase
    unique case (decode_pointer)
      2'd0: begin
        decode_pointer_state = buffer_state[0];
        decode_info          = buffer_info[0];
      end
      2'd1: begin
        decode_pointer_state = buffer_state[1];
        decode_info          = buffer_info[1];
      end
      default: begin
        decode_pointer_state = buffer_state[2];
        decode_info          = buffer_info[2];
      end
    endcase
    unique case (unload_pointer)
      2'd0: begin
        unload_state = buffer_state[0];
        unload_descriptor = buffer_info[0].desc;
        unload_record = buffer_status[0];
      end
      2'd1: begin
        unload_state = buffer_state[1];
        unload_descriptor = buffer_info[1].desc;
        unload_record = buffer_status[1];
      end
      default: begin
        unload_state = buffer_state[2];
        unload_descriptor = buffer_info[2].desc;
        unload_record = buffer_status[2];
      end
    endcase
  end

  // While a block loads, load_ready looks ahead to the buffer after it. The
  // input unit registers load_ready and starts only after load_done, when the
  // pointer has moved on, so the next block can follow without a lost cycle.
  assign load_ready = load_state == BUFFER_FREE
      || (load_state == BUFFER_LOADING && load_next_state == BUFFER_FREE);
  assign load_buffer = load_pointer;
  assign unload_buffer = unload_pointer;
  assign decode_buffer = decode_buffer_q;
  assign decode_loaded = decode_pointer_state == BUFFER_LOADED;
  assign decode_active = decode_pointer_state == BUFFER_DECODING;

  // release of the unload buffer by its one or two consumers
  logic unload_busy;
  logic unload_frame;
  logic unloaded;
  logic returned;
  logic release_buffer;

  assign unload_busy = unload_state == BUFFER_DECODED || unload_state == BUFFER_UNLOADING;
  assign unload_frame = unload_record.return_frame;
  assign release_buffer = (unload_done || unloaded) && (!unload_frame || return_done || returned);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unloaded <= 1'b0;
      returned <= 1'b0;
    end else if (release_buffer) begin
      unloaded <= 1'b0;
      returned <= 1'b0;
    end else begin
      if (unload_done) begin
        unloaded <= 1'b1;
      end
      if (return_done) begin
        returned <= 1'b1;
      end
    end
  end

  // The unload outputs are registered. unload_ready and return_ready rise a
  // cycle after the buffer is decoded and fall in the cycle after their done
  // pulse, so that the registered record is that of the buffer named by
  // unload_buffer.
  logic unload_ready_q;
  logic return_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_ready_q <= 1'b0;
      return_ready_q <= 1'b0;
    end else begin
      unload_ready_q <= unload_busy && !unload_done && !unloaded;
      return_ready_q <= unload_busy && unload_frame && !return_done && !returned;
    end
  end

  always_ff @(posedge clk) begin
    unload_desc   <= unload_descriptor;
    unload_status <= unload_record;
  end

  assign unload_ready = unload_ready_q;
  assign return_ready = return_ready_q;

  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_buffer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_state[b] <= BUFFER_FREE;
      end else begin
        unique case (buffer_state[b])
          BUFFER_FREE: begin
            if (load_start && load_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_LOADING;
            end
          end
          BUFFER_LOADING: begin
            if (load_done && load_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_LOADED;
            end
          end
          BUFFER_LOADED: begin
            if (block_begin && decode_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_DECODING;
            end
          end
          BUFFER_DECODING: begin
            if (decode_done && decode_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_DECODED;
            end
          end
          BUFFER_DECODED: begin
            if (release_buffer && unload_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_FREE;
            end else if (unload_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_UNLOADING;
            end
          end
          BUFFER_UNLOADING: begin
            if (release_buffer && unload_pointer == BUFFER_W'(b)) begin
              buffer_state[b] <= BUFFER_FREE;
            end
          end
          default: begin
            buffer_state[b] <= BUFFER_FREE;
          end
        endcase
      end
    end

    // A buffer follows load_info while it loads and block_status while it
    // decodes, and keeps the values of the cycle in which it leaves that
    // state. The wide enables then come from the buffer state, and no input
    // port drives them.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_info[b]   <= '0;
        buffer_status[b] <= '0;
      end else begin
        if (buffer_state[b] == BUFFER_LOADING) begin
          buffer_info[b] <= load_info;
        end
        if (buffer_state[b] == BUFFER_DECODING) begin
          buffer_status[b] <= block_status;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pointer    <= '0;
      decode_pointer  <= '0;
      decode_buffer_q <= '0;
      unload_pointer  <= '0;
    end else begin
      if (load_done) begin
        load_pointer <= ring_next(load_pointer);
      end
      if (decode_done) begin
        decode_pointer  <= ring_next(decode_pointer);
        decode_buffer_q <= ring_next(decode_buffer_q);
      end
      if (release_buffer) begin
        unload_pointer <= ring_next(unload_pointer);
      end
    end
  end

`ifndef SYNTHESIS
  // handshakes
  a_load_start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> load_state == BUFFER_FREE)
  else $error("vx_scheduler_ring: load_start without a free buffer");

  a_load_done_when_loading :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> load_state == BUFFER_LOADING)
  else $error("vx_scheduler_ring: load_done without a loading buffer");

  a_unload_done_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) unload_done |-> unload_ready)
  else $error("vx_scheduler_ring: unload_done without a decoded buffer");

  a_unload_record_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_ready |-> unload_status == unload_record && unload_desc == unload_descriptor)
  else $error("vx_scheduler_ring: unload record behind the unload buffer");

  a_unload_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_ready && !unload_done |=> unload_ready && $stable(
      unload_status
  ) && $stable(
      unload_desc
  ))
  else $error("vx_scheduler_ring: unload record changed before unload_done");

  a_unload_ready_falls :
  assert property (@(posedge clk) disable iff (!rst_n) unload_done |=> !unload_ready)
  else $error("vx_scheduler_ring: unload_ready held after unload_done");

  a_unload_ready_waits :
  assert property (@(posedge clk) disable iff (!rst_n) unloaded |-> !unload_ready)
  else $error("vx_scheduler_ring: unload_ready while the buffer waits for its frame");

  a_return_done_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) return_done |-> return_ready)
  else $error("vx_scheduler_ring: return_done without a frame to send");

  a_return_record_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_ready |-> unload_status == unload_record && unload_desc == unload_descriptor
      && unload_status.return_frame)
  else $error("vx_scheduler_ring: return record behind the unload buffer");

  a_return_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_ready && !return_done |=> return_ready && $stable(
      unload_status
  ) && $stable(
      unload_desc
  ))
  else $error("vx_scheduler_ring: return record changed before return_done");

  a_return_ready_falls :
  assert property (@(posedge clk) disable iff (!rst_n) return_done |=> !return_ready)
  else $error("vx_scheduler_ring: return_ready held after return_done");

  a_return_ready_waits :
  assert property (@(posedge clk) disable iff (!rst_n) returned |-> !return_ready)
  else $error("vx_scheduler_ring: return_ready while the buffer waits for unload_done");

  a_release_after_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_buffer |-> unload_busy && (unload_done || unloaded)
      && (unload_frame == (return_done || returned)))
  else $error("vx_scheduler_ring: buffer released before both consumers are done");

  a_begin_when_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) block_begin |-> decode_loaded)
  else $error("vx_scheduler_ring: block started on a buffer that is not loaded");

  a_done_when_decoding :
  assert property (@(posedge clk) disable iff (!rst_n) decode_done |-> decode_active)
  else $error("vx_scheduler_ring: block completed on a buffer that is not decoding");

  // invariants
  a_decode_buffer_copy :
  assert property (@(posedge clk) disable iff (!rst_n) decode_buffer_q == decode_pointer);

  a_one_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_state inside {BUFFER_FREE, BUFFER_LOADING}
      || load_pointer == unload_pointer)
  else $error("vx_scheduler_ring: load pointer on a busy buffer");

  a_decode_behind_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_pointer_state inside {BUFFER_LOADED, BUFFER_DECODING}
      || decode_pointer == load_pointer)
  else $error("vx_scheduler_ring: decode pointer passed the load pointer");

  a_unload_behind_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      unload_state inside {BUFFER_DECODED, BUFFER_UNLOADING}
      || unload_pointer == decode_pointer)
  else $error("vx_scheduler_ring: unload pointer passed the decode pointer");
`endif

endmodule
