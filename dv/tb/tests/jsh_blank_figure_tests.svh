// Pulse blanker figure runs: open-loop channels under a pulse train, every dump written out

// 40 dB-Hz channels on one 4-bit band, with or without a pulse train (+PULSES=file) and with the
// blanker on or off (+BLANK=1|0). Each dump record goes to +DUMPS=file for the C/N0 script.
class jsh_test_blank_loss extends jsh_notch_test;
  // Mean power of the quantized noise at 4 bits, 3 (v units) per component
  localparam real NOISE_MEAN = 18.667;

  function new(string name = "blank_loss");
    super.new(name);
    tracking_ms = 20.0;
  endfunction

  function void setup();
    cfg.scenario_path = case_file("all_small.scn");
    cfg.signal_ms = tracking_ms;
    plan_channels(14);
    cfg.bands[band].width = width;
    cfg.bands[band].encoding = 1;
    cfg.bands[band].quantizer_scale = 2.0 / (3.0 * 0.28);
    cfg.watchdog_cycles = longint'((tracking_ms + 3.0) * 333.0e3) + 3_000_000;
  endfunction

  task body();
    host = new(this, band);
    record_check = new(env);
    scenario_body();
    finish_checked();
    $fclose(env.scoreboard.dump_file);
    if (jsh_check::errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, jsh_check::errors);
    $finish;
  endtask

  task scenario_body();
    string pulse_path;
    string dump_path;
    int blank;
    jsh_pulse_list train;
    longint unsigned index;
    longint unsigned first;
    bit [31:0] count;
    bit [31:0] detections;

    if (!$value$plusargs("DUMPS=%s", dump_path)) jsh_check::fatal("no +DUMPS=file");
    if (!$value$plusargs("BLANK=%d", blank)) blank = 1;
    env.scoreboard.dump_file = $fopen(dump_path, "w");
    if (env.scoreboard.dump_file == 0) jsh_check::fatal($sformatf("cannot write %s", dump_path));

    // The train must start after the blanker's commit
    index_now(band, index);
    first = index + 2 * 4000;
    if ($value$plusargs("PULSES=%s", pulse_path)) begin
      train = new();
      train.load(pulse_path);
      if (train.start.size() > 0 && train.start[0] < first)
        jsh_check::fail($sformatf(
                        "pulse train starts at %0d, before sample %0d", train.start[0], first));
      if (train.start.size() > 0) first = train.start[0];
      env.adc[band].pulse_list = train;
    end

    // Reset settings with the enable as asked, and the mean of the noise for the first commit
    env.bus.write_ok(env.input_reg(band, REG_BLANK_CTRL), 32'(BLANK_CTRL_RESET) | 32'(blank != 0));
    env.bus.write_ok(env.input_reg(band, REG_BLANK_MEAN), 32'(longint'(NOISE_MEAN * 4194304.0)));
    host.commit_ahead(4000);

    start_tracking();
    run_ms(cfg.signal_ms);
    index_now(band, index);
    read(env.input_reg(band, REG_BLANK_COUNT), count);
    read(env.input_reg(band, REG_BLANK_PULSES), detections);
    $display("blanker %s: %0d samples flagged, %0d detections, index %0d, train from %0d",
             (blank != 0) ? "on" : "off", count, detections, index, first);
    $fdisplay(env.scoreboard.dump_file, "blank %0d %0d %0d %0d %0d", blank, count, detections,
              index, first);
    if (blank == 0 && count != 0) jsh_check::fail("samples flagged with the blanker off");
  endtask
endclass

function automatic jsh_test jsh_make_blank_figure_test(string name);
  if (name == "blank_loss") begin
    jsh_test_blank_loss test = new();
    return test;
  end
  return null;
endfunction
