// CW notch cascade of one band: two sections, commit, bypass and requantization
//
// Every sample enters here from the pulse blanker, which has already judged
// the calibration interval, and leaves eleven cycles later. At entry we apply
// a due commit and mark the first sample after an input break, then section 0
// and four cycles later section 1 take the sample. A sample that some section
// applied to is scaled by the gain and requantized, any other leaves with its
// formatted code, and a flagged sample leaves with codes 0.
module jsh_notch_cascade
  import jsh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Blanker output in index order, at least four cycles apart
    input logic    i_valid,
    input sample_t i_sample,
    input sidx_t   i_index,
    input logic    i_gap,
    input logic    i_break,
    input logic    i_bypass,
    input logic    i_flag,

    // Register window slice, decoded by the sample input
    input  logic                  i_reg_take,
    input  logic                  i_reg_write,
    input  logic [           7:0] i_reg_offset,
    input  logic [REG_DATA_W-1:0] i_reg_wdata,
    input  sidx_t                 i_in_index,
    output logic                  o_reg_mapped,
    output logic [REG_DATA_W-1:0] o_reg_rdata,
    output cmd_result_e           o_reg_refusal,
    output logic                  o_commit_take,
    output sidx_t                 o_commit_at,

    output logic    o_valid,
    output sample_t o_sample,
    output sidx_t   o_index,
    output logic    o_gap,
    output logic    o_flag,
    output logic    o_notched,
    output logic    o_irq
);

  localparam int DW = NOTCH_DATA_W;
  localparam int GW = NOTCH_GAIN_W;
  localparam int QW = DW + GW + 1;
  localparam int SECTIONS = NOTCH_SECTIONS;
  localparam int LATENCY = 11;
  localparam logic [7:0] SECTION_BASE = REG_NOTCH_CTRL0[7:0];
  localparam logic [7:0] SECTION_STRIDE = NOTCH_SECTION_STRIDE[7:0];

  typedef struct packed {
    sample_t         sample;
    sidx_t           index;
    logic            gap;
    logic            flag;
    logic            bypass;
    logic            apply0;
    logic [GW-1:0]   gain;
  } tag_t;

  function automatic logic signed [DW-1:0] scaled_code(input code_t code);
    return DW'($signed({code, 1'b1, 8'd0}));
  endfunction

  function automatic notch_ctrl_t clamp_ctrl(input logic [REG_DATA_W-1:0] value);
    notch_ctrl_t ctrl;
    ctrl = notch_ctrl_t'(value);
    ctrl.reserved_19_17 = '0;
    ctrl.reserved_15_13 = '0;
    ctrl.reserved_3_2 = '0;
    if (ctrl.pole_shift < 4'(NOTCH_K_MIN)) ctrl.pole_shift = 4'(NOTCH_K_MIN);
    if (ctrl.window_log2 < 4'(NOTCH_L_MIN)) ctrl.window_log2 = 4'(NOTCH_L_MIN);
    return ctrl;
  endfunction

  // Clamp flag and code of one component
  function automatic logic [CODE_W:0] requantize(input logic signed [QW-1:0] product);
    logic signed [QW-18:0] level;
    level = (QW - 17)'(product >>> 17);
    if (level > 7) return {1'b1, 4'sd7};
    if (level < -8) return {1'b1, -4'sd8};
    return {1'b0, code_t'(level)};
  endfunction

  // Staging and pending settings
  logic        [GW-1:0]                  gain_stage_r;
  sidx_t                                 at_r;
  notch_ctrl_t [SECTIONS-1:0]            ctrl_stage_r;
  logic        [SECTIONS-1:0][     31:0] freq_stage_r;
  logic                                  pending_r;
  sidx_t                                 pending_at_r;
  logic        [GW-1:0]                  pending_gain_r;
  notch_ctrl_t [SECTIONS-1:0]            pending_ctrl_r;
  logic        [SECTIONS-1:0][     31:0] pending_freq_r;
  logic        [GW-1:0]                  gain_r;

  // Register decode
  logic                                  is_section;
  // The section index and register sit in the low six bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [     7:0]                section_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  section_index;
  logic                                  is_commit;
  cmd_result_e                           refusal;
  logic                                  commit_take;

  // Entry
  logic                                  commit_now;
  tag_t                                  entry_tag;
  tag_t                                  tag_a_r;
  tag_t                                  tag_b_r;
  tag_t                                  tag_c_r;
  logic        [LATENCY:1]               valid_r;
  logic signed [DW-1:0]                  x_re_r;
  logic signed [DW-1:0]                  x_im_r;

  // Section 1 starts four cycles after section 0
  logic        [     4:1]                start1_r;
  logic        [     4:1]                flag1_r;
  logic        [     4:1]                bypass1_r;
  logic        [     4:1]                clear1_r;
  logic        [     4:1]                load1_r;
  notch_ctrl_t                           ctrl1_r;
  logic        [    31:0]                freq1_r;

  logic signed [DW-1:0]                  sec_re        [SECTIONS];
  logic signed [DW-1:0]                  sec_im        [SECTIONS];
  logic        [SECTIONS-1:0]            sec_apply;
  logic        [SECTIONS-1:0][     31:0] sec_w;
  logic        [SECTIONS-1:0]            sec_detect;
  logic        [SECTIONS-1:0][     31:0] sec_power_in;
  logic        [SECTIONS-1:0][     31:0] sec_power_out;
  logic        [SECTIONS-1:0]            sec_irq;

  // Output
  logic signed [QW-1:0]                  gain_re_r;
  logic signed [QW-1:0]                  gain_im_r;
  logic                                  notched_r;
  code_t                                 code_i;
  code_t                                 code_q;
  logic                                  clamped_i;
  logic                                  clamped_q;
  sample_t                               out_sample_r;
  sidx_t                                 out_index_r;
  logic                                  out_gap_r;
  logic                                  out_flag_r;
  logic                                  out_notched_r;
  logic                                  out_bypass_r;
  logic        [    31:0]                saturated_r;
  logic                                  irq_r;

  // Register decode
  assign section_offset = i_reg_offset - SECTION_BASE;
  assign is_section = (i_reg_offset >= SECTION_BASE) &&
                      (i_reg_offset < SECTION_BASE + SECTION_STRIDE * 8'(SECTIONS)) &&
                      (section_offset[4:0] <= 5'h10) && (section_offset[1:0] == 2'b00);
  assign section_index = section_offset[5];
  assign is_commit = (i_reg_offset == REG_NOTCH_COMMIT[7:0]);

  always_comb begin
    o_reg_mapped = 1'b1;
    o_reg_rdata = '0;
    unique casez (i_reg_offset)
      REG_NOTCH_GAIN[7:0]: o_reg_rdata = REG_DATA_W'(gain_stage_r);
      REG_NOTCH_AT_LO[7:0]: o_reg_rdata = at_r[31:0];
      REG_NOTCH_AT_HI[7:0]: o_reg_rdata = REG_DATA_W'(at_r[SAMPLE_IDX_W-1:32]);
      REG_NOTCH_COMMIT[7:0]: o_reg_rdata = '0;
      REG_NOTCH_STATUS[7:0]:
      o_reg_rdata = REG_DATA_W'({sec_detect[1], sec_detect[0], 1'b0, out_bypass_r, out_notched_r,
                                 pending_r});
      REG_NOTCH_SATURATED[7:0]: o_reg_rdata = saturated_r;
      default: begin
        o_reg_mapped = is_section;
        if (is_section) begin
          unique case (section_offset[4:0])
            5'h00: o_reg_rdata = ctrl_stage_r[section_index];
            5'h04: o_reg_rdata = freq_stage_r[section_index];
            5'h08: o_reg_rdata = sec_w[section_index];
            5'h0C: o_reg_rdata = sec_power_in[section_index];
            5'h10: o_reg_rdata = sec_power_out[section_index];
            default: o_reg_rdata = '0;
          endcase
        end
      end
    endcase
  end

  // Busy goes before late, as for the bias commit
  always_comb begin
    refusal = CMD_OK;
    if (is_commit) begin
      if (pending_r) begin
        refusal = CMD_BUSY;
      end else if (at_r < i_in_index) begin
        refusal = CMD_COMMIT_LATE;
      end
    end
  end

  assign o_reg_refusal = i_reg_write ? refusal : CMD_OK;
  assign commit_take = i_reg_take && i_reg_write && is_commit && (refusal == CMD_OK);
  assign o_commit_take = commit_take;
  assign o_commit_at = at_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_stage_r <= NOTCH_GAIN_RESET;
      at_r <= '0;
      ctrl_stage_r <= {SECTIONS{NOTCH_CTRL_RESET}};
      freq_stage_r <= '0;
    end else if (i_reg_take && i_reg_write) begin
      unique case (i_reg_offset)
        REG_NOTCH_GAIN[7:0]: gain_stage_r <= i_reg_wdata[GW-1:0];
        REG_NOTCH_AT_LO[7:0]: at_r[31:0] <= i_reg_wdata;
        REG_NOTCH_AT_HI[7:0]: at_r[SAMPLE_IDX_W-1:32] <= i_reg_wdata[SAMPLE_IDX_W-33:0];
        default: begin
          if (is_section && section_offset[4:0] == 5'h00) begin
            ctrl_stage_r[section_index] <= clamp_ctrl(i_reg_wdata);
          end
          if (is_section && section_offset[4:0] == 5'h04) begin
            freq_stage_r[section_index] <= i_reg_wdata;
          end
        end
      endcase
    end
  end

  // Pending commit, taken by the first sample at or above its index
  assign commit_now = i_valid && pending_r && (i_index >= pending_at_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      pending_at_r <= '0;
      pending_gain_r <= NOTCH_GAIN_RESET;
      pending_ctrl_r <= {SECTIONS{NOTCH_CTRL_RESET}};
      pending_freq_r <= '0;
      gain_r <= NOTCH_GAIN_RESET;
    end else begin
      if (commit_take) begin
        pending_r <= 1'b1;
        pending_at_r <= at_r;
        pending_gain_r <= gain_stage_r;
        pending_ctrl_r <= ctrl_stage_r;
        pending_freq_r <= freq_stage_r;
      end else if (commit_now) begin
        pending_r <= 1'b0;
      end
      if (commit_now) begin
        gain_r <= pending_gain_r;
      end
    end
  end

  // Entry
  assign entry_tag = '{
          sample: i_sample,
          index: i_index,
          gap: i_gap,
          flag: i_flag,
          bypass: i_bypass,
          apply0: 1'b0,
          gain: commit_now ? pending_gain_r : gain_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tag_a_r <= entry_tag;
      x_re_r  <= scaled_code(i_sample.i);
      x_im_r  <= scaled_code(i_sample.q);
    end
    if (valid_r[4]) begin
      tag_b_r <= tag_a_r;
    end
    if (valid_r[8]) begin
      tag_c_r <= tag_b_r;
      tag_c_r.apply0 <= sec_apply[0];
    end
  end

  // Sections
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start1_r  <= '0;
      flag1_r   <= '0;
      bypass1_r <= '0;
      clear1_r  <= '0;
      load1_r   <= '0;
    end else begin
      start1_r  <= {start1_r[3:1], i_valid};
      flag1_r   <= {flag1_r[3:1], i_flag};
      bypass1_r <= {bypass1_r[3:1], i_bypass};
      clear1_r  <= {clear1_r[3:1], i_break};
      load1_r   <= {load1_r[3:1], commit_now};
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit_now) begin
      ctrl1_r <= pending_ctrl_r[1];
      freq1_r <= pending_freq_r[1];
    end
  end

  jsh_notch u_section0 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_valid),
      .i_flag     (i_flag),
      .i_bypass   (i_bypass),
      .i_clear    (i_break),
      .i_load     (commit_now),
      .i_ctrl     (pending_ctrl_r[0]),
      .i_freq     (pending_freq_r[0]),
      .i_x_re     (x_re_r),
      .i_x_im     (x_im_r),
      .o_re       (sec_re[0]),
      .o_im       (sec_im[0]),
      .o_apply    (sec_apply[0]),
      .o_w        (sec_w[0]),
      .o_detect   (sec_detect[0]),
      .o_power_in (sec_power_in[0]),
      .o_power_out(sec_power_out[0]),
      .o_irq      (sec_irq[0])
  );

  jsh_notch u_section1 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (start1_r[4]),
      .i_flag     (flag1_r[4]),
      .i_bypass   (bypass1_r[4]),
      .i_clear    (clear1_r[4]),
      .i_load     (load1_r[4]),
      .i_ctrl     (ctrl1_r),
      .i_freq     (freq1_r),
      .i_x_re     (sec_re[0]),
      .i_x_im     (sec_im[0]),
      .o_re       (sec_re[1]),
      .o_im       (sec_im[1]),
      .o_apply    (sec_apply[1]),
      .o_w        (sec_w[1]),
      .o_detect   (sec_detect[1]),
      .o_power_in (sec_power_in[1]),
      .o_power_out(sec_power_out[1]),
      .o_irq      (sec_irq[1])
  );

  // Gain, nine cycles after entry
  always_ff @(posedge i_clk) begin
    if (valid_r[9]) begin
      gain_re_r <= QW'(sec_re[1]) * QW'($signed({1'b0, tag_c_r.gain}));
      gain_im_r <= QW'(sec_im[1]) * QW'($signed({1'b0, tag_c_r.gain}));
      notched_r <= tag_c_r.apply0 || sec_apply[1];
    end
  end

  // Requantization and the saturation count
  assign {clamped_i, code_i} = requantize(gain_re_r);
  assign {clamped_q, code_q} = requantize(gain_im_r);

  // The output holds its last sample and index, zero after reset, as the
  // format stage did
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_sample_r <= '0;
      out_index_r  <= '0;
      out_gap_r    <= 1'b0;
      out_flag_r   <= 1'b0;
    end else if (valid_r[10]) begin
      if (tag_c_r.flag) begin
        out_sample_r <= '0;
      end else if (notched_r) begin
        out_sample_r <= '{q: code_q, i: code_i};
      end else begin
        out_sample_r <= tag_c_r.sample;
      end
      out_index_r <= tag_c_r.index;
      out_gap_r   <= tag_c_r.gap;
      out_flag_r  <= tag_c_r.flag;
    end
  end

  // Interrupt. Section 1 judges a sample four cycles after section 0, so we
  // hold a rise of section 0 for four cycles and send one pulse for the
  // sample whether one or both sections rose. Samples are four cycles apart
  // or more, so the rise of the next sample never meets the one held.
  logic [4:1] rise0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rise0_r <= '0;
      irq_r <= 1'b0;
    end else begin
      rise0_r <= {rise0_r[3:1], sec_irq[0]};
      irq_r <= rise0_r[4] || sec_irq[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_notched_r <= 1'b0;
      out_bypass_r <= 1'b0;
      saturated_r <= '0;
    end else begin
      if (valid_r[10]) begin
        out_notched_r <= notched_r;
        out_bypass_r  <= tag_c_r.bypass;
        if (notched_r && !tag_c_r.flag && (clamped_i || clamped_q) && saturated_r != '1) begin
          saturated_r <= saturated_r + 1'b1;
        end
      end
    end
  end

  assign o_valid = valid_r[LATENCY];
  assign o_sample = out_sample_r;
  assign o_index = out_index_r;
  assign o_gap = out_gap_r;
  assign o_flag = out_flag_r;
  assign o_notched = out_notched_r;
  assign o_irq = irq_r;

`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  // One sample per four-cycle slot
  assert property (@(posedge i_clk) disable iff (!reset_done) i_valid |-> (valid_r[3:1] == '0));

  // Samples arrive in index order
  sidx_t last_index_r;
  logic  seen_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
    end else if (i_valid) begin
      seen_r <= 1'b1;
      last_index_r <= i_index;
    end
  end
  assert property (@(posedge i_clk) disable iff (!reset_done) i_valid && seen_r |-> i_index > last_index_r);

  // The blanker passes the calibration interval unflagged
  assert property (@(posedge i_clk) disable iff (!reset_done) i_valid && i_bypass |-> !i_flag);

  // A commit takes effect once, and never while a write is judged busy
  assert property (@(posedge i_clk) disable iff (!reset_done) commit_now |-> !commit_take);
  assert property (@(posedge i_clk) disable iff (!past_valid) commit_take |=> pending_r);

  // Only a notched sample is requantized, and a flagged one leaves as 0
  assert property (@(posedge i_clk) disable iff (!past_valid)
    o_valid && !o_notched && !o_flag |-> o_sample == $past(tag_c_r.sample));
  assert property (@(posedge i_clk) disable iff (!reset_done) o_valid && o_flag |-> o_sample == '0);
  assert property (@(posedge i_clk) disable iff (!past_valid)
    o_valid && o_flag |-> saturated_r == $past(saturated_r));
`endif

endmodule
