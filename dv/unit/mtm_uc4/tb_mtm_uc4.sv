// Use case 4 at the meander unit's ports: string epochs from 1 ms dumps at 25 to 45 dB-Hz
module tb_mtm_uc4;
  import jsh_pkg::*;
  import jsh_model_pkg::*;

  localparam real PI = 3.14159265358979;
  localparam longint SAMPLES_PER_MS = 20000;
  localparam int STRING_MS = 2000;
  localparam bit [29:0] MARK = 30'b111110001101110101000010010110;

  // Satellite behind one channel, as the loop leaves it: phase near 0 or half a cycle
  class uc4_signal;
    int ch;
    real cn0_dbhz;
    real amplitude;
    real sigma;
    real phase;
    int offset;
    longint unsigned first_sample;
    bit bits[int];

    function new(int ch, real cn0_dbhz);
      this.ch = ch;
      this.cn0_dbhz = cn0_dbhz;
      sigma = 2000.0;
      amplitude = sigma * $sqrt(2.0 * (10.0 ** (cn0_dbhz / 10.0)) * 1.0e-3);
      phase = ($urandom_range(1) ? 0.5 : 0.0) + (real'($urandom_range(2000)) - 1000.0) / 1.0e4 / (2.0 * PI);
      offset = $urandom_range(STRING_MS * 4 - 1);
      first_sample = longint'($urandom_range(1000000)) * 7;
    endfunction

    function real gauss();
      real u1;
      real u2;
      u1 = (real'($urandom()) + 1.0) / 4294967297.0;
      u2 = real'($urandom()) / 4294967296.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
    endfunction

    // Transmitted symbol of channel epoch m: 85 meander-coded bits, then the mark
    function bit symbol(longint m);
      longint g;
      int in_string;
      int position;
      int key;
      g = m + offset;
      in_string = int'(g % STRING_MS) / 10;
      if (in_string >= 170) return MARK[29-(in_string-170)];
      key = int'(g / STRING_MS) * 100 + in_string / 2;
      if (!bits.exists(key)) bits[key] = $urandom_range(1);
      position = in_string % 2;
      return bits[key] ^ position[0];
    endfunction

    // Epoch k is a string start when channel epoch k - 1 ends the mark
    function bit string_start(longint k);
      return ((k + offset) % STRING_MS) == 0;
    endfunction

    function longint unsigned sample_of(longint k);
      return first_sample + longint'(k) * SAMPLES_PER_MS;
    endfunction

    function corr_acc_t dump(longint k);
      corr_acc_t acc;
      real value;
      real angle;
      value = symbol(k - 1) ? -amplitude : amplitude;
      angle = 2.0 * PI * phase + 0.1 * gauss();
      acc = '0;
      acc.p_i = ACC_W'(longint'($floor(value * $cos(angle) + sigma * gauss() + 0.5)));
      acc.p_q = ACC_W'(longint'($floor(value * $sin(angle) + sigma * gauss() + 0.5)));
      acc.n_i = ACC_W'(longint'($floor(sigma * gauss() + 0.5)));
      acc.n_q = ACC_W'(longint'($floor(sigma * gauss() + 0.5)));
      return acc;
    endfunction
  endclass

  logic clk = 0;
  logic rst_n = 0;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic in_valid = 0;
  chain_event_t in_event;
  logic in_ready;
  logic out_valid;
  chain_event_t out_event;
  logic out_ready = 0;
  logic sym_valid;
  sym_switch_t sym;
  logic irq_overflow;

  always #1.5ns clk = ~clk;

  jsh_meander dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reg_req(reg_req),
      .o_reg_rsp(reg_rsp),
      .i_cev_valid(in_valid),
      .i_cev(in_event),
      .o_cev_ready(in_ready),
      .o_cev_valid(out_valid),
      .o_cev(out_event),
      .i_cev_ready(out_ready),
      .o_sym_valid(sym_valid),
      .o_sym(sym),
      .o_irq_overflow(irq_overflow)
  );

  jsh_mtm_model model;
  uc4_signal signals[$];
  chain_event_t expected[$];
  sym_switch_t switches[$];
  int matched = 0;
  int switches_seen = 0;
  int mismatches = 0;

  // Per channel: sync epoch, accepted epochs, true ones and the string starts after sync
  longint sync_epoch[NUM_CHANNELS];
  int accepted[NUM_CHANNELS];
  int accepted_true[NUM_CHANNELS];
  int false_epochs[NUM_CHANNELS];
  int locked_true[NUM_CHANNELS];
  int starts_after_lock[NUM_CHANNELS];
  longint first_lock[NUM_CHANNELS];

  function automatic chain_event_t make_event(ev_kind_e kind, int ch, longint k, corr_acc_t acc,
                                              longint unsigned sample);
    chain_event_t cev;
    cev = '0;
    cev.ev.kind = kind;
    cev.ev.ch = ch_t'(ch);
    cev.ev.gen = 8'd1;
    cev.ev.mode = MODE_CLOSED;
    cev.ev.profile = 2'(ch % 4);
    cev.ev.sample = sidx_t'(sample);
    cev.ev.epoch = EPOCH_W'(k);
    cev.ev.payload = PAYLOAD_W'(acc);
    cev.loop.state = TRK_PLL;
    cev.loop.coh_ms = 4'd1;
    return cev;
  endfunction

  // Input: every event is judged by the model when the unit takes it
  task automatic offer(chain_event_t cev);
    jsh_mtm_outcome outcome;
    in_event <= cev;
    in_valid <= 1;
    do @(posedge clk); while (in_ready !== 1'b1);
    in_valid <= 0;
    outcome = model.take(cev);
    if (outcome.forwarded) expected.push_back(outcome.cev);
    if (outcome.switched) begin
      switches.push_back(outcome.switch_out);
      sync_epoch[cev.ev.ch] = longint'(cev.ev.epoch);
    end
  endtask

  // Output with random readiness, every event against the model
  always @(posedge clk) begin
    chain_event_t want;
    longint k;
    int ch;
    if (rst_n) out_ready <= ($urandom_range(99) < 80);
    if (rst_n && out_valid && out_ready) begin
      if (expected.size() == 0) begin
        jsh_check::fail($sformatf("event of channel %0d beyond the model", out_event.ev.ch));
      end else begin
        want = expected.pop_front();
        if (out_event !== want) begin
          mismatches++;
          jsh_check::fail($sformatf(
                          "channel %0d epoch %0d: event %h, expected %h", want.ev.ch,
                          want.ev.epoch, out_event.mtm, want.mtm));
        end else begin
          matched++;
        end
        ch = int'(want.ev.ch);
        k = longint'(want.ev.epoch);
        if (want.ev.kind == EV_DUMP && out_event.mtm.string_epoch) begin
          accepted[ch]++;
          if (signals[ch].string_start(k) && out_event.ev.sample == signals[ch].sample_of(k))
            accepted_true[ch]++;
          else false_epochs[ch]++;
          if (out_event.mtm.string_lock && first_lock[ch] < 0) first_lock[ch] = k;
        end
        if (want.ev.kind == EV_DUMP && first_lock[ch] >= 0 && k > first_lock[ch] &&
            signals[ch].string_start(k)) begin
          starts_after_lock[ch]++;
          if (out_event.mtm.string_epoch && out_event.mtm.string_lock) locked_true[ch]++;
        end
      end
    end
    if (rst_n && sym_valid) begin
      if (switches.size() == 0) jsh_check::fail("switch beyond the model");
      else if (sym !== switches.pop_front()) jsh_check::fail($sformatf("switch %h differs", sym));
      else switches_seen++;
    end
  end

  initial begin
    static real levels[5] = '{25.0, 30.0, 35.0, 40.0, 45.0};
    int per_level;
    int seed;
    int strings;
    longint dumps;
    uc4_signal signal;
    corr_acc_t zero;
    int failures;
    string line;

    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("STRINGS=%d", strings)) strings = 6;
    if (!$value$plusargs("PER_LEVEL=%d", per_level)) per_level = 2;
    dumps = longint'(strings) * STRING_MS;
    model = new();
    zero = '0;
    reg_req = '0;
    foreach (sync_epoch[c]) begin
      sync_epoch[c] = -1;
      first_lock[c] = -1;
      accepted[c] = 0;
      accepted_true[c] = 0;
      false_epochs[c] = 0;
      locked_true[c] = 0;
      starts_after_lock[c] = 0;
    end
    for (int level = 0; level < 5; level++) begin
      for (int copy = 0; copy < per_level; copy++) begin
        signal = new(signals.size(), levels[level]);
        signals.push_back(signal);
      end
    end

    repeat (10) @(posedge clk);
    rst_n <= 1;
    repeat (5) @(posedge clk);

    foreach (signals[c]) offer(make_event(EV_START, c, 0, zero, signals[c].sample_of(0)));
    for (longint k = 1; k <= dumps; k++)
      foreach (signals[c]) offer(make_event(EV_DUMP, c, k, signals[c].dump(k), signals[c].sample_of(k)));
    foreach (signals[c]) offer(make_event(EV_STOP, c, 0, zero, signals[c].sample_of(dumps + 1)));
    for (int wait_cycles = 0; wait_cycles < 10000 && expected.size() > 0; wait_cycles++)
      @(posedge clk);
    if (expected.size() != 0) jsh_check::fail($sformatf("%0d events never left the unit", expected.size()));
    if (switches.size() != 0) jsh_check::fail($sformatf("%0d switches never came", switches.size()));

    failures = 0;
    foreach (signals[c]) begin
      $display("channel %2d at %0.0f dB-Hz: sync at epoch %0d, %0d string epochs (%0d true, %0d false), locked %0d of %0d string starts after the first lock",
               c, signals[c].cn0_dbhz, sync_epoch[c], accepted[c], accepted_true[c],
               false_epochs[c], locked_true[c], starts_after_lock[c]);
      if (false_epochs[c] > 0) failures++;
      if (first_lock[c] < 0)
        jsh_check::fail($sformatf("channel %0d at %.0f dB-Hz never locked a string", c,
                                  signals[c].cn0_dbhz));
    end
    if (failures > 0) jsh_check::fail($sformatf("%0d channels reported a false string epoch", failures));
    $display("%0d events and %0d switches matched the model, %0d mismatches", matched,
             switches_seen, mismatches);
    if (jsh_check::errors == 0) $display("PASS mtm_uc4");
    else $display("FAIL mtm_uc4: %0d errors", jsh_check::errors);
    $finish;
  end
endmodule
