// Testbench stand-in for jsh_fft: the same ports, orders and 1,050-cycle
// latency, with a double-precision transform rounded once at the output
module jsh_fft #(
    parameter bit INVERSE = 1'b0,
    parameter int DATA_W = 16,
    parameter logic [9:0] SCALE = 10'h3FF
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic signed [DATA_W-1:0] i_re,
    input  logic signed [DATA_W-1:0] i_im,
    output logic                     o_valid,
    output logic signed [DATA_W-1:0] o_re,
    output logic signed [DATA_W-1:0] o_im,
    output logic        [       9:0] o_index,
    output logic                     o_last
);

  localparam int N = 1024;
  localparam int LATENCY = 1050;

  typedef struct {
    longint cycle;
    int re;
    int im;
    int index;
    bit last;
  } out_t;

  real frame_re[N];
  real frame_im[N];
  int position = 0;
  longint cycle = 0;
  longint frame_start;
  out_t pending[$];

  function automatic int bitrev(int value);
    int result = 0;
    for (int b = 0; b < 10; b++) begin
      result = (result << 1) | ((value >> b) & 1);
    end
    return result;
  endfunction

  function automatic int clamp_round(real value);
    int limit = (1 << (DATA_W - 1));
    int rounded = $rtoi($floor(value + 0.5));
    if (rounded > limit - 1) return limit - 1;
    if (rounded < -limit) return -limit;
    return rounded;
  endfunction

  // In-place radix-2 transform of natural-order data
  task automatic transform(inout real re[N], inout real im[N]);
    real sign = INVERSE ? 1.0 : -1.0;
    int scale_bits = $countones(SCALE);
    for (int i = 0; i < N; i++) begin
      int j = bitrev(i);
      if (j > i) begin
        real t;
        t = re[i]; re[i] = re[j]; re[j] = t;
        t = im[i]; im[i] = im[j]; im[j] = t;
      end
    end
    for (int span = 1; span < N; span *= 2) begin
      for (int base = 0; base < N; base += 2 * span) begin
        for (int k = 0; k < span; k++) begin
          real angle = sign * 3.14159265358979323846 * k / span;
          real wr = $cos(angle);
          real wi = $sin(angle);
          real br = re[base + k + span] * wr - im[base + k + span] * wi;
          real bi = re[base + k + span] * wi + im[base + k + span] * wr;
          real ar = re[base + k];
          real ai = im[base + k];
          re[base + k] = ar + br;
          im[base + k] = ai + bi;
          re[base + k + span] = ar - br;
          im[base + k + span] = ai - bi;
        end
      end
    end
    for (int i = 0; i < N; i++) begin
      re[i] = re[i] / (2.0 ** scale_bits);
      im[i] = im[i] / (2.0 ** scale_bits);
    end
  endtask

  int natural;
  int index;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      position = 0;
      pending.delete();
    end else if (i_valid) begin
      natural = INVERSE ? bitrev(position) : position;
      if (position == 0) frame_start = cycle;
      frame_re[natural] = real'(i_re);
      frame_im[natural] = real'(i_im);
      position++;
      if (position == N) begin
        transform(frame_re, frame_im);
        for (int j = 0; j < N; j++) begin
          index = INVERSE ? j : bitrev(j);
          pending.push_back('{frame_start + j + LATENCY, clamp_round(frame_re[index]),
                              clamp_round(frame_im[index]), index, j == N - 1});
        end
        position = 0;
      end
    end

    if (pending.size() > 0 && pending[0].cycle == cycle + 1) begin
      o_valid <= 1'b1;
      o_re <= DATA_W'(pending[0].re);
      o_im <= DATA_W'(pending[0].im);
      o_index <= 10'(pending[0].index);
      o_last <= pending[0].last;
      void'(pending.pop_front());
    end else begin
      o_valid <= 1'b0;
      o_last <= 1'b0;
    end
  end

  a_frames_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !$past(i_valid) |-> position == 0);

endmodule
