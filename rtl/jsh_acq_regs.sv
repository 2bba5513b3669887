// Acquisition window: registers, command checks and status
//
// The registers only hold values. A write of ACQ_CMD is judged in the cycle we
// take it, from the registers and the status of the capture and the search,
// and an accepted command leaves as a one-cycle pulse with the values latched.
// A refused command answers with its result code and changes nothing. The
// rate check multiplies ACQ_RATE by the snapshot's kHz over four cycles, so a
// command waits until that product has caught up with the last write.
module jsh_acq_regs
  import jsh_pkg::*;
  import jsh_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    input sidx_t [NUM_BANDS-1:0] i_sample_index,

    // Status of the capture and the search
    input cap_state_e                   i_cap_state,
    input logic                         i_cap_draining,
    input logic                         i_cap_waiting,
    input cap_cause_e                   i_cap_cause,
    input logic        [REG_DATA_W-1:0] i_cap_count,
    input srch_state_e                  i_srch_state,
    input srch_cause_e                  i_srch_cause,
    input logic                         i_srch_draining,

    // Commands
    output logic            o_cap_start,
    output cap_cmd_t        o_cap_cmd,
    output logic            o_cap_abort,
    output logic            o_srch_start,
    output acq_search_cfg_t o_srch_cfg,
    output acq_front_cfg_t  o_front_cfg
);

  localparam logic [1:0] OP_CAPTURE = 2'd1;
  localparam logic [1:0] OP_SEARCH = 2'd2;
  localparam logic [1:0] OP_ABORT = 2'd3;
  localparam logic [ACQ_MS_W-1:0] CAP_MS_RESET = 5'd1;
  localparam logic [CAP_KHZ_W-1:0] CAP_KHZ_RESET = 16'd20000;
  localparam logic [CAP_KHZ_W-1:0] CAP_KHZ_MIN = 16'd8000;
  localparam logic [CAP_KHZ_W-1:0] CAP_KHZ_MAX = 16'd40000;
  localparam logic [ROW_W-1:0] HALF_ROWS_RESET = 8'd10;
  localparam logic [ROW_W-1:0] HALF_ROWS_MIN = 8'd10;
  localparam logic [ROW_W-1:0] HALF_ROWS_MAX = 8'd80;
  localparam logic [FREQ_W-1:0] RATE_RESET = 32'h0D1B_7176;
  localparam logic [FREQ_W-1:0] RATE_MIN = 32'h0100_0000;
  localparam logic [FREQ_W-1:0] RATE_MAX = 32'h4000_0000;
  localparam logic [SHIFT_W-1:0] SHIFT_RESET = 5'd14;
  localparam int ALIGN_BITS = 7;
  localparam int RECORD_ALIGN_BITS = 6;
  localparam int WINDOW_BITS = 10;
  localparam int RATE_PRODUCT_W = FREQ_W + CAP_KHZ_W;
  localparam int RATE_HALF_W = FREQ_W / 2;
  localparam int KHZ_BYTE_W = CAP_KHZ_W / 2;
  localparam logic [RATE_PRODUCT_W-1:0] RATE_TARGET = RATE_PRODUCT_W'(1) << 42;
  localparam logic [RATE_PRODUCT_W-1:0] RATE_TOLERANCE = RATE_PRODUCT_W'(1) << 29;
  localparam int SETTLE_CYCLES = 4;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  // Ports open one cycle after reset
  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // Register contents
  logic  [     BAND_W-1:0] cap_band_r;
  logic  [   ACQ_MS_W-1:0] cap_ms_r;
  logic  [  CAP_KHZ_W-1:0] cap_khz_r;
  sidx_t                   cap_sample_r;
  logic  [ AXI_ADDR_W-1:0] cap_addr_r;
  logic  [  NUM_SLOTS-1:0] slot_mask_r;
  logic  [      ROW_W-1:0] doppler_centre_r;
  logic  [      ROW_W-1:0] half_rows_r;
  logic  [   ACQ_MS_W-1:0] nc_r;
  logic  [    ALPHA_W-1:0] cfar_r;
  logic  [ AXI_ADDR_W-1:0] result_r;
  logic  [     FREQ_W-1:0] rate_r;
  logic  [    SHIFT_W-1:0] shift_r;
  logic  [  CAP_LEN_W-1:0] cap_len_r;

  // Snapshot of the last accepted capture
  logic  [     BAND_W-1:0] snap_band_r;
  logic  [   ACQ_MS_W-1:0] snap_ms_r;
  logic  [  CAP_LEN_W-1:0] snap_len_r;
  // One copy of the snapshot rate per multiplier of the rate check, since one
  // register feeding both was its worst path
  (* keep *) logic [CAP_KHZ_W-1:0] snap_khz_r[2];
  logic  [ AXI_ADDR_W-1:0] snap_addr_r;

  // Request decode
  logic                    accept;
  logic                    write;
  logic  [WINDOW_BITS-1:0] offset;
  logic  [ REG_DATA_W-1:0] wdata;
  logic                    rsp_valid_r;
  logic  [ REG_DATA_W-1:0] rsp_rdata_r;
  logic                    rsp_error_r;
  logic                    rsp_refused_r;
  logic  [ REG_DATA_W-1:0] read_data;
  logic                    read_error;

  logic                    cmd_request;
  logic                    settled;
  logic                    rate_mismatch_r;

  assign offset = i_reg_req.addr[WINDOW_BITS-1:0];
  assign cmd_request = i_reg_req.write && (offset == REG_ACQ_CMD[WINDOW_BITS-1:0]);
  assign accept = i_reg_req.valid && !rsp_valid_r && live_r && (settled || !cmd_request);
  assign write = accept && i_reg_req.write;
  assign wdata = i_reg_req.wdata;

  // Length in samples, registered ahead of any command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_len_r <= '0;
    end else begin
      cap_len_r <= CAP_LEN_W'(cap_ms_r * cap_khz_r);
    end
  end

  // Command checks
  logic              cmd_write;
  logic        [1:0] op;
  logic              cap_bad;
  logic              cap_late;
  logic              cap_busy;
  logic              srch_bad;
  logic              srch_busy;
  logic              abort_idle;
  cmd_result_e       result;
  sidx_t             band_index;

  assign cmd_write = write && cmd_request;
  assign op = wdata[1:0];

  always_comb begin
    band_index = i_sample_index[0];
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (cap_band_r == BAND_W'(band)) begin
        band_index = i_sample_index[band];
      end
    end
  end

  assign cap_bad = (cap_ms_r == '0) || (int'(cap_ms_r) > ACQ_MAX_MS) || (cap_khz_r < CAP_KHZ_MIN) ||
      (cap_khz_r > CAP_KHZ_MAX) || (int'(cap_band_r) >= NUM_BANDS);
  assign cap_late = (cap_sample_r < band_index);
  assign cap_busy = (i_cap_state == CAP_RUNNING) || i_cap_draining || (i_srch_state == SRCH_RUNNING);
  assign srch_bad = (i_cap_state != CAP_COMPLETE) || (slot_mask_r == '0) || (half_rows_r < HALF_ROWS_MIN) ||
      (half_rows_r > HALF_ROWS_MAX) || (nc_r == '0) || (nc_r > snap_ms_r) || (rate_r < RATE_MIN) ||
      (rate_r > RATE_MAX);
  assign srch_busy = (i_srch_state == SRCH_RUNNING);
  assign abort_idle = (i_cap_state != CAP_RUNNING);

  always_comb begin
    result = CMD_OK;
    unique case (op)
      OP_CAPTURE: begin
        if (cap_bad) begin
          result = CMD_BAD_ARG;
        end else if (cap_late) begin
          result = CMD_START_LATE;
        end else if (cap_busy) begin
          result = CMD_BUSY;
        end
      end
      OP_SEARCH: begin
        if (srch_bad) begin
          result = CMD_BAD_ARG;
        end else if (rate_mismatch_r) begin
          result = CMD_RATE_MISMATCH;
        end else if (srch_busy) begin
          result = CMD_BUSY;
        end
      end
      OP_ABORT: begin
        if (abort_idle) begin
          result = CMD_NOT_ACTIVE;
        end
      end
      default: result = CMD_OK;
    endcase
  end

  // Command pulses and latched values. Only the pulses depend on the checks in
  // the cycle a command is taken. The values are copied one cycle later, when
  // no register can have changed yet, to keep the wide enables off the path
  // of the sample-index comparison. A search starts one cycle after its
  // values are copied.
  logic            cap_go_r;
  logic            cap_abort_r;
  logic            srch_go_r;
  logic            srch_start_r;
  acq_search_cfg_t srch_cfg_r;
  acq_front_cfg_t  front_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_go_r <= 1'b0;
      cap_abort_r <= 1'b0;
      srch_go_r <= 1'b0;
      srch_start_r <= 1'b0;
    end else begin
      cap_go_r <= cmd_write && (op == OP_CAPTURE) && (result == CMD_OK);
      cap_abort_r <= cmd_write && (op == OP_ABORT) && (result == CMD_OK);
      srch_go_r <= cmd_write && (op == OP_SEARCH) && (result == CMD_OK);
      srch_start_r <= srch_go_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srch_cfg_r  <= '0;
      front_cfg_r <= '0;
      snap_band_r <= '0;
      snap_ms_r   <= '0;
      snap_len_r  <= '0;
      snap_khz_r  <= '{default: '0};
      snap_addr_r <= '0;
    end else begin
      if (cap_go_r) begin
        snap_band_r <= cap_band_r;
        snap_ms_r   <= cap_ms_r;
        snap_len_r  <= cap_len_r;
        snap_khz_r  <= '{default: cap_khz_r};
        snap_addr_r <= cap_addr_r;
      end
      if (srch_go_r) begin
        srch_cfg_r <= '{
            slot_mask: slot_mask_r,
            doppler_centre: doppler_centre_r,
            half_rows: half_rows_r,
            nc_blocks: nc_r,
            cfar_alpha: cfar_r,
            result_base: result_r
        };
        front_cfg_r <= '{
            band: snap_band_r,
            ms: snap_ms_r,
            len: snap_len_r,
            addr: snap_addr_r,
            rate: rate_r,
            shift: shift_r
        };
      end
    end
  end

  // Rate check: R x kHz against 2^42 (1,024 kHz x 2^32), as four 16 x 8
  // products, two sums of 16 x 16 and their total. The settle count covers the
  // four stages, so the result of a command does not move.
  logic [SETTLE_W-1:0] settle_r;
  logic [RATE_HALF_W+KHZ_BYTE_W-1:0] rate_part_r[4];
  logic [RATE_HALF_W+CAP_KHZ_W-1:0] rate_low_r;
  logic [RATE_HALF_W+CAP_KHZ_W-1:0] rate_high_r;
  logic [RATE_PRODUCT_W-1:0] rate_product_r;

  assign settled = (settle_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= SETTLE_W'(SETTLE_CYCLES);
    end else if ((write && (offset == REG_ACQ_RATE[WINDOW_BITS-1:0])) || cap_go_r) begin
      settle_r <= SETTLE_W'(SETTLE_CYCLES);
    end else if (!settled) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    rate_part_r[0] <= rate_r[RATE_HALF_W-1:0] * snap_khz_r[0][KHZ_BYTE_W-1:0];
    rate_part_r[1] <= rate_r[RATE_HALF_W-1:0] * snap_khz_r[0][CAP_KHZ_W-1:KHZ_BYTE_W];
    rate_part_r[2] <= rate_r[FREQ_W-1:RATE_HALF_W] * snap_khz_r[1][KHZ_BYTE_W-1:0];
    rate_part_r[3] <= rate_r[FREQ_W-1:RATE_HALF_W] * snap_khz_r[1][CAP_KHZ_W-1:KHZ_BYTE_W];
    rate_low_r <= (RATE_HALF_W + CAP_KHZ_W)'(rate_part_r[0]) + {rate_part_r[1], KHZ_BYTE_W'(0)};
    rate_high_r <= (RATE_HALF_W + CAP_KHZ_W)'(rate_part_r[2]) + {rate_part_r[3], KHZ_BYTE_W'(0)};
    rate_product_r <= RATE_PRODUCT_W'(rate_low_r) + {rate_high_r, RATE_HALF_W'(0)};
    rate_mismatch_r <= (rate_product_r < RATE_TARGET - RATE_TOLERANCE) ||
        (rate_product_r > RATE_TARGET + RATE_TOLERANCE);
  end

  assign o_cap_start = cap_go_r;
  assign o_cap_cmd = '{band: cap_band_r, len: cap_len_r, start: cap_sample_r, addr: cap_addr_r};
  assign o_cap_abort = cap_abort_r;
  assign o_srch_start = srch_start_r;
  assign o_srch_cfg = srch_cfg_r;
  assign o_front_cfg = front_cfg_r;

  // Register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_band_r <= '0;
      cap_ms_r <= CAP_MS_RESET;
      cap_khz_r <= CAP_KHZ_RESET;
      cap_sample_r <= '0;
      cap_addr_r <= '0;
      slot_mask_r <= '0;
      doppler_centre_r <= '0;
      half_rows_r <= HALF_ROWS_RESET;
      nc_r <= ACQ_MS_W'(1);
      cfar_r <= '0;
      result_r <= '0;
      rate_r <= RATE_RESET;
      shift_r <= SHIFT_RESET;
    end else if (write) begin
      unique case (offset)
        REG_ACQ_CAP_CFG[WINDOW_BITS-1:0]: begin
          cap_band_r <= wdata[0+:BAND_W];
          cap_ms_r   <= wdata[8+:ACQ_MS_W];
        end
        REG_ACQ_CAP_KHZ[WINDOW_BITS-1:0]: cap_khz_r <= wdata[CAP_KHZ_W-1:0];
        REG_ACQ_CAP_START_LO[WINDOW_BITS-1:0]: cap_sample_r[31:0] <= wdata;
        REG_ACQ_CAP_START_HI[WINDOW_BITS-1:0]:
        cap_sample_r[SAMPLE_IDX_W-1:32] <= wdata[SAMPLE_IDX_W-33:0];
        REG_ACQ_CAP_ADDR_LO[WINDOW_BITS-1:0]:
        cap_addr_r[31:0] <= {wdata[31:ALIGN_BITS], ALIGN_BITS'(0)};
        REG_ACQ_CAP_ADDR_HI[WINDOW_BITS-1:0]: cap_addr_r[AXI_ADDR_W-1:32] <= wdata[AXI_ADDR_W-33:0];
        REG_ACQ_SLOT_MASK[WINDOW_BITS-1:0]: slot_mask_r <= wdata[NUM_SLOTS-1:0];
        REG_ACQ_DOPPLER[WINDOW_BITS-1:0]: begin
          doppler_centre_r <= wdata[ROW_W-1:0];
          half_rows_r <= wdata[ROW_W+:ROW_W];
        end
        REG_ACQ_NC[WINDOW_BITS-1:0]: nc_r <= wdata[ACQ_MS_W-1:0];
        REG_ACQ_CFAR[WINDOW_BITS-1:0]: cfar_r <= wdata[ALPHA_W-1:0];
        REG_ACQ_RESULT_LO[WINDOW_BITS-1:0]:
        result_r[31:0] <= {wdata[31:RECORD_ALIGN_BITS], RECORD_ALIGN_BITS'(0)};
        REG_ACQ_RESULT_HI[WINDOW_BITS-1:0]: result_r[AXI_ADDR_W-1:32] <= wdata[AXI_ADDR_W-33:0];
        REG_ACQ_RATE[WINDOW_BITS-1:0]: rate_r <= wdata;
        REG_ACQ_SHIFT[WINDOW_BITS-1:0]: shift_r <= wdata[SHIFT_W-1:0];
        default: ;
      endcase
    end
  end

  // Reads
  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    unique case (offset)
      REG_ACQ_CMD[WINDOW_BITS-1:0]: read_data = '0;
      REG_ACQ_STATUS[WINDOW_BITS-1:0]:
      read_data = REG_DATA_W'({
        i_srch_draining,
        i_srch_cause,
        2'b00,
        i_srch_state,
        1'b0,
        i_cap_cause,
        i_cap_waiting,
        i_cap_draining,
        i_cap_state
      });
      REG_ACQ_CAP_CFG[WINDOW_BITS-1:0]: read_data = REG_DATA_W'({cap_ms_r, 7'b0, cap_band_r});
      REG_ACQ_CAP_KHZ[WINDOW_BITS-1:0]: read_data = REG_DATA_W'(cap_khz_r);
      REG_ACQ_CAP_START_LO[WINDOW_BITS-1:0]: read_data = cap_sample_r[31:0];
      REG_ACQ_CAP_START_HI[WINDOW_BITS-1:0]:
      read_data = REG_DATA_W'(cap_sample_r[SAMPLE_IDX_W-1:32]);
      REG_ACQ_CAP_ADDR_LO[WINDOW_BITS-1:0]: read_data = cap_addr_r[31:0];
      REG_ACQ_CAP_ADDR_HI[WINDOW_BITS-1:0]: read_data = REG_DATA_W'(cap_addr_r[AXI_ADDR_W-1:32]);
      REG_ACQ_CAP_COUNT[WINDOW_BITS-1:0]: read_data = i_cap_count;
      REG_ACQ_SLOT_MASK[WINDOW_BITS-1:0]: read_data = REG_DATA_W'(slot_mask_r);
      REG_ACQ_DOPPLER[WINDOW_BITS-1:0]: read_data = REG_DATA_W'({half_rows_r, doppler_centre_r});
      REG_ACQ_NC[WINDOW_BITS-1:0]: read_data = REG_DATA_W'(nc_r);
      REG_ACQ_CFAR[WINDOW_BITS-1:0]: read_data = REG_DATA_W'(cfar_r);
      REG_ACQ_RESULT_LO[WINDOW_BITS-1:0]: read_data = result_r[31:0];
      REG_ACQ_RESULT_HI[WINDOW_BITS-1:0]: read_data = REG_DATA_W'(result_r[AXI_ADDR_W-1:32]);
      REG_ACQ_RATE[WINDOW_BITS-1:0]: read_data = rate_r;
      REG_ACQ_SHIFT[WINDOW_BITS-1:0]: read_data = REG_DATA_W'(shift_r);
      default: read_error = 1'b1;
    endcase
  end

  // Response one cycle after the request is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r   <= 1'b0;
      rsp_rdata_r   <= '0;
      rsp_error_r   <= 1'b0;
      rsp_refused_r <= 1'b0;
    end else begin
      rsp_valid_r   <= accept;
      rsp_error_r   <= accept && read_error;
      rsp_refused_r <= cmd_write && (result != CMD_OK);
      if (accept && !read_error && !i_reg_req.write) begin
        rsp_rdata_r <= read_data;
      end else if (cmd_write) begin
        rsp_rdata_r <= REG_DATA_W'(result);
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

  a_rsp_after_accept :
  assert property (@(posedge i_clk) disable iff (!past_valid) rsp_valid_r |-> $past(accept));

  // Valid drops for a cycle after each response, or a held request looks new
  a_request_gap :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      o_reg_rsp.valid && i_reg_req.valid |=> !i_reg_req.valid);

  a_no_accept_after_reset :
  assert property (@(posedge i_clk) !live_r |-> !accept);

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!reset_done) $onehot0(
      {cap_go_r, cap_abort_r, srch_start_r}
  ));

  // The copies of the values rely on no write in the cycle after a command
  a_no_write_after_command :
  assert property (@(posedge i_clk) disable iff (!reset_done) (cap_go_r || srch_go_r) |-> !write);

  // A command is judged only once the rate product follows the registers
  a_rate_settled :
  assert property (@(posedge i_clk) disable iff (!reset_done) cmd_write |-> settled);

  a_refusal_is_write :
  assert property (@(posedge i_clk) disable iff (!reset_done) rsp_refused_r |-> !rsp_error_r);
`endif

endmodule
