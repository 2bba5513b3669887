// Run configuration that a test fills in or draws before the environment starts

typedef class jsh_cal_loopback;
typedef class jsh_sat;

// Faults that a random run puts into its traffic
typedef enum int {
  FAULT_NONE,
  FAULT_AW_STALL,
  FAULT_REC_SLVERR,
  FAULT_REC_DECERR,
  FAULT_ADC_RESET
} jsh_fault_e;

class jsh_band_cfg;
  int index = 0;
  bit used = 0;
  real rate_hz = 20.0e6;
  rand int rate_khz = 20000;
  rand int width = 2;
  rand int encoding = 0;
  // Drive random values on the ADC bits above the band's width
  rand bit junk_high_bits = 0;
  // Satellites of the scenario synthesized into this band's samples
  bit synthesize = 1;
  // Calibration loopback, and the quantizer step against the noise sigma that it needs
  jsh_cal_loopback loopback;
  real quantizer_scale = 1.0;

  // Shift of the whole band from the radio plan's IF, and slot number of slot index 0
  real if_offset_hz = 0.0;
  rand int if_offset_khz;
  rand int first_slot = -7;
  // Doppler of the band's satellites lies within +-doppler_khz
  rand int doppler_khz;

  // Weights through a pick, since the second simulator's solver mishandles dist
  rand int rate_pick;

  constraint c_rate {
    rate_pick inside {[0 : 19]};
    rate_pick inside {[0 : 1]} -> rate_khz == 8000;
    rate_pick inside {[2 : 3]} -> rate_khz == 16368;
    rate_pick inside {[4 : 5]} -> rate_khz == 40000;
    // 16 and 40 samples per chip
    rate_pick == 6 -> rate_khz == 8176;
    rate_pick == 7 -> rate_khz == 20440;
    rate_pick >= 8 -> rate_khz inside {[8001 : 39999]};
  }
  constraint c_format {
    width inside {[1 : 4]};
    encoding inside {[0 : 2]};
  }
  constraint c_doppler {doppler_khz inside {5, 10, 20, 40};}
  constraint c_slots {first_slot inside {[-9 : -5]};}
  // Every slot carrier with its Doppler stays within 95% of the Nyquist band
  constraint c_view {
    if_offset_khz <= rate_khz * 19 / 40 - span_khz - doppler_khz;
    // Written without a negation, which would let -2^31 through
    if_offset_khz >= span_khz + doppler_khz - rate_khz * 19 / 40;
  }

  // Largest slot IF of the radio plan, slots -7 to +6
  int span_khz = 3657;

  function void pre_randomize();
    span_khz = (index == 0) ? 3657 : 2844;
  endfunction

  function void post_randomize();
    rate_hz = real'(rate_khz) * 1.0e3;
    if_offset_hz = real'(if_offset_khz) * 1.0e3;
  endfunction

  // Satellite slots that both the radio plan and the slot indices hold
  function int lowest_slot();
    return (first_slot > -7) ? first_slot : -7;
  endfunction

  function int highest_slot();
    return (first_slot + NUM_SLOTS - 1 < 6) ? first_slot + NUM_SLOTS - 1 : 6;
  endfunction
endclass

class jsh_channel_plan;
  int ch;
  int sat;
  // Satellite of the band by order in the scenario, when sat is not given
  int rank = -1;
  int band;
  int slot_index;
  rand int mode = MODE_OPEN;
  rand int profile = 0;
  rand bit [15:0] half_spacing = 16'h8000;
  // Start block relative to the writer block seen before the command
  rand int start_delay_blocks = 4;
  // Offsets from the truth, to run a channel away from the signal
  real code_offset_chips = 0.0;
  real doppler_offset_hz = 0.0;
  rand int code_offset_quarters;
  rand int doppler_offset_tens;
  rand int mode_pick;
  rand int spacing_pick;
  rand int offset_pick;
  // Doppler word given at the start
  bit [31:0] doppler_word;

  constraint c_mode {
    mode_pick inside {[0 : 4]};
    mode_pick < 3 -> mode == MODE_OPEN;
    mode_pick >= 3 -> mode == MODE_CLOSED;
  }
  constraint c_profile {profile inside {[0 : NUM_PROFILES - 1]};}
  // Correlator spacing of 0.05 to 1 chip, the ends drawn more often
  constraint c_spacing {
    spacing_pick inside {[0 : 7]};
    spacing_pick == 0 -> half_spacing == 1638;
    spacing_pick == 1 -> half_spacing == 32768;
    spacing_pick >= 2 -> half_spacing inside {[1639 : 32767]};
  }
  constraint c_start {start_delay_blocks inside {[2 : 12]};}
  constraint c_offsets {
    offset_pick inside {[0 : 6]};
    offset_pick == 0 -> code_offset_quarters inside {[1 : 40]};
    offset_pick != 0 -> code_offset_quarters == 0;
    doppler_offset_tens inside {[-3 : 3]};
    mode == MODE_OPEN -> doppler_offset_tens == 0;
  }

  function void post_randomize();
    code_offset_chips = 0.25 * code_offset_quarters;
    doppler_offset_hz = 10.0 * doppler_offset_tens;
  endfunction
