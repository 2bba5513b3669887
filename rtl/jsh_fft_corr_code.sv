// Local code frame for the code spectrum: the 1,024 band-limited code samples
// of the code table in order. A start pulse sends one frame on consecutive
// cycles, one cycle after the table read.
module jsh_fft_corr_code
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_fft_corr_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_start,
    output logic  o_valid,
    output cplx_t o_sample,
    output logic  o_last,
    output logic  o_busy
);

  logic                         reading_r;
  logic                         valid_r;
  logic                         last_r;
  logic        [  FFT_LOG2-1:0] sample_r;
  logic signed [FFT_DATA_W-1:0] value;

  // Sample counter, table read one cycle ahead of the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= 1'b0;
      valid_r   <= 1'b0;
      last_r    <= 1'b0;
      sample_r  <= '0;
    end else begin
      valid_r <= reading_r;
      last_r  <= reading_r && (sample_r == '1);
      if (!reading_r) begin
        reading_r <= i_start;
        sample_r  <= '0;
      end else begin
        reading_r <= (sample_r != '1);
        sample_r  <= sample_r + 1'b1;
      end
    end
  end

  jsh_fft_corr_code_rom u_table (
      .i_clk  (i_clk),
      .i_en   (reading_r),
      .i_index(sample_r),
      .o_sample(value)
  );

  assign o_valid = valid_r;
  assign o_last = last_r;
  assign o_busy = reading_r || valid_r;
  assign o_sample.re = value;
  assign o_sample.im = '0;

`ifndef SYNTHESIS
  logic reset_done;

  // Only the reset edge itself matters to these properties
  /* verilator lint_off PINCONNECTEMPTY */
  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!reset_done) o_busy |-> !i_start);
`endif

endmodule
