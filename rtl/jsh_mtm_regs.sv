// Meander window registers and the symbol FIFO
module jsh_mtm_regs
  import jsh_pkg::*;
  import jsh_mtm_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  reg_req_t                       i_reg_req,
    output reg_rsp_t                       o_reg_rsp,
    output mtm_cfg_t                       o_cfg,
    input  logic                           i_any_running,
    input  mtm_status_t [NUM_CHANNELS-1:0] i_status,
    input  logic                           i_push,
    input  sym_entry_t                     i_entry,
    output logic                           o_irq_overflow
);

  localparam int OFFSET_W = 10;
  localparam logic [31:0] SYNC_RESET = 32'h1410_00C8;
  localparam logic [31:0] PATTERN_RESET = 32'h3E37_5096;
  localparam logic [31:0] MARK_RESET = 32'h0000_0203;
  localparam logic [31:0] COH_RESET = 32'h0000_AAAA;
  localparam logic [OFFSET_W-1:0] CHANNEL_BASE = REG_MTM_CH0[OFFSET_W-1:0];
  localparam int OVERFLOW_BIT = 16;

  // Decode
  logic [OFFSET_W-1:0] offset;
  logic [7:0] channel_index;
  logic is_channel;
  logic is_setting;

  assign offset = i_reg_req.addr[OFFSET_W-1:0];
  assign channel_index = 8'((offset - CHANNEL_BASE) >> 2);
  assign is_channel = offset >= CHANNEL_BASE && offset[1:0] == 2'b00 &&
      32'(channel_index) < NUM_CHANNELS;
  assign is_setting = offset == REG_MTM_SYNC[OFFSET_W-1:0] ||
      offset == REG_MTM_PATTERN[OFFSET_W-1:0] || offset == REG_MTM_MARK[OFFSET_W-1:0] ||
      offset == REG_MTM_COH[OFFSET_W-1:0];

  // Symbol FIFO
  logic fifo_ready;
  logic fifo_valid;
  sym_entry_t fifo_head;
  logic fifo_pop;
  logic [SYM_LEVEL_W-1:0] fifo_level;
  logic overflow;

  jsh_sync_fifo #(
      .DEPTH  (SYM_FIFO_DEPTH),
      .WIDTH  ($bits(sym_entry_t)),
      .USE_RAM(1'b1)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push),
      .i_data (i_entry),
      .o_ready(fifo_ready),
      .o_valid(fifo_valid),
      .o_data (fifo_head),
      .i_ready(fifo_pop),
      .o_count(fifo_level)
  );

  assign overflow = i_push && !fifo_ready;

  // Channel status read
  mtm_status_t status_read;

  always_comb begin
    status_read = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (8'(c) == channel_index) begin
        status_read = i_status[c];
      end
    end
  end

  // Request tracking
  logic busy_r;
  logic rsp_valid_r;
  logic [31:0] rdata_r;
  logic error_r;
  logic refused_r;
  logic fifo_wait_r;
  logic take;
  logic fifo_answer;

  logic [31:0] sync_r;
  logic [31:0] pattern_r;
  logic [31:0] mark_r;
  logic [31:0] coh_r;
  logic overflow_r;
  logic irq_r;

  assign take = i_reg_req.valid && !busy_r && !rsp_valid_r && !fifo_wait_r;
  assign fifo_answer = fifo_wait_r && (fifo_valid || fifo_level == '0);
  assign fifo_pop = fifo_wait_r && fifo_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      rsp_valid_r <= 1'b0;
      rdata_r <= '0;
      error_r <= 1'b0;
      refused_r <= 1'b0;
      fifo_wait_r <= 1'b0;
      sync_r <= SYNC_RESET;
      pattern_r <= PATTERN_RESET;
      mark_r <= MARK_RESET;
      coh_r <= COH_RESET;
    end else begin
      rsp_valid_r <= 1'b0;

      // The bus holds a request until its response, so wait for it to drop
      if (busy_r && !i_reg_req.valid) begin
        busy_r <= 1'b0;
      end

      // A FIFO read waits for entries still on their way to the head
      if (fifo_answer) begin
        fifo_wait_r <= 1'b0;
        rsp_valid_r <= 1'b1;
        busy_r <= 1'b1;
        rdata_r <= fifo_valid ? 32'(fifo_head) : '0;
      end

      if (take) begin
        error_r   <= 1'b0;
        refused_r <= 1'b0;
        rdata_r   <= '0;
        if (i_reg_req.write && is_setting && i_any_running) begin
          rsp_valid_r <= 1'b1;
          busy_r <= 1'b1;
          refused_r <= 1'b1;
          rdata_r <= 32'(CMD_WRITE_LOCKED);
        end else if (is_channel && !i_reg_req.write) begin
          rsp_valid_r <= 1'b1;
          busy_r <= 1'b1;
          rdata_r <= 32'(status_read);
        end else if (offset == REG_MTM_FIFO[OFFSET_W-1:0] && !i_reg_req.write) begin
          fifo_wait_r <= 1'b1;
        end else begin
          rsp_valid_r <= 1'b1;
          busy_r <= 1'b1;
          case (offset)
            REG_MTM_SYNC[OFFSET_W-1:0]: begin
              if (i_reg_req.write) sync_r <= i_reg_req.wdata;
              rdata_r <= sync_r;
            end
            REG_MTM_PATTERN[OFFSET_W-1:0]: begin
              if (i_reg_req.write) pattern_r <= {2'b00, i_reg_req.wdata[MARK_LEN-1:0]};
              rdata_r <= pattern_r;
            end
            REG_MTM_MARK[OFFSET_W-1:0]: begin
              if (i_reg_req.write) begin
                mark_r <= {20'd0, i_reg_req.wdata[11:8], 3'd0, i_reg_req.wdata[4:0]};
              end
              rdata_r <= mark_r;
            end
            REG_MTM_COH[OFFSET_W-1:0]: begin
              if (i_reg_req.write) coh_r <= {16'd0, i_reg_req.wdata[15:0]};
              rdata_r <= coh_r;
            end
            REG_MTM_FIFO_STATUS[OFFSET_W-1:0]: begin
              rdata_r <= {15'd0, overflow_r, 7'd0, 9'(fifo_level)};
            end
            default: error_r <= 1'b1;
          endcase
        end
      end
    end
  end

  // Sticky overflow, a new drop wins over a clear in the same cycle
  logic overflow_clear;

  assign overflow_clear = take && i_reg_req.write &&
      offset == REG_MTM_FIFO_STATUS[OFFSET_W-1:0] && i_reg_req.wdata[OVERFLOW_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
      irq_r <= 1'b0;
    end else begin
      irq_r <= overflow;
      if (overflow) begin
        overflow_r <= 1'b1;
      end else if (overflow_clear) begin
        overflow_r <= 1'b0;
      end
    end
  end

  assign o_irq_overflow = irq_r;

  // Settings
  assign o_cfg.sync_min = sync_r[15:0];
  assign o_cfg.sync_margin = sync_r[23:16];
  assign o_cfg.sync_ratio = sync_r[31:24];
  assign o_cfg.pattern = pattern_r[MARK_LEN-1:0];
  assign o_cfg.tolerance = mark_r[TOL_W-1:0];
  assign o_cfg.miss_limit = mark_r[11:8];
  assign o_cfg.coh = coh_r[15:0];

  assign o_reg_rsp.valid = rsp_valid_r;
  assign o_reg_rsp.rdata = rdata_r;
  assign o_reg_rsp.error = error_r;
  assign o_reg_rsp.refused = refused_r;

  // Unused register bits
  logic unused_bits;
  assign unused_bits = ^{pattern_r[31:MARK_LEN], mark_r[31:12], mark_r[7:TOL_W], coh_r[31:16]};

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

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!past_valid) o_reg_rsp.valid |=> !o_reg_rsp.valid);

  a_response_to_request :
  assert property (@(posedge i_clk) disable iff (!reset_done) o_reg_rsp.valid |-> i_reg_req.valid);

  // Valid drops for a cycle after each response, or a held request looks new
  a_request_gap :
  assert property (@(posedge i_clk) disable iff (!past_valid)
      o_reg_rsp.valid && i_reg_req.valid |=> !i_reg_req.valid);

  a_no_refused_read :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      o_reg_rsp.valid && o_reg_rsp.refused |-> i_reg_req.write);

  a_pop_only_for_read :
  assert property (@(posedge i_clk) disable iff (!reset_done) fifo_pop |-> fifo_wait_r);

  a_overflow_sticky :
  assert property (@(posedge i_clk) disable iff (!past_valid) overflow |=> overflow_r);

  a_fifo_read_answered :
  assert property (@(posedge i_clk) disable iff (!past_valid) fifo_wait_r |-> ##[0:4] fifo_answer);
`endif

endmodule
