// Scheduler admission arithmetic
//
// We keep BAND_KHZx and CORE_KHZ, recompute the admitted load and the lane
// budget from them every cycle, and build the candidate load of a judged
// command over the judge steps CAPTURE, ADM_A, ADM_B and ADM_C. The judge reads
// the verdict in its deciding step and commits an accepted rate write here.
module jsh_sched_admit
  import jsh_pkg::*;
#(
    parameter int NUM_LN = NUM_LANES,
    parameter int NUM_BD = NUM_BANDS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [5:0] i_band_count[NUM_BD],

    // Judge steps and the command under judgement
    input logic                  i_capture,
    input logic                  i_adm_a,
    input logic                  i_adm_b,
    input logic                  i_adm_c,
    input logic                  i_is_start,
    input logic                  i_is_band,
    input logic                  i_is_core,
    input logic [    BAND_W-1:0] i_band,
    input logic [    BAND_W-1:0] i_reg_band,
    input logic [REG_DATA_W-1:0] i_new_value,
    input logic                  i_commit,

    // Calibration query of count channels more of a band, held until answered
    input  logic              i_query_valid,
    input  logic [BAND_W-1:0] i_query_band,
    input  logic [  CH_W-1:0] i_query_count,
    output logic              o_query_done,
    output logic              o_query_admit,

    output logic                  o_over,
    output logic [REG_DATA_W-1:0] o_load_khz,
    output logic [REG_DATA_W-1:0] o_band_khz[NUM_BD],
    output logic [REG_DATA_W-1:0] o_core_khz
);

  localparam int ADM_W = 48;
  localparam int COUNT_W = 6;
  localparam int COUNT_SPLIT = 3;
  localparam int TEN_W = REG_DATA_W + 4;
  localparam int PART_W = TEN_W + COUNT_SPLIT;
  localparam int RATE_GROUPS = 4;
  localparam int GROUP_W = TEN_W / RATE_GROUPS;
  localparam logic [REG_DATA_W-1:0] BAND_KHZ_RESET = 32'd20000;
  localparam logic [REG_DATA_W-1:0] CORE_KHZ_RESET = 32'd333000;

  // Rate registers
  logic [REG_DATA_W-1:0] band_khz_r[NUM_BD];
  logic [REG_DATA_W-1:0] core_khz_r;

  // Admitted load
  (* keep *) logic [RATE_GROUPS-1:0][COUNT_W-1:0] count_copy_r[NUM_BD];
  logic [PART_W-1:0] load_low_r[NUM_BD];
  logic [PART_W-1:0] load_high_r[NUM_BD];
  logic [ADM_W-1:0] load_product_r[NUM_BD];
  logic [ADM_W-1:0] load_r;
  logic [ADM_W-1:0] ten_product_r[NUM_BD];
  logic [ADM_W-1:0] ten_rate_r[NUM_BD];
  logic [ADM_W-1:0] ten_load_r;
  logic [ADM_W-1:0] limit_r;

  // Candidate load
  (* keep *) logic [RATE_GROUPS-1:0][COUNT_W-1:0] reg_count_r;
  logic [TEN_W-1:0] ten_new_value_r;
  logic [PART_W-1:0] new_low_r;
  logic [PART_W-1:0] new_high_r;
  logic [ADM_W-1:0] new_limit_r;
  logic [ADM_W-1:0] ten_other_r;
  logic [ADM_W-1:0] addend_r;
  logic [ADM_W-1:0] augend_r;
  logic [ADM_W-1:0] candidate_limit_r;
  logic [ADM_W-1:0] ten_candidate_r;

  // Low or high three bits of a channel count times a rate, summed over four
  // groups of rate bits. Every group takes its own copy of the count.
  function automatic logic [PART_W-1:0] part_times_rate(
      input logic [RATE_GROUPS-1:0][COUNT_W-1:0] counts, input logic high,
      input logic [TEN_W-1:0] rate);
    logic [PART_W-1:0] product;
    product = '0;
    for (int group = 0; group < RATE_GROUPS; group++) begin
      logic [COUNT_SPLIT-1:0] digit;
      digit   = high ? counts[group][COUNT_W-1:COUNT_SPLIT] : counts[group][COUNT_SPLIT-1:0];
      product = product + (PART_W'(digit * rate[group*GROUP_W+:GROUP_W]) << (group * GROUP_W));
    end
    return product;
  endfunction

  // Band rows of the command and of a BAND_KHZx write. We take them by a loop
  // over the bands, so that a band past the build reads zero.
  logic [  ADM_W-1:0] band_ten_rate;
  logic [COUNT_W-1:0] reg_band_count;
  logic [  ADM_W-1:0] ten_other;

  always_comb begin
    band_ten_rate = '0;
    reg_band_count = '0;
    ten_other = '0;
    for (int band = 0; band < NUM_BD; band++) begin
      if (int'(i_band) == band) begin
        band_ten_rate = ten_rate_r[band];
      end
      if (int'(i_reg_band) == band) begin
        reg_band_count = i_band_count[band];
      end else begin
        ten_other = ten_other + ten_product_r[band];
      end
    end
  end

  // Admitted load, ten times the load and the rates, and the lane budget,
  // recomputed every cycle. A count bit would drive every bit of a 6 x 32
  // product, so we take kept copies of the counts first, one per group of rate
  // bits, and build the product from its low and high three count bits over
  // two more cycles. LOAD_KHZ trails the counts by four cycles.
  always_ff @(posedge i_clk) begin
    logic [ADM_W-1:0] sum;
    sum = '0;
    for (int band = 0; band < NUM_BD; band++) begin
      count_copy_r[band] <= {RATE_GROUPS{i_band_count[band]}};
      load_low_r[band] <= part_times_rate(count_copy_r[band], 1'b0, TEN_W'(band_khz_r[band]));
      load_high_r[band] <= part_times_rate(count_copy_r[band], 1'b1, TEN_W'(band_khz_r[band]));
      load_product_r[band] <= ADM_W'(load_low_r[band]) + (ADM_W'(load_high_r[band]) << COUNT_SPLIT);
      ten_product_r[band] <= (load_product_r[band] << 3) + (load_product_r[band] << 1);
      ten_rate_r[band] <= (ADM_W'(band_khz_r[band]) << 3) + (ADM_W'(band_khz_r[band]) << 1);
      sum = sum + load_product_r[band];
    end
    load_r <= sum;
    ten_load_r <= (load_r << 3) + (load_r << 1);
    limit_r <= (ADM_W'(core_khz_r) * ADM_W'(unsigned'(9 * NUM_LN)));
  end

  // Candidate steps and rate commits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int band = 0; band < NUM_BD; band++) begin
        band_khz_r[band] <= BAND_KHZ_RESET;
      end
      core_khz_r <= CORE_KHZ_RESET;
      reg_count_r <= '0;
      ten_new_value_r <= '0;
      new_low_r <= '0;
      new_high_r <= '0;
      new_limit_r <= '0;
      ten_other_r <= '0;
      addend_r <= '0;
      augend_r <= '0;
      candidate_limit_r <= '0;
      ten_candidate_r <= '0;
    end else begin
      if (i_capture && i_is_band) begin
        ten_other_r <= ten_other;
        reg_count_r <= {RATE_GROUPS{reg_band_count}};
        ten_new_value_r <= (TEN_W'(i_new_value) << 3) + (TEN_W'(i_new_value) << 1);
      end

      if (i_adm_a) begin
        new_low_r   <= part_times_rate(reg_count_r, 1'b0, ten_new_value_r);
        new_high_r  <= part_times_rate(reg_count_r, 1'b1, ten_new_value_r);
        new_limit_r <= ADM_W'(i_new_value) * ADM_W'(unsigned'(9 * NUM_LN));
      end

      // Operands of ten times the candidate load. Other commands get a limit
      // they cannot exceed.
      if (i_adm_b) begin
        if (i_is_start) begin
          augend_r <= ten_load_r;
          addend_r <= band_ten_rate;
          candidate_limit_r <= limit_r;
        end else if (i_is_band) begin
          augend_r <= ADM_W'(new_low_r) + (ADM_W'(new_high_r) << COUNT_SPLIT);
          addend_r <= ten_other_r;
          candidate_limit_r <= limit_r;
        end else if (i_is_core) begin
          augend_r <= ten_load_r;
          addend_r <= '0;
          candidate_limit_r <= new_limit_r;
        end else begin
          augend_r <= '0;
          addend_r <= '0;
          candidate_limit_r <= '1;
        end
      end

      if (i_adm_c) begin
        ten_candidate_r <= augend_r + addend_r;
      end

      if (i_commit) begin
        if (i_is_band) begin
          band_khz_r[i_reg_band] <= i_new_value;
        end else begin
          core_khz_r <= i_new_value;
        end
      end
    end
  end

  // Calibration query: ten times the load plus count times ten times the
  // band rate, against the lane budget, over five steps
  localparam int QUERY_STEPS = 5;

  logic [QUERY_STEPS-1:0] query_step_r;
  (* keep *) logic [RATE_GROUPS-1:0][COUNT_W-1:0] query_count_r;
  logic [TEN_W-1:0] query_rate_r;
  logic [PART_W-1:0] query_low_r;
  logic [PART_W-1:0] query_high_r;
  logic [ADM_W-1:0] query_product_r;
  localparam int SUM_SPLIT = ADM_W / 2;

  logic [SUM_SPLIT:0] query_sum_low_r;
  logic [ADM_W-SUM_SPLIT-1:0] query_load_high_r;
  logic [ADM_W-SUM_SPLIT-1:0] query_product_high_r;
  logic [ADM_W-1:0] query_sum;
  logic query_admit_r;
  logic [TEN_W-1:0] query_band_rate;

  always_comb begin
    query_band_rate = '0;
    for (int band = 0; band < NUM_BD; band++) begin
      if (int'(i_query_band) == band) begin
        query_band_rate = TEN_W'(ten_rate_r[band]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_step_r <= '0;
    end else if (query_step_r[QUERY_STEPS-1]) begin
      query_step_r <= '0;
    end else if (query_step_r != '0) begin
      query_step_r <= query_step_r << 1;
    end else if (i_query_valid) begin
      query_step_r <= QUERY_STEPS'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_query_valid && query_step_r == '0) begin
      query_count_r <= {RATE_GROUPS{COUNT_W'(i_query_count)}};
      query_rate_r  <= query_band_rate;
    end
    query_low_r <= part_times_rate(query_count_r, 1'b0, query_rate_r);
    query_high_r <= part_times_rate(query_count_r, 1'b1, query_rate_r);
    query_product_r <= ADM_W'(query_low_r) + (ADM_W'(query_high_r) << COUNT_SPLIT);
    query_sum_low_r <= {1'b0, ten_load_r[SUM_SPLIT-1:0]} + {1'b0, query_product_r[SUM_SPLIT-1:0]};
    query_load_high_r <= ten_load_r[ADM_W-1:SUM_SPLIT];
    query_product_high_r <= query_product_r[ADM_W-1:SUM_SPLIT];
    query_admit_r <= query_sum <= limit_r;
  end

  // The sum's low half is added a cycle ahead, with its carry
  assign query_sum = {
    query_load_high_r + query_product_high_r + (ADM_W - SUM_SPLIT)'(query_sum_low_r[SUM_SPLIT]),
    query_sum_low_r[SUM_SPLIT-1:0]
  };

  assign o_query_done = query_step_r[QUERY_STEPS-1];
  assign o_query_admit = query_admit_r;

  assign o_over = ten_candidate_r > candidate_limit_r;
  assign o_load_khz = (|load_r[ADM_W-1:32]) ? '1 : load_r[31:0];
  assign o_band_khz = band_khz_r;
  assign o_core_khz = core_khz_r;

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

  property p_commit_is_rate_write;
    @(posedge i_clk) disable iff (!reset_done) i_commit |-> (i_is_band || i_is_core) && !o_over;
  endproperty
  a_commit_is_rate_write :
  assert property (p_commit_is_rate_write);

  // The verdict is read in the step right after the candidate sum
  property p_commit_after_sum;
    @(posedge i_clk) disable iff (!past_valid) i_commit |-> $past(
        i_adm_c
    );
  endproperty
  a_commit_after_sum :
  assert property (p_commit_after_sum);
`endif

endmodule
