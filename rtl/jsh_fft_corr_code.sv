// Local code frame for the code spectrum: 1,024 samples of the ranging code,
// sample n taking chip floor(n x 511 / 1,024). A start pulse sends one frame
// on consecutive cycles.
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

  localparam logic [FFT_LOG2:0] CHIPS_PER_MS = (FFT_LOG2 + 1)'(511);
  localparam logic [LFSR_W-1:0] LFSR_START = '1;

  logic                busy_r;
  logic [FFT_LOG2-1:0] sample_r;
  logic [FFT_LOG2-1:0] phase_r;
  logic [  LFSR_W-1:0] lfsr_r;
  logic [  FFT_LOG2:0] phase_sum;
  logic                frame_end;

  assign phase_sum = {1'b0, phase_r} + CHIPS_PER_MS;
  assign frame_end = busy_r && (sample_r == '1);

  // Chip counter and code register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      sample_r <= '0;
      phase_r  <= '0;
      lfsr_r   <= LFSR_START;
    end else if (!busy_r) begin
      busy_r   <= i_start;
      sample_r <= '0;
      phase_r  <= '0;
      lfsr_r   <= LFSR_START;
    end else begin
      busy_r   <= !frame_end;
      sample_r <= sample_r + 1'b1;
      phase_r  <= phase_sum[FFT_LOG2-1:0];
      if (phase_sum[FFT_LOG2]) begin
        lfsr_r <= {lfsr_r[LFSR_W-2:0], lfsr_r[4] ^ lfsr_r[8]};
      end
    end
  end

  assign o_valid = busy_r;
  assign o_last = frame_end;
  assign o_busy = busy_r;
  assign o_sample.re = lfsr_r[6] ? -CODE_LEVEL : CODE_LEVEL;
  assign o_sample.im = '0;

`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !i_start);
`endif

endmodule
