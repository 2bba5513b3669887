// Loop window registers: profiles, thresholds and channel status reads
module jsh_loop_regs
  import jsh_pkg::*;
#(
    parameter  int COEF_W    = 21,
    parameter  int NUM_COEFS = 9,
    localparam int CH_BITS   = $clog2(NUM_CHANNELS)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  reg_req_t                    i_reg_req,
    output reg_rsp_t                    o_reg_rsp,
    input  logic     [NUM_PROFILES-1:0] i_profile_in_use,
    output logic     [      COEF_W-1:0] o_coef          [NUM_PROFILES][NUM_COEFS],
    output logic     [            31:0] o_cn0_lost,
    output logic     [            15:0] o_lost_ms,
    output logic     [            31:0] o_plock,
    output logic     [            31:0] o_flock,
    output logic                        o_ram_req,
    output logic     [     CH_BITS-1:0] o_ram_ch,
    input  logic                        i_ram_grant,
    input  logic     [NUM_CHANNELS-1:0] i_started,
    input  logic     [            31:0] i_state_word,
    input  logic     [            31:0] i_doppler_word
);

  localparam logic [31:0] CN0_LOST_RESET = 32'h1E00_1A00;
  localparam logic [31:0] LOST_MS_RESET = 32'd500;
  localparam logic [31:0] PLOCK_RESET = 32'h1B00_1B00;
  localparam logic [31:0] FLOCK_RESET = 32'h1000_0800;
  localparam logic [9:0] CHANNEL_BASE = REG_LOOP_CH0[9:0];

  // Decode
  logic [9:0] offset;
  logic [6:0] channel_index;
  logic is_profile;
  logic is_channel;
  logic [PROFILE_W-1:0] profile;
  logic [3:0] coef;
  logic [CH_BITS-1:0] channel;

  assign offset = i_reg_req.addr[9:0];
  assign channel_index = 7'((offset - CHANNEL_BASE) >> 3);
  assign is_profile = (offset < REG_LOOP_CN0_LOST[9:0]) && (offset[1:0] == 2'b00) &&
      (32'(offset[5:2]) < NUM_COEFS);
  assign profile = offset[7:6];
  assign coef = offset[5:2];
  assign is_channel = (offset >= CHANNEL_BASE) && (offset[1:0] == 2'b00) &&
      (32'(channel_index) < NUM_CHANNELS);
  assign channel = CH_BITS'(channel_index);

  // Request tracking
  logic busy_r;
  logic rsp_valid_r;
  logic [31:0] rdata_r;
  logic error_r;
  logic refused_r;
  logic ram_wait_r;
  logic ram_data_r;
  logic [CH_BITS-1:0] ram_ch_r;
  logic ram_second_r;
  logic take;

  assign take = i_reg_req.valid && !busy_r && !rsp_valid_r && !ram_wait_r && !ram_data_r;

  assign o_ram_req = ram_wait_r;
  assign o_ram_ch = ram_ch_r;

  // Registers
  logic [COEF_W-1:0] coef_r[NUM_PROFILES][NUM_COEFS];
  logic [31:0] cn0_lost_r;
  logic [31:0] lost_ms_r;
  logic [31:0] plock_r;
  logic [31:0] flock_r;
  logic cal_band_r;

  // Read selects. Neither 9 coefficients nor 48 or 14 channels fill their
  // index, so we compare with each entry rather than index past the end.
  logic [COEF_W-1:0] coef_read;
  logic [NUM_CHANNELS-1:0] ram_hot;
  logic started_read;

  always_comb begin
    coef_read = '0;
    for (int c = 0; c < NUM_COEFS; c++) begin
      if (4'(c) == coef) begin
        coef_read = coef_r[profile][c];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      ram_hot[c] = CH_BITS'(c) == ram_ch_r;
    end
  end

  assign started_read = |(i_started & ram_hot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      rsp_valid_r  <= 1'b0;
      ram_wait_r   <= 1'b0;
      ram_data_r   <= 1'b0;
      rdata_r      <= '0;
      error_r      <= 1'b0;
      refused_r    <= 1'b0;
      cn0_lost_r   <= CN0_LOST_RESET;
      lost_ms_r    <= LOST_MS_RESET;
      plock_r      <= PLOCK_RESET;
      flock_r      <= FLOCK_RESET;
      cal_band_r   <= 1'b0;
      ram_ch_r     <= '0;
      ram_second_r <= 1'b0;
      for (int p = 0; p < NUM_PROFILES; p++) begin
        for (int c = 0; c < NUM_COEFS; c++) begin
          coef_r[p][c] <= '0;
        end
      end
    end else begin
      rsp_valid_r <= 1'b0;

      // The bus holds a request until its response, so wait for it to drop
      if (busy_r && !i_reg_req.valid) begin
        busy_r <= 1'b0;
      end

      // Channel status through the state RAM read port
      if (ram_wait_r && i_ram_grant) begin
        ram_wait_r <= 1'b0;
        ram_data_r <= 1'b1;
      end
      if (ram_data_r) begin
        ram_data_r  <= 1'b0;
        rsp_valid_r <= 1'b1;
        busy_r      <= 1'b1;
        rdata_r     <= !started_read ? 32'd0 : ram_second_r ? i_doppler_word : i_state_word;
      end

      if (take) begin
        error_r   <= 1'b0;
        refused_r <= 1'b0;
        rdata_r   <= '0;
        if (is_channel && !i_reg_req.write) begin
          ram_wait_r   <= 1'b1;
          ram_ch_r     <= channel;
          ram_second_r <= offset[2];
        end else begin
          rsp_valid_r <= 1'b1;
          busy_r      <= 1'b1;
          if (is_profile) begin
            if (!i_reg_req.write) begin
              rdata_r <= 32'(coef_read);
            end else if (i_profile_in_use[profile]) begin
              refused_r <= 1'b1;
              rdata_r   <= 32'(CMD_WRITE_LOCKED);
            end else begin
              coef_r[profile][coef] <= i_reg_req.wdata[COEF_W-1:0];
            end
          end else begin
            case (offset)
              REG_LOOP_CN0_LOST[9:0]: begin
                if (i_reg_req.write) cn0_lost_r <= i_reg_req.wdata;
                rdata_r <= cn0_lost_r;
              end
              REG_LOOP_LOST_MS[9:0]: begin
                if (i_reg_req.write) lost_ms_r <= {16'b0, i_reg_req.wdata[15:0]};
                rdata_r <= lost_ms_r;
              end
              REG_LOOP_PLOCK[9:0]: begin
                if (i_reg_req.write) plock_r <= i_reg_req.wdata;
                rdata_r <= plock_r;
              end
              REG_LOOP_CAL_BAND[9:0]: begin
                if (i_reg_req.write) cal_band_r <= i_reg_req.wdata[0];
                rdata_r <= {31'b0, cal_band_r};
              end
              REG_LOOP_FLOCK[9:0]: begin
                if (i_reg_req.write) flock_r <= i_reg_req.wdata;
                rdata_r <= flock_r;
              end
              default: error_r <= 1'b1;
            endcase
          end
        end
      end
    end
  end

  assign o_coef = coef_r;
  assign o_cn0_lost = cn0_lost_r;
  assign o_lost_ms = lost_ms_r[15:0];
  assign o_plock = plock_r;
  assign o_flock = flock_r;

  assign o_reg_rsp.valid = rsp_valid_r;
  assign o_reg_rsp.rdata = rdata_r;
  assign o_reg_rsp.error = error_r;
  assign o_reg_rsp.refused = refused_r;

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
  assert property (@(posedge i_clk) disable iff (!past_valid) o_reg_rsp.valid && i_reg_req.valid |=> !i_reg_req.valid);

  a_no_refused_read :
  assert property (@(posedge i_clk) disable iff (!reset_done)
      o_reg_rsp.valid && o_reg_rsp.refused |-> i_reg_req.write);
`endif

endmodule
