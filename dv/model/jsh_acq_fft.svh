// Fixed-point 1,024-point FFT and inverse FFT of the acquisition chapter, in place

class jsh_acq_fft;
  localparam int N = 1024;

  static int twiddle_c[N];
  static int twiddle_s[N];
  static bit ready = 0;

  bit inverse;
  bit [9:0] scale;
  // Frame being transformed, input order in and output order out
  longint re[N];
  longint im[N];
  int width;
  // Values that a final wrap changed, which the overflow contract rules out
  int wraps = 0;

  function new(bit inverse = 0, bit [9:0] scale = 10'h3FF, int width = 16);
    this.inverse = inverse;
    this.scale = scale;
    this.width = width;
    init();
  endfunction

  static function void init();
    real angle;
    if (ready) return;
    for (int e = 0; e < N; e++) begin
      angle = 2.0 * 3.14159265358979323846 * real'(e) / real'(N);
      twiddle_c[e] = int'($floor(16384.0 * $cos(angle) + 0.5));
      twiddle_s[e] = int'($floor(16384.0 * $sin(angle) + 0.5));
    end
    ready = 1;
  endfunction

  static function int bitrev(int k);
    int r = 0;
    for (int b = 0; b < 10; b++) r |= ((k >> b) & 1) << (9 - b);
    return r;
  endfunction

  function longint wrap(longint v);
    longint half;
    longint w;
    half = longint'(1) << (width - 1);
    w = ((v + half) & ((longint'(1) << width) - 1)) - half;
    if (w != v) wraps++;
    return w;
  endfunction

  function longint butterfly_round(longint v, int stage);
    if (scale[stage]) return wrap((v + 1) >>> 1);
    return wrap(v);
  endfunction

  function void twiddle(int index, int e);
    longint c;
    longint s;
    longint r;
    longint i;
    c = twiddle_c[e];
    s = twiddle_s[e];
    if (inverse) begin
      r = (re[index] * c - im[index] * s + 8192) >>> 14;
      i = (im[index] * c + re[index] * s + 8192) >>> 14;
    end else begin
      r = (re[index] * c + im[index] * s + 8192) >>> 14;
      i = (im[index] * c - re[index] * s + 8192) >>> 14;
    end
    re[index] = wrap(r);
    im[index] = wrap(i);
  endfunction

  // BF2I, span 2D
  function void stage_span2(int m, int stage);
    int d;
    longint ur;
    longint ui;
    longint vr;
    longint vi;
    d = m / 4;
    for (int base = 0; base < N; base += m) begin
      for (int a = 0; a < 2 * d; a++) begin
        ur = re[base+a];
        ui = im[base+a];
        vr = re[base+a+2*d];
        vi = im[base+a+2*d];
        re[base+a] = butterfly_round(ur + vr, stage);
        im[base+a] = butterfly_round(ui + vi, stage);
        re[base+a+2*d] = butterfly_round(ur - vr, stage);
        im[base+a+2*d] = butterfly_round(ui - vi, stage);
      end
    end
  endfunction

  // BF2II, span D; the forward build rotates v by -j and the inverse the difference by +j
  function void stage_span1(int m, int stage);
    int d;
    int h0;
    longint ur;
    longint ui;
    longint vr;
    longint vi;
    longint dr;
    longint di;
    longint t;
    d = m / 4;
    for (int base = 0; base < N; base += m) begin
      for (int h = 0; h < 2; h++) begin
        h0 = base + 2 * d * h;
        for (int a = 0; a < d; a++) begin
          ur = re[h0+a];
          ui = im[h0+a];
          vr = re[h0+d+a];
          vi = im[h0+d+a];
          if (!inverse && h == 1) begin
            t  = vr;
            vr = vi;
            vi = -t;
          end
          dr = ur - vr;
          di = ui - vi;
          if (inverse && h == 1) begin
            t  = dr;
            dr = -di;
            di = t;
          end
          re[h0+a] = butterfly_round(ur + vr, stage);
          im[h0+a] = butterfly_round(ui + vi, stage);
          re[h0+d+a] = butterfly_round(dr, stage);
          im[h0+d+a] = butterfly_round(di, stage);
        end
      end
    end
  endfunction

  function void twiddle_pass(int p);
    int m;
    int d;
    int r[4] = '{0, 2, 1, 3};
    m = N >> (2 * p);
    d = m / 4;
    for (int base = 0; base < N; base += m)
      for (int q = 0; q < 4; q++)
        for (int n = 0; n < d; n++) twiddle(base + q * d + n, n * r[q] * (4 ** p));
  endfunction

  function void run();
    if (!inverse) begin
      for (int p = 0; p < 5; p++) begin
        stage_span2(N >> (2 * p), 2 * p);
        stage_span1(N >> (2 * p), 2 * p + 1);
        if (p < 4) twiddle_pass(p);
      end
    end else begin
      for (int p = 4; p >= 0; p--) begin
        if (p < 4) twiddle_pass(p);
        stage_span1(N >> (2 * p), 2 * (4 - p));
        stage_span2(N >> (2 * p), 2 * (4 - p) + 1);
      end
    end
  endfunction
endclass
