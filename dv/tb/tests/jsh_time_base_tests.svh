// Time-base tests

// A long overrun, a short one inside the same break and a short one after a whole ring of clean
// samples. By the specification the generation steps once for the first two together and once
// for the third, and TIMEBASE_Bb is raised on each step only.
class jsh_test_err_overrun_long extends jsh_error_test;
  int band;

  localparam real LONG_BURST_NS = 14_000.0;
  localparam real SHORT_BURST_NS = 2_000.0;
  localparam longint MIN_REPORTS = 400;

  function new(string name = "err_overrun_long");
    super.new(name);
  endfunction

  function void setup();
    if (NUM_BANDS == 2) begin
      cfg.scenario_path = case_file("all_large.scn");
      cfg.bands[1].used = 1;
      plan_channels(8);
    end else begin
      cfg.scenario_path = case_file("all_small.scn");
      plan_channels(6);
    end
    cfg.watchdog_cycles = 12_000_000;
    band = 0;
    expect_overrun[0] = 0;
    expect_dropped[0] = -1;
  endfunction

  // The band's ADC clock at 500 MHz for a while
  task burst(real length_ns);
    real half_period;
    half_period = env.adc_vif[band].half_period;
    env.adc_vif[band].half_period = 1.0;
    #(length_ns * 1ns);
    env.adc_vif[band].half_period = half_period;
  endtask

  task dropped_now(output longint unsigned dropped);
    bit [31:0] value;
    env.bus.read_ok(env.input_reg(band, REG_IN_DROPPED), value);
    dropped = longint'(value);
  endtask

  task expect_generation(bit [7:0] want, string what);
    bit [31:0] status;
    env.bus.read_ok(env.input_reg(band, REG_IN_STATUS), status);
    if (status[0] != 1) jsh_check::fail($sformatf("%s: overrun flag not set", what));
    if (status[15:8] != want)
      jsh_check::fail($sformatf("%s: generation %0d, expected %0d", what, status[15:8], want));
  endtask

  task scenario_body();
    longint unsigned index;
    longint unsigned index_before;
    longint unsigned index_after;
    longint unsigned dropped_before;
    longint unsigned dropped_after;
    longint unsigned from_sample;
    longint unsigned reports;
    bit [7:0] old_gen;

    start_tracking();
    run_ms(0.7);

    // Keep the bursts clear of TIC samples, as the short overrun test does
    do index_now(band, index);
    while ((index + 20000 - env.model.bands[band].tic_sample(0) % 20000) % 20000 > 2000);
    pause_polling();
    from_sample = env.model.bands[band].index_seen;
    old_gen = env.model.bands[band].tbgen;
    #(80us);
    clear_irq(IRQ_TIMEBASE_B0 + band);
    clear_irq(IRQ_CH_ERROR_STOP);

    // Every sample taken while the FIFO stays full carries its own drop report, so the
    // samples taken less the FIFO depth bound the reports from below
    index_now(band, index_before);
    dropped_now(dropped_before);
    burst(LONG_BURST_NS);
    index_now(band, index_after);
    dropped_now(dropped_after);
    reports = (index_after - index_before) - (dropped_after - dropped_before) - 8;
    $display("long overrun: %0d samples dropped, at least %0d drop reports",
             dropped_after - dropped_before, reports);
    if (reports < MIN_REPORTS)
      jsh_check::fail($sformatf("only %0d drop reports in the long overrun", reports));
    #(10us);

    adopt_error_stops(band, STOP_INPUT_LOST, from_sample);
    expect_generation(old_gen + 8'd1, "long overrun");
    expect_irq(IRQ_TIMEBASE_B0 + band, 1, "long overrun");
    expect_irq(IRQ_CH_ERROR_STOP, 1, "channels stopped by the long overrun");
    clear_irq(IRQ_TIMEBASE_B0 + band);
    env.bus.write_ok(env.input_reg(band, REG_IN_STATUS), 1);

    // Well inside a ring of samples after the last report: the same break
    burst(SHORT_BURST_NS);
    #(10us);
    expect_generation(old_gen + 8'd1, "overrun inside the break");
    expect_irq(IRQ_TIMEBASE_B0 + band, 0, "overrun inside the break");
    env.bus.write_ok(env.input_reg(band, REG_IN_STATUS), 1);

    // A whole ring of clean samples, then a new break
    index_now(band, index_before);
    do begin
      #(20us);
      index_now(band, index);
    end while (index < index_before + RING_SAMPLES + BLOCK_SAMPLES);
    burst(SHORT_BURST_NS);
    #(10us);
    expect_generation(old_gen + 8'd2, "overrun after a ring of clean samples");
    expect_irq(IRQ_TIMEBASE_B0 + band, 1, "overrun after a ring of clean samples");
    env.bus.write_ok(env.input_reg(band, REG_IN_STATUS), 1);

    index_now(band, index);
    env.model.bands[band].tbgen = old_gen + 8'd2;
    record_check.open_tbgen_window(band, from_sample, index + 4 * BLOCK_SAMPLES, old_gen);

    // New runs on blocks after the breaks are bit-exact again
    start_checked_polling();
    foreach (cfg.plans[p]) if (cfg.plans[p].band == band) env.start_on_truth(cfg.plans[p]);
    run_ms(1.2);
  endtask
endclass
