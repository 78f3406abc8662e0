module tb_hint_source
  import vx_pkg::*;
#(
    parameter int unsigned MAX_HINT = 65536
) (
    input logic clk,
    input logic started,
    input logic tb_rst_n,
    input logic enabled,
    input int unsigned num_hint,
    input int unsigned limit,
    input int unsigned valid_percent,
    input logic s_hint_tready,
    output logic s_hint_tvalid,
    output logic [63:0] s_hint_tdata,
    output logic s_hint_tuser,
    output logic s_hint_tlast,
    output int unsigned pointer,
    output logic [5:0] marks,
    output logic holding,
    output int unsigned hold_length
);

  localparam logic [31:0] NONE = 32'hffff_ffff;

  `include "tb_tpc_records.svh"

  hint_in_record_t hint_in[MAX_HINT];
  hint_in_record_t beat;
  int unsigned delay_index;
  int unsigned delay_left;

  initial begin
    string test_name;
    string vector_folder;
    if (!$value$plusargs("case=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("vectors=%s", vector_folder)) vector_folder = "build/vectors/top";
    for (int unsigned i = 0; i < MAX_HINT; i++) hint_in[i] = 'x;
    $readmemh({vector_folder, "/", test_name, "/hint_in.hex"}, hint_in);
    pointer = 0;
    delay_index = NONE;
    delay_left = 0;
    holding = 1'b0;
    hold_length = 0;
    s_hint_tvalid = 1'b0;

    // the count comes from the plan, which the testbench reads at time zero
    @(posedge clk);
    if (num_hint > MAX_HINT || (num_hint != 0 && $isunknown(hint_in[num_hint-1]))) begin
      $display("TEST FAILED %s hint vectors incomplete or too long", test_name);
      $fatal(1);
    end
  end

  assign beat = hint_in[pointer];
  assign s_hint_tdata = beat.data;
  assign s_hint_tuser = beat.user;
  assign s_hint_tlast = beat.last;
  assign marks = beat.marks;

  // The servo takes no notice of a reset. It offers every beat below the
  // limit, in reset at once, so that a beat is on offer in the first cycle
  // after it.
  always @(posedge clk) begin
    if (!started) begin
      s_hint_tvalid <= 1'b0;
    end else if (!(s_hint_tvalid && !s_hint_tready)) begin
      int unsigned next;
      int unsigned wait_cycles;
      next = (s_hint_tvalid && s_hint_tready) ? pointer + 1 : pointer;
      if (next != delay_index) begin
        wait_cycles = next < num_hint ? int'(hint_in[next].delay) : 0;
        delay_index <= next;
        hold_length <= wait_cycles;
      end else begin
        wait_cycles = delay_left;
      end
      pointer <= next;
      if (wait_cycles != 0) begin
        s_hint_tvalid <= 1'b0;
        delay_left <= wait_cycles - 1;
        holding <= 1'b1;
      end else begin
        delay_left <= 0;
        holding <= 1'b0;
        s_hint_tvalid <= enabled && next < num_hint && next < limit &&
            (!tb_rst_n || $urandom_range(99) < valid_percent);
      end
    end
  end

endmodule
