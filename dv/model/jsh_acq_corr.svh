// FFT correlator of the acquisition chapter: rows, cell powers, CFAR, peaks, merge and records

typedef class jsh_acq_front_model;

class jsh_acq_entry;
  int code_cell;
  int row;
  int doppler;
  longint unsigned power;
  longint unsigned row_sum;

  function new(int code_cell, int row, int doppler, longint unsigned power, longint unsigned row_sum);
    this.code_cell = code_cell;
    this.row = row;
    this.doppler = doppler;
    this.power = power;
    this.row_sum = row_sum;
  endfunction
endclass

// One 1 ms block of baseband, plain and rotated by -500 Hz
class jsh_acq_block;
  int i[1024];
  int q[1024];
  int i_rot[1024];
  int q_rot[1024];
endclass

class jsh_acq_corr;
  localparam int N = 1024;
  localparam int CELLS = 2048;
  localparam longint unsigned ACC_MAX = 64'hFFFF_FFFF;
  localparam longint EXCISION_CAP = 262144;

  static longint code_samples[N];
  static longint code_re[N];
  static longint code_im[N];
  static longint half_c[N];
  static longint half_s[N];
  static bit ready = 0;

  jsh_acq_fft forward;
  jsh_acq_fft inverse;

  // Search parameters
  int doppler_centre = 0;
  int half_rows = 10;
  int nc_blocks = 10;
  int alpha = 966;

  // Per slot, for the testbench's own checks
  longint unsigned acc[][CELLS];
  longint unsigned row_sums[];

  function new();
    forward = new(0);
    inverse = new(1);
    init();
  endfunction

  static function longint saturate(longint v);
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return v;
  endfunction

  static function longint floor_div(longint a, longint b);
    longint q = a / b;
    if (a % b != 0 && ((a < 0) != (b < 0))) q--;
    return q;
  endfunction

  // Code sample n, the chips weighted by the resampler taps at 64 inputs per output sample
  static function longint band_limited_code(int n);
    longint sum = 0;
    longint chip;
    for (int j = 0; j < 256; j++) begin
      chip = floor_div((128 * (longint'(n) - 2) + 2 * j + 1) * 511, 131072);
      chip = ((chip % 511) + 511) % 511;
      sum += jsh_acq_front_model::taps[j] * jsh_math::ranging_chip(int'(chip));
    end
    return sum / 2;
  endfunction

  static function longint round_away(real x);
    if (x >= 0.0) return longint'($floor(x + 0.5));
    return -longint'($floor(-x + 0.5));
  endfunction

  static function void init();
    jsh_acq_fft fft;
    longint re[N];
    longint im[N];
    real angle;
    int k_signed;
    if (ready) return;

    jsh_acq_front_model::init();
    for (int n = 0; n < N; n++) begin
      code_samples[n] = band_limited_code(n);
      re[n] = code_samples[n];
      im[n] = 0;
    end
    fft = new(0);
    fft.re = re;
    fft.im = im;
    fft.run();
    for (int k = 0; k < N; k++) begin
      code_re[k] = fft.re[jsh_acq_fft::bitrev(k)];
      code_im[k] = fft.im[jsh_acq_fft::bitrev(k)];
    end

    for (int k = 0; k < N; k++) begin
      k_signed = (k < N / 2) ? k : k - N;
      angle = 3.14159265358979323846 * real'(k_signed) / real'(N);
      half_c[k] = saturate(round_away(32768.0 * $cos(angle)));
      half_s[k] = saturate(round_away(32768.0 * $sin(angle)));
    end
    ready = 1;
  endfunction

  function int blocks_read(int num_blocks);
    int b;
    int limit;
    b = (nc_blocks == 0) ? 1 : nc_blocks;
    limit = (num_blocks == 0) ? 1 : num_blocks;
    return (limit < b) ? limit : b;
  endfunction

  // Spectrum X[k] of a block in natural order k, and the block's excision threshold T
  function void spectrum(input int i[N], input int q[N], output longint xr[N],
                         output longint xi[N], output longint threshold);
    longint energy = 0;
    for (int n = 0; n < N; n++) begin
      forward.re[n] = 128 * i[n];
      forward.im[n] = 128 * q[n];
      energy += longint'(i[n]) * i[n] + longint'(q[n]) * q[n];
    end
    threshold = energy / 8;
    if (threshold > EXCISION_CAP) threshold = EXCISION_CAP;
    forward.run();
    for (int k = 0; k < N; k++) begin
      xr[k] = forward.re[jsh_acq_fft::bitrev(k)];
      xi[k] = forward.im[jsh_acq_fft::bitrev(k)];
    end
  endfunction

  // Bins above T, and bins loud (above T / 2) in this block and the one before it in the row,
  // become X'[k] = 0. Every row of one parity reads the same blocks, so this is done once.
  function void excise(ref longint xr[][N], ref longint xi[][N], input longint threshold[]);
    bit loud[N];
    bit was_loud[N];
    longint power;
    foreach (was_loud[k]) was_loud[k] = 0;
    for (int b = 0; b < xr.size(); b++) begin
      for (int k = 0; k < N; k++) begin
        power = xr[b][k] * xr[b][k] + xi[b][k] * xi[b][k];
        loud[k] = power > threshold[b] / 2;
        if (power > threshold[b] || (loud[k] && was_loud[k])) begin
          xr[b][k] = 0;
          xi[b][k] = 0;
        end
      end
      was_loud = loud;
    end
  endfunction

  // Cell powers of one block in one row
  function void block_power(input longint xr[N], input longint xi[N], int shift,
                            output longint unsigned power[CELLS]);
    longint pr[N];
    longint pi[N];
    longint qr[N];
    longint qi[N];
    longint cr;
    longint ci;
    int k;
    int j;
    for (k = 0; k < N; k++) begin
      j  = ((k - shift) % N + N) % N;
      cr = code_re[j];
      ci = code_im[j];
      pr[k] = (xr[k] * cr + xi[k] * ci + 32) >>> 6;
      pi[k] = (xi[k] * cr - xr[k] * ci + 32) >>> 6;
      qr[k] = saturate((pr[k] * half_c[k] - pi[k] * half_s[k] + (1 << 14)) >>> 15);
      qi[k] = saturate((pr[k] * half_s[k] + pi[k] * half_c[k] + (1 << 14)) >>> 15);
    end
    run_inverse(pr, pi, pr, pi);
    run_inverse(qr, qi, qr, qi);
    for (int n = 0; n < N; n++) begin
      power[2*n]   = longint'(pr[n] * pr[n] + pi[n] * pi[n]);
      power[2*n+1] = longint'(qr[n] * qr[n] + qi[n] * qi[n]);
    end
  endfunction

  // Natural-order bins in, natural-order time out
  function void run_inverse(input longint re[N], input longint im[N], output longint out_re[N],
                            output longint out_im[N]);
    for (int i = 0; i < N; i++) begin
      inverse.re[i] = re[jsh_acq_fft::bitrev(i)];
      inverse.im[i] = im[jsh_acq_fft::bitrev(i)];
    end
    inverse.run();
    out_re = inverse.re;
    out_im = inverse.im;
  endfunction

  // Local maxima in row order, the first four of them
  function void row_top(input longint unsigned a[CELLS], output int top[$]);
    longint unsigned left_power;
    longint unsigned right_power;
    int place;
    top.delete();
    for (int c = 0; c < CELLS; c++) begin
      left_power = a[(c+CELLS-1)%CELLS];
      right_power  = a[(c+1)%CELLS];
      if (!(a[c] > left_power && a[c] >= right_power)) continue;
      place = top.size();
      for (int k = 0; k < top.size(); k++) begin
        if (a[c] > a[top[k]]) begin
          place = k;
          break;
        end
      end
      top.insert(place, c);
      if (top.size() > 4) void'(top.pop_back());
    end
  endfunction

  static function bit near(jsh_acq_entry a, jsh_acq_entry b);
    int distance;
    int rows;
    distance = ((a.code_cell - b.code_cell) % CELLS + CELLS) % CELLS;
    if (CELLS - distance < distance) distance = CELLS - distance;
    rows = (a.row > b.row) ? a.row - b.row : b.row - a.row;
    return distance <= 4 && rows <= 2;
  endfunction

  static function void merge(ref jsh_acq_entry list[$], jsh_acq_entry c);
    jsh_acq_entry kept[$];
    int place;
    foreach (list[k]) if (near(list[k], c) && list[k].power >= c.power) return;
    foreach (list[k]) if (!near(list[k], c)) kept.push_back(list[k]);
    place = 0;
    foreach (kept[k]) if (kept[k].power >= c.power) place = k + 1;
    kept.insert(place, c);
    if (kept.size() > 4) void'(kept.pop_back());
    list = kept;
  endfunction

  // Search of one slot over its blocks, giving the slot's list
  function void search(jsh_acq_block blocks[$], int num_blocks, output jsh_acq_entry list[$]);
    longint plain_r[][N];
    longint plain_i[][N];
    longint rot_r[][N];
    longint rot_i[][N];
    longint plain_threshold[];
    longint rot_threshold[];
    longint unsigned power[CELLS];
    int count;
    int rows;
    int d;
    int top[$];
    jsh_acq_entry entry;

    count = blocks_read(num_blocks);
    if (blocks.size() < count)
      jsh_check::fail($sformatf("acquisition model has %0d blocks, needs %0d", blocks.size(), count
                      ));
    plain_r = new[count];
    plain_i = new[count];
    rot_r = new[count];
    rot_i = new[count];
    plain_threshold = new[count];
    rot_threshold = new[count];
    for (int b = 0; b < count && b < blocks.size(); b++) begin
      spectrum(blocks[b].i, blocks[b].q, plain_r[b], plain_i[b], plain_threshold[b]);
      spectrum(blocks[b].i_rot, blocks[b].q_rot, rot_r[b], rot_i[b], rot_threshold[b]);
    end
    excise(plain_r, plain_i, plain_threshold);
    excise(rot_r, rot_i, rot_threshold);

    rows = 2 * half_rows + 1;
    acc = new[rows];
    row_sums = new[rows];
    list.delete();
    for (int r = 0; r < rows; r++) begin
      d = doppler_centre + r - half_rows;
      for (int b = 0; b < count && b < blocks.size(); b++) begin
        if (d & 1) block_power(rot_r[b], rot_i[b], d >>> 1, power);
        else block_power(plain_r[b], plain_i[b], d >>> 1, power);
        for (int c = 0; c < CELLS; c++) begin
          if (b == 0) acc[r][c] = power[c];
          else if (acc[r][c] + power[c] > ACC_MAX) acc[r][c] = ACC_MAX;
          else acc[r][c] += power[c];
        end
      end
      row_sums[r] = 0;
      for (int c = 0; c < CELLS; c++) row_sums[r] += acc[r][c];

      row_top(acc[r], top);
      foreach (top[k]) begin
        // CFAR on exact integers, 43 + 16 bits at most
        if ((acc[r][top[k]] << 19) > longint'(alpha) * row_sums[r]) begin
          entry = new(top[k], r, d, acc[r][top[k]], row_sums[r]);
          merge(list, entry);
        end
      end
    end
  endfunction

  static function void record(jsh_acq_entry list[$], int slot, output bit [63:0] words[8],
                              input int clipped = 0);
    bit [63:0] first;
    bit [63:0] second;
    for (int e = 0; e < 4; e++) begin
      first  = '0;
      second = '0;
      if (e < list.size()) begin
        first[31:0] = list[e].power[31:0];
        first[42:32] = 11'(list[e].code_cell);
        first[47] = 1'b1;
        first[63:48] = 16'(list[e].doppler);
        second[42:0] = list[e].row_sum[42:0];
      end
      second[46:43] = 4'(slot);
      second[50:48] = 3'(list.size());
      second[63:51] = (clipped > 8191) ? 13'h1FFF : 13'(clipped);
      words[2*e] = first;
      words[2*e+1] = second;
    end
  endfunction
endclass
