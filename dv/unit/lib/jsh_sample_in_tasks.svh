// Tasks of the testbenches that drive jsh_sample_in from a synthesized ADC stream

function automatic void fail(input string message);
  errors++;
  if (errors <= 20) $display("ERROR %0t: %s", $time, message);
endfunction

function automatic real gauss();
  real u1;
  real u2;
  u1 = (real'($urandom()) + 1.0) / 4294967297.0;
  u2 = real'($urandom()) / 4294967296.0;
  return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
endfunction

function automatic int level_of(input real x);
  int top;
  int level;
  top   = 1 << (width - 1);
  level = int'($floor(x / 2.0));
  if (level > top - 1) level = top - 1;
  if (level < -top) level = -top;
  return level;
endfunction

function automatic bit in_cal(input longint unsigned index);
  return cal_have && index >= cal_s0 && index < cal_e;
endfunction

task automatic reg_access(input bit write, input logic [7:0] offset, input logic [31:0] wdata,
                          output reg_rsp_t rsp);
  bus.access(write, REG_ADDR_W'(offset), wdata, rsp);
  if (!rsp.valid) fail($sformatf("no response at offset 0x%02x", offset));
endtask

task automatic reg_write(input logic [7:0] offset, input logic [31:0] wdata);
  reg_rsp_t rsp;
  reg_access(1'b1, offset, wdata, rsp);
  if (rsp.error || rsp.refused) fail($sformatf("write to 0x%02x refused or in error", offset));
endtask

task automatic reg_expect(input logic [7:0] offset, input logic [31:0] expected_value,
                          input string what);
  reg_rsp_t rsp;
  reg_access(1'b0, offset, '0, rsp);
  if (rsp.error) fail($sformatf("read of %s returned an error", what));
  if (rsp.rdata !== expected_value)
    fail($sformatf("%s: read 0x%08x, expected 0x%08x", what, rsp.rdata, expected_value));
endtask

task automatic run_samples(input longint count);
  longint target;
  target = taps + count;
  while (taps < target) @(posedge clk);
endtask

// Calibration interval as the sequencer hands it over; changes only ahead of the index
task automatic cal_begin(input longint unsigned s0);
  @(posedge clk);
  cal_start <= sidx_t'(s0);
  cal_end <= '1;
  cal_active <= 1'b1;
  cal_have = 1'b1;
  cal_s0 = s0;
  cal_e = NO_END;
endtask

task automatic cal_set_end(input longint unsigned e);
  @(posedge clk);
  cal_end <= sidx_t'(e);
  cal_e = e;
endtask

task automatic cal_idle();
  @(posedge clk);
  cal_active <= 1'b0;
endtask

// The ADC side drops samples uncounted until its reset handshake is through
task automatic wait_adc_side();
  while (adc_in_reset !== 1'b0) @(posedge clk);
  repeat (10) @(posedge adc_clk);
endtask

task automatic record_samples(input longint count);
  clear_stream();
  record_stream = 1'b1;
  run_samples(count);
  record_stream = 1'b0;
endtask

function automatic bit [31:0] word_of(input real cycles_per_sample);
  real x;
  x = cycles_per_sample - $floor(cycles_per_sample);
  return 32'(longint'($floor(x * 4294967296.0 + 0.5)) & 64'hFFFF_FFFF);
endfunction