endclass

class jsh_run_cfg;
  string scenario_path = "";
  rand jsh_band_cfg bands[NUM_BANDS];
  jsh_channel_plan plans[$];
  // Satellites drawn with the run, used when no scenario file is named
  jsh_sat sats[$];

  // Signal after the first channel starts, and TIC period
  real signal_ms = 2.0;
  real tic_ms = 1.0;
  rand bit dump_records = 1;
  rand bit status_records = 1;

  // Record ring
  bit [AXI_ADDR_W-1:0] ring_base = 40'h12_3456_7000;
  int ring_size = 65536;
  int poll_ns = 4000;

  // Memory backpressure in percent of cycles with ready high
  rand int aw_ready_pct = 100;
  rand int w_ready_pct = 100;
  rand int b_delay_max = 0;

  // Compare the prompt against the noise arm on channels that sit on a signal
  bit check_signal = 1;

  longint unsigned watchdog_cycles = 0;

  // Run against a second model instead of the design, to check the environment itself
  bit loopback = 0;

  // Drawn by random runs only; directed tests keep the reset settings
  rand bit second_band;
  rand int core_khz = 333000;
  rand int tic_us;
  rand int signal_tenths;
  bit long_run = 0;
  // Channels against the admission limit: below it, exactly at it, or past it
  int load_choice = 0;
  rand int load_pick;
  rand int load_spread;
  jsh_fault_e fault = FAULT_NONE;
  rand int fault_pick;
  rand int band_pick;
  rand int core_pick;
  rand int length_pick;
  rand int record_pick;
  rand int aw_pick;
  rand int w_pick;
  rand int sync_pick;
  rand int refusal_probes;
  rand int rate_probes;
  rand int updates;
  rand bit antipodal;
  // Symbol sync minimum count and coherent length of each profile after sync
  int sync_minimum = 200;
  rand int coherent_ms[NUM_PROFILES];
  rand int profile_scale_pct[NUM_PROFILES];
  rand int cn0_low;
  rand int cn0_high;

  // Filled in by post_randomize
  int admission_limit = 0;
  int refused_starts = 0;

  // Weights through picks, since the second simulator's solver mishandles dist
  constraint c_bands {
    band_pick inside {[0 : 2]};
    NUM_BANDS == 1 || band_pick == 0 -> second_band == 0;
    NUM_BANDS == 2 && band_pick != 0 -> second_band == 1;
  }
  constraint c_core {
    core_pick inside {[0 : 3]};
    core_pick == 0 -> core_khz inside {[200000 : 332999]};
    core_pick != 0 -> core_khz == 333000;
  }
  // TIC period of at least 4,352 samples at the slowest rate
  constraint c_tic {tic_us inside {[550 : 2000]};}
  constraint c_length {
    signal_tenths inside {[15 : 40]};
    length_pick inside {[0 : 6]};
  }
  constraint c_load {
    load_pick inside {[0 : 4]};
    load_spread inside {[1 : 4]};
  }
  constraint c_records {
    record_pick inside {[0 : 4]};
    record_pick == 0 -> dump_records == 0;
    record_pick != 0 -> dump_records == 1;
  }
  constraint c_memory {
    aw_pick inside {[0 : 4]};
    aw_pick < 2 -> aw_ready_pct == 100;
    aw_pick >= 2 -> aw_ready_pct inside {[20 : 99]};
    w_pick inside {[0 : 4]};
    w_pick < 2 -> w_ready_pct == 100;
    w_pick >= 2 -> w_ready_pct inside {[20 : 99]};
    b_delay_max inside {[0 : 30]};
  }
  constraint c_fault {
    fault_pick inside {[0 : 8]};
  }
  constraint c_probes {
    refusal_probes inside {[0 : 8]};
    rate_probes inside {[0 : 2]};
    updates inside {[0 : 3]};
  }
  constraint c_meander {
    sync_pick inside {[0 : 4]};
    foreach (coherent_ms[p]) coherent_ms[p] inside {1, 2, 5, 10};
    foreach (profile_scale_pct[p]) profile_scale_pct[p] inside {[75 : 125]};
  }
  constraint c_cn0 {
    cn0_low inside {[38 : 46]};
    cn0_high inside {[46 : 52]};
  }

  function new();
    foreach (bands[b]) begin
      bands[b] = new();
      bands[b].index = b;
    end
    bands[0].used = 1;
    foreach (coherent_ms[p]) coherent_ms[p] = 10;
    foreach (profile_scale_pct[p]) profile_scale_pct[p] = 100;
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

  // Admission rule: 10 x (L + rate) <= 9 x NUM_LANES x CORE_KHZ
  function bit admits(longint load_khz, int rate_khz);
    return 10 * (load_khz + rate_khz) <= 9 * longint'(NUM_LANES) * core_khz;
  endfunction

  // Channels, their satellites and the symbols of each, for the drawn parameters
  function void post_randomize();
    int count;
    int band;
    int used_bands;
    longint load;
    jsh_channel_plan plan;

    bands[0].used = 1;
    if (NUM_BANDS == 2) bands[NUM_BANDS-1].used = second_band;
    case (fault_pick)
      4: fault = FAULT_AW_STALL;
      5: fault = FAULT_REC_SLVERR;
      6: fault = FAULT_REC_DECERR;
      7, 8: fault = FAULT_ADC_RESET;
      default: fault = FAULT_NONE;
    endcase
    load_choice = (load_pick < 2) ? 0 : (load_pick == 2) ? 1 : 2;
    sync_minimum = (sync_pick < 2) ? 200 : (sync_pick == 2) ? 8 : 1;
    long_run = (length_pick == 0);
    used_bands = second_band ? 2 : 1;
    tic_ms = real'(tic_us) / 1000.0;

    // The limit counts channels in the order the test starts them, bands alternating
    admission_limit = 0;
    load = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      band = c % used_bands;
      if (!admits(load, bands[band].rate_khz)) break;
      load += bands[band].rate_khz;
      admission_limit++;
    end
    case (load_choice)
      0: count = admission_limit - load_spread;
      1: count = admission_limit;
      default: count = admission_limit + load_spread;
    endcase
    if (count > NUM_CHANNELS) count = NUM_CHANNELS;
    if (count < 1) count = 1;
    refused_starts = (count > admission_limit) ? count - admission_limit : 0;

    // Short runs, longer ones only with few channels
    signal_ms = real'(signal_tenths) / 10.0;
    if (count - refused_starts > 16 && signal_ms > 2.0) signal_ms = 2.0;
    if (long_run) begin
      signal_ms = 10.0 + real'(signal_tenths % 5);
      if (count > 4) count = 4;
      refused_starts = (count > admission_limit) ? count - admission_limit : 0;
    end

    plans.delete();
    for (int c = 0; c < count; c++) begin
      band = c % used_bands;
      plan = new();
      if (!plan.randomize()) jsh_check::fail("channel plan has no solution");
      plan.band = band;
      plan.rank = -1;
      plans.push_back(plan);
    end
    spread_channels();
    draw_satellites();
  endfunction

  // Distinct channel numbers spread over the build
  function void spread_channels();
    int numbers[$];
    for (int c = 0; c < NUM_CHANNELS; c++) numbers.push_back(c);
    numbers.shuffle();
    foreach (plans[p]) plans[p].ch = numbers[p];
  endfunction

  // One satellite per channel on a free slot, the first two of band 0 on one slot when antipodal
  function void draw_satellites();
    int slots[$];
    int taken;
    jsh_sat sat;
    sats.delete();
    foreach (bands[b]) begin
      if (!bands[b].used) continue;
      slots.delete();
      for (int s = bands[b].lowest_slot(); s <= bands[b].highest_slot(); s++) slots.push_back(s);
      slots.shuffle();
      taken = 0;
      foreach (plans[p]) begin
        if (plans[p].band != b) continue;
        sat = new();
        sat.id = sats.size();
        sat.band = b;
        if (b == 0 && taken == 1 && antipodal) sat.slot = sats[sats.size()-1].slot;
        else sat.slot = slots[taken%slots.size()];
        taken++;
        draw_signal(sat, bands[b]);
        sats.push_back(sat);
        plans[p].sat = sat.id;
        plans[p].slot_index = sat.slot - bands[b].first_slot;
      end
    end
  endfunction

  function void draw_signal(jsh_sat sat, jsh_band_cfg band);
    int bits;
    int phase;
    sat.code_chips = real'($urandom_range(0, 510_999)) / 1000.0;
    sat.doppler_hz = real'($urandom_range(0, 2 * band.doppler_khz * 1000)) - band.doppler_khz * 1000.0;
    sat.rate_hz_s = real'($urandom_range(0, 100)) - 50.0;
    sat.cn0_dbhz = real'($urandom_range(cn0_low * 10, cn0_high * 10)) / 10.0;
    sat.carrier_cycles = real'($urandom_range(0, 999_999)) / 1.0e6;
    sat.epoch_in_symbol = $urandom_range(0, 9);
    // Data bits of two symbols with the meander on top, so every data edge meets a meander edge
    phase = $urandom_range(0, 1);
    sat.symbols = "";
    for (int k = 0; k < int'(signal_ms) / 10 + 6; k++) begin
      if ((k + phase) % 2 == 0) bits = $urandom_range(0, 1);
      sat.symbols = {sat.symbols, ((bits ^ ((k + phase) % 2)) != 0) ? "1" : "0"};
    end
  endfunction
endclass
