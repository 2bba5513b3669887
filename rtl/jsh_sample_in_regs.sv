// Input window of one band: decode, own registers, blanker staging and the response
//
// We answer one cycle after taking a request and take a new one only when no
// response is showing. The notch slice of the window is decoded by the
// cascade, and its commit is held back here when the blanker would be
// enabled at 1 bit, which the refusal then reports.
module jsh_sample_in_regs
  import jsh_pkg::*;
#(
    parameter int BAND = 0,
    parameter int AGC_W = 32,
    parameter int TOTAL_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Read-only state
    input sidx_t                          i_index,
    input logic  [  GEN_W-1:0]            i_gen,
    input logic                           i_adc_in_reset,
    input logic                           i_overrun,
    input logic  [TOTAL_W-1:0]            i_dropped,
    input logic  [        3:0][AGC_W-1:0] i_agc_counts_i,
    input logic  [        3:0][AGC_W-1:0] i_agc_counts_q,

    // Settings
    output logic [      1:0] o_width_m1,
    output logic [      1:0] o_enc,
    output logic [AGC_W-1:0] o_agc_window,
    output logic             o_clear_overrun,

    // CW notch slice
    output logic                         o_notch_take,
    input  logic                         i_notch_mapped,
    input  logic        [REG_DATA_W-1:0] i_notch_rdata,
    input  cmd_result_e                  i_notch_refusal,

    // Pulse blanker
    output blank_cfg_t                    o_blank_staged,
    input  logic                          i_blank_enabled,
    input  logic                          i_blank_pending_enable,
    input  logic       [BLANK_MEAN_W-1:0] i_blank_level,
    input  logic       [            31:0] i_blank_count,
    input  logic       [            31:0] i_blank_pulses,
    input  logic       [             3:0] i_blank_status
);

  localparam logic [7:0] NOTCH_FIRST = REG_NOTCH_GAIN[7:0];
  localparam logic [7:0] NOTCH_END = REG_NOTCH_POUT0[7:0] + NOTCH_SECTION_STRIDE[7:0] + 8'd4;
  localparam logic [AGC_W-1:0] AGC_WINDOW_RESET = 32'd65536;
  localparam logic [AGC_W-1:0] AGC_WINDOW_MIN = 32'd256;
  localparam logic [1:0] WIDTH_M1_RESET = 2'd1;
  localparam logic [1:0] WIDTH_M1_ONE_BIT = 2'd0;
  localparam logic [REG_ADDR_W-1:0] WINDOW_BASE = REG_ADDR_W'(int'(WIN_INPUT) + BAND * int'(INPUT_BAND_STRIDE));

  function automatic blank_ctrl_t clamp_blank_ctrl(input logic [REG_DATA_W-1:0] value);
    blank_ctrl_t ctrl;
    ctrl = blank_ctrl_t'(value);
    ctrl.reserved_23_21 = '0;
    ctrl.reserved_15_13 = '0;
    ctrl.reserved_7 = 1'b0;
    ctrl.reserved_3_1 = '0;
    if (ctrl.window_log2 < 3'(BLANK_L_MIN)) ctrl.window_log2 = 3'(BLANK_L_MIN);
    if (ctrl.window_log2 > 3'(BLANK_L_MAX)) ctrl.window_log2 = 3'(BLANK_L_MAX);
    if (ctrl.mean_shift < 5'(BLANK_A_MIN)) ctrl.mean_shift = 5'(BLANK_A_MIN);
    if (ctrl.mean_shift > 5'(BLANK_A_MAX)) ctrl.mean_shift = 5'(BLANK_A_MAX);
    return ctrl;
  endfunction

  logic                         reg_accept;
  logic                         reg_write;
  logic        [           7:0] reg_offset;
  logic                         reg_in_window;
  logic        [REG_DATA_W-1:0] reg_wdata;
  logic                         notch_window;
  logic                         one_bit_commit;
  logic                         one_bit_ctrl;
  cmd_result_e                  refusal;
  logic                         refused;
  logic        [REG_DATA_W-1:0] read_data;
  logic                         read_error;

  logic        [           1:0] width_m1_r;
  logic        [           1:0] enc_r;
  logic        [     AGC_W-1:0] agc_window_r;
  logic        [          15:0] index_hi_r;
  blank_cfg_t                   staged_r;

  logic                         rsp_valid_r;
  logic        [REG_DATA_W-1:0] rsp_rdata_r;
  logic                         rsp_error_r;
  logic                         rsp_refused_r;

  // Decode
  assign reg_accept = i_reg_req.valid && !rsp_valid_r && i_live;
  assign reg_write = reg_accept && i_reg_req.write;
  assign reg_offset = i_reg_req.addr[7:0];
  assign reg_in_window = (i_reg_req.addr[REG_ADDR_W-1:8] == WINDOW_BASE[REG_ADDR_W-1:8]);
  assign reg_wdata = i_reg_req.wdata;
  assign notch_window = (reg_offset >= NOTCH_FIRST) && (reg_offset < NOTCH_END);
  assign o_clear_overrun = reg_write && reg_in_window && (reg_offset == REG_IN_STATUS[7:0]) &&
                           reg_wdata[0];

  // The detector means nothing at 1 bit, so neither write may bring the
  // blanker and a 1-bit input together. The notch judges BUSY and
  // COMMIT_LATE first.
  assign one_bit_commit = (reg_offset == REG_NOTCH_COMMIT[7:0]) && staged_r.ctrl.enable &&
                          (width_m1_r == WIDTH_M1_ONE_BIT);
  assign one_bit_ctrl = (reg_offset == REG_IN_CTRL[7:0]) && (reg_wdata[1:0] == WIDTH_M1_ONE_BIT) &&
                        (staged_r.ctrl.enable || i_blank_pending_enable || i_blank_enabled);

  always_comb begin
    refusal = CMD_OK;
    if (notch_window && i_notch_mapped && (i_notch_refusal != CMD_OK)) begin
      refusal = i_notch_refusal;
    end else if (one_bit_commit || one_bit_ctrl) begin
      refusal = CMD_CONFIG_REJECTED;
    end
  end

  assign refused = reg_write && reg_in_window && (refusal != CMD_OK);
  assign o_notch_take = reg_accept && reg_in_window && notch_window && !one_bit_commit;

  // Read data
  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    unique casez (reg_offset)
      REG_IN_CTRL[7:0]: read_data = REG_DATA_W'({enc_r, width_m1_r});
      REG_IN_INDEX_LO[7:0]: read_data = i_index[31:0];
      REG_IN_INDEX_HI[7:0]: read_data = REG_DATA_W'(index_hi_r);
      REG_IN_STATUS[7:0]: read_data = REG_DATA_W'({i_gen, 6'b0, i_adc_in_reset, i_overrun});
      REG_IN_DROPPED[7:0]: read_data = i_dropped;
      REG_IN_AGC_WINDOW[7:0]: read_data = agc_window_r;
      8'b0010_??00: read_data = i_agc_counts_i[reg_offset[3:2]];
      8'b0011_??00: read_data = i_agc_counts_q[reg_offset[3:2]];
      REG_BLANK_CTRL[7:0]: read_data = staged_r.ctrl;
      REG_BLANK_POST[7:0]: read_data = REG_DATA_W'(staged_r.post_blank);
      REG_BLANK_MAXLEN[7:0]: read_data = REG_DATA_W'(staged_r.max_length);
      REG_BLANK_MEAN[7:0]: read_data = staged_r.mean;
      REG_BLANK_LEVEL[7:0]: read_data = i_blank_level;
      REG_BLANK_COUNT[7:0]: read_data = i_blank_count;
      REG_BLANK_PULSES[7:0]: read_data = i_blank_pulses;
      REG_BLANK_STATUS[7:0]: read_data = REG_DATA_W'(i_blank_status);
      default: begin
        read_data  = i_notch_rdata;
        read_error = !(notch_window && i_notch_mapped);
      end
    endcase
    if (!reg_in_window) begin
      read_data  = '0;
      read_error = 1'b1;
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      width_m1_r <= WIDTH_M1_RESET;
      enc_r <= ENC_SIGN_MAG;
      agc_window_r <= AGC_WINDOW_RESET;
      index_hi_r <= '0;
      staged_r <= '{
          ctrl: BLANK_CTRL_RESET,
          post_blank: BLANK_POST_RESET,
          max_length: BLANK_MAXLEN_RESET,
          mean: BLANK_MEAN_RESET
      };
    end else if (reg_accept && reg_in_window) begin
      if (reg_write && !refused) begin
        unique case (reg_offset)
          REG_IN_CTRL[7:0]: begin
            width_m1_r <= reg_wdata[1:0];
            enc_r <= reg_wdata[3:2];
          end
          REG_IN_AGC_WINDOW[7:0]: begin
            agc_window_r <= (reg_wdata < AGC_WINDOW_MIN) ? AGC_WINDOW_MIN : reg_wdata;
          end
          REG_BLANK_CTRL[7:0]: staged_r.ctrl <= clamp_blank_ctrl(reg_wdata);
          REG_BLANK_POST[7:0]: staged_r.post_blank <= reg_wdata[BLANK_POST_W-1:0];
          REG_BLANK_MAXLEN[7:0]: begin
            staged_r.max_length <= (reg_wdata[BLANK_MAXLEN_W-1:0] == '0) ? BLANK_MAXLEN_W'(1) :
                                                                           reg_wdata[BLANK_MAXLEN_W-1:0];
          end
          REG_BLANK_MEAN[7:0]: staged_r.mean <= reg_wdata;
          default: ;
        endcase
      end else if (!i_reg_req.write && reg_offset == REG_IN_INDEX_LO[7:0]) begin
        index_hi_r <= i_index[SAMPLE_IDX_W-1:32];
      end
    end
  end

  assign o_width_m1 = width_m1_r;
  assign o_enc = enc_r;
  assign o_agc_window = agc_window_r;
  assign o_blank_staged = staged_r;

  // Response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r   <= 1'b0;
      rsp_rdata_r   <= '0;
      rsp_error_r   <= 1'b0;
      rsp_refused_r <= 1'b0;
    end else begin
      rsp_valid_r   <= reg_accept;
      rsp_error_r   <= reg_accept && read_error;
      rsp_refused_r <= refused;
      if (reg_accept && !i_reg_req.write && !read_error) begin
        rsp_rdata_r <= read_data;
      end else if (refused) begin
        rsp_rdata_r <= REG_DATA_W'(refusal);
      end else begin
        rsp_rdata_r <= '0;
      end
    end
  end

  assign o_reg_rsp = '{
          valid: rsp_valid_r,
          rdata: rsp_rdata_r,
          error: rsp_error_r,
          refused: rsp_refused_r
      };

`ifndef SYNTHESIS
  logic reset_done;
  logic past_valid;

  jsh_reset_seen u_reset_seen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_reset_done(reset_done),
      .o_past_valid(past_valid)
  );

  // One response per accepted request, never in reset or the cycle after
  assert property (@(posedge i_clk) disable iff (!past_valid) rsp_valid_r |-> $past(reg_accept));
  assert property (@(posedge i_clk) !i_live |-> !reg_accept);

  // Valid drops for a cycle after each response, or a held request looks new
  assert property (@(posedge i_clk) disable iff (!past_valid) rsp_valid_r && i_reg_req.valid |=> !i_reg_req.valid);

  // The blanker is never enabled at 1 bit, staged or in force
  assert property (@(posedge i_clk) disable iff (!reset_done)
    (width_m1_r == WIDTH_M1_ONE_BIT) |-> !i_blank_enabled && !i_blank_pending_enable);

  // The staged fields hold their ranges
  assert property (@(posedge i_clk) disable iff (!reset_done)
    (int'(staged_r.ctrl.window_log2) >= BLANK_L_MIN) && (int'(staged_r.ctrl.window_log2) <= BLANK_L_MAX) &&
    (int'(staged_r.ctrl.mean_shift) >= BLANK_A_MIN) && (int'(staged_r.ctrl.mean_shift) <= BLANK_A_MAX) &&
    (staged_r.max_length != '0));
`endif

endmodule
