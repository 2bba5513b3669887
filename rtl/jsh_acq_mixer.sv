// Mix four snapshot samples per cycle to baseband with the slot word
module jsh_acq_mixer
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
  import jsh_acq_tables_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [FREQ_W-1:0] i_word,

    input logic                    i_valid,
    input logic                    i_first,
    input sample_t [ACQ_LANES-1:0] i_samples,
    input logic    [ACQ_LANES-1:0] i_mask,

    output logic                        o_valid,
    output logic                        o_first,
    output mix_sample_t [ACQ_LANES-1:0] o_mixed,
    output logic                        o_busy
);

  localparam int INDEX_W = 8;
  localparam int VALUE_W = 5;
  localparam int TRIG_W = 8;

  typedef logic signed [TRIG_W-1:0] trig_t;

  // Lane offsets k x W and the group step 4 x W, set up before a slot starts
  logic [ACQ_LANES-1:0][PHASE_W-1:0] offset_r;
  logic [PHASE_W-1:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_r <= '0;
      step_r   <= '0;
    end else begin
      offset_r[0] <= '0;
      offset_r[1] <= i_word;
      offset_r[2] <= {i_word[PHASE_W-2:0], 1'b0};
      offset_r[3] <= i_word + {i_word[PHASE_W-2:0], 1'b0};
      step_r <= {i_word[PHASE_W-3:0], 2'b00};
    end
  end

  // Stage 1: phases
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] base;
  logic s1_valid_r;
  logic s1_first_r;
  logic [ACQ_LANES-1:0][INDEX_W-1:0] s1_index_r;
  sample_t [ACQ_LANES-1:0] s1_samples_r;
  logic [ACQ_LANES-1:0] s1_mask_r;

  assign base = i_first ? '0 : phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      s1_valid_r <= 1'b0;
      s1_first_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s1_first_r <= i_valid && i_first;
      if (i_valid) begin
        phase_r <= base + step_r;
      end
    end
  end

  logic [ACQ_LANES-1:0][PHASE_W-1:0] lane_phase;

  always_comb begin
    for (int lane = 0; lane < ACQ_LANES; lane++) begin
      lane_phase[lane] = base + offset_r[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int lane = 0; lane < ACQ_LANES; lane++) begin
        s1_index_r[lane] <= lane_phase[lane][PHASE_W-1-:INDEX_W];
      end
      s1_samples_r <= i_samples;
      s1_mask_r <= i_mask;
    end
  end

  // Stage 2: sine table
  logic s2_valid_r;
  logic s2_first_r;
  trig_t [ACQ_LANES-1:0] s2_cos_r;
  trig_t [ACQ_LANES-1:0] s2_sin_r;
  sample_t [ACQ_LANES-1:0] s2_samples_r;
  logic [ACQ_LANES-1:0] s2_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_first_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_first_r <= s1_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      for (int lane = 0; lane < ACQ_LANES; lane++) begin
        s2_cos_r[lane] <= ACQ_MIX_COS[s1_index_r[lane]];
        s2_sin_r[lane] <= ACQ_MIX_SIN[s1_index_r[lane]];
      end
      s2_samples_r <= s1_samples_r;
      s2_mask_r <= s1_mask_r;
    end
  end

  // Stage 3: complex mix by C - jS
  logic s3_valid_r;
  logic s3_first_r;
  mix_sample_t [ACQ_LANES-1:0] s3_mixed_r;
  mix_sample_t [ACQ_LANES-1:0] mixed;

  always_comb begin
    for (int lane = 0; lane < ACQ_LANES; lane++) begin
      logic signed [VALUE_W-1:0] value_i;
      logic signed [VALUE_W-1:0] value_q;
      value_i = code_value(s2_samples_r[lane].i);
      value_q = code_value(s2_samples_r[lane].q);
      mixed[lane].i = MIX_W'(value_i * s2_cos_r[lane] + value_q * s2_sin_r[lane]);
      mixed[lane].q = MIX_W'(value_q * s2_cos_r[lane] - value_i * s2_sin_r[lane]);
      if (!s2_mask_r[lane]) begin
        mixed[lane] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_first_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_first_r <= s2_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_mixed_r <= mixed;
    end
  end

  assign o_valid = s3_valid_r;
  assign o_first = s3_first_r;
  assign o_mixed = s3_mixed_r;
  assign o_busy  = s1_valid_r || s2_valid_r || s3_valid_r;

  // Assertions
`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  a_first_is_valid :
  assert property (@(posedge i_clk) disable iff (!reset_done) i_first |-> i_valid);

  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!past_valid) i_valid && !i_first |-> $stable(
      i_word
  ));
`endif

endmodule
