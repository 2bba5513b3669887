// Run configuration that a test fills in before the environment starts

typedef class jsh_cal_loopback;

class jsh_band_cfg;
  bit used = 0;
  real rate_hz = 20.0e6;
  int width = 2;
  int encoding = 0;
  // Drive random values on the ADC bits above the band's width
  bit junk_high_bits = 0;
  // Satellites of the scenario synthesized into this band's samples
  bit synthesize = 1;
  // Calibration loopback, and the quantizer step against the noise sigma that it needs
  jsh_cal_loopback loopback;
  real quantizer_scale = 1.0;
endclass

class jsh_channel_plan;
  int ch;
  int sat;
  // Satellite of the band by order in the scenario, when sat is not given
  int rank = -1;
  int band;
  int slot_index;
  int mode = MODE_OPEN;
  bit [15:0] half_spacing = 16'h8000;
  // Start block relative to the writer block seen before the command
  int start_delay_blocks = 4;
  // Offsets from the truth, to run a channel away from the signal
  real code_offset_chips = 0.0;
  real doppler_offset_hz = 0.0;
  // Doppler word given at the start
  bit [31:0] doppler_word;
endclass

class jsh_run_cfg;
  string scenario_path = "";
  jsh_band_cfg bands[NUM_BANDS];
  jsh_channel_plan plans[$];

  // Signal after the first channel starts, and TIC period
  real signal_ms = 2.0;
  real tic_ms = 1.0;
  bit dump_records = 1;
  bit status_records = 1;

  // Record ring
  bit [AXI_ADDR_W-1:0] ring_base = 40'h12_3456_7000;
  int ring_size = 65536;
  int poll_ns = 4000;

  // Memory backpressure in percent of cycles with ready high
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_delay_max = 0;

  // Compare the prompt against the noise arm on channels that sit on a signal
  bit check_signal = 1;

  longint unsigned watchdog_cycles = 0;

  // Run against a second model instead of the design, to check the environment itself
  bit loopback = 0;

  function new();
    foreach (bands[b]) bands[b] = new();
    bands[0].used = 1;
  endfunction

  function jsh_channel_plan add_channel(int ch, int sat, int band, int slot_index);
    jsh_channel_plan plan = new();
    plan.ch = ch;
    plan.sat = sat;
    plan.band = band;
    plan.slot_index = slot_index;
    plans.push_back(plan);
    return plan;
  endfunction
endclass
