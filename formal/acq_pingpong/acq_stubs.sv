// Stand-ins for the front's datapath blocks. Their free outputs are inputs of
// acq_pingpong_fv, which assumes the contracts of the real blocks on them.

module jsh_acq_regs
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    input sidx_t [NUM_BANDS-1:0] i_sample_index,

    input cap_state_e                   i_cap_state,
    input logic                         i_cap_draining,
    input logic                         i_cap_waiting,
    input cap_cause_e                   i_cap_cause,
    input logic        [REG_DATA_W-1:0] i_cap_count,
    input srch_state_e                  i_srch_state,
    input srch_cause_e                  i_srch_cause,
    input logic                         i_srch_draining,

    output logic            o_cap_start,
    output cap_cmd_t        o_cap_cmd,
    output logic            o_cap_abort,
    output logic            o_srch_start,
    output acq_search_cfg_t o_srch_cfg,
    output acq_front_cfg_t  o_front_cfg
);

  logic go;
  logic [ACQ_MS_W-1:0] ms;
  logic [NUM_SLOTS-1:0] slot_mask;

  assign go = acq_pingpong_fv.search_go;
  assign ms = acq_pingpong_fv.search_ms;
  assign slot_mask = acq_pingpong_fv.search_mask;

  // A search is taken only while none runs, and its settings are copied the cycle before it starts
  logic go_r;
  logic start_r;
  acq_front_cfg_t front_cfg_r;
  acq_search_cfg_t srch_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_r <= 1'b0;
      start_r <= 1'b0;
      front_cfg_r <= '0;
      srch_cfg_r <= '0;
    end else begin
      go_r <= go && !go_r && !start_r && (i_srch_state != SRCH_RUNNING) && (ms != '0) &&
          (int'(ms) <= ACQ_MAX_MS);
      start_r <= go_r;
      if (go && !go_r && !start_r && (i_srch_state != SRCH_RUNNING)) begin
        front_cfg_r.ms <= ms;
        srch_cfg_r.slot_mask <= slot_mask;
      end
    end
  end

  assign o_reg_rsp = '0;
  assign o_cap_start = 1'b0;
  assign o_cap_cmd = '0;
  assign o_cap_abort = 1'b0;
  assign o_srch_start = start_r;
  assign o_srch_cfg = srch_cfg_r;
  assign o_front_cfg = front_cfg_r;

endmodule

module jsh_acq_capture
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_start,
    input cap_cmd_t i_cmd,
    input logic     i_abort,

    input logic    [NUM_BANDS-1:0]            i_tap_valid,
    input sample_t [NUM_BANDS-1:0]            i_tap_sample,
    input sidx_t   [NUM_BANDS-1:0]            i_tap_index,
    input logic    [NUM_BANDS-1:0]            i_tap_flag,
    input logic    [NUM_BANDS-1:0][GEN_W-1:0] i_timebase_gen,

    output logic                      o_aw_valid,
    output axi_req_t                  o_aw,
    input  logic                      i_aw_ready,
    output logic                      o_w_valid,
    output logic     [AXI_DATA_W-1:0] o_w_data,
    output logic                      o_w_last,
    input  logic                      i_w_ready,
    input  logic                      i_b_valid,
    input  logic     [           1:0] i_b_resp,

    output cap_state_e                  o_state,
    output logic                        o_draining,
    output logic                        o_waiting,
    output cap_cause_e                  o_cause,
    output logic       [REG_DATA_W-1:0] o_count,
    output logic                        o_irq_done,
    output logic                        o_irq_error
);

  assign o_aw_valid = 1'b0;
  assign o_aw = '0;
  assign o_w_valid = 1'b0;
  assign o_w_data = '0;
  assign o_w_last = 1'b0;
  assign o_state = cap_state_e'('0);
  assign o_draining = 1'b0;
  assign o_waiting = 1'b0;
  assign o_cause = cap_cause_e'('0);
  assign o_count = '0;
  assign o_irq_done = 1'b0;
  assign o_irq_error = 1'b0;

endmodule

module jsh_acq_readback
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_start,
    input logic                  i_run,
    input logic [AXI_ADDR_W-1:0] i_addr,
    input logic [ CAP_LEN_W-1:0] i_len,

    output logic                      o_ar_valid,
    output axi_req_t                  o_ar,
    input  logic                      i_ar_ready,
    input  logic                      i_r_valid,
    input  logic     [AXI_DATA_W-1:0] i_r_data,
    input  logic                      i_r_last,
    input  logic     [           1:0] i_r_resp,
    output logic                      o_r_ready,

    output logic                    o_valid,
    output logic                    o_first,
    output sample_t [ACQ_LANES-1:0] o_samples,
    output logic    [ACQ_LANES-1:0] o_mask,
    output logic                    o_idle,
    output logic                    o_read_error
);

  assign o_ar_valid = 1'b0;
  assign o_ar = '0;
  assign o_r_ready = 1'b0;
  assign o_valid = 1'b0;
  assign o_first = 1'b0;
  assign o_samples = '0;
  assign o_mask = '0;
  assign o_idle = acq_pingpong_fv.readback_idle;
  assign o_read_error = acq_pingpong_fv.read_error;

endmodule

module jsh_acq_mixer
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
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

  assign o_valid = 1'b0;
  assign o_first = 1'b0;
  assign o_mixed = '0;
  assign o_busy  = acq_pingpong_fv.mixer_busy;

endmodule

module jsh_acq_resampler
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [   FREQ_W-1:0] i_rate,
    input logic [  SHIFT_W-1:0] i_shift,
    input logic [BB_ADDR_W-1:0] i_count,

    input logic                        i_valid,
    input logic                        i_first,
    input mix_sample_t [ACQ_LANES-1:0] i_mixed,

    output logic                       o_valid,
    output logic       [BB_ADDR_W-1:0] o_index,
    output bb_sample_t                 o_sample,
    output logic                       o_clipped,
    output logic                       o_done,
    output logic                       o_busy
);

  assign o_valid  = acq_pingpong_fv.write_valid;
  assign o_index  = acq_pingpong_fv.write_index;
  assign o_sample = '0;
  assign o_clipped = 1'b0;
  assign o_done   = acq_pingpong_fv.fill_done;
  assign o_busy   = acq_pingpong_fv.resampler_busy;

endmodule

module jsh_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64,
    parameter int FLOP_MAX_BITS = 4096,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  assign o_rdata = '0;

endmodule
