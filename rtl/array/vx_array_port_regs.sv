module vx_array_port_regs (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            load_valid,
    input  logic                [ 1:0]      load_buffer,
    input  vx_pkg::code_e                   load_row_code,
    input  vx_pkg::short_t                  load_row_short,
    input  vx_pkg::pos_t                    load_row,
    input  logic                [ 3:0]      load_beat,
    input  logic                [15:0][5:0] load_llr,
    input  logic                [15:0]      load_hard,
    input  logic                [ 1:0]      decode_buffer,
    input  vx_pkg::code_e                   decode_row_code,
    input  vx_pkg::short_t                  decode_row_short,
    input  vx_pkg::code_e                   decode_col_code,
    input  vx_pkg::short_t                  decode_col_short,
    input  logic                            read_valid,
    input  vx_pkg::region_t                 read_region,
    input  logic                [15:0]      read_lines,
    input  logic                            read_ext_enable,
    input  logic                            read_ext_copy,
    input  logic                            write_valid,
    input  vx_pkg::region_t                 write_region,
    input  logic                [15:0]      write_lines,
    input  logic                            write_ext_enable,
    input  logic                            write_ext_copy,
    input  vx_pkg::engine_out_t [15:0]      write_data,
    input  logic                            pass_valid,
    input  vx_pkg::region_t                 pass_region,
    input  logic                [ 1:0]      pass_read_copy,
    input  logic                            unload_valid,
    input  logic                [ 1:0]      unload_buffer,
    input  vx_pkg::code_e                   unload_row_code,
    input  vx_pkg::short_t                  unload_row_short,
    input  vx_pkg::pos_t                    unload_row,
    input  logic                [ 3:0]      unload_beat,
    input  logic                            return_valid,
    input  logic                [ 1:0]      return_buffer,
    input  vx_pkg::code_e                   return_row_code,
    input  vx_pkg::short_t                  return_row_short,
    input  vx_pkg::pos_t                    return_row,
    input  logic                [ 3:0]      return_beat,
    output logic                            load_valid_q,
    output logic                [ 1:0]      load_buffer_q,
    output vx_pkg::code_e                   load_row_code_q,
    output vx_pkg::short_t                  load_row_short_q,
    output vx_pkg::pos_t                    load_row_q,
    output logic                [ 3:0]      load_beat_q,
    output logic                [15:0][5:0] load_llr_q,
    output logic                [15:0]      load_hard_q,
    output logic                [ 1:0]      decode_buffer_q,
    output vx_pkg::code_e                   decode_row_code_q,
    output vx_pkg::short_t                  decode_row_short_q,
    output vx_pkg::code_e                   decode_col_code_q,
    output vx_pkg::short_t                  decode_col_short_q,
    output logic                            read_valid_q,
    output vx_pkg::region_t                 read_region_q,
    output logic                [15:0]      read_lines_q,
    output logic                            read_ext_enable_q,
    output logic                            read_ext_copy_q,
    output logic                            write_valid_q,
    output vx_pkg::region_t                 write_region_q,
    output logic                [15:0]      write_lines_q,
    output logic                            write_ext_enable_q,
    output logic                            write_ext_copy_q,
    output vx_pkg::engine_out_t [15:0]      write_data_q,
    output logic                            pass_valid_q,
    output vx_pkg::region_t                 pass_region_q,
    output logic                [ 1:0]      pass_read_copy_q,
    output logic                            unload_valid_q,
    output logic                [ 1:0]      unload_buffer_q,
    output vx_pkg::code_e                   unload_row_code_q,
    output vx_pkg::short_t                  unload_row_short_q,
    output vx_pkg::pos_t                    unload_row_q,
    output logic                [ 3:0]      unload_beat_q,
    output logic                            return_valid_q,
    output logic                [ 1:0]      return_buffer_q,
    output vx_pkg::code_e                   return_row_code_q,
    output vx_pkg::short_t                  return_row_short_q,
    output vx_pkg::pos_t                    return_row_q,
    output logic                [ 3:0]      return_beat_q
);

  import vx_pkg::*;

  // Every input is registered without an enable, so that a port drives only
  // the D pin of its own register and the sending unit keeps its whole
  // budget. All requests are delayed by the same cycle and keep their order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q       <= 1'b0;
      load_buffer_q      <= '0;
      load_row_code_q    <= CODE_N64;
      load_row_short_q   <= '0;
      load_row_q         <= '0;
      load_beat_q        <= '0;
      decode_buffer_q    <= '0;
      decode_row_code_q  <= CODE_N64;
      decode_row_short_q <= '0;
      decode_col_code_q  <= CODE_N64;
      decode_col_short_q <= '0;
      read_valid_q       <= 1'b0;
      read_region_q      <= '0;
      read_lines_q       <= '0;
      read_ext_enable_q  <= 1'b0;
      read_ext_copy_q    <= 1'b0;
      write_valid_q      <= 1'b0;
      write_region_q     <= '0;
      write_lines_q      <= '0;
      write_ext_enable_q <= 1'b0;
      write_ext_copy_q   <= 1'b0;
      pass_valid_q       <= 1'b0;
      pass_region_q      <= '0;
      pass_read_copy_q   <= '0;
      unload_valid_q     <= 1'b0;
      unload_buffer_q    <= '0;
      unload_row_code_q  <= CODE_N64;
      unload_row_short_q <= '0;
      unload_row_q       <= '0;
      unload_beat_q      <= '0;
      return_valid_q     <= 1'b0;
      return_buffer_q    <= '0;
      return_row_code_q  <= CODE_N64;
      return_row_short_q <= '0;
      return_row_q       <= '0;
      return_beat_q      <= '0;
    end else begin
      load_valid_q       <= load_valid;
      load_buffer_q      <= load_buffer;
      load_row_code_q    <= load_row_code;
      load_row_short_q   <= load_row_short;
      load_row_q         <= load_row;
      load_beat_q        <= load_beat;
      decode_buffer_q    <= decode_buffer;
      decode_row_code_q  <= decode_row_code;
      decode_row_short_q <= decode_row_short;
      decode_col_code_q  <= decode_col_code;
      decode_col_short_q <= decode_col_short;
      read_valid_q       <= read_valid;
      read_region_q      <= read_region;
      read_lines_q       <= read_lines;
      read_ext_enable_q  <= read_ext_enable;
      read_ext_copy_q    <= read_ext_copy;
      write_valid_q      <= write_valid;
      write_region_q     <= write_region;
      write_lines_q      <= write_lines;
      write_ext_enable_q <= write_ext_enable;
      write_ext_copy_q   <= write_ext_copy;
      pass_valid_q       <= pass_valid;
      pass_region_q      <= pass_region;
      pass_read_copy_q   <= pass_read_copy;
      unload_valid_q     <= unload_valid;
      unload_buffer_q    <= unload_buffer;
      unload_row_code_q  <= unload_row_code;
      unload_row_short_q <= unload_row_short;
      unload_row_q       <= unload_row;
      unload_beat_q      <= unload_beat;
      return_valid_q     <= return_valid;
      return_buffer_q    <= return_buffer;
      return_row_code_q  <= return_row_code;
      return_row_short_q <= return_row_short;
      return_row_q       <= return_row;
      return_beat_q      <= return_beat;
    end
  end

  // data
  always_ff @(posedge clk) begin
    load_llr_q   <= load_llr;
    load_hard_q  <= load_hard;
    write_data_q <= write_data;
  end

endmodule
