// Calibration run of the reference model on the loopback's samples, without the design
module jsh_cal_model_check;
  import jsh_pkg::*;
  import jsh_model_pkg::*;
  import jsh_tb_pkg::*;

  jsh_ref_model model;
  jsh_band_cfg cfg;
  jsh_adc_driver driver;
  jsh_cal_truth truth;
  jsh_cal_loopback loopback;

  task automatic write(bit [15:0] addr, bit [31:0] data);
    model.reg_write(addr, data, 2'b00);
  endtask

  function automatic void noise(output real x_i, output real x_q);
    real u1;
    real u2;
    real radius;
    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    radius = $sqrt(-2.0 * $ln(u1));
    x_i = radius * $cos(2.0 * 3.14159265358979323846 * u2);
    x_q = radius * $sin(2.0 * 3.14159265358979323846 * u2);
  endfunction

  initial begin
    string path;
    real rate;
    int width;
    int seed;
    int latency;
    longint unsigned s0;
    longint unsigned last_k;
    longint unsigned total;
    longint k;
    int dac_i;
    int dac_q;
    int part_i;
    int part_q;
    real x_i;
    real x_q;
    real ns_per_chip;
    real residual;
    real deviation;
    real worst;
    real worst_deviation;
    real spread;
    jsh_cal_config setup;
    jsh_cal_run run;

    if (!$value$plusargs("CAL_TRUTH0=%s", path)) jsh_check::fatal("no +CAL_TRUTH0");
    if (!$value$plusargs("RATE=%f", rate)) rate = 20.0e6;
    if (!$value$plusargs("WIDTH=%d", width)) width = 2;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    latency = 9 + int'($urandom_range(31));

    model = new();
    cfg = new();
    cfg.rate_hz = rate;
    cfg.width = width;
    truth = new();
    if (!truth.load(path)) jsh_check::fatal("calibration truth not loaded");
    loopback = new(0, truth, latency, rate, 80.0);
    loopback.model = model;
    cfg.quantizer_scale = loopback.level(truth.count);
    driver = new(null, 0, cfg);
    driver.set_step();

    // Registers as the testbench writes them
    write(WIN_INPUT + REG_IN_CTRL, {28'b0, 2'b0, 2'(width - 1)});
    write(WIN_NCO + REG_NCO_BASE, jsh_frontend::word(jsh_frontend::if_base(0) / rate));
    write(WIN_NCO + REG_NCO_SPACING, jsh_frontend::word(jsh_frontend::rf_spacing(0) / rate));
    write(WIN_NCO + REG_NCO_FIRST_SLOT, 32'h19);
    write(WIN_NCO + REG_NCO_CHIP_RATE, jsh_frontend::word(511.0e3 / rate));
    for (int i = 0; i < NUM_SLOTS; i++)
      write(WIN_NCO + REG_NCO_RATIO0 + 16'(4 * i), jsh_frontend::word(
            511.0e3 / jsh_frontend::slot_rf(0, i - 7), 40));
    // Spacing, batches and window that the truth script fitted for
    write(jsh_cal_regs::channels(0), {16'(truth.half_spacing), 4'b0, 4'(truth.count), 8'd0});
    write(jsh_cal_regs::window(0), 32'(truth.epochs));
    for (int i = 0; i < NUM_SLOTS; i++) begin
      write(jsh_cal_regs::curve_c1(0, i), 32'(truth.c1[i]));
      write(jsh_cal_regs::curve_c3(0, i), 32'(truth.c3[i]));
    end
    write(jsh_cal_regs::latency(0), 32'(latency));
    write(jsh_cal_regs::cmd, 32'h1);
    setup = model.bands[0].cal.configure(model.bands[0]);
    loopback.set_slot_table(setup);

    // The generator's samples at the DAC, back in through the loopback
    s0 = 700 + longint'($urandom_range(4000));
    last_k = setup.kend;
    total = s0 + last_k + 2000;
    for (longint unsigned n = 0; n < total; n++) begin
      if (n > 0) begin
        k = longint'(n) - 1 - longint'(s0);
        dac_i = 0;
        dac_q = 0;
        if (k >= 0 && k <= longint'(last_k)) begin
          for (int i = 0; i < NUM_SLOTS; i++) begin
            jsh_cal_math::slot_sample(i, setup, longint'(k), part_i, part_q);
            dac_i += part_i;
            dac_q += part_q;
          end
        end
        loopback.observe(n - 1, dac_i, dac_q);
      end
      noise(x_i, x_q);
      loopback.add(n, x_i, x_q);
      model.add_sample(0, driver.encode(driver.quantize(x_i)), driver.encode(driver.quantize(x_q)));
      if (n % 4096 == 4095) begin
        model.bands[0].index_seen = n;
        model.advance();
      end
    end
    model.bands[0].index_seen = total;
    model.advance();

    // Solved tables against the truth and the truth script's noise-free estimate
    run = model.bands[0].cal;
    ns_per_chip = 1.0e9 * 4294967296.0 / (real'(model.bands[0].chip_rate) * rate);
    worst = 0.0;
    worst_deviation = 0.0;
    if (loopback.s0_seen.size() != 1 || loopback.s0_seen[0] != s0)
      jsh_check::fail("loopback missed S0");
    if (loopback.s1_seen.size() != 1 || loopback.s1_seen[0] != s0 + last_k)
      jsh_check::fail("loopback missed S1");
    // Noise spread of one estimate, pooled over the slots
    spread = 0.0;
    foreach (truth.spread_ns[i]) spread += truth.spread_ns[i] * truth.spread_ns[i];
    spread = $sqrt(spread / real'(NUM_SLOTS));
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (!run.solved[i]) begin
        jsh_check::fail($sformatf("slot %0d not solved", i));
        continue;
      end
      residual = -(real'($signed(run.code_bias[i])) + truth.code_truth[i]) / 65536.0 * ns_per_chip;
      deviation = residual - truth.expected_ns[i];
      $display("slot %2d: delay %6.3f ns, residual %+6.3f ns, expected %+6.3f ns", i,
               truth.delay_ns[i], residual, truth.expected_ns[i]);
      if ((residual < 0 ? -residual : residual) > worst) worst = (residual < 0) ? -residual : residual;
      if ((deviation < 0 ? -deviation : deviation) > worst_deviation)
        worst_deviation = (deviation < 0) ? -deviation : deviation;
      // Two independent noise draws, the truth script's mean of four and this one
      if ((deviation < 0 ? -deviation : deviation) > 5.0 * 1.12 * spread + 0.05)
        jsh_check::fail($sformatf("slot %0d residual %.3f ns, expected %.3f ns with a spread of %.3f ns",
                                  i, residual, truth.expected_ns[i], spread));
    end
    $display("%.3g MS/s, %0d bits: worst residual %.3f ns, largest departure from the expected residual %.3f ns, spread %.3f ns",
             rate / 1.0e6, width, worst, worst_deviation, spread);
    if (jsh_check::errors == 0) $display("PASS cal model check");
    else $display("FAIL cal model check: %0d errors", jsh_check::errors);
    $finish;
  end
endmodule
