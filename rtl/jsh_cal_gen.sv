// Calibration test signal generator of one band
//
// On every valid ADC cycle of a run the generator steps one code NCO and one
// carrier phase per slot, and the DAC registers take the sum of the slot
// carriers times their code chips. Each slot runs its code a fixed fraction of
// a chip ahead of the common NCO and is sent only during the window of its
// batch, and the run ends by itself after the last window. A run starts when
// the synchronized enable is seen high after having been seen low, and a marker
// goes out with the first and the last sample. The configuration words come
// from core flops that only change while the generator is off.
module jsh_cal_gen
  import jsh_pkg::*;
  import jsh_cal_tables_pkg::*;
(
    // ADC side
    input  logic                    i_adc_clk,
    input  logic                    i_adc_rst_n,
    input  logic                    i_adc_valid,
    output logic signed [DAC_W-1:0] o_dac_i,
    output logic signed [DAC_W-1:0] o_dac_q,
    output logic                    o_marker,

    // Core side
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_enable,
    input  logic [NUM_SLOTS-1:0][FREQ_W-1:0] i_carr_words,
    input  logic [   FREQ_W-1:0]             i_chip_rate,
    input  logic [NUM_SLOTS-1:0][       3:0] i_batch,
    input  logic [           7:0]             i_window,
    input  logic [           3:0]             i_batches,
    output logic                             o_running,
    output logic                             o_ready
);

  localparam logic [CHIP_IDX_W-1:0] LAST_CHIP = CHIP_IDX_W'(CODE_LEN - 1);
  localparam logic [LFSR_W-1:0] LFSR_START = '1;
  localparam int TERM_W = CAL_SINE_W + 1;

  // Generator state of the next sample
  typedef struct packed {
    logic [NUM_SLOTS-1:0][PHASE_W-1:0] phase;
    logic [PHASE_W-1:0] code_frac;
    logic [CHIP_IDX_W-1:0] chip;
    logic [LFSR_W-1:0] lfsr;
    logic [7:0] epoch;
    logic [3:0] batch;
  } gen_state_t;

  // Enable into the ADC domain, running level back
  logic adc_rst_n_r;
  logic adc_hold;
  logic enable_adc;
  logic armed_r;
  logic running_r;
  logic last_r;
  gen_state_t state_r;
  gen_state_t current;
  gen_state_t stepped;

  // ADC reset, registered once. The synchronizer runs on this copy, so the
  // reset port reaches no flop that carries a crossing bound. The run control
  // is held by either, so the DAC is 0 from the first edge of a reset.
  always_ff @(posedge i_adc_clk) begin
    adc_rst_n_r <= i_adc_rst_n;
  end

  assign adc_hold = !i_adc_rst_n || !adc_rst_n_r;

  // The synchronizer reads high in and after an ADC reset, so only an enable
  // that is really low arms the next run and a held enable never restarts one.
  jsh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_enable_sync (
      .i_clk  (i_adc_clk),
      .i_rst_n(adc_rst_n_r),
      .i_data (i_enable),
      .o_data (enable_adc)
  );

  // The level reads running for the first cycles after a core reset, so a new
  // run is never accepted before the generator has answered the dropped enable.
  jsh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_running_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (running_r),
      .o_data (o_running)
  );

  // Ready reads low from a core reset until the generator is idle and has
  // seen the enable low, so that a run judged right after a core reset never
  // meets a generator that still holds the old enable.
  logic ready_adc;

  assign ready_adc = armed_r && !running_r;

  jsh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ready_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (ready_adc),
      .o_data (o_ready)
  );

  // Sample 0 of a run
  gen_state_t initial_state;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      initial_state.phase[slot] = NEWMAN_PHASE[slot];
    end
    initial_state.code_frac = '0;
    initial_state.chip = '0;
    initial_state.lfsr = LFSR_START;
    initial_state.epoch = '0;
    initial_state.batch = '0;
  end

  assign current = running_r ? state_r : initial_state;

  // Step to the next sample. The epoch counts within the current window.
  logic code_carry;
  logic [PHASE_W-1:0] code_frac_next;
  logic last_chip;
  logic last_epoch;
  logic run_end;

  assign {code_carry, code_frac_next} = {1'b0, current.code_frac} + {1'b0, i_chip_rate};
  assign last_chip = current.chip == LAST_CHIP;
  assign last_epoch = current.epoch == i_window - 1'b1;
  assign run_end = code_carry && last_chip && last_epoch && current.batch == i_batches - 1'b1;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      stepped.phase[slot] = current.phase[slot] + i_carr_words[slot];
    end
    stepped.code_frac = code_frac_next;
    stepped.chip = current.chip;
    stepped.lfsr = current.lfsr;
    stepped.epoch = current.epoch;
    stepped.batch = current.batch;
    if (code_carry) begin
      stepped.chip = last_chip ? '0 : current.chip + 1'b1;
      stepped.lfsr = {current.lfsr[LFSR_W-2:0], current.lfsr[4] ^ current.lfsr[8]};
      if (last_chip && last_epoch) begin
        stepped.epoch = '0;
        stepped.batch = current.batch + 1'b1;
      end else if (last_chip) begin
        stepped.epoch = current.epoch + 1'b1;
      end
    end
  end

  // Slot terms of the current sample
  logic signed [CAL_SINE_W-1:0] rom_cos[NUM_SLOTS];
  logic signed [CAL_SINE_W-1:0] rom_sin[NUM_SLOTS];
  logic [NUM_SLOTS-1:0] negative;
  logic [NUM_SLOTS-1:0] sent;
  logic signed [DAC_W-1:0] sum_i;
  logic signed [DAC_W-1:0] sum_q;

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    localparam logic [PHASE_W-1:0] OFFSET = CAL_CODE_OFFSET[slot];

    // A slot whose offset carries is one chip ahead. The register shifts up, so
    // bit 5 holds the chip after the one in bit 6, and after chip 510 that is
    // chip 0 of the next epoch, which may open the next window.
    logic ahead;
    logic next_window;

    if (OFFSET == '0) begin : g_on_time
      assign ahead = 1'b0;
    end else begin : g_ahead
      assign ahead = current.code_frac >= PHASE_W'(33'h1_0000_0000 - 33'(OFFSET));
    end

    assign next_window = ahead && last_chip && last_epoch;
    assign sent[slot] = i_batch[slot] == current.batch + 4'(next_window);
    assign negative[slot] = ahead ? current.lfsr[5] : current.lfsr[6];

    jsh_cal_sine_rom u_rom (
        .i_index(current.phase[slot][PHASE_W-1-:CAL_SINE_INDEX_W]),
        .o_cos  (rom_cos[slot]),
        .o_sin  (rom_sin[slot])
    );
  end

  always_comb begin
    sum_i = '0;
    sum_q = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      logic signed [TERM_W-1:0] term_i;
      logic signed [TERM_W-1:0] term_q;
      term_i = negative[slot] ? -TERM_W'(rom_cos[slot]) : TERM_W'(rom_cos[slot]);
      term_q = negative[slot] ? -TERM_W'(rom_sin[slot]) : TERM_W'(rom_sin[slot]);
      if (sent[slot]) begin
        sum_i = sum_i + DAC_W'(term_i);
        sum_q = sum_q + DAC_W'(term_q);
      end
    end
  end

  // Run control and DAC registers, moving on valid ADC cycles only
  always_ff @(posedge i_adc_clk) begin
    if (adc_hold) begin
      armed_r <= 1'b0;
      running_r <= 1'b0;
      last_r <= 1'b0;
      o_dac_i <= '0;
      o_dac_q <= '0;
      o_marker <= 1'b0;
    end else begin
      if (!enable_adc) begin
        armed_r <= 1'b1;
      end

      if (i_adc_valid) begin
        if (!running_r) begin
          if (enable_adc && armed_r) begin
            armed_r <= 1'b0;
            running_r <= 1'b1;
            last_r <= 1'b0;
            o_dac_i <= sum_i;
            o_dac_q <= sum_q;
            o_marker <= 1'b1;
          end
        end else if (last_r) begin
          running_r <= 1'b0;
          last_r <= 1'b0;
          o_dac_i <= '0;
          o_dac_q <= '0;
          o_marker <= 1'b0;
        end else begin
          last_r   <= !enable_adc || run_end;
          o_dac_i  <= sum_i;
          o_dac_q  <= sum_q;
          o_marker <= !enable_adc || run_end;
        end
      end
    end
  end

  always_ff @(posedge i_adc_clk) begin
    if (i_adc_valid && (running_r || (enable_adc && armed_r))) begin
      state_r <= stepped;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic past_valid;

  // Every property here looks back past the edge after the reset
  /* verilator lint_off PINCONNECTEMPTY */
  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(),
      .o_past_valid(past_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  property p_idle_quiet;
    @(posedge i_adc_clk) disable iff (!i_adc_rst_n) !running_r |-> o_dac_i == '0 && o_dac_q == '0 && !o_marker;
  endproperty
  a_idle_quiet :
  assert property (p_idle_quiet);

  // Nothing goes out while the port or its copy is low
  a_quiet_in_reset :
  assert property (@(posedge i_adc_clk) !i_adc_rst_n || !adc_rst_n_r |=> !running_r && !o_marker && o_dac_i == '0 && o_dac_q == '0);

  property p_start_armed;
    @(posedge i_adc_clk) disable iff (!i_adc_rst_n) $rose(
        running_r
    ) |-> $past(
        armed_r && enable_adc
    );
  endproperty
  a_start_armed :
  assert property (p_start_armed);

  // The configuration crosses without synchronizers, so it must hold still
  // while a run is possible. It has no reset and is unknown before the first run.
  property p_config_stable;
    @(posedge i_clk) disable iff (!past_valid) (i_enable || o_running) && !$isunknown(
        {i_carr_words, i_chip_rate, i_batch, i_window, i_batches}
    ) |-> $stable(
        i_carr_words
    ) && $stable(
        i_chip_rate
    ) && $stable(
        i_batch
    ) && $stable(
        i_window
    ) && $stable(
        i_batches
    );
  endproperty
  a_config_stable :
  assert property (p_config_stable);

  property p_output_range;
    @(posedge i_adc_clk) disable iff (!i_adc_rst_n) o_dac_i <= 504 && o_dac_i >= -504 && o_dac_q <= 504 && o_dac_q >= -504;
  endproperty
  a_output_range :
  assert property (p_output_range);
`endif

endmodule
