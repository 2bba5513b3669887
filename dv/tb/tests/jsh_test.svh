// Base of every top-level test: a test fills the run configuration and may replace the body

virtual class jsh_test;
  string name;
  jsh_run_cfg cfg;
  jsh_env env;
  string cases = "dv/tests/cases";

  function new(string name);
    this.name = name;
    cfg = new();
    void'($value$plusargs("CASES=%s", cases));
  endfunction

  pure virtual function void setup();

  // Plus arguments override the length of signal and the scenario
  function void overrides();
    real ms;
    string path;
    longint unsigned cycles;
    if ($value$plusargs("SIGNAL_MS=%f", ms)) cfg.signal_ms = ms;
    // Room for the signal, the starts and the drain at the end
    if (cfg.watchdog_cycles == 0)
      cfg.watchdog_cycles = longint'((cfg.signal_ms + 1.5) * 333.0e3) + 500_000;
    if ($value$plusargs("WATCHDOG=%d", cycles)) cfg.watchdog_cycles = cycles;
    if ($test$plusargs("LOOPBACK")) cfg.loopback = 1;
    if ($value$plusargs("SCENARIO=%s", path)) cfg.scenario_path = path;
  endfunction

  function string case_file(string file);
    return {cases, "/", file};
  endfunction

  // Channels 0 up on satellites 0 up of every used band, alternating bands
  function void plan_channels(int count);
    jsh_channel_plan plan;
    int used_bands;
    int band;
    int per_band[NUM_BANDS];
    used_bands = 0;
    foreach (cfg.bands[b]) begin
      per_band[b] = 0;
      if (cfg.bands[b].used) used_bands++;
    end
    for (int c = 0; c < count; c++) begin
      band = (used_bands == 2) ? c % 2 : 0;
      plan = cfg.add_channel(c, -1, band, 0);
      plan.rank = per_band[band];
      per_band[band]++;
    end
  endfunction

  // Resolve satellite numbers of plans against the scenario once it is loaded
  function void bind_plans();
    jsh_sat by_band[NUM_BANDS][$];
    jsh_sat sat;
    foreach (env.scenario.sats[k]) begin
      if (env.scenario.sats[k].band < NUM_BANDS)
        by_band[env.scenario.sats[k].band].push_back(env.scenario.sats[k]);
    end
    foreach (cfg.plans[p]) begin
      if (cfg.plans[p].rank < 0) continue;
      if (by_band[cfg.plans[p].band].size() == 0) begin
        jsh_check::fail($sformatf("scenario has no satellite on band %0d", cfg.plans[p].band));
        continue;
      end
      sat = by_band[cfg.plans[p].band][cfg.plans[p].rank%by_band[cfg.plans[p].band].size()];
      cfg.plans[p].sat = sat.id;
      cfg.plans[p].slot_index = sat.slot + 7;
    end
  endfunction

  // Loop gains of profile 0 for a 10 Hz PLL and a first-order DLL at 20 MS/s
  task load_profile();
    env.bus.write_ok(WIN_LOOP + 16'h00, 32'h0008_1661);
    env.bus.write_ok(WIN_LOOP + 16'h04, 32'h0010_4C80);
    env.bus.write_ok(WIN_LOOP + 16'h0C, 32'h000C_9C40);
    env.bus.write_ok(WIN_LOOP + 16'h14, 32'h000E_9C40);
    env.bus.write_ok(WIN_LOOP + 16'h1C, 32'h0008_0508);
  endtask

  virtual task body();
    load_profile();
    foreach (cfg.bands[b]) if (cfg.bands[b].used) env.enable_tic(b);
    env.start_polling();
    foreach (cfg.plans[p]) env.start_on_truth(cfg.plans[p]);
    env.run_signal(cfg.signal_ms);
  endtask

  // Resets, registers and the ADC streams, up to the first sample counted
  virtual task power_up();
    env.reset();
    env.configure();
    env.start_adc();
  endtask

  task run(virtual jsh_core_if core_vif, virtual jsh_axil_if axil_vif, virtual jsh_axi_if axi_vif,
           virtual jsh_adc_if adc_vif[NUM_BANDS]);
    setup();
    overrides();
    env = new(cfg, core_vif, axil_vif, axi_vif);
    env.adc_vif = adc_vif;
    env.build();
    bind_plans();
    $display("test %s: %0d channels, %.2f ms of signal, scenario %s", name, cfg.plans.size(),
             cfg.signal_ms, cfg.scenario_path);
    power_up();
    #(20us);
    body();
    env.finish();
  endtask
endclass
