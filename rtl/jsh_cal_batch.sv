// Batches of a calibration run
//
// A batch takes the next slots, as many as the run has channels. From the
// open epochs before the batch we form KOPEN by restoring division, one
// quotient bit a cycle, then the block B just before the batch window and the
// generator sample K of that block's start. The phase pipeline turns K into
// the chip index and fractions, and each member's code phase is taken ahead of
// the common code by the CAL_CODE_OFFSET of its slot.
module jsh_cal_batch
  import jsh_pkg::*;
  import jsh_cal_tables_pkg::*;
#(
    parameter int K_W = 28,
    parameter int OPEN_W = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // Run control
    input logic i_clear,
    input logic i_begin,
    input logic i_next,
    input logic i_run,

    // Run settings and generator configuration
    input logic [7:0] i_window,
    input logic [3:0] i_count,
    input sidx_t i_s0,
    input logic [7:0] i_latency,
    input logic [FREQ_W-1:0] i_chip_rate,
    input logic [NUM_SLOTS-1:0][FREQ_W-1:0] i_carr_words,
    input logic [3:0] i_member,

    // Batch
    output logic [3:0] o_batch,
    output logic [SLOT_IDX_W-1:0] o_first,
    output logic [3:0] o_size,
    output logic [NUM_SLOTS-1:0] o_slots,

    // Start of the batch
    output logic o_overflow,
    output logic o_done,
    output block_t o_block,
    output logic [CHIP_IDX_W-1:0] o_member_chip,
    output logic [PHASE_W-1:0] o_member_frac,
    output logic [NUM_SLOTS-1:0][PHASE_W-1:0] o_carr_frac
);

  localparam int DIVIDEND_W = OPEN_W + CHIP_IDX_W + PHASE_W;
  localparam int SAMPLE_HALF_W = SAMPLE_IDX_W / 2;
  localparam int SLOT_W = SLOT_IDX_W;

  // Batch and its open epochs
  logic [7:0] window_r;
  logic [3:0] batch_r;
  logic [SLOT_W-1:0] batch_first_r;
  logic [3:0] batch_size_r;
  logic [NUM_SLOTS-1:0] batch_slots_r;
  logic [OPEN_W-1:0] open_epochs_r;

  // KOPEN by restoring division, then the block and K
  logic [2:0] phase_step_r;
  logic [DIVIDEND_W-1:0] dividend_r;
  logic [FREQ_W-1:0] div_rem_r;
  logic [K_W-1:0] k_open_r;
  logic [5:0] div_bit_r;
  logic [FREQ_W:0] div_trial;
  logic [SAMPLE_HALF_W+1:0] open_low_r;
  sidx_t open_sum_r;
  logic signed [K_W-1:0] k_r;
  block_t batch_block_r;
  logic phase_start_r;
  logic phase_done;
  logic [CHIP_IDX_W-1:0] phase_chip;
  logic [PHASE_W-1:0] phase_code_frac;
  logic [PHASE_W-1:0] member_offset_r;
  logic [CHIP_IDX_W-1:0] next_chip_r;

  // Phase of the generator at the batch start
  jsh_cal_phase #(
      .K_W(K_W)
  ) u_phase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (phase_start_r),
      .i_k         (k_r),
      .i_chip_rate (i_chip_rate),
      .i_carr_words(i_carr_words),
      .o_done      (phase_done),
      .o_chip      (phase_chip),
      .o_code_frac (phase_code_frac),
      .o_carr_frac (o_carr_frac)
  );

  // Batch of the next slots
  logic [SLOT_W:0] slots_left;
  logic [3:0] next_size;

  assign slots_left = (SLOT_W + 1)'(NUM_SLOTS) - (SLOT_W + 1)'(batch_first_r);
  assign next_size  = ((SLOT_W + 1)'(i_count) < slots_left) ? i_count : slots_left[3:0];

  function automatic logic [NUM_SLOTS-1:0] slot_range(input logic [SLOT_W-1:0] first,
                                                      input logic [3:0] size);
    logic [NUM_SLOTS-1:0] range;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      range[slot] = slot >= int'(first) && slot < int'(first) + int'(size);
    end
    return range;
  endfunction

  // Code phase of the member's slot, ahead of the common code by its offset
  logic [SLOT_W-1:0] member_slot;
  logic [PHASE_W-1:0] member_offset;
  logic member_ahead;

  assign member_slot = batch_first_r + SLOT_W'(i_member);

  always_comb begin
    member_offset = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (int'(member_slot) == slot) begin
        member_offset = CAL_CODE_OFFSET[slot];
      end
    end
  end

  // The offset is registered a cycle before the start is issued, because the
  // slot decode and the carry into the chip index missed the clock in one cycle
  always_ff @(posedge i_clk) begin
    member_offset_r <= member_offset;
    next_chip_r <= phase_chip + 1'b1;
  end

  assign {member_ahead, o_member_frac} = {1'b0, phase_code_frac} + {1'b0, member_offset_r};
  assign o_member_chip = member_ahead ? next_chip_r : phase_chip;

  // KOPEN = floor((open x 511 x 2^32 + R - 1) / R), one quotient bit a cycle
  assign div_trial = {div_rem_r, dividend_r[DIVIDEND_W-1]} - {1'b0, i_chip_rate};

  // KOPEN of the batch, B = ((S0 + CAL_LATENCY + KOPEN) >> 8) - 1 and
  // K = KOPEN - 256 - the low byte of that sum, then the phase pipeline.
  // The 48-bit sum is taken in two halves, as one 48-bit add had too
  // little margin.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
      batch_r <= '0;
      batch_first_r <= '0;
      batch_size_r <= '0;
      batch_slots_r <= '0;
      open_epochs_r <= '0;
      phase_step_r <= '0;
      dividend_r <= '0;
      div_rem_r <= '0;
      k_open_r <= '0;
      div_bit_r <= '0;
      open_low_r <= '0;
      open_sum_r <= '0;
      k_r <= '0;
      batch_block_r <= '0;
      phase_start_r <= 1'b0;
    end else begin
      phase_start_r <= 1'b0;
      if (i_clear) begin
        window_r <= i_window;
        batch_r <= '0;
        batch_first_r <= '0;
        open_epochs_r <= '0;
      end
      if (i_next) begin
        batch_r <= batch_r + 1'b1;
        batch_first_r <= batch_first_r + SLOT_W'(batch_size_r);
        open_epochs_r <= open_epochs_r + OPEN_W'(window_r);
      end

      if (i_begin || i_next) begin
        phase_step_r <= '0;
      end else if (i_run) begin
        case (phase_step_r)
          3'd0: begin
            // The low word R - 1 makes the quotient the ceiling
            dividend_r <= {
              (OPEN_W + CHIP_IDX_W)'(open_epochs_r) * (OPEN_W + CHIP_IDX_W)'(CODE_LEN),
              i_chip_rate - 1'b1
            };
            div_rem_r <= '0;
            k_open_r <= '0;
            div_bit_r <= '0;
            batch_size_r <= next_size;
            batch_slots_r <= slot_range(batch_first_r, next_size);
            phase_step_r <= (open_epochs_r == '0) ? 3'd3 : 3'd1;
          end
          3'd1: begin
            dividend_r <= dividend_r << 1;
            div_bit_r  <= div_bit_r + 1'b1;
            if (!div_trial[FREQ_W]) begin
              div_rem_r <= div_trial[FREQ_W-1:0];
              k_open_r  <= {k_open_r[K_W-2:0], 1'b1};
            end else begin
              div_rem_r <= {div_rem_r[FREQ_W-2:0], dividend_r[DIVIDEND_W-1]};
              k_open_r  <= {k_open_r[K_W-2:0], 1'b0};
            end
            if (int'(div_bit_r) == DIVIDEND_W - 1) phase_step_r <= 3'd3;
          end
          3'd3: begin
            open_low_r <= (SAMPLE_HALF_W + 2)'(i_s0[SAMPLE_HALF_W-1:0]) +
                (SAMPLE_HALF_W + 2)'(i_latency) + (SAMPLE_HALF_W + 2)'(k_open_r[SAMPLE_HALF_W-1:0]);
            phase_step_r <= 3'd4;
          end
          3'd4: begin
            open_sum_r <= {
              i_s0[SAMPLE_IDX_W-1:SAMPLE_HALF_W] +
                           SAMPLE_HALF_W'(k_open_r[K_W-1:SAMPLE_HALF_W]) +
                           SAMPLE_HALF_W'(open_low_r[SAMPLE_HALF_W+1:SAMPLE_HALF_W]),
              open_low_r[SAMPLE_HALF_W-1:0]
            };
            phase_step_r <= 3'd5;
          end
          3'd5: begin
            batch_block_r <= open_sum_r[SAMPLE_IDX_W-1:BLOCK_SHIFT] - 1'b1;
            k_r <= $signed(k_open_r) - K_W'(BLOCK_SAMPLES) - K_W'(open_sum_r[BLOCK_SHIFT-1:0]);
            phase_start_r <= 1'b1;
            phase_step_r <= 3'd6;
          end
          default: ;
        endcase
      end
    end
  end

  // Done once the phase pipeline answers after the last step
  always_comb begin
    case (phase_step_r)
      3'd0, 3'd1, 3'd3, 3'd4, 3'd5: o_done = 1'b0;
      default: o_done = phase_done;
    endcase
  end

  // A KOPEN too large for the signed K ends the run as a timeout
  assign o_overflow = phase_step_r == 3'd3 && k_open_r[K_W-1];
  assign o_block = batch_block_r;
  assign o_batch = batch_r;
  assign o_first = batch_first_r;
  assign o_size = batch_size_r;
  assign o_slots = batch_slots_r;

endmodule
